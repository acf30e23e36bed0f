`timescale 1ns / 1ps

module tb_sch;

  `include "dbd_defs.vh"

  localparam int NV = DBD_NVNO;
  localparam int WATCHDOG = 2_000_000;
  localparam int SHORT_WORDS = 24;
  localparam int LONG_WORDS = 96;

  `include "dbd_bench_clock.svh"

  // DUT SIGNALS
  logic [NV-1:0] cfg_vno_en;
  logic [NV*DBD_QUOTA_W-1:0] cfg_vno_quota;
  logic [NV*DBD_QUANTUM_W-1:0] cfg_vno_quantum;
  logic [NV*DBD_ITER_W-1:0] cfg_vno_icap;
  `include "dbd_sch_signals.svh"
  `include "dbd_sch_out_signals.svh"

  dbd_sch dut (.*);

  // SCOREBOARD STATE, PER DESCRIPTOR WHILE LIVE
  bit m_live[128];
  int m_vno[128];
  bit m_long[128];
  int m_code[128];
  int m_seed[128];
  int m_charge[128];
  int m_iters[128];
  bit m_relerr[128];
  logic [DBD_ESNO_W-1:0] m_esno[128];
  logic [DBD_CAR_W-1:0] m_car[128];
  logic [DBD_SLOT_W-1:0] m_slot[128];
  logic [DBD_TIMING_W-1:0] m_timing[128];
  logic [DBD_FREQ_W-1:0] m_freq[128];
  logic [DBD_TIME_W-1:0] m_sftime[128];
  logic [DBD_DIR_W-1:0] m_dir[128];

  int model_pages[NV];  // pages the model counts as held
  int quota[NV];
  int quantum[NV];
  int exp_evt[NV][16];  // expected sch events
  int got_evt[NV][16];
  int exp_rel[16];  // expected code releases
  int got_rel[16];
  int pending_ends;  // ends whose code release is not yet seen
  int resv_count[NV];
  int decoded[NV];
  int records[NV];
  int served[NV];  // decoder clocks charged per VNO

  function automatic logic [31:0] mix(input int a, input int b);
    logic [31:0] x;
    x = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15);
    x = x ^ (x >> 15);
    x = x * 32'h85EB_CA6B;
    return x ^ (x >> 13);
  endfunction

  function automatic logic [DBD_WORD_W-1:0] llr_word(input int seed, input int word);
    logic [DBD_WORD_W-1:0] w;
    for (int i = 0; i < 12; i++) w[i*32+:32] = mix(seed + i, word);
    return w;
  endfunction

  function automatic logic [DBD_WORD_W-1:0] hard_word(input int seed, input int word);
    return ~llr_word(seed ^ 32'h55AA_0F0F, word);
  endfunction

  function automatic int need_of(input bit long_cw);
    return long_cw ? 4 : 1;
  endfunction

  task automatic set_vno(input int v, input bit en, input int q, input int qt, input int icap);
    cfg_vno_en[v] = en;
    cfg_vno_quota[v*DBD_QUOTA_W+:DBD_QUOTA_W] = q[DBD_QUOTA_W-1:0];
    cfg_vno_quantum[v*DBD_QUANTUM_W+:DBD_QUANTUM_W] = qt[DBD_QUANTUM_W-1:0];
    cfg_vno_icap[v*DBD_ITER_W+:DBD_ITER_W] = icap[DBD_ITER_W-1:0];
    quota[v] = q;
    quantum[v] = qt;
  endtask

  // ADMISSION DRIVER
  // Returns the grant and the descriptor. The model decision is checked when expect_known is set.
  task automatic admit(input int v, input bit long_cw, input int code, output bit grant,
                       output int desc, input bit expect_known = 1'b1);
    int start;
    bit model_grant;
    model_grant = cfg_vno_en[v] && (model_pages[v] + need_of(long_cw) <= quota[v]) &&
                  (total_pages() + need_of(long_cw) <= DBD_NPAGE);
    hdr_adm_valid  = 1'b1;
    hdr_adm_vno    = v[DBD_VNO_W-1:0];
    hdr_adm_car    = $urandom_range(0, 7);
    hdr_adm_slot   = $urandom;
    hdr_adm_modcod = $urandom;
    hdr_adm_mc     = '0;
    hdr_adm_mc[DBD_MC_CODE_LSB+:DBD_CODE_W] = code[DBD_CODE_W-1:0];
    hdr_adm_mc[DBD_MC_LONG_BIT] = long_cw;
    hdr_adm_mc[DBD_MC_VALID_BIT] = 1'b1;
    hdr_adm_dir = {$urandom, $urandom};
    hdr_adm_dir[DBD_DIR_KCOLS_LSB+:DBD_COLS_W] = long_cw ? 7'd80 : 7'd12;
    hdr_adm_timing = $urandom;
    hdr_adm_sfn = $urandom;
    hdr_adm_sftime = {$urandom, $urandom};
    hdr_adm_freq = $urandom;
    do begin
      @(negedge clk);
    end while (!sch_adm_ready);
    start = cycle;
    tick();
    hdr_adm_valid = 1'b0;
    do begin
      @(negedge clk);
    end while (!sch_adm_valid);
    if (cycle - start > 16) fail($sformatf("admission answer after %0d clocks", cycle - start));
    grant = sch_adm_grant;
    desc = sch_adm_desc;
    if (expect_known && (grant != model_grant)) begin
      fail($sformatf("VNO %0d long %0d: grant %0d, model %0d (held %0d quota %0d)", v, long_cw,
                     grant, model_grant, model_pages[v], quota[v]));
    end
    if (grant) begin
      if (m_live[desc]) fail($sformatf("descriptor %0d handed out twice", desc));
      m_live[desc] = 1'b1;
      m_vno[desc] = v;
      m_long[desc] = long_cw;
      m_code[desc] = code;
      m_seed[desc] = $urandom;
      m_charge[desc] = 100;
      m_iters[desc] = 3;
      m_relerr[desc] = 1'b0;
      m_car[desc] = hdr_adm_car;
      m_slot[desc] = hdr_adm_slot;
      m_timing[desc] = hdr_adm_timing;
      m_freq[desc] = hdr_adm_freq;
      m_sftime[desc] = hdr_adm_sftime;
      m_dir[desc] = hdr_adm_dir;
      model_pages[v] += need_of(long_cw);
    end else begin
      exp_evt[v][DBD_EVT_QUOTA]++;
      exp_rel[code]++;
      pending_ends++;
    end
    tick();
  endtask

  function automatic int total_pages();
    int t = 0;
    for (int v = 0; v < NV; v++) t += model_pages[v];
    return t;
  endfunction

  // an end expected from the free engine
  task automatic expect_end(input int desc, input int evt_code);
    if (evt_code >= 0) exp_evt[m_vno[desc]][evt_code]++;
    exp_rel[m_code[desc]]++;
    pending_ends++;
  endtask

  // DEMAPPER AGENT
  typedef struct {
    int desc;
    int code;
    int delay;
  } dmp_item_t;
  dmp_item_t dmp_q[$];
  int dmp_busy = 0;

  initial begin
    dmp_wr_req = 1'b0;
    dmp_end_valid = 1'b0;
    dmp_wr_desc = '0;
    dmp_wr_word = '0;
    dmp_wr_data = '0;
    dmp_end_desc = '0;
    dmp_end_code = '0;
    dmp_end_esno = '0;
    forever begin
      dmp_item_t it;
      int words;
      @(negedge clk);
      if (dmp_q.size() == 0) continue;
      it = dmp_q.pop_front();
      dmp_busy = 1;
      words = (it.code == DBD_END_DONE) ? (m_long[it.desc] ? LONG_WORDS : SHORT_WORDS) :
              $urandom_range(0, 5);
      tick();
      for (int w = 0; w < words; w++) begin
        dmp_wr_req  = 1'b1;
        dmp_wr_desc = it.desc[DBD_DESC_W-1:0];
        dmp_wr_word = w[DBD_CW_WORD_W-1:0];
        dmp_wr_data = llr_word(m_seed[it.desc], w);
        do @(negedge clk); while (!sch_dmp_gnt);
        tick();
        dmp_wr_req = 1'b0;
        if ($urandom_range(0, 3) == 0) tick($urandom_range(1, 3));
      end
      tick(it.delay);
      m_esno[it.desc] = $urandom;
      dmp_end_valid = 1'b1;
      dmp_end_desc = it.desc[DBD_DESC_W-1:0];
      dmp_end_code = it.code[DBD_END_W-1:0];
      dmp_end_esno = m_esno[it.desc];
      dmp_end_event(it.desc, it.code);
      tick();
      dmp_end_valid = 1'b0;
      dmp_busy = 0;
    end
  end

  // model FIFOs in order of demapping completion
  int fifo[NV][$];

  // Evaluated in the clock of dmp_end_valid, with the enable of that clock.
  task automatic dmp_end_event(input int desc, input int code);
    int v = m_vno[desc];
    if (code == DBD_END_ABORT) begin
      expect_end(desc, DBD_EVT_OVERRUN);
      m_live[desc] = 1'b0;
    end else if (!cfg_vno_en[v]) begin
      expect_end(desc, DBD_EVT_FLUSHED);
      m_live[desc] = 1'b0;
    end else begin
      fifo[v].push_back(desc);
    end
  endtask

  // DECODER AGENT
  bit ldpc_hold = 0;  // keeps ldpc_dec_ready low
  int dispatch_log[$];
  int cur_desc = -1;
  bit done_now = 0;

  initial begin
    ldpc_dec_ready = 1'b0;
    ldpc_rd_req = 1'b0;
    ldpc_wr_req = 1'b0;
    ldpc_rd_word = '0;
    ldpc_wr_word = '0;
    ldpc_wr_data = '0;
    ldpc_done_valid = 1'b0;
    ldpc_done_desc = '0;
    ldpc_done_iters = '0;
    ldpc_done_clocks = '0;
    ldpc_done_synd_ok = 1'b0;
    ldpc_done_crc_ok = 1'b0;
    forever begin
      int d;
      int words;
      int start;
      @(negedge clk);
      ldpc_dec_ready = !ldpc_hold;
      if (!(sch_dec_valid && ldpc_dec_ready)) continue;
      d = sch_dec_desc;
      start = cycle;
      if (!m_live[d]) fail($sformatf("dispatch of dead descriptor %0d", d));
      if (sch_dec_dir !== m_dir[d]) fail($sformatf("dispatch dir mismatch desc %0d", d));
      if (sch_dec_icap !== cfg_vno_icap[m_vno[d]*DBD_ITER_W+:DBD_ITER_W]) fail("dispatch icap");
      dispatch_event(d);
      tick();
      ldpc_dec_ready = 1'b0;
      words = m_long[d] ? LONG_WORDS : SHORT_WORDS;
      for (int w = 0; w < words; w++) begin
        ldpc_rd_req  = 1'b1;
        ldpc_rd_word = w[DBD_CW_WORD_W-1:0];
        do @(negedge clk); while (!sch_ldpc_rgnt);
        tick();
        ldpc_rd_req = 1'b0;
        @(negedge clk);
        @(negedge clk);
        if (sch_ldpc_rvalid) fail("ldpc read data two clocks after the grant");
        @(negedge clk);
        if (!sch_ldpc_rvalid) fail("ldpc read data not three clocks after the grant");
        else if (sch_ldpc_rdata !== llr_word(m_seed[d], w))
          fail($sformatf("ldpc read desc %0d word %0d wrong", d, w));
        tick();
      end
      for (int w = 0; w < SHORT_WORDS; w++) begin
        ldpc_wr_req  = 1'b1;
        ldpc_wr_word = w[DBD_CW_WORD_W-1:0];
        ldpc_wr_data = hard_word(m_seed[d], w);
        do @(negedge clk); while (!sch_ldpc_wgnt);
        tick();
        ldpc_wr_req = 1'b0;
      end
      while (cycle - start < m_charge[d] - 1) tick();
      ldpc_done_valid = 1'b1;
      ldpc_done_desc = d[DBD_DESC_W-1:0];
      ldpc_done_iters = m_iters[d][DBD_ITER_W-1:0];
      ldpc_done_clocks = m_charge[d][DBD_DCLK_W-1:0];
      ldpc_done_synd_ok = 1'b1;
      ldpc_done_crc_ok = m_seed[d][0];
      if (d == collide_desc) collide_fire();
      done_event(d);
      tick();
      ldpc_done_valid = 1'b0;
      if (d == collide_desc) begin
        dmp_end_valid = 1'b0;
        out_rel_valid = 1'b0;
        collide_desc  = -1;
      end
    end
  end

  // DRR MODEL
  int drr_ptr;
  bit drr_fresh;
  longint drr_def[NV];
  bit drr_sync;  // model follows the DUT from the next dispatch on
  bit drr_checking;

  function automatic bit eligible(input int v);
    return cfg_vno_en[v] && (fifo[v].size() != 0) && out_ring_avail[v];
  endfunction

  // One model scan up to the next dispatch; -1 if nothing can be dispatched.
  function automatic int drr_predict();
    for (int steps = 0; steps < 4 * NV; steps++) begin
      int p = drr_ptr;
      if (eligible(p)) begin
        longint d = drr_fresh ? drr_def[p] + quantum[p] : drr_def[p];
        drr_def[p] = d;
        if (d > 0) begin
          drr_fresh = 0;
          return p;
        end
      end else begin
        drr_def[p] = (fifo[p].size() != 0 && drr_def[p] < 0) ? drr_def[p] : 0;
      end
      drr_ptr = (p + 1) % NV;
      drr_fresh = 1;
    end
    return -1;
  endfunction

  task automatic dispatch_event(input int d);
    int v = m_vno[d];
    if (fifo[v].size() == 0 || fifo[v][0] != d) begin
      fail($sformatf("dispatch of desc %0d is not the head of VNO %0d", d, v));
    end else begin
      void'(fifo[v].pop_front());
    end
    dispatch_log.push_back(v);
    cur_desc = d;
  endtask

  // the pop happens a clock before the dispatch is seen, so predict at the reservation
  always @(negedge clk) begin
    if (sch_resv_valid) begin
      int v;
      v = sch_resv_vno;
      resv_count[v]++;
      if (drr_sync) begin
        drr_ptr = v;
        drr_fresh = 1;
        for (int i = 0; i < NV; i++) drr_def[i] = 0;
        drr_def[v] = quantum[v];
        drr_fresh = 0;
        drr_sync = 0;
      end else if (drr_checking) begin
        int p;
        // the model FIFO still holds the popped head, as the DUT did when it decided
        p = drr_predict();
        if (p != v) fail($sformatf("DRR dispatched VNO %0d, model %0d", v, p));
      end
    end
  end

  task automatic done_event(input int d);
    int v = m_vno[d];
    drr_def[v] -= m_charge[d];
    served[v] += m_charge[d];
    decoded[v]++;
    if (!cfg_vno_en[v]) begin
      expect_end(d, DBD_EVT_FLUSHED);
      m_live[d] = 1'b0;
      exp_unresv[v]++;
    end else begin
      rec_expected.push_back(d);
    end
  endtask

  int exp_unresv[NV];
  int got_unresv[NV];
  int rec_expected[$];

  // OUTPUT AGENT
  int out_ready_pct = 100;
  int rel_q[$];

  initial begin
    out_rec_ready = 1'b0;
    out_rel_valid = 1'b0;
    out_rel_desc = '0;
    out_rel_err = 1'b0;
    out_rd_req = 1'b0;
    out_rd_page = '0;
    out_rd_word = '0;
    forever begin
      int d;
      @(negedge clk);
      out_rec_ready = ($urandom_range(1, 100) <= out_ready_pct);
      if (!(sch_rec_valid && out_rec_ready)) continue;
      d = sch_rec_desc;
      if (rec_expected.size() == 0 || rec_expected[0] != d) fail($sformatf("unexpected record %0d (expected %p)", d, rec_expected));
      else void'(rec_expected.pop_front());
      if (sch_rec_vno != m_vno[d]) fail("record VNO");
      if (sch_rec_car != m_car[d]) fail("record carrier");
      if (sch_rec_slot != m_slot[d]) fail("record slot");
      if (sch_rec_timing != m_timing[d]) fail("record timing");
      if (sch_rec_freq != m_freq[d]) fail("record frequency");
      if (sch_rec_sftime != m_sftime[d]) fail("record superframe time");
      if (sch_rec_esno != m_esno[d]) fail("record Es/N0");
      if (sch_rec_iters != m_iters[d][DBD_ITER_W-1:0]) fail("record iterations");
      if (sch_rec_clocks != m_charge[d][DBD_DCLK_W-1:0]) fail("record clocks");
      if (sch_rec_crc_ok != m_seed[d][0]) fail("record CRC flag");
      if (sch_rec_long != m_long[d]) fail("record long flag");
      if (sch_rec_code != m_code[d][DBD_CODE_W-1:0]) fail("record code");
      if (sch_rec_bytes != (m_long[d] ? 16'd640 : 16'd96)) fail("record payload bytes");
      records[m_vno[d]]++;
      out_rd_page = sch_rec_page;
      tick();
      out_rec_ready = 1'b0;
      for (int w = 0; w < SHORT_WORDS; w += 7) begin
        out_rd_req  = 1'b1;
        out_rd_word = w[DBD_CW_WORD_W-1:0];
        do @(negedge clk); while (!sch_out_gnt);
        tick();
        out_rd_req = 1'b0;
        @(negedge clk);
        @(negedge clk);
        if (sch_out_rvalid) fail("out read data two clocks after the grant");
        @(negedge clk);
        if (!sch_out_rvalid) fail("out read data not three clocks after the grant");
        else if (sch_out_rdata !== hard_word(m_seed[d], w))
          fail($sformatf("out read desc %0d word %0d wrong", d, w));
        tick();
      end
      rel_q.push_back(d);
    end
  end

  bit rel_hold = 0;
  initial begin
    forever begin
      int d;
      @(negedge clk);
      if (rel_q.size() == 0 || rel_hold) continue;
      tick($urandom_range(0, 20));
      d = rel_q.pop_front();
      out_rel_valid = 1'b1;
      out_rel_desc = d[DBD_DESC_W-1:0];
      out_rel_err = m_relerr[d];
      expect_end(d, -1);
      m_live[d] = 1'b0;
      tick();
      out_rel_valid = 1'b0;
    end
  end

  // MONITORS
  always @(negedge clk) begin
    if (rst_n) begin
      if (sch_evt_valid) got_evt[sch_evt_vno][sch_evt_code]++;
      if (sch_code_rel_valid) begin
        got_rel[sch_code_rel_id]++;
        pending_ends--;
      end
      if (sch_unresv_valid) got_unresv[sch_unresv_vno]++;
    end
  end

  // pages leave the model when the DUT count drops, checked against the model at quiet points
  function automatic int live_count();
    int n = 0;
    for (int d = 0; d < 128; d++) n += m_live[d];
    return n;
  endfunction

  task automatic wait_quiet(input int max_clocks = 20000, input bit all_ended = 1'b1);
    int t = 0;
    while ((pending_ends != 0 || dmp_q.size() != 0 || dmp_busy || rel_q.size() != 0 ||
            (all_ended && live_count() != 0)) && t < max_clocks) begin
      tick();
      t++;
    end
    tick(20);
    if (t >= max_clocks) fail("no quiet point reached");
  endtask

  task automatic resync_pages();
    // every live codeword of the model holds its pages, every ended one none
    for (int v = 0; v < NV; v++) begin
      int held = 0;
      for (int d = 0; d < 128; d++) if (m_live[d] && m_vno[d] == v) held += need_of(m_long[d]);
      model_pages[v] = held;
      if (sch_vno_pages[v*DBD_QUOTA_W+:DBD_QUOTA_W] != held[DBD_QUOTA_W-1:0]) begin
        fail($sformatf("VNO %0d holds %0d pages, model %0d", v,
                       sch_vno_pages[v*DBD_QUOTA_W+:DBD_QUOTA_W], held));
      end
      if (sch_vno_idle[v] != (held == 0)) fail($sformatf("VNO %0d idle flag", v));
    end
  endtask

  task automatic check_counts(input string tag);
    for (int v = 0; v < NV; v++) begin
      for (int k = 0; k < 16; k++) begin
        if (got_evt[v][k] != exp_evt[v][k]) begin
          fail($sformatf("%s: VNO %0d event %0d counted %0d, expected %0d", tag, v, k,
                         got_evt[v][k], exp_evt[v][k]));
        end
      end
      if (got_unresv[v] != exp_unresv[v]) fail($sformatf("%s: VNO %0d unreservations", tag, v));
    end
    for (int c = 0; c < 16; c++) begin
      if (got_rel[c] != exp_rel[c]) begin
        fail($sformatf("%s: code %0d released %0d, expected %0d", tag, c, got_rel[c], exp_rel[c]));
      end
    end
  endtask

  // TESTS
  task automatic t_admission();
    bit g;
    int d;
    int descs[$];
    $display("test admission and quota");
    set_vno(0, 1, 5, 4096, 20);
    set_vno(1, 1, 4, 4096, 20);
    set_vno(2, 0, 8, 4096, 20);
    ldpc_hold = 1;
    // VNO 0: 1 + 4 fill the quota, the next short is refused
    admit(0, 0, 1, g, d);
    descs.push_back(d);
    admit(0, 1, 2, g, d);
    descs.push_back(d);
    admit(0, 0, 1, g, d);
    if (g) fail("quota not enforced");
    // VNO 1: a long fits exactly, a short does not
    admit(1, 1, 3, g, d);
    admit(1, 0, 3, g, d);
    // a disabled VNO is refused as quota
    admit(2, 0, 4, g, d);
    if (g) fail("disabled VNO admitted");
    wait_quiet(2000, 1'b0);
    resync_pages();
    // abort after admission frees the pages and counts overrun
    for (int d2 = 0; d2 < 128; d2++) begin
      if (m_live[d2]) dmp_q.push_back('{desc: d2, code: DBD_END_ABORT, delay: 0});
    end
    wait_quiet();
    resync_pages();
    check_counts("admission");
    ldpc_hold = 0;
  endtask

  task automatic t_flow_all();
    bit g;
    int d;
    $display("test full flow on all VNOs");
    for (int v = 0; v < NV; v++) set_vno(v, 1, 10, 8192, 20);
    out_ring_avail = '1;
    for (int n = 0; n < 24; n++) begin
      int v = n % NV;
      admit(v, (n % 5) == 3, n % 16, g, d);
      if (g) begin
        m_charge[d] = $urandom_range(200, 900);
        m_relerr[d] = (n % 7) == 6;
        dmp_q.push_back('{desc: d, code: DBD_END_DONE, delay: 0});
      end
    end
    wait_quiet(200000);
    resync_pages();
    check_counts("flow");
    for (int v = 0; v < NV; v++) if (records[v] == 0) fail($sformatf("VNO %0d produced no record", v));
  endtask

  // two backlogged VNOs at 1:1, A always at the cap, B terminating early
  task automatic t_drr_isolation();
    bit g;
    int d;
    int a = 3;
    int b = 5;
    int cap_clocks = 2600;
    int qt = 4096;
    int sa0;
    int sb0;
    int last_b_served;
    int worst_gap;
    int dispatches_before;
    $display("test DRR isolation");
    for (int v = 0; v < NV; v++) set_vno(v, 0, 0, 0, 20);
    set_vno(a, 1, 40, qt, 20);
    set_vno(b, 1, 40, qt, 6);
    out_ring_avail = '0;
    for (int n = 0; n < 60; n++) begin
      int v = (n % 2) ? b : a;
      admit(v, 0, 1, g, d);
      if (!g) fail("isolation admission refused");
      m_charge[d] = (v == a) ? cap_clocks : $urandom_range(300, 900);
      dmp_q.push_back('{desc: d, code: DBD_END_DONE, delay: 0});
    end
    while (dmp_q.size() != 0 || dmp_busy) tick();
    tick(5);
    sa0 = served[a];
    sb0 = served[b];
    drr_sync = 1;
    drr_checking = 1;
    out_ring_avail[a] = 1'b1;
    out_ring_avail[b] = 1'b1;
    last_b_served = served[a];
    worst_gap = 0;
    dispatches_before = dispatch_log.size();
    // run while both stay backlogged, checking the deviation from the 1:1 share
    while (fifo[a].size() > 2 && fifo[b].size() > 2) begin
      int dev;
      tick();
      dev = (served[a] - sa0) - (served[b] - sb0);
      if (dev < 0) dev = -dev;
      if (dev > 2 * (qt + cap_clocks)) fail($sformatf("service deviation %0d", dev));
      if (ldpc_done_valid && m_vno[ldpc_done_desc] == b) begin
        if (served[a] - last_b_served > qt + cap_clocks) begin
          fail($sformatf("B waited %0d decoder clocks of A", served[a] - last_b_served));
        end
        last_b_served = served[a];
      end
    end
    $display("  A served %0d, B served %0d decoder clocks", served[a] - sa0, served[b] - sb0);
    // the log holds the dispatches of the earlier tests too, so only those of this run count
    $display("  %0d dispatches while both VNOs were backlogged", dispatch_log.size() - dispatches_before);
    if (dispatch_log.size() - dispatches_before < 20) fail("isolation run too short");
    drr_checking = 0;
    wait_quiet(400000);
    resync_pages();
    check_counts("isolation");
  endtask

  // disable with codewords queued, in demapping and in decoding
  task automatic t_flush();
    bit g;
    int d;
    int in_dmp;
    int v = 6;
    $display("test flush on disable");
    set_vno(v, 1, 20, 4096, 20);
    out_ring_avail = '1;
    ldpc_hold = 1;
    for (int n = 0; n < 5; n++) begin
      admit(v, n == 2, 7, g, d);
      m_charge[d] = 600;
      dmp_q.push_back('{desc: d, code: DBD_END_DONE, delay: 0});
    end
    while (dmp_q.size() != 0 || dmp_busy) tick();
    // one in demapping that ends after the disable
    admit(v, 0, 7, g, d);
    in_dmp = d;
    // one goes into decoding
    ldpc_hold = 0;
    while (cur_desc < 0 || m_vno[cur_desc] != v || !ldpc_rd_req) tick();
    ldpc_hold = 1;
    cfg_vno_en[v] = 1'b0;
    // the queued ones are flushed by the DUT, the model counts them here
    tick(3);
    while (fifo[v].size() != 0) begin
      int q = fifo[v].pop_front();
      expect_end(q, DBD_EVT_FLUSHED);
      m_live[q] = 1'b0;
    end
    dmp_q.push_back('{desc: in_dmp, code: DBD_END_DONE, delay: 0});
    ldpc_hold = 0;
    wait_quiet(100000);
    resync_pages();
    check_counts("flush");
    if (!sch_vno_idle[v]) fail("disabled VNO still holds pages");
    // refused while disabled
    admit(v, 0, 7, g, d);
    wait_quiet();
    check_counts("flush refusal");
    cfg_vno_en[v] = 1'b1;
  endtask

  // dmp_end DONE of a VNO disabled in the same clock, ldpc_done and out_rel in one clock
  task automatic t_same_clock();
    bit g;
    int da;
    int db;
    int dc;
    int dd;
    $display("test events in one clock");
    for (int v = 0; v < NV; v++) set_vno(v, 1, 12, 4096, 20);
    out_ring_avail = '1;
    rel_hold = 1;
    admit(1, 0, 9, g, dc);
    m_charge[dc] = 150;
    dmp_q.push_back('{desc: dc, code: DBD_END_DONE, delay: 0});
    while (rel_q.size() == 0) tick();
    admit(3, 0, 11, g, da);
    admit(4, 0, 12, g, dd);
    admit(2, 0, 10, g, db);
    m_charge[db] = 400;
    coll_da = da;
    coll_dc = dc;
    collide_desc = db;
    dmp_q.push_back('{desc: db, code: DBD_END_DONE, delay: 0});
    while (collide_desc >= 0) tick();
    dmp_q.push_back('{desc: dd, code: DBD_END_ABORT, delay: 0});
    rel_hold = 0;
    wait_quiet();
    resync_pages();
    check_counts("same clock");
    if (got_unresv[2] != exp_unresv[2] || exp_unresv[2] == 0) fail("no reservation returned");
    cfg_vno_en[2] = 1'b1;
    cfg_vno_en[3] = 1'b1;
  endtask

  int collide_desc = -1;
  int coll_da;
  int coll_dc;

  // In the clock of ldpc_done: disable VNOs 2 and 3, end coll_da, release coll_dc.
  task automatic collide_fire();
    cfg_vno_en[2] = 1'b0;
    cfg_vno_en[3] = 1'b0;
    dmp_end_valid = 1'b1;
    dmp_end_desc = coll_da[DBD_DESC_W-1:0];
    dmp_end_code = DBD_END_DONE;
    dmp_end_esno = '0;
    m_esno[coll_da] = '0;
    dmp_end_event(coll_da, DBD_END_DONE);
    out_rel_valid = 1'b1;
    out_rel_desc = coll_dc[DBD_DESC_W-1:0];
    out_rel_err = 1'b1;
    void'(rel_q.pop_front());
    expect_end(coll_dc, -1);
    m_live[coll_dc] = 1'b0;
  endtask

  // random traffic on all VNOs, with aborts, release errors and quota pressure
  task automatic t_random(input int n_cw);
    bit g;
    int d;
    $display("test random traffic, %0d codewords", n_cw);
    for (int v = 0; v < NV; v++) set_vno(v, 1, $urandom_range(4, 16), $urandom_range(3000, 9000), 20);
    out_ring_avail = '1;
    out_ready_pct = 60;
    for (int n = 0; n < n_cw; n++) begin
      int v = $urandom_range(0, NV - 1);
      admit(v, $urandom_range(0, 4) == 0, $urandom_range(0, 15), g, d, 1'b0);
      if (g) begin
        m_charge[d] = $urandom_range(60, 700);
        m_relerr[d] = $urandom_range(0, 9) == 0;
        dmp_q.push_back('{desc: d, code: ($urandom_range(0, 7) == 0) ? DBD_END_ABORT : DBD_END_DONE,
                          delay: $urandom_range(0, 3)});
      end
      if ($urandom_range(0, 3) == 0) out_ring_avail = $urandom;
      if ($urandom_range(0, 5) == 0) out_ring_avail = '1;
      tick($urandom_range(0, 60));
    end
    out_ring_avail = '1;
    wait_quiet(400000);
    resync_pages();
    check_counts("random");
    out_ready_pct = 100;
  endtask

  // RUN
  initial begin
    cfg_vno_en = '0;
    cfg_vno_quota = '0;
    cfg_vno_quantum = '0;
    cfg_vno_icap = '0;
    hdr_adm_valid = 1'b0;
    out_ring_avail = '0;
    for (int v = 0; v < NV; v++) begin
      quota[v] = 0;
      model_pages[v] = 0;
    end
    rst_n = 1'b0;
    tick(5);
    // an access in the first clock after reset must wait for ready
    hdr_adm_valid = 1'b1;
    hdr_adm_vno = '0;
    hdr_adm_mc = '0;
    #1;
    if (sch_adm_ready) fail("admission ready in reset");
    hdr_adm_valid = 1'b0;
    rst_n = 1'b1;
    tick(2);
    t_admission();
    t_flow_all();
    t_drr_isolation();
    t_flush();
    t_same_clock();
    t_random(300);
    if (errors == 0) $display("PASS tb_sch, %0d clocks", cycle);
    else $display("FAIL tb_sch, %0d errors", errors);
    $finish;
  end

endmodule
