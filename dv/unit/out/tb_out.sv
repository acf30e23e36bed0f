`timescale 1ns / 1ps

module tb_out;

  `include "dbd_defs.vh"

  localparam int NV = DBD_NVNO;
  localparam int WATCHDOG = 1_000_000;

  `include "dbd_bench_clock.svh"

  // DUT SIGNALS
  `include "dbd_out_signals.svh"
  `include "dbd_sch_out_signals.svh"

  dbd_out dut (.*);

  // APB MASTER
  task automatic apb(input bit write, input logic [19:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int wait_clocks);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? strb : 4'b0000;
    pprot = 3'b010;
    tick();
    penable = 1'b1;
    wait_clocks = 0;
    @(negedge clk);
    while (!pready) begin
      wait_clocks++;
      @(negedge clk);
      if (wait_clocks > 200) begin
        fail("APB access never completed");
        break;
      end
    end
    rdata = prdata;
    err = pslverr;
    tick();
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    if (pready) fail("PREADY high outside an access");
    tick();
  endtask

  task automatic wr(input logic [19:0] addr, input logic [31:0] data, input bit exp_err = 0);
    logic [31:0] r;
    bit e;
    int w;
    apb(1'b1, addr, data, 4'hF, r, e, w);
    if (e != exp_err) fail($sformatf("write %05h: PSLVERR %0d, expected %0d", addr, e, exp_err));
    if (addr[19:16] == 0 && w != 1) fail($sformatf("write %05h took %0d wait clocks", addr, w));
  endtask

  task automatic rd(input logic [19:0] addr, output logic [31:0] data, input bit exp_err = 0);
    bit e;
    int w;
    apb(1'b0, addr, 32'h0, 4'h0, data, e, w);
    if (e != exp_err) fail($sformatf("read %05h: PSLVERR %0d, expected %0d", addr, e, exp_err));
    if (addr[19:16] == 0 && w != 1) fail($sformatf("read %05h took %0d wait clocks", addr, w));
  endtask

  task automatic rd_check(input logic [19:0] addr, input logic [31:0] exp);
    logic [31:0] r;
    rd(addr, r);
    if (r !== exp) fail($sformatf("read %05h = %08h, expected %08h", addr, r, exp));
  endtask

  function automatic logic [19:0] vreg(input int v, input int ofs);
    return 20'h00400 + v * 20'h40 + ofs;
  endfunction

  function automatic logic [19:0] creg(input int v, input int k);
    return 20'h00800 + v * 20'h40 + 4 * k;
  endfunction

  // TABLE UNITS
  int unit_delay[1:5];
  bit unit_mute[1:5];
  int table_writes[1:5];
  logic [31:0] table_mem[int];

  initial begin
    logic [4:0] vsel;
    int waited;
    {mf_cfg_ready, btp_cfg_ready, det_cfg_ready, hdr_cfg_ready, ldpc_cfg_ready} = '0;
    {mf_cfg_err, btp_cfg_err, det_cfg_err, hdr_cfg_err, ldpc_cfg_err} = '0;
    forever begin
      int u;
      @(negedge clk);
      vsel = {cfg_ldpc_valid, cfg_hdr_valid, cfg_det_valid, cfg_btp_valid, cfg_mf_valid};
      if (vsel == 0) continue;
      if (!$onehot(vsel)) fail("two table valids");
      u = $clog2(vsel) + 1;
      waited = 0;
      while (waited < unit_delay[u]) begin
        tick();
        @(negedge clk);
        waited++;
      end
      if (unit_mute[u]) begin
        while ({cfg_ldpc_valid, cfg_hdr_valid, cfg_det_valid, cfg_btp_valid, cfg_mf_valid} != 0) @(negedge clk);
        continue;
      end
      tick();
      begin
        logic [31:0] rdata;
        logic err;
        int key;
        key = u * 65536 + cfg_addr;
        err = (cfg_addr == 14'h3FFF);
        if (cfg_write && !err) begin
          table_mem[key] = cfg_wdata;
          table_writes[u]++;
        end
        rdata = table_mem.exists(key) ? table_mem[key] : 32'hDEAD_0000 + key;
        case (u)
          1: begin mf_cfg_ready = 1; mf_cfg_rdata = rdata; mf_cfg_err = err; end
          2: begin btp_cfg_ready = 1; btp_cfg_rdata = rdata; btp_cfg_err = err; end
          3: begin det_cfg_ready = 1; det_cfg_rdata = rdata; det_cfg_err = err; end
          4: begin hdr_cfg_ready = 1; hdr_cfg_rdata = rdata; hdr_cfg_err = err; end
          default: begin ldpc_cfg_ready = 1; ldpc_cfg_rdata = rdata; ldpc_cfg_err = err; end
        endcase
      end
      tick();
      {mf_cfg_ready, btp_cfg_ready, det_cfg_ready, hdr_cfg_ready, ldpc_cfg_ready} = '0;
      @(negedge clk);
      if (vsel & {cfg_ldpc_valid, cfg_hdr_valid, cfg_det_valid, cfg_btp_valid, cfg_mf_valid})
        fail("table valid held after ready");
      #1;
    end
  end

  // SCH STAND-IN: LLR BUFFER PAGES AND READS
  logic [383:0] page_mem[85][24];
  int out_gnt_pct = 70;

  // read data three clocks after the grant, a read granted in any clock
  logic rd_pipe_valid[3];
  logic [383:0] rd_pipe_data[3];

  initial begin
    sch_out_gnt = 1'b0;
    sch_out_rvalid = 1'b0;
    for (int k = 0; k < 3; k++) rd_pipe_valid[k] = 1'b0;
  end

  always @(negedge clk) begin
    sch_out_rvalid = rd_pipe_valid[2];
    sch_out_rdata = rd_pipe_valid[2] ? rd_pipe_data[2] : 'x;
    for (int k = 2; k > 0; k--) begin
      rd_pipe_valid[k] = rd_pipe_valid[k-1];
      rd_pipe_data[k] = rd_pipe_data[k-1];
    end
    sch_out_gnt = out_rd_req && ($urandom_range(1, 100) <= out_gnt_pct);
    rd_pipe_valid[0] = sch_out_gnt;
    if (sch_out_gnt) begin
      if (out_rd_word >= 24) fail("out read past the first page");
      rd_pipe_data[0] = page_mem[out_rd_page][out_rd_word];
    end
  end

  // RECORD REQUESTS
  typedef struct {
    int desc;
    int vno;
    int page;
    int kcols;
    logic [63:0] meta[4];  // word 0 without SEQ
    bit crc_ok;
  } rec_t;
  rec_t live[128];
  bit page_busy[85];
  bit desc_used[128];
  int resv[NV];
  int exp_prod[NV];
  int good_records[NV];
  int bad_records[NV];
  int crc_fail[NV];

  task automatic reserve(input int v);
    sch_resv_valid = 1'b1;
    sch_resv_vno = v[2:0];
    resv[v]++;
    tick();
    sch_resv_valid = 1'b0;
  endtask

  // Sends one record request for VNO v; returns the descriptor.
  task automatic send_record(input int v, input int kcols, output int desc);
    rec_t r;
    int d;
    do d = $urandom_range(0, 127); while (desc_used[d]);
    desc_used[d] = 1'b1;
    r.desc = d;
    r.vno = v;
    do r.page = $urandom_range(0, 84); while (page_busy[r.page]);
    page_busy[r.page] = 1'b1;
    r.kcols = kcols;
    for (int w = 0; w < 24; w++) page_mem[r.page][w] = {12{$urandom}};
    sch_rec_desc = d[6:0];
    sch_rec_page = r.page[6:0];
    sch_rec_vno = v[2:0];
    sch_rec_car = $urandom;
    sch_rec_sfn = $urandom;
    sch_rec_slot = $urandom;
    sch_rec_modcod = $urandom;
    sch_rec_mod = $urandom_range(0, 2);
    sch_rec_code = $urandom;
    sch_rec_long = kcols > 24;
    sch_rec_sftime = {$urandom, $urandom};
    sch_rec_esno = $urandom;
    sch_rec_timing = $urandom;
    sch_rec_freq = $urandom;
    sch_rec_iters = $urandom;
    sch_rec_synd_ok = $urandom;
    sch_rec_crc_ok = $urandom;
    sch_rec_clocks = $urandom;
    sch_rec_bytes = kcols * 8;
    r.crc_ok = sch_rec_crc_ok;
    r.meta[0] = {19'd0, sch_rec_long, sch_rec_code, sch_rec_mod, sch_rec_modcod, sch_rec_slot,
                 sch_rec_sfn, sch_rec_car, sch_rec_vno, 16'd0};
    r.meta[1] = {sch_rec_esno, sch_rec_sftime};
    r.meta[2] = {8'd0, sch_rec_freq, sch_rec_timing};
    r.meta[3] = {16'd0, sch_rec_bytes, 4'd0, sch_rec_clocks, sch_rec_crc_ok, sch_rec_synd_ok,
                 sch_rec_iters};
    live[d] = r;
    if (resv[v] == 0) fail("record without reservation in the testbench");
    sch_rec_valid = 1'b1;
    do @(negedge clk); while (!out_rec_ready);
    tick();
    sch_rec_valid = 1'b0;
    resv[v]--;
    desc = d;
  endtask

  // AXI MEMORY WITH STALLS, OUT-OF-ORDER RESPONSES AND ERROR INJECTION
  logic [7:0] mem[longint];
  typedef struct {
    int id;
    longint addr;
    int len;
  } aw_t;
  aw_t aw_q[$];
  logic [64:0] w_q[$];
  int aw_pct = 80;
  int w_pct = 80;
  int b_pct = 50;
  int b_pending[NV][$];  // per ID, responses in order: 0 OKAY, 2 SLVERR
  int err_after[NV];  // fail the burst with this index of an ID, -1 none
  int bursts_seen[NV];
  int outstanding_b = 0;
  longint ring_lo[NV];
  longint ring_hi[NV];

  initial begin
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    forever begin
      @(negedge clk);
      if (m_axi_awvalid && m_axi_awready) begin
        aw_t a;
        a.id = m_axi_awid;
        a.addr = m_axi_awaddr;
        a.len = m_axi_awlen + 1;
        if (m_axi_awsize != 3 || m_axi_awburst != 2'b01 || m_axi_awcache != 4'b0010)
          fail("AW fixed fields");
        if ((m_axi_awaddr & 12'hFFF) + a.len * 8 > 4096) fail("burst crosses 4 KB");
        if (a.addr < ring_lo[a.id] || a.addr + a.len * 8 > ring_hi[a.id])
          fail($sformatf("burst %08h outside the ring of VNO %0d", m_axi_awaddr, a.id));
        aw_q.push_back(a);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wstrb != 8'hFF) fail("partial write strobe");
        w_q.push_back({m_axi_wlast, m_axi_wdata});
      end
      tick();
      m_axi_awready = ($urandom_range(1, 100) <= aw_pct);
      m_axi_wready = ($urandom_range(1, 100) <= w_pct);
    end
  end

  // match data to addresses
  initial begin
    forever begin
      @(negedge clk);
      while (aw_q.size() != 0 && w_q.size() >= aw_q[0].len) begin
        aw_t a;
        int resp;
        a = aw_q.pop_front();
        for (int b = 0; b < a.len; b++) begin
          logic [64:0] beat;
          beat = w_q.pop_front();
          if (beat[64] != (b == a.len - 1)) fail("WLAST on the wrong beat");
          for (int i = 0; i < 8; i++) mem[a.addr+8*b+i] = beat[8*i+:8];
        end
        resp = (err_after[a.id] == bursts_seen[a.id]) ? 2 : 0;
        bursts_seen[a.id]++;
        b_pending[a.id].push_back(resp);
        outstanding_b++;
      end
    end
  end

  // responses: any ID with a response may go next
  initial begin
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    forever begin
      int ids[$];
      int pick;
      tick();
      if ($urandom_range(1, 100) > b_pct) continue;
      ids = {};
      for (int v = 0; v < NV; v++) if (b_pending[v].size() != 0) ids.push_back(v);
      if (ids.size() == 0) continue;
      pick = ids[$urandom_range(0, ids.size() - 1)];
      m_axi_bvalid = 1'b1;
      m_axi_bid = pick[2:0];
      m_axi_bresp = b_pending[pick].pop_front();
      do @(negedge clk); while (!m_axi_bready);
      tick();
      m_axi_bvalid = 1'b0;
      outstanding_b--;
    end
  end

  // RELEASE CHECK AGAINST THE RING CONTENTS
  logic [31:0] ring_base_v[NV];
  int ring_log2_v[NV];
  int ring_stride_v[NV];
  int released[$];
  bit expect_err[128];

  function automatic logic [7:0] rev8(input logic [7:0] b);
    for (int i = 0; i < 8; i++) rev8[i] = b[7-i];
  endfunction

  task automatic check_record(input rec_t r, input int seq);
    longint base;
    base = ring_base_v[r.vno] + (seq % (1 << ring_log2_v[r.vno])) * ring_stride_v[r.vno] * 64;
    for (int w = 0; w < 8; w++) begin
      logic [63:0] exp;
      logic [63:0] got;
      exp = (w < 4) ? r.meta[w] : 64'd0;
      if (w == 0) exp[15:0] = seq[15:0];
      for (int i = 0; i < 8; i++) got[8*i+:8] = mem.exists(base + 8 * w + i) ? mem[base+8*w+i] : 8'hxx;
      if (got !== exp) fail($sformatf("VNO %0d record %0d metadata word %0d %h, expected %h", r.vno, seq, w, got, exp));
    end
    for (int b = 0; b < r.kcols * 8; b++) begin
      logic [7:0] exp;
      int bit0;
      bit0 = 8 * b;
      exp = rev8(page_mem[r.page][bit0 / 384][bit0 % 384+:8]);
      if (mem[base+64+b] !== exp) begin
        fail($sformatf("VNO %0d record %0d payload byte %0d", r.vno, seq, b));
        break;
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && out_rel_valid) begin
      int d;
      rec_t r;
      d = out_rel_desc;
      if (!desc_used[d]) fail($sformatf("release of unknown descriptor %0d", d));
      r = live[d];
      if (out_rel_err != expect_err[d]) fail($sformatf("release of %0d with error %0d", d, out_rel_err));
      if (!out_rel_err) begin
        check_record(r, exp_prod[r.vno]);
        exp_prod[r.vno]++;
        good_records[r.vno]++;
        if (!r.crc_ok) crc_fail[r.vno]++;
      end else begin
        bad_records[r.vno]++;
      end
      desc_used[d] = 1'b0;
      page_busy[r.page] = 1'b0;
      expect_err[d] = 1'b0;
      released.push_back(d);
    end
  end

  task automatic ring_setup(input int v, input logic [31:0] base, input int log2, input int stride);
    wr(vreg(v, 8'h18), base);
    wr(vreg(v, 8'h1C), {16'd0, stride[7:0], 4'd0, log2[3:0]});
    ring_base_v[v] = base;
    ring_log2_v[v] = log2;
    ring_stride_v[v] = stride;
    ring_lo[v] = base;
    ring_hi[v] = base + (1 << log2) * stride * 64;
  endtask

  task automatic wait_released(input int n_expected, input int max_clocks = 100000);
    int t = 0;
    while (released.size() < n_expected && t < max_clocks) begin
      tick();
      t++;
    end
    if (released.size() < n_expected) fail($sformatf("only %0d of %0d records released", released.size(), n_expected));
  endtask

  task automatic check_counter(input int v, input int k, input int exp);
    rd_check(creg(v, k), exp);
  endtask

  // TESTS
  task automatic t_regs();
    logic [31:0] r;
    $display("test registers and PSLVERR");
    rd_check(20'h00000, 32'h4442_4D01);
    rd_check(20'h00004, 32'h0);
    rd_check(20'h00008, 32'h1);
    wr(20'h0000C, 32'h0000_ABCD);
    rd_check(20'h0000C, 32'h0000_ABCD);
    if (cfg_det_eta != 16'hABCD) fail("cfg_det_eta");
    wr(20'h00010, 32'h0000_0005);
    if (cfg_hdr_dmax != 3'd5) fail("cfg_hdr_dmax");
    // carrier 3
    wr(20'h00100 + 3 * 32, {8'hA5, 3'd0, 5'd17, 1'b0, 7'd64, 2'd2, 2'd1, 3'd4, 1'b1});
    if (!cfg_car_en[3] || cfg_car_l0[3*7+:7] != 64 || cfg_car_win[3*5+:5] != 17 ||
        cfg_car_loop[3*8+:8] != 8'hA5 || cfg_car_decim[3*3+:3] != 4 || cfg_car_uwsel[6+:2] != 2 ||
        cfg_car_rolloff[6+:2] != 1)
      fail("carrier control fields");
    wr(20'h00100 + 3 * 32 + 4, 32'h1234_5678);
    if (cfg_car_nco[3*32+:32] != 32'h1234_5678) fail("cfg_car_nco");
    wr(20'h00100 + 3 * 32 + 8'h14, {4'd0, 12'd300, 5'd0, 11'd1000});
    if (cfg_car_rbase[3*11+:11] != 1000 || cfg_car_rsize[3*12+:12] != 300) fail("carrier region");
    wr(20'h00100 + 3 * 32 + 8'h18, 32'h1, 1);
    wr(20'h00100 + 3 * 32 + 8'h1C, 32'h0000_0117);
    rd_check(20'h00100 + 3 * 32 + 8'h1C, 32'h0000_0017);
    if (cfg_car_fdelay[3*8+:8] != 8'h17) fail("cfg_car_fdelay");
    // VNO 5
    wr(vreg(5, 8'h14), 32'h0);
    rd_check(vreg(5, 8'h14), 32'h0);
    if (cfg_vno_icap[5*6+:6] != 6'd1) fail("ICAP 0 not driven as 1");
    wr(vreg(5, 8'h14), 32'd20);
    if (cfg_vno_icap[5*6+:6] != 6'd20) fail("cfg_vno_icap");
    wr(vreg(5, 8'h10), 32'h000F_FFFF);
    if (cfg_vno_quantum[5*20+:20] != 20'hFFFFF) fail("cfg_vno_quantum");
    wr(vreg(5, 8'h0C), 32'd33);
    if (cfg_vno_quota[5*7+:7] != 7'd33) fail("cfg_vno_quota");
    // errors: read-only, unused offsets, unused regions, partial strobes
    wr(20'h00000, 32'h1, 1);
    wr(20'h00008, 32'h1, 1);
    wr(vreg(1, 8'h20), 32'h1, 1);
    wr(vreg(1, 8'h28), 32'h1, 1);
    wr(creg(1, 3), 32'h1, 1);
    rd(20'h0001C, r, 1);
    rd(vreg(1, 8'h2C), r, 1);
    rd(20'h00300, r, 1);
    rd(20'h01000, r, 1);
    rd(20'h60000, r, 1);
    rd(20'hF0004, r, 1);
    begin
      bit e;
      int w;
      apb(1'b1, 20'h0000C, 32'h1111, 4'b0111, r, e, w);
      if (!e) fail("partial strobe accepted");
      rd_check(20'h0000C, 32'h0000_ABCD);
      apb(1'b1, 20'h20010, 32'h1111, 4'b1110, r, e, w);
      if (!e) fail("partial strobe accepted on a table");
    end
    // MF_OVF and CAR_OVF_COUNT
    mf_ovf = 8'b0000_0100;
    tick();
    mf_ovf = 8'b0000_0110;
    tick();
    mf_ovf = 8'h00;
    rd_check(20'h00014, 32'h6);
    rd_check(20'h00100 + 2 * 32 + 8'h18, 32'd2);
    rd_check(20'h00100 + 1 * 32 + 8'h18, 32'd1);
    wr(20'h00014, 32'h4);
    rd_check(20'h00014, 32'h2);
  endtask

  task automatic t_tables();
    logic [31:0] r;
    bit e;
    int w;
    $display("test table forwarding and timeout");
    for (int u = 1; u <= 5; u++) begin
      unit_delay[u] = u * 7;
      wr({u[3:0], 16'h0124}, 32'hC0DE_0000 + u);
      rd_check({u[3:0], 16'h0124}, 32'hC0DE_0000 + u);
      if (table_writes[u] != 1) fail($sformatf("table %0d write count", u));
    end
    if (cfg_addr != 14'h0049) fail("cfg_addr not paddr[15:2]");
    unit_delay[4] = 55;
    rd_check(20'h40124, 32'hC0DE_0004);
    rd({4'd2, 16'hFFFC}, r, 1);
    unit_mute[5] = 1;
    apb(1'b0, 20'h50010, 32'h0, 4'h0, r, e, w);
    if (!e) fail("timeout without PSLVERR");
    if (w < 64 || w > 67) fail($sformatf("timeout after %0d clocks", w));
    unit_mute[5] = 0;
    rd_check(20'h50124, 32'hC0DE_0005);
  endtask

  task automatic t_records();
    int d;
    $display("test records, ring wrap, backpressure");
    for (int v = 0; v < NV; v++) begin
      // VNO 3 straddles a 4 KB page to force a split
      ring_setup(v, (v == 3) ? 32'h0004_0F00 : 32'h0010_0000 + v * 32'h1_0000, 2, (v == 3) ? 3 : 12);
      wr(vreg(v, 8'h00), 32'h1);
    end
    tick(3);
    if (out_ring_avail != 8'hFF) fail("rings not available");
    for (int n = 0; n < 48; n++) begin
      int v = n % NV;
      int kc = (v == 3) ? 12 : ((n % 3) == 0 ? 80 : 18);
      // consume entries as the host would, so the ring wraps
      while (!out_ring_avail[v]) begin
        if (n >= 32) wr(vreg(v, 8'h24), exp_prod[v]);
        else tick();
      end
      reserve(v);
      send_record(v, kc, d);
    end
    wait_released(48);
    tick(10);
    for (int v = 0; v < NV; v++) begin
      rd_check(vreg(v, 8'h20), exp_prod[v]);
      check_counter(v, 11, good_records[v]);
      check_counter(v, 12, crc_fail[v]);
    end
  endtask

  // W BEATS PER CLOCK INSIDE BURSTS, from the first to the last beat of each burst
  bit w_in_burst = 0;
  int w_burst_first;
  int w_burst_beats;
  longint w_inside_beats = 0;
  longint w_inside_clocks = 0;
  int w_bursts = 0;
  real w_worst = 1.0;
  longint w_beats_total = 0;
  int w_first_beat = -1;
  int w_last_beat = -1;

  always @(posedge clk) begin
    if (rst_n && m_axi_wvalid && m_axi_wready) begin
      if (!w_in_burst) begin
        w_in_burst = 1;
        w_burst_first = cycle;
        w_burst_beats = 0;
      end
      w_burst_beats++;
      w_beats_total++;
      if (w_first_beat < 0) w_first_beat = cycle;
      w_last_beat = cycle;
      if (m_axi_wlast) begin
        w_in_burst = 0;
        w_inside_beats += w_burst_beats;
        w_inside_clocks += cycle - w_burst_first + 1;
        w_bursts++;
        if (real'(w_burst_beats) / (cycle - w_burst_first + 1) < w_worst)
          w_worst = real'(w_burst_beats) / (cycle - w_burst_first + 1);
      end
    end
  end

  // Every read granted at once and the W and AW channels always ready, so only the unit
  // limits the beat rate.
  task automatic t_line_rate();
    int d;
    real in_burst;
    real overall;
    $display("test line rate");
    out_gnt_pct = 100;
    aw_pct = 100;
    w_pct = 100;
    b_pct = 100;
    for (int v = 0; v < NV; v++) begin
      ring_setup(v, 32'h0010_0000 + v * 32'h1_0000, 3, 12);
      wr(vreg(v, 8'h00), 32'h1);
    end
    tick(3);
    for (int n = 0; n < 96; n++) begin
      int v = n % NV;
      int kc = ((n / NV) % 2 == 0) ? 80 : 18;
      while (!out_ring_avail[v]) begin
        wr(vreg(v, 8'h24), exp_prod[v]);
      end
      reserve(v);
      send_record(v, kc, d);
    end
    wait_released(96);
    tick(10);
    in_burst = (w_inside_clocks == 0) ? 0.0 : real'(w_inside_beats) / w_inside_clocks;
    overall = (w_last_beat <= w_first_beat) ? 0.0 :
        real'(w_beats_total) / (w_last_beat - w_first_beat + 1);
    $display("TARGET line rate: %0d bursts, %0d beats, %.3f W beats per clock inside bursts (worst burst %.3f), %.3f over the whole run",
             w_bursts, w_inside_beats, in_burst, w_worst, overall);
    if (w_bursts == 0) fail("no W burst seen");
    if (in_burst < 0.95) fail($sformatf("W beats per clock inside bursts %.3f, below 0.95", in_burst));
    for (int v = 0; v < NV; v++) check_counter(v, 11, good_records[v]);
  endtask

  task automatic t_ring_full();
    int d;
    $display("test ring full");
    ring_setup(6, 32'h0030_0000, 1, 4);
    wr(vreg(6, 8'h24), exp_prod[6]);
    tick(3);
    reserve(6);
    tick(3);
    if (!out_ring_avail[6]) fail("one of two entries free but not available");
    reserve(6);
    tick(3);
    if (out_ring_avail[6]) fail("full ring still available");
    sch_unresv_valid = 1'b1;
    sch_unresv_vno = 3'd6;
    tick();
    sch_unresv_valid = 1'b0;
    resv[6]--;
    tick(3);
    if (!out_ring_avail[6]) fail("returned reservation not available");
    send_record(6, 18, d);
    wait_released(released.size() + 1);
    tick(3);
    if (!out_ring_avail[6]) fail("one entry written, one free, not available");
    reserve(6);
    tick(3);
    if (out_ring_avail[6]) fail("ring with one record written and one entry reserved available");
    wr(vreg(6, 8'h24), exp_prod[6]);
    tick(3);
    if (!out_ring_avail[6]) fail("consumed ring not available");
    sch_unresv_valid = 1'b1;
    sch_unresv_vno = 3'd6;
    tick();
    sch_unresv_valid = 1'b0;
    resv[6]--;
  endtask

  // SLVERR on the first of two outstanding records
  task automatic t_bus_error();
    int d1;
    int d2;
    int d3;
    int rel_base;
    logic [31:0] r;
    $display("test SLVERR with two records in flight");
    ring_setup(2, 32'h0050_0000, 3, 4);
    wr(vreg(2, 8'h24), exp_prod[2]);
    wr(vreg(2, 8'h08), 32'h2);
    b_pct = 0;
    err_after[2] = bursts_seen[2];
    rel_base = released.size();
    reserve(2);
    reserve(2);
    reserve(2);
    send_record(2, 18, d1);
    send_record(2, 18, d2);
    expect_err[d1] = 1;
    expect_err[d2] = 1;
    tick(300);
    b_pct = 50;
    wait_released(rel_base + 2);
    tick(5);
    rd(vreg(2, 8'h04), r);
    if (r[1] != 1 || r[8] != 1) fail($sformatf("status after SLVERR %08h", r));
    if (!irq[2]) fail("bus error interrupt");
    if (out_ring_avail[2]) fail("halted ring available");
    // a record arriving while halted is dropped as bus error
    send_record(2, 12, d3);
    expect_err[d3] = 1;
    wait_released(rel_base + 3);
    tick(2);
    check_counter(2, 10, 3);
    rd_check(vreg(2, 8'h20), exp_prod[2]);
    wr(vreg(2, 8'h00), 32'h3);
    tick(5);
    rd(vreg(2, 8'h04), r);
    if (r[8]) fail("HALTED after RESTART");
    wr(vreg(2, 8'h04), 32'h7);
    tick(2);
    if (irq[2]) fail("interrupt after clearing");
    err_after[2] = -1;
    reserve(2);
    send_record(2, 18, d1);
    wait_released(rel_base + 4);
  endtask

  // Two records released in consecutive clocks with a third queued behind them. The third one
  // starts while the producer index still has to count the second release, and must still land
  // in the entry after it. Each gap puts the second response that many clocks later.
  task automatic t_release_race();
    int d;
    int n0;
    int first_bursts;
    int both_bursts;
    $display("test back-to-back releases with a record queued");
    for (int gap = 0; gap < 4; gap++) begin
      wr(vreg(5, 8'h24), exp_prod[5]);
      b_pct = 0;
      tick(5);
      n0 = released.size();
      reserve(5);
      reserve(5);
      reserve(5);
      send_record(5, 80, d);
      tick(600);
      first_bursts = b_pending[5].size();
      send_record(5, 8, d);
      tick(300);
      both_bursts = b_pending[5].size();
      send_record(5, 18, d);
      tick(20);
      if (first_bursts < 6 || both_bursts != first_bursts + 1)
        fail($sformatf("record bursts %0d and %0d before the responses", first_bursts, both_bursts));
      if (released.size() != n0) fail("record released before its responses");
      // responses of the first two records, back to back apart from the gap
      for (int k = 0; k < both_bursts; k++) begin
        if (k == first_bursts && gap != 0) begin
          m_axi_bvalid = 1'b0;
          tick(gap);
        end
        m_axi_bvalid = 1'b1;
        m_axi_bid = 3'd5;
        m_axi_bresp = b_pending[5].pop_front();
        if (!m_axi_bready) fail("BREADY low");
        tick();
        outstanding_b--;
      end
      m_axi_bvalid = 1'b0;
      b_pct = 50;
      wait_released(n0 + 3);
    end
    tick(10);
    rd_check(vreg(5, 8'h20), exp_prod[5]);
  endtask

  task automatic t_axi_stop();
    int d;
    int n0;
    logic [31:0] r;
    $display("test AXI_STOP, AXI_IDLE and DRAINED");
    wr(vreg(4, 8'h24), exp_prod[4]);
    wr(20'h00004, 32'h1);
    reserve(4);
    sch_vno_idle[4] = 1'b0;
    send_record(4, 80, d);
    tick(50);
    if (m_axi_awvalid || m_axi_wvalid) fail("AXI activity while stopped");
    rd_check(20'h00008, 32'h1);
    rd(vreg(4, 8'h04), r);
    if (r[9]) fail("DRAINED while holding pages");
    wr(20'h00004, 32'h0);
    // stop again while the record is being written, then wait for idle
    n0 = released.size();
    while (!m_axi_awvalid && released.size() == n0) tick();
    wr(20'h00004, 32'h1);
    r = 0;
    for (int t = 0; t < 2000 && !r[0]; t++) rd(20'h00008, r);
    if (!r[0]) fail("AXI_IDLE never set under AXI_STOP");
    if (outstanding_b != 0) fail("AXI_IDLE with responses outstanding");
    wr(20'h00004, 32'h0);
    wait_released(n0 + 1);
    sch_vno_idle[4] = 1'b1;
    tick(2);
    rd(vreg(4, 8'h04), r);
    if (!r[9]) fail("DRAINED not set");
  endtask

  task automatic t_stats();
    $display("test statistics in one clock");
    det_evt0_valid = 1;
    det_evt0_vno = 7;
    det_evt0_code = 0;
    det_evt1_valid = 1;
    det_evt1_vno = 7;
    det_evt1_code = 0;
    hdr_evt_valid = 1;
    hdr_evt_vno = 7;
    hdr_evt_code = 0;
    sch_evt_valid = 1;
    sch_evt_vno = 7;
    sch_evt_code = 0;
    btp_ooo_valid = 1;
    btp_ooo_vno = 7;
    sch_dstat_valid = 1;
    sch_dstat_vno = 7;
    sch_dstat_clocks = 20'd1234;
    sch_dstat_iters = 6'd7;
    tick();
    det_evt1_code = 8;
    hdr_evt_vno = 1;
    hdr_evt_code = 6;
    sch_evt_code = 8;
    btp_ooo_valid = 0;
    sch_dstat_clocks = 20'd1000;
    tick();
    {det_evt0_valid, det_evt1_valid, hdr_evt_valid, sch_evt_valid, sch_dstat_valid} = '0;
    tick();
    check_counter(7, 0, 5);
    check_counter(7, 8, 2);
    check_counter(7, 13, 2234);
    check_counter(7, 14, 14);
    check_counter(7, 15, 1);
    check_counter(1, 6, 1);
    begin
      logic [31:0] r;
      rd(vreg(7, 8'h04), r);
      if (!r[2]) fail("DROP status");
    end
  endtask

  // RUN
  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    {det_evt0_valid, det_evt1_valid, hdr_evt_valid, sch_evt_valid, btp_ooo_valid} = '0;
    {det_evt0_vno, det_evt1_vno, hdr_evt_vno, sch_evt_vno, btp_ooo_vno} = '0;
    {det_evt0_code, det_evt1_code, hdr_evt_code, sch_evt_code} = '0;
    sch_dstat_valid = 0;
    sch_dstat_vno = 0;
    sch_dstat_clocks = 0;
    sch_dstat_iters = 0;
    mf_ovf = 0;
    sch_resv_valid = 0;
    sch_resv_vno = 0;
    sch_unresv_valid = 0;
    sch_unresv_vno = 0;
    sch_rec_valid = 0;
    sch_vno_idle = 8'hFF;
    sch_vno_pages = {8{7'd3}};
    for (int v = 0; v < NV; v++) begin
      err_after[v] = -1;
      ring_lo[v] = 0;
      ring_hi[v] = 0;
    end
    for (int u = 1; u <= 5; u++) begin
      unit_delay[u] = 2;
      unit_mute[u] = 0;
    end
    rst_n = 0;
    tick(3);
    if (pready || m_axi_awvalid || m_axi_wvalid || m_axi_bready || out_rec_ready)
      fail("outputs active in reset");
    rst_n = 1;
    // an access in the first clock after reset
    t_regs();
    rd_check(vreg(3, 8'h28), 32'd3);
    if ($test$plusargs("line_rate")) begin
      t_line_rate();
    end else begin
      t_tables();
      t_stats();
      t_records();
      t_ring_full();
      t_bus_error();
      t_release_race();
      t_axi_stop();
    end
    tick(20);
    if (errors == 0) $display("PASS tb_out, %0d clocks", cycle);
    else $display("FAIL tb_out, %0d errors", errors);
    $finish;
  end

endmodule
