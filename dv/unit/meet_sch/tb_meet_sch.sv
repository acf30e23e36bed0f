`timescale 1ns / 1ps

module tb_meet_sch;

  `include "dbd_defs.vh"

  localparam int NV = DBD_NVNO;
  localparam int WATCHDOG = 20_000;

  `include "dbd_bench_clock.svh"
  `include "dbd_meet_case.svh"

  // DUT SIGNALS
  logic [NV-1:0] cfg_vno_en;
  logic [NV*DBD_QUOTA_W-1:0] cfg_vno_quota;
  logic [NV*DBD_QUANTUM_W-1:0] cfg_vno_quantum;
  logic [NV*DBD_ITER_W-1:0] cfg_vno_icap;
  `include "dbd_sch_signals.svh"
  `include "dbd_sch_out_signals.svh"

  // Internal events are read at the ports of the bound formal checker, so only its bind names them.
  dbd_sch dut (.*);

  // EVENTS SEEN
  int evt_count[NV][16];

  int unresv_count[NV];
  int resv_count[NV];
  int dstat_count[NV];
  int records = 0;

  always @(posedge clk) begin
    if (rst_n && sch_evt_valid) evt_count[sch_evt_vno][sch_evt_code]++;
    if (rst_n && sch_unresv_valid) unresv_count[sch_unresv_vno]++;
    if (rst_n && sch_resv_valid) resv_count[sch_resv_vno]++;
    if (rst_n && sch_dstat_valid) dstat_count[sch_dstat_vno]++;
    if (rst_n && sch_rec_valid && out_rec_ready) records++;
  end

  function automatic int pages_of(input int v);
    return int'(sch_vno_pages[v*DBD_QUOTA_W+:DBD_QUOTA_W]);
  endfunction

  // ADMISSION
  // Offers one short request of VNO v and returns in the deciding clock, the clock after the
  // transfer, with the decision checked to be there.
  task automatic request(input int v, input int slot);
    int guard = 0;
    hdr_adm_valid = 1'b1;
    hdr_adm_car = 3'd2;
    hdr_adm_vno = v[2:0];
    hdr_adm_slot = slot[10:0];
    hdr_adm_modcod = 3'd1;
    hdr_adm_mc = '0;
    hdr_adm_mc[DBD_MC_VALID_BIT] = 1'b1;
    hdr_adm_dir = '0;
    hdr_adm_timing = '0;
    hdr_adm_sfn = 2'd1;
    hdr_adm_sftime = 48'd100;
    hdr_adm_freq = '0;
    while (!sch_adm_ready) begin
      tick();
      if (++guard > 100) begin
        fail("admission never ready");
        return;
      end
    end
    tick();
    hdr_adm_valid = 1'b0;
    if (!dut.u_sch_formal_sva.adm_decide) fail("the request is not decided in the clock after its transfer");
  endtask

  // Waits for the answer and returns the grant and descriptor.
  task automatic answer(output bit grant, output logic [DBD_DESC_W-1:0] desc);
    int guard = 0;
    while (!sch_adm_valid) begin
      tick();
      if (++guard > 16) begin
        fail("no admission answer within 16 clocks");
        return;
      end
    end
    grant = sch_adm_grant;
    desc = sch_adm_desc;
    tick();
  endtask

  // A register write whose access clock is the deciding clock reaches the port in the next clock.
  task automatic set_enable_next(input int v, input bit en);
    tick();
    cfg_vno_en[v] = en;
  endtask

  task automatic set_quota_next(input int v, input int pages);
    tick();
    cfg_vno_quota[v*DBD_QUOTA_W+:DBD_QUOTA_W] = pages[DBD_QUOTA_W-1:0];
  endtask

  // CASES
  task automatic t_enable_at_admission();
    bit grant;
    logic [DBD_DESC_W-1:0] desc;

    // disabled in the deciding clock: admitted, then flushed when its demapping ends
    cfg_vno_en[3] = 1'b1;
    tick(2);
    request(3, 10);
    set_enable_next(3, 1'b0);
    answer(grant, desc);
    if (!grant) fail("request decided in the clock of the disable write was refused");
    tick(2);
    dmp_end_valid = 1'b1;
    dmp_end_desc = desc;
    dmp_end_code = DBD_END_DONE;
    dmp_end_esno = '0;
    tick();
    dmp_end_valid = 1'b0;
    tick(16);
    if (evt_count[3][DBD_EVT_FLUSHED] != 1) fail("admitted codeword of the disabled VNO not flushed");
    if (evt_count[3][DBD_EVT_QUOTA] != 0) fail("admitted codeword counted as 'quota'");
    if (pages_of(3) != 0) fail($sformatf("VNO 3 holds %0d pages after the flush", pages_of(3)));

    // enabled in the deciding clock: refused
    request(3, 11);
    set_enable_next(3, 1'b1);
    answer(grant, desc);
    if (grant) fail("request decided in the clock of the enable write was granted");
    tick(8);
    if (evt_count[3][DBD_EVT_QUOTA] != 1) fail("refusal not counted as 'quota'");
    request(3, 12);
    answer(grant, desc);
    if (!grant) fail("request after the enable refused");
  endtask

  task automatic t_quota_at_admission();
    bit grant;
    logic [DBD_DESC_W-1:0] desc;
    cfg_vno_en[5] = 1'b1;
    tick(2);

    // raised in the deciding clock: refused
    request(5, 20);
    set_quota_next(5, 1);
    answer(grant, desc);
    if (grant) fail("request decided in the clock of the quota write used the new quota");
    tick(8);
    if (evt_count[5][DBD_EVT_QUOTA] != 1) fail("refusal not counted as 'quota'");

    // lowered in the deciding clock: refused, so no page is taken above the quota in force
    set_quota_next(5, 2);
    tick(2);
    request(5, 21);
    answer(grant, desc);
    if (!grant) fail("request within the quota refused");
    request(5, 22);
    set_quota_next(5, 1);
    answer(grant, desc);
    if (grant) fail("request decided in the clock of a quota lowering was granted above it");
    tick(8);
    if (evt_count[5][DBD_EVT_QUOTA] != 2) fail("refusal not counted as 'quota'");
    if (pages_of(5) != 1) fail($sformatf("VNO 5 holds %0d pages, expected 1", pages_of(5)));
  endtask

  // Admits one codeword of VNO v, ends its demapping and returns in the clock in which the
  // scheduler chooses it for dispatch.
  task automatic queue_and_pop(input int v, output logic [DBD_DESC_W-1:0] desc);
    bit grant;
    int guard = 0;
    request(v, 30);
    answer(grant, desc);
    if (!grant) fail("request refused");
    dmp_end_valid = 1'b1;
    dmp_end_desc = desc;
    dmp_end_code = DBD_END_DONE;
    dmp_end_esno = '0;
    tick();
    dmp_end_valid = 1'b0;
    while (!dut.u_sch_formal_sva.scan_pop) begin
      tick();
      if (++guard > 100) begin
        fail("codeword never chosen for dispatch");
        return;
      end
    end
  endtask

  // Takes the dispatch and returns the cap it carries.
  task automatic take_dispatch(output int icap);
    int guard = 0;
    while (!sch_dec_valid) begin
      tick();
      if (++guard > 20) begin
        fail("no dispatch");
        return;
      end
    end
    icap = sch_dec_icap;
    ldpc_dec_ready = 1'b1;
    tick();
    ldpc_dec_ready = 1'b0;
  endtask

  task automatic finish_decode(input logic [DBD_DESC_W-1:0] desc);
    tick(4);
    ldpc_done_valid = 1'b1;
    ldpc_done_desc = desc;
    ldpc_done_iters = 6'd3;
    ldpc_done_clocks = 20'd300;
    ldpc_done_synd_ok = 1'b1;
    ldpc_done_crc_ok = 1'b1;
    tick();
    ldpc_done_valid = 1'b0;
    tick(20);
  endtask

  task automatic t_icap_at_dispatch();
    logic [DBD_DESC_W-1:0] desc;
    int icap;
    cfg_vno_en[2] = 1'b1;
    out_ring_avail = '1;
    tick(2);
    queue_and_pop(2, desc);
    tick();
    cfg_vno_icap[2*DBD_ITER_W+:DBD_ITER_W] = 6'd20;
    take_dispatch(icap);
    if (icap != 10) fail($sformatf("dispatch carries cap %0d, expected the cap before the write, 10", icap));
  endtask

  task automatic t_disable_at_dispatch();
    logic [DBD_DESC_W-1:0] desc;
    int icap;
    cfg_vno_en[2] = 1'b1;
    out_ring_avail = '1;
    tick(2);
    queue_and_pop(2, desc);
    if (!dut.u_sch_formal_sva.round_eligible) fail("VNO not eligible in the clock it is chosen");
    set_enable_next(2, 1'b0);
    take_dispatch(icap);
    finish_decode(desc);
    if (evt_count[2][DBD_EVT_FLUSHED] != 1) fail("codeword dispatched as its VNO was disabled not flushed");
    if (unresv_count[2] != 1) fail("its ring reservation not returned");
    if (records != 0) fail("a record was requested for it");
    if (pages_of(2) != 0) fail($sformatf("VNO 2 holds %0d pages after the flush", pages_of(2)));
  endtask

  // Admits one short codeword of VNO v and returns its descriptor.
  task automatic admit(input int v, input int slot, output logic [DBD_DESC_W-1:0] desc);
    bit grant;
    request(v, slot);
    answer(grant, desc);
    if (!grant) fail($sformatf("request of VNO %0d refused", v));
  endtask

  // Raises the end of demapping with DONE in the current clock, for one clock unless the caller
  // lowers it later.
  task automatic demap_done(input logic [DBD_DESC_W-1:0] desc);
    dmp_end_valid = 1'b1;
    dmp_end_desc = desc;
    dmp_end_code = DBD_END_DONE;
    dmp_end_esno = '0;
  endtask

  task automatic release_record(input logic [DBD_DESC_W-1:0] desc);
    out_rel_valid = 1'b1;
    out_rel_desc = desc;
    out_rel_err = 1'b0;
    tick();
    out_rel_valid = 1'b0;
    tick(20);
  endtask

  // The disable is written in the clock of the last demapping end, so that codeword still joins
  // the FIFO and leaves with the flush. In the second part three codewords are queued ahead of it
  // and the VNO is enabled again by the next possible write, which leaves the disable in force
  // for three clocks: the flush takes the three ahead and the last one stays to be decoded.
  task automatic t_disable_at_demap_end();
    logic [DBD_DESC_W-1:0] alone;
    logic [DBD_DESC_W-1:0] ahead[3];
    logic [DBD_DESC_W-1:0] last;
    int icap;
    cfg_vno_en[4] = 1'b1;
    out_ring_avail[4] = 1'b1;
    tick(2);

    // alone in its FIFO
    admit(4, 40, alone);
    demap_done(alone);
    set_enable_next(4, 1'b0);
    dmp_end_valid = 1'b0;
    tick(16);
    if (evt_count[4][DBD_EVT_FLUSHED] != 1)
      fail($sformatf("codeword demapped as its VNO was disabled counted %0d times as 'flushed'",
                     evt_count[4][DBD_EVT_FLUSHED]));
    if (resv_count[4] != 0 || sch_dec_valid) fail("the flushed codeword was dispatched");
    if (pages_of(4) != 0) fail($sformatf("VNO 4 holds %0d pages after the flush", pages_of(4)));
    if (!sch_vno_idle[4]) fail("VNO 4 not idle after the flush");

    // behind three queued codewords, disabled for three clocks
    cfg_vno_en[4] = 1'b1;
    out_ring_avail[4] = 1'b0;
    tick(2);
    for (int k = 0; k < 3; k++) admit(4, 41 + k, ahead[k]);
    admit(4, 44, last);
    for (int k = 0; k < 3; k++) begin
      demap_done(ahead[k]);
      tick();
      dmp_end_valid = 1'b0;
    end
    tick(2);
    demap_done(last);
    set_enable_next(4, 1'b0);
    dmp_end_valid = 1'b0;
    tick(2);
    set_enable_next(4, 1'b1);
    tick(20);
    if (evt_count[4][DBD_EVT_FLUSHED] != 4)
      fail($sformatf("%0d codewords flushed in the three disabled clocks, expected the 3 ahead",
                     evt_count[4][DBD_EVT_FLUSHED] - 1));
    if (pages_of(4) != 1) fail($sformatf("VNO 4 holds %0d pages, expected the last codeword's 1", pages_of(4)));
    out_ring_avail[4] = 1'b1;
    take_dispatch(icap);
    if (sch_dec_desc != last)
      fail($sformatf("dispatched descriptor %0d, expected the last demapped, %0d", sch_dec_desc, last));
    finish_decode(last);
    if (records != 1 || sch_rec_desc != last) fail("no record requested for the codeword kept in the FIFO");
    release_record(last);
    if (evt_count[4][DBD_EVT_FLUSHED] != 4) fail("the kept codeword was also flushed");
    if (resv_count[4] != 1 || unresv_count[4] != 0) fail("ring reservations do not match one record");
    if (pages_of(4) != 0) fail($sformatf("VNO 4 holds %0d pages after the release", pages_of(4)));
  endtask

  // The disable is written in the clock of ldpc_done, so the VNO is still enabled in that clock
  // and the codeword is written as a record with the ring entry it reserved at dispatch.
  task automatic t_disable_at_decode_end();
    logic [DBD_DESC_W-1:0] desc;
    int icap;
    cfg_vno_en[6] = 1'b1;
    out_ring_avail = '1;
    tick(2);
    queue_and_pop(6, desc);
    take_dispatch(icap);
    tick(4);
    ldpc_done_valid = 1'b1;
    ldpc_done_desc = desc;
    ldpc_done_iters = 6'd4;
    ldpc_done_clocks = 20'd400;
    ldpc_done_synd_ok = 1'b1;
    ldpc_done_crc_ok = 1'b1;
    set_enable_next(6, 1'b0);
    ldpc_done_valid = 1'b0;
    tick(20);
    if (records != 1 || sch_rec_desc != desc)
      fail("codeword decoded as its VNO was disabled got no record request");
    if (sch_rec_vno != 3'd6 || sch_rec_iters != 6'd4 || sch_rec_clocks != 20'd400)
      fail("record request does not carry the decode result");
    if (evt_count[6][DBD_EVT_FLUSHED] != 0) fail("the recorded codeword was counted as 'flushed'");
    if (unresv_count[6] != 0) fail("the reservation of the recorded codeword was returned");
    if (resv_count[6] != 1 || dstat_count[6] != 1) fail("expected one reservation and one decode report");
    if (pages_of(6) != 1) fail($sformatf("VNO 6 holds %0d pages before the release, expected 1", pages_of(6)));
    release_record(desc);
    if (pages_of(6) != 0) fail($sformatf("VNO 6 holds %0d pages after the release", pages_of(6)));
    if (!sch_vno_idle[6]) fail("VNO 6 not idle after the release");
  endtask

  // Ticks the given clocks from the first clock in which VNO v is disabled with its FIFO holding
  // the codewords in queue. Fails on a reservation or dispatch for v, collects the flushed
  // descriptors and tells whether the scan examined v while its FIFO still held one of them.
  task automatic watch_flush(input int v, input logic [DBD_DESC_W-1:0] queue[$], input int clocks,
                             ref logic [DBD_DESC_W-1:0] flushed[$], output bit examined);
    int popped = 0;
    bit offered = 1'b0;
    examined = 1'b0;
    for (int k = 0; k < clocks; k++) begin
      if (dut.u_sch_formal_sva.queue_flush_valid) begin
        flushed.push_back(dut.u_sch_formal_sva.queue_flush_desc);
        popped++;
      end
      if (popped < queue.size() && !cfg_vno_en[v] && dut.u_sch_formal_sva.scan_active &&
          dut.u_sch_formal_sva.round_vno == v[DBD_VNO_W-1:0])
        examined = 1'b1;
      if (k > 0 && sch_resv_valid && sch_resv_vno == v[DBD_VNO_W-1:0])
        fail($sformatf("ring entry reserved for disabled VNO %0d, %0d clocks into its flush", v, k));
      if (!offered && sch_dec_valid && sch_dec_desc inside {queue}) begin
        fail($sformatf("descriptor %0d of disabled VNO %0d offered to the decoder", sch_dec_desc, v));
        offered = 1'b1;
      end
      tick();
    end
  endtask

  // Every queued descriptor must leave by the flush exactly once.
  task automatic check_flushed(input logic [DBD_DESC_W-1:0] queue[$],
                               input logic [DBD_DESC_W-1:0] flushed[$]);
    foreach (queue[k]) begin
      int hits = 0;
      foreach (flushed[j]) if (flushed[j] == queue[k]) hits++;
      if (hits != 1) fail($sformatf("queued descriptor %0d flushed %0d times", queue[k], hits));
    end
    if (flushed.size() != queue.size())
      fail($sformatf("%0d FIFO flushes for %0d queued codewords", flushed.size(), queue.size()));
  endtask

  // VNO 3 has eight codewords queued when it is disabled, so its flush lasts eight clocks. In the
  // first part the decoder is busy with VNO 1 and finishes in the clock of the disable write, so
  // the scan restarts after the record request and reaches VNO 3 within the flush. VNO 6 is
  // queued behind it and must still be served. In the second part the decoder is free and the
  // ring of VNO 3 is full until the clock in which the disable takes effect, and eight clocks of
  // scanning visit every VNO once.
  task automatic t_no_dispatch_when_disabled();
    logic [DBD_DESC_W-1:0] busy;
    logic [DBD_DESC_W-1:0] other;
    logic [DBD_DESC_W-1:0] desc;
    logic [DBD_DESC_W-1:0] queue[$];
    logic [DBD_DESC_W-1:0] flushed[$];
    bit examined;
    int icap;
    cfg_vno_en[1] = 1'b1;
    cfg_vno_en[3] = 1'b1;
    cfg_vno_en[6] = 1'b1;
    out_ring_avail = '1;
    tick(2);

    // decoder busy with VNO 1
    queue_and_pop(1, busy);
    take_dispatch(icap);
    for (int k = 0; k < 8; k++) begin
      admit(3, 50 + k, desc);
      queue.push_back(desc);
    end
    admit(6, 58, other);
    foreach (queue[k]) begin
      demap_done(queue[k]);
      tick();
    end
    demap_done(other);
    tick();
    dmp_end_valid = 1'b0;
    tick(4);
    if (resv_count[3] != 0 || resv_count[6] != 0) fail("a queued codeword was dispatched while the decoder was busy");

    // decode ends in the clock of the disable write
    ldpc_done_valid = 1'b1;
    ldpc_done_desc = busy;
    ldpc_done_iters = 6'd3;
    ldpc_done_clocks = 20'd300;
    ldpc_done_synd_ok = 1'b1;
    ldpc_done_crc_ok = 1'b1;
    set_enable_next(3, 1'b0);
    ldpc_done_valid = 1'b0;
    watch_flush(3, queue, 24, flushed, examined);
    if (!examined) fail("the scan never examined VNO 3 during its flush after the decoder became free");
    check_flushed(queue, flushed);
    if (!sch_dec_valid || sch_dec_desc != other)
      fail($sformatf("VNO 6 not offered to the decoder after the flush (valid %0b, descriptor %0d)",
                     sch_dec_valid, sch_dec_desc));
    take_dispatch(icap);
    finish_decode(other);
    if (records != 2 || resv_count[6] != 1) fail("VNO 6 not served while VNO 3 was flushed");
    release_record(busy);
    release_record(other);
    tick(40);
    if (evt_count[3][DBD_EVT_FLUSHED] != 8)
      fail($sformatf("VNO 3 counted %0d 'flushed' for 8 queued", evt_count[3][DBD_EVT_FLUSHED]));
    if (resv_count[3] != 0 || unresv_count[3] != 0) fail("ring reservations seen for VNO 3");
    if (pages_of(3) != 0) fail($sformatf("VNO 3 holds %0d pages after the flush", pages_of(3)));
    if (!sch_vno_idle[3]) fail("VNO 3 not idle after the flush");

    // ring of VNO 3 full until the disable
    cfg_vno_en[3] = 1'b1;
    out_ring_avail[3] = 1'b0;
    tick(2);
    queue.delete();
    flushed.delete();
    for (int k = 0; k < 8; k++) begin
      admit(3, 60 + k, desc);
      queue.push_back(desc);
    end
    foreach (queue[k]) begin
      demap_done(queue[k]);
      tick();
    end
    dmp_end_valid = 1'b0;
    tick(4);
    cfg_vno_en[3] = 1'b0;
    out_ring_avail[3] = 1'b1;
    watch_flush(3, queue, 24, flushed, examined);
    if (!examined) fail("the scan never examined VNO 3 during its flush with ring room");
    check_flushed(queue, flushed);
    tick(40);
    if (evt_count[3][DBD_EVT_FLUSHED] != 16)
      fail($sformatf("VNO 3 counted %0d 'flushed' for 16 queued", evt_count[3][DBD_EVT_FLUSHED]));
    if (resv_count[3] != 0 || unresv_count[3] != 0) fail("ring reservations seen for VNO 3");
    if (pages_of(3) != 0) fail($sformatf("VNO 3 holds %0d pages after the flush", pages_of(3)));

    // VNO 1 still served
    queue_and_pop(1, desc);
    take_dispatch(icap);
    finish_decode(desc);
    if (records != 3 || sch_rec_desc != desc) fail("VNO 1 not served after the flushes");
    release_record(desc);
    if (pages_of(1) != 0 || pages_of(6) != 0) fail("VNO 1 or 6 holds pages after its releases");
  endtask

  // RUN
  string test_name;

  initial begin
    cfg_vno_en = '0;
    cfg_vno_quota = {NV{7'd8}};
    cfg_vno_quota[5*DBD_QUOTA_W+:DBD_QUOTA_W] = '0;
    cfg_vno_quantum = {NV{20'd4096}};
    cfg_vno_icap = {NV{6'd10}};
    hdr_adm_valid = 0;
    {hdr_adm_car, hdr_adm_vno, hdr_adm_slot, hdr_adm_modcod, hdr_adm_mc, hdr_adm_dir} = '0;
    {hdr_adm_timing, hdr_adm_sfn, hdr_adm_sftime, hdr_adm_freq} = '0;
    dmp_wr_req = 0;
    dmp_wr_desc = 0;
    dmp_wr_word = 0;
    dmp_wr_data = '0;
    dmp_end_valid = 0;
    dmp_end_desc = 0;
    dmp_end_code = 0;
    dmp_end_esno = 0;
    ldpc_rd_req = 0;
    ldpc_rd_word = 0;
    ldpc_wr_req = 0;
    ldpc_wr_word = 0;
    ldpc_wr_data = '0;
    ldpc_dec_ready = 0;
    ldpc_done_valid = 0;
    ldpc_done_desc = 0;
    ldpc_done_iters = 0;
    ldpc_done_clocks = 0;
    ldpc_done_synd_ok = 0;
    ldpc_done_crc_ok = 0;
    out_ring_avail = '0;
    out_rec_ready = 1;
    out_rel_valid = 0;
    out_rel_desc = 0;
    out_rel_err = 0;
    out_rd_req = 0;
    out_rd_page = 0;
    out_rd_word = 0;

    test_name = case_name();
    reset_dut();
    case (test_name)
      "enable_at_admission": t_enable_at_admission();
      "quota_at_admission": t_quota_at_admission();
      "icap_at_dispatch": t_icap_at_dispatch();
      "disable_at_dispatch": t_disable_at_dispatch();
      "disable_at_demap_end": t_disable_at_demap_end();
      "disable_at_decode_end": t_disable_at_decode_end();
      "no_dispatch_when_disabled": t_no_dispatch_when_disabled();
      default: fail($sformatf("unknown case '%s'", test_name));
    endcase
    end_case("tb_meet_sch", test_name);
  end

endmodule
