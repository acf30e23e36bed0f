`timescale 1ns / 1ps

module tb_backend;

  `include "dbd_defs.vh"

  localparam int NV = DBD_NVNO;
  localparam int CW_WORDS = 24;
  localparam int SEGMENTS = 6;
  localparam int WORDS_PER_SEGMENT = 4;
  localparam int REC_BEATS = 8 + 1152 / 64;
  localparam int DRAIN_CLOCKS = 400_000;
  localparam int MAX_BURSTS = 4096;

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = ~clk;

  longint cycle = 0;
  longint watchdog_limit = 200_000;
  int errors = 0;
  int checks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("FAIL tb_backend: cycle watchdog expired at clock %0d", cycle);
      $finish;
    end
  end

  function automatic void fail(string text);
    errors++;
    if (errors <= 4000) $display("FAIL tb_backend: %s (clock %0d)", text, cycle);
  endfunction

  // A vector entry must give all its fields; one that does not is an error, not fields left at old values.
  function automatic void need_fields(input int got, input int want, input string what);
    if (got != want) fail($sformatf("%s: %0d of %0d fields read", what, got < 0 ? 0 : got, want));
  endfunction

  // APB AND CONFIGURATION BUS
  logic psel;
  logic penable;
  logic pwrite;
  logic [DBD_APB_AW-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [DBD_CFG_AW-1:0] cfg_addr;
  logic [31:0] cfg_wdata;
  logic cfg_write;
  logic cfg_mf_valid;
  logic cfg_btp_valid;
  logic cfg_det_valid;
  logic cfg_hdr_valid;
  logic cfg_ldpc_valid;
  logic ldpc_cfg_ready;
  logic [31:0] ldpc_cfg_rdata;
  logic ldpc_cfg_err;

  // REGISTER FIELDS
  logic [DBD_NCAR-1:0] cfg_car_en;
  logic [DBD_NCAR*3-1:0] cfg_car_decim;
  logic [DBD_NCAR*2-1:0] cfg_car_rolloff;
  logic [DBD_NCAR*DBD_UWSEL_W-1:0] cfg_car_uwsel;
  logic [DBD_NCAR*DBD_L0_W-1:0] cfg_car_l0;
  logic [DBD_NCAR*DBD_WIN_W-1:0] cfg_car_win;
  logic [DBD_NCAR*32-1:0] cfg_car_nco;
  logic [DBD_NCAR*32-1:0] cfg_car_mfstep;
  logic [DBD_NCAR*24-1:0] cfg_car_cps;
  logic [DBD_NCAR*24-1:0] cfg_car_dueofs;
  logic [DBD_NCAR*11-1:0] cfg_car_rbase;
  logic [DBD_NCAR*12-1:0] cfg_car_rsize;
  logic [DBD_NCAR*8-1:0] cfg_car_loop;
  logic [NV-1:0] cfg_vno_en;
  logic [NV*DBD_QUOTA_W-1:0] cfg_vno_quota;
  logic [NV*DBD_QUANTUM_W-1:0] cfg_vno_quantum;
  logic [NV*DBD_ITER_W-1:0] cfg_vno_icap;
  logic [15:0] cfg_det_eta;
  logic [2:0] cfg_hdr_dmax;

  // CODE DIRECTORY
  logic [DBD_NCODE*DBD_DIR_W-1:0] ldpc_dir;
  logic [DBD_NCODE-1:0] hdr_code_pend = '0;  // no header unit in the harness

  `include "dbd_sch_signals.svh"
  `include "dbd_sch_out_signals.svh"

  // AXI
  logic [DBD_AXI_IDW-1:0] m_axi_awid;
  logic [DBD_AXI_AW-1:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [DBD_AXI_DW-1:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [DBD_AXI_IDW-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [NV-1:0] irq;

  // UNITS
  dbd_sch u_sch (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_vno_en        (cfg_vno_en),
      .cfg_vno_quota     (cfg_vno_quota),
      .cfg_vno_quantum   (cfg_vno_quantum),
      .cfg_vno_icap      (cfg_vno_icap),
      .hdr_adm_valid     (hdr_adm_valid),
      .sch_adm_ready     (sch_adm_ready),
      .hdr_adm_car       (hdr_adm_car),
      .hdr_adm_vno       (hdr_adm_vno),
      .hdr_adm_slot      (hdr_adm_slot),
      .hdr_adm_modcod    (hdr_adm_modcod),
      .hdr_adm_mc        (hdr_adm_mc),
      .hdr_adm_dir       (hdr_adm_dir),
      .hdr_adm_timing    (hdr_adm_timing),
      .hdr_adm_sfn       (hdr_adm_sfn),
      .hdr_adm_sftime    (hdr_adm_sftime),
      .hdr_adm_freq      (hdr_adm_freq),
      .sch_adm_valid     (sch_adm_valid),
      .sch_adm_car       (sch_adm_car),
      .sch_adm_grant     (sch_adm_grant),
      .sch_adm_desc      (sch_adm_desc),
      .dmp_wr_req        (dmp_wr_req),
      .sch_dmp_gnt       (sch_dmp_gnt),
      .dmp_wr_desc       (dmp_wr_desc),
      .dmp_wr_word       (dmp_wr_word),
      .dmp_wr_data       (dmp_wr_data),
      .dmp_end_valid     (dmp_end_valid),
      .dmp_end_desc      (dmp_end_desc),
      .dmp_end_code      (dmp_end_code),
      .dmp_end_esno      (dmp_end_esno),
      .ldpc_rd_req       (ldpc_rd_req),
      .sch_ldpc_rgnt     (sch_ldpc_rgnt),
      .ldpc_rd_word      (ldpc_rd_word),
      .sch_ldpc_rvalid   (sch_ldpc_rvalid),
      .sch_ldpc_rdata    (sch_ldpc_rdata),
      .ldpc_wr_req       (ldpc_wr_req),
      .sch_ldpc_wgnt     (sch_ldpc_wgnt),
      .ldpc_wr_word      (ldpc_wr_word),
      .ldpc_wr_data      (ldpc_wr_data),
      .sch_dec_valid     (sch_dec_valid),
      .ldpc_dec_ready    (ldpc_dec_ready),
      .sch_dec_desc      (sch_dec_desc),
      .sch_dec_dir       (sch_dec_dir),
      .sch_dec_icap      (sch_dec_icap),
      .ldpc_done_valid   (ldpc_done_valid),
      .ldpc_done_desc    (ldpc_done_desc),
      .ldpc_done_iters   (ldpc_done_iters),
      .ldpc_done_clocks  (ldpc_done_clocks),
      .ldpc_done_synd_ok (ldpc_done_synd_ok),
      .ldpc_done_crc_ok  (ldpc_done_crc_ok),
      .sch_code_rel_valid(sch_code_rel_valid),
      .sch_code_rel_id   (sch_code_rel_id),
      .out_ring_avail    (out_ring_avail),
      .sch_resv_valid    (sch_resv_valid),
      .sch_resv_vno      (sch_resv_vno),
      .sch_unresv_valid  (sch_unresv_valid),
      .sch_unresv_vno    (sch_unresv_vno),
      .sch_rec_valid     (sch_rec_valid),
      .out_rec_ready     (out_rec_ready),
      .sch_rec_desc      (sch_rec_desc),
      .sch_rec_page      (sch_rec_page),
      .sch_rec_vno       (sch_rec_vno),
      .sch_rec_car       (sch_rec_car),
      .sch_rec_sfn       (sch_rec_sfn),
      .sch_rec_slot      (sch_rec_slot),
      .sch_rec_modcod    (sch_rec_modcod),
      .sch_rec_mod       (sch_rec_mod),
      .sch_rec_code      (sch_rec_code),
      .sch_rec_long      (sch_rec_long),
      .sch_rec_sftime    (sch_rec_sftime),
      .sch_rec_esno      (sch_rec_esno),
      .sch_rec_timing    (sch_rec_timing),
      .sch_rec_freq      (sch_rec_freq),
      .sch_rec_iters     (sch_rec_iters),
      .sch_rec_synd_ok   (sch_rec_synd_ok),
      .sch_rec_crc_ok    (sch_rec_crc_ok),
      .sch_rec_clocks    (sch_rec_clocks),
      .sch_rec_bytes     (sch_rec_bytes),
      .out_rel_valid     (out_rel_valid),
      .out_rel_desc      (out_rel_desc),
      .out_rel_err       (out_rel_err),
      .out_rd_req        (out_rd_req),
      .sch_out_gnt       (sch_out_gnt),
      .out_rd_page       (out_rd_page),
      .out_rd_word       (out_rd_word),
      .sch_out_rvalid    (sch_out_rvalid),
      .sch_out_rdata     (sch_out_rdata),
      .sch_vno_idle      (sch_vno_idle),
      .sch_vno_pages     (sch_vno_pages),
      .sch_evt_valid     (sch_evt_valid),
      .sch_evt_vno       (sch_evt_vno),
      .sch_evt_code      (sch_evt_code),
      .sch_dstat_valid   (sch_dstat_valid),
      .sch_dstat_vno     (sch_dstat_vno),
      .sch_dstat_clocks  (sch_dstat_clocks),
      .sch_dstat_iters   (sch_dstat_iters)
  );

  dbd_ldpc u_ldpc (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_addr          (cfg_addr),
      .cfg_wdata         (cfg_wdata),
      .cfg_write         (cfg_write),
      .cfg_ldpc_valid    (cfg_ldpc_valid),
      .ldpc_cfg_ready    (ldpc_cfg_ready),
      .ldpc_cfg_rdata    (ldpc_cfg_rdata),
      .ldpc_cfg_err      (ldpc_cfg_err),
      .ldpc_dir          (ldpc_dir),
      .hdr_adm_valid     (hdr_adm_valid),
      .sch_adm_ready     (sch_adm_ready),
      .hdr_adm_mc        (hdr_adm_mc),
      .hdr_code_pend     (hdr_code_pend),
      .sch_code_rel_valid(sch_code_rel_valid),
      .sch_code_rel_id   (sch_code_rel_id),
      .sch_dec_valid     (sch_dec_valid),
      .ldpc_dec_ready    (ldpc_dec_ready),
      .sch_dec_desc      (sch_dec_desc),
      .sch_dec_dir       (sch_dec_dir),
      .sch_dec_icap      (sch_dec_icap),
      .ldpc_rd_req       (ldpc_rd_req),
      .sch_ldpc_rgnt     (sch_ldpc_rgnt),
      .ldpc_rd_word      (ldpc_rd_word),
      .sch_ldpc_rvalid   (sch_ldpc_rvalid),
      .sch_ldpc_rdata    (sch_ldpc_rdata),
      .ldpc_wr_req       (ldpc_wr_req),
      .sch_ldpc_wgnt     (sch_ldpc_wgnt),
      .ldpc_wr_word      (ldpc_wr_word),
      .ldpc_wr_data      (ldpc_wr_data),
      .ldpc_done_valid   (ldpc_done_valid),
      .ldpc_done_desc    (ldpc_done_desc),
      .ldpc_done_iters   (ldpc_done_iters),
      .ldpc_done_clocks  (ldpc_done_clocks),
      .ldpc_done_synd_ok (ldpc_done_synd_ok),
      .ldpc_done_crc_ok  (ldpc_done_crc_ok)
  );

  // Units that are not built here never answer on the configuration bus, and their
  // event ports stay quiet.
  dbd_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .cfg_addr        (cfg_addr),
      .cfg_wdata       (cfg_wdata),
      .cfg_write       (cfg_write),
      .cfg_mf_valid    (cfg_mf_valid),
      .cfg_btp_valid   (cfg_btp_valid),
      .cfg_det_valid   (cfg_det_valid),
      .cfg_hdr_valid   (cfg_hdr_valid),
      .cfg_ldpc_valid  (cfg_ldpc_valid),
      .mf_cfg_ready    (1'b0),
      .mf_cfg_rdata    (32'h0),
      .mf_cfg_err      (1'b0),
      .btp_cfg_ready   (1'b0),
      .btp_cfg_rdata   (32'h0),
      .btp_cfg_err     (1'b0),
      .det_cfg_ready   (1'b0),
      .det_cfg_rdata   (32'h0),
      .det_cfg_err     (1'b0),
      .hdr_cfg_ready   (1'b0),
      .hdr_cfg_rdata   (32'h0),
      .hdr_cfg_err     (1'b0),
      .ldpc_cfg_ready  (ldpc_cfg_ready),
      .ldpc_cfg_rdata  (ldpc_cfg_rdata),
      .ldpc_cfg_err    (ldpc_cfg_err),
      .cfg_car_en      (cfg_car_en),
      .cfg_car_decim   (cfg_car_decim),
      .cfg_car_rolloff (cfg_car_rolloff),
      .cfg_car_uwsel   (cfg_car_uwsel),
      .cfg_car_l0      (cfg_car_l0),
      .cfg_car_win     (cfg_car_win),
      .cfg_car_nco     (cfg_car_nco),
      .cfg_car_mfstep  (cfg_car_mfstep),
      .cfg_car_cps     (cfg_car_cps),
      .cfg_car_dueofs  (cfg_car_dueofs),
      .cfg_car_rbase   (cfg_car_rbase),
      .cfg_car_rsize   (cfg_car_rsize),
      .cfg_car_loop    (cfg_car_loop),
      .cfg_vno_en      (cfg_vno_en),
      .cfg_vno_quota   (cfg_vno_quota),
      .cfg_vno_quantum (cfg_vno_quantum),
      .cfg_vno_icap    (cfg_vno_icap),
      .cfg_det_eta     (cfg_det_eta),
      .cfg_hdr_dmax    (cfg_hdr_dmax),
      .det_evt0_valid  (1'b0),
      .det_evt0_vno    (3'd0),
      .det_evt0_code   (4'd0),
      .det_evt1_valid  (1'b0),
      .det_evt1_vno    (3'd0),
      .det_evt1_code   (4'd0),
      .hdr_evt_valid   (1'b0),
      .hdr_evt_vno     (3'd0),
      .hdr_evt_code    (4'd0),
      .sch_evt_valid   (sch_evt_valid),
      .sch_evt_vno     (sch_evt_vno),
      .sch_evt_code    (sch_evt_code),
      .btp_ooo_valid   (1'b0),
      .btp_ooo_vno     (3'd0),
      .sch_dstat_valid (sch_dstat_valid),
      .sch_dstat_vno   (sch_dstat_vno),
      .sch_dstat_clocks(sch_dstat_clocks),
      .sch_dstat_iters (sch_dstat_iters),
      .mf_ovf          (8'h0),
      .out_ring_avail  (out_ring_avail),
      .sch_resv_valid  (sch_resv_valid),
      .sch_resv_vno    (sch_resv_vno),
      .sch_unresv_valid(sch_unresv_valid),
      .sch_unresv_vno  (sch_unresv_vno),
      .sch_rec_valid   (sch_rec_valid),
      .out_rec_ready   (out_rec_ready),
      .sch_rec_desc    (sch_rec_desc),
      .sch_rec_page    (sch_rec_page),
      .sch_rec_vno     (sch_rec_vno),
      .sch_rec_car     (sch_rec_car),
      .sch_rec_sfn     (sch_rec_sfn),
      .sch_rec_slot    (sch_rec_slot),
      .sch_rec_modcod  (sch_rec_modcod),
      .sch_rec_mod     (sch_rec_mod),
      .sch_rec_code    (sch_rec_code),
      .sch_rec_long    (sch_rec_long),
      .sch_rec_sftime  (sch_rec_sftime),
      .sch_rec_esno    (sch_rec_esno),
      .sch_rec_timing  (sch_rec_timing),
      .sch_rec_freq    (sch_rec_freq),
      .sch_rec_iters   (sch_rec_iters),
      .sch_rec_synd_ok (sch_rec_synd_ok),
      .sch_rec_crc_ok  (sch_rec_crc_ok),
      .sch_rec_clocks  (sch_rec_clocks),
      .sch_rec_bytes   (sch_rec_bytes),
      .out_rel_valid   (out_rel_valid),
      .out_rel_desc    (out_rel_desc),
      .out_rel_err     (out_rel_err),
      .out_rd_req      (out_rd_req),
      .sch_out_gnt     (sch_out_gnt),
      .out_rd_page     (out_rd_page),
      .out_rd_word     (out_rd_word),
      .sch_out_rvalid  (sch_out_rvalid),
      .sch_out_rdata   (sch_out_rdata),
      .sch_vno_idle    (sch_vno_idle),
      .sch_vno_pages   (sch_vno_pages),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .irq             (irq)
  );

  dbd_axi_mem memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready)
  );

  // VECTORS
  string vectors;
  string case_name;
  int code_index;
  int cap;
  int modcod_index;
  logic [DBD_MC_W-1:0] modcod_entry;
  int vno_a;
  int vno_b;
  int window_clocks;
  int window_step;
  int tolerance_pct;
  longint arrivals_end;
  int esno_centi_db;
  real model_mean_iterations;
  bit ring_used[NV];
  bit drop_free[NV];
  longint ring_base[NV];
  int ring_entries[NV];
  int ring_stride[NV];

  int burst_count = 0;
  int burst_car[MAX_BURSTS];
  int burst_vno[MAX_BURSTS];
  longint burst_admission[MAX_BURSTS];
  longint burst_segment[MAX_BURSTS][SEGMENTS];
  int burst_slot[MAX_BURSTS];
  int burst_sfn[MAX_BURSTS];
  logic [47:0] burst_sftime[MAX_BURSTS];
  logic [31:0] burst_timing[MAX_BURSTS];
  logic [23:0] burst_freq[MAX_BURSTS];
  logic [15:0] burst_esno[MAX_BURSTS];
  int burst_iters[MAX_BURSTS];
  int burst_synd[MAX_BURSTS];
  int burst_crc[MAX_BURSTS];
  int burst_model_clocks[MAX_BURSTS];
  logic [DBD_WORD_W-1:0] burst_llr[MAX_BURSTS][CW_WORDS];
  logic [63:0] burst_beat[MAX_BURSTS][REC_BEATS];

  task automatic load_setup();
    int fd;
    string key;
    int v;
    int log2n;
    int stride;
    int free_of_drops;
    longint base;
    bit end_seen = 0;
    fd = $fopen({vectors, "/setup.txt"}, "r");
    if (fd == 0) begin
      fail("no setup.txt");
      return;
    end
    for (int i = 0; i < NV; i++) begin
      ring_used[i] = 0;
      drop_free[i] = 0;
    end
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      case (key)
        "case": need_fields($fscanf(fd, "%s", case_name), 1, "setup.txt case");
        "code": need_fields($fscanf(fd, "%d %d", code_index, cap), 2, "setup.txt code");
        "modcod": need_fields($fscanf(fd, "%d %h", modcod_index, modcod_entry), 2, "setup.txt modcod");
        "vnos": need_fields($fscanf(fd, "%d %d", vno_a, vno_b), 2, "setup.txt vnos");
        "window": need_fields($fscanf(fd, "%d %d %d", window_clocks, window_step, tolerance_pct), 3, "setup.txt window");
        "arrivals": need_fields($fscanf(fd, "%d", arrivals_end), 1, "setup.txt arrivals");
        "esno": need_fields($fscanf(fd, "%d %f", esno_centi_db, model_mean_iterations), 2, "setup.txt esno");
        "ring": begin
          need_fields($fscanf(fd, "%d %h %d %d %d", v, base, log2n, stride, free_of_drops), 5, "setup.txt ring");
          if (v < 0 || v >= NV) begin
            fail($sformatf("setup.txt: ring of VNO %0d", v));
            continue;
          end
          ring_used[v]    = 1;
          drop_free[v]    = free_of_drops != 0;
          ring_base[v]    = base;
          ring_entries[v] = 1 << log2n;
          ring_stride[v]  = stride * 64;
          memory.ring_base[v] = base;
          memory.ring_bytes[v] = ring_entries[v] * ring_stride[v];
          memory.ring_known[v] = 1;
        end
        "end": begin
          end_seen = 1;
          break;
        end
        default: fail($sformatf("setup.txt: unknown key %s", key));
      endcase
    end
    $fclose(fd);
    // the file ends with its end line, so a cut file is not read as a shorter case
    if (!end_seen) fail("setup.txt: no end line");
    if (arrivals_end <= 0) fail("setup.txt: no arrival span");
    begin
      int rings = 0;
      for (int i = 0; i < NV; i++) rings += ring_used[i];
      if (rings == 0) fail("setup.txt: no ring");
    end
  endtask

  task automatic load_bursts();
    int fd;
    string key;
    int n;
    int w;
    bit end_seen = 0;
    fd = $fopen({vectors, "/bursts.txt"}, "r");
    if (fd == 0) begin
      fail("no bursts.txt");
      return;
    end
    n = -1;
    while ($fscanf(
        fd, "%s", key
    ) == 1) begin
      if (key == "burst") begin
        void'($fscanf(fd, "%d", n));
        if (n != burst_count || n >= MAX_BURSTS) begin
          fail($sformatf("bursts.txt: burst %0d out of order", n));
          break;
        end
        need_fields($fscanf(fd, "%d %d %d", burst_car[n], burst_vno[n], burst_admission[n]), 3, "bursts.txt burst");
        for (int j = 0; j < SEGMENTS; j++) need_fields($fscanf(fd, "%d", burst_segment[n][j]), 1, "bursts.txt segment");
        need_fields($fscanf(fd, "%d %d %h %h %h %h", burst_slot[n], burst_sfn[n], burst_sftime[n], burst_timing[n],
                            burst_freq[n], burst_esno[n]), 6, "bursts.txt burst fields");
        need_fields($fscanf(fd, "%d %d %d %d", burst_iters[n], burst_synd[n], burst_crc[n], burst_model_clocks[n]), 4,
                    "bursts.txt decode fields");
        burst_count++;
      end else if (key == "llr") begin
        logic [DBD_WORD_W-1:0] word;
        need_fields($fscanf(fd, "%d %h", w, word), 2, "bursts.txt llr");
        if (n < 0 || w < 0 || w >= CW_WORDS) fail($sformatf("bursts.txt: bad LLR word %0d", w));
        else burst_llr[n][w] = word;
      end else if (key == "beat") begin
        logic [63:0] beat;
        need_fields($fscanf(fd, "%d %h", w, beat), 2, "bursts.txt beat");
        if (n < 0 || w < 0 || w >= REC_BEATS) fail($sformatf("bursts.txt: bad record beat %0d", w));
        else burst_beat[n][w] = beat;
      end else if (key == "end") begin
        end_seen = 1;
        break;
      end else begin
        fail($sformatf("bursts.txt: unknown key %s", key));
        break;
      end
    end
    $fclose(fd);
    if (!end_seen) fail("bursts.txt: no end line");
  endtask

  // APB MASTER
  task automatic apb_access(input bit write, input logic [19:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    int wait_clocks;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= 4'hf;
    @(posedge clk);
    penable <= 1'b1;
    wait_clocks = 0;
    do begin
      @(posedge clk);
      wait_clocks++;
      if (wait_clocks > 200) begin
        fail($sformatf("APB access to %h never completed", addr));
        break;
      end
    end while (!pready);
    rdata = prdata;
    err   = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic err;
    apb_access(1'b1, addr, data, rdata, err);
    checks++;
    if (err !== 1'b0) fail($sformatf("APB write %h = %h: PSLVERR", addr, data));
  endtask

  task automatic apb_read(input logic [19:0] addr, output logic [31:0] data);
    logic err;
    apb_access(1'b0, addr, 32'h0, data, err);
    if (err !== 1'b0) fail($sformatf("APB read %h: PSLVERR", addr));
  endtask

  task automatic run_config();
    int fd;
    string op;
    logic [31:0] a;
    logic [31:0] d;
    logic [31:0] m;
    logic [31:0] rdata;
    fd = $fopen({vectors, "/config.txt"}, "r");
    if (fd == 0) begin
      fail("no config.txt");
      return;
    end
    while ($fscanf(
        fd, "%s", op
    ) == 1) begin
      if (op == "#") begin
        string rest;
        void'($fgets(rest, fd));
      end else if (op == "W") begin
        need_fields($fscanf(fd, "%h %h", a, d), 2, "config.txt W");
        apb_write(a[19:0], d);
      end else if (op == "R") begin
        need_fields($fscanf(fd, "%h %h %h", a, d, m), 3, "config.txt R");
        apb_read(a[19:0], rdata);
        checks++;
        if ((rdata & m) !== (d & m)) fail($sformatf("APB read %h = %h, expected %h", a, rdata, d));
      end else begin
        fail($sformatf("config.txt: unknown operation %s", op));
        break;
      end
    end
    $fclose(fd);
  endtask

  // TRAFFIC STATE
  bit traffic_on = 0;
  longint traffic_start = 0;
  int next_admission = 0;
  int admission_queue[$];
  bit admission_busy = 0;  // request presented or waiting for its answer
  bit admission_sent = 0;  // request transferred, answer pending
  int admission_burst = 0;
  int desc_burst[DBD_NDESC];
  bit desc_live[DBD_NDESC];
  int refused[NV];
  int admitted = 0;

  typedef struct {
    int burst;
    int word;
  } write_t;
  write_t write_queue[$];
  int active[$];  // granted bursts still demapping
  int burst_desc[MAX_BURSTS];
  int burst_next_segment[MAX_BURSTS];
  int burst_writes[MAX_BURSTS];
  longint burst_last_grant[MAX_BURSTS];
  int end_queue[$];
  int ended = 0;

  int expected_order[NV][$];  // burst numbers in the order their demapping ended
  int backlog[NV];

  function automatic longint now();
    return cycle - traffic_start;
  endfunction

  // ADMISSION DRIVER
  always @(posedge clk) begin
    if (!rst_n || !traffic_on) begin
      hdr_adm_valid <= 1'b0;
    end else begin
      while (next_admission < burst_count && burst_admission[next_admission] <= now()) begin
        admission_queue.push_back(next_admission);
        next_admission++;
      end

      if (hdr_adm_valid && sch_adm_ready) begin
        hdr_adm_valid <= 1'b0;
        admission_sent = 1;
      end

      if (sch_adm_valid) begin
        int b;
        b = admission_burst;
        checks++;
        if (!admission_sent) fail("admission answer without a request");
        if (sch_adm_car != burst_car[b][DBD_CAR_W-1:0])
          fail($sformatf(
               "admission answer for carrier %0d, request on carrier %0d", sch_adm_car, burst_car[b]
               ));
        if (sch_adm_grant) begin
          int d;
          d = sch_adm_desc;
          if (desc_live[d]) fail($sformatf("descriptor %0d granted while in use", d));
          desc_live[d] = 1;
          desc_burst[d] = b;
          burst_desc[b] = d;
          burst_next_segment[b] = 0;
          burst_writes[b] = 0;
          active.push_back(b);
          admitted++;
        end else begin
          refused[burst_vno[b]]++;
          if (drop_free[burst_vno[b]])
            fail($sformatf("burst %0d of VNO %0d refused at admission", b, burst_vno[b]));
        end
        admission_sent = 0;
        admission_busy = 0;
      end

      if (!admission_busy && admission_queue.size() != 0) begin
        int b;
        b = admission_queue.pop_front();
        admission_burst = b;
        admission_busy = 1;
        hdr_adm_valid  <= 1'b1;
        hdr_adm_car    <= burst_car[b][DBD_CAR_W-1:0];
        hdr_adm_vno    <= burst_vno[b][DBD_VNO_W-1:0];
        hdr_adm_slot   <= burst_slot[b][DBD_SLOT_W-1:0];
        hdr_adm_modcod <= modcod_index[DBD_MODCOD_W-1:0];
        hdr_adm_mc     <= modcod_entry;
        hdr_adm_dir    <= ldpc_dir[code_index*DBD_DIR_W+:DBD_DIR_W];
        hdr_adm_timing <= burst_timing[b];
        hdr_adm_sfn    <= burst_sfn[b][DBD_SFN_W-1:0];
        hdr_adm_sftime <= burst_sftime[b];
        hdr_adm_freq   <= burst_freq[b];
      end
    end
  end

  // DEMAPPER DRIVER
  always @(posedge clk) begin
    if (!rst_n || !traffic_on) begin
      dmp_wr_req    <= 1'b0;
      dmp_end_valid <= 1'b0;
    end else begin
      // segments whose symbols are in
      foreach (active[i]) begin
        int b;
        b = active[i];
        while (burst_next_segment[b] < SEGMENTS && burst_segment[b][burst_next_segment[b]] <= now()) begin
          for (int k = 0; k < WORDS_PER_SEGMENT; k++) begin
            write_t entry;
            entry.burst = b;
            entry.word  = k * SEGMENTS + burst_next_segment[b];
            write_queue.push_back(entry);
          end
          burst_next_segment[b]++;
        end
      end

      // one buffer write per grant
      if (dmp_wr_req && sch_dmp_gnt) begin
        write_t entry;
        entry = write_queue.pop_front();
        burst_writes[entry.burst]++;
        burst_last_grant[entry.burst] = cycle;
      end
      if (write_queue.size() != 0) begin
        write_t entry;
        entry = write_queue[0];
        dmp_wr_req  <= 1'b1;
        dmp_wr_desc <= burst_desc[entry.burst][DBD_DESC_W-1:0];
        dmp_wr_word <= entry.word[DBD_CW_WORD_W-1:0];
        dmp_wr_data <= burst_llr[entry.burst][entry.word];
      end else begin
        dmp_wr_req <= 1'b0;
      end

      // burst end one clock after the last write lands
      for (int i = active.size() - 1; i >= 0; i--) begin
        int b;
        b = active[i];
        if (burst_writes[b] == CW_WORDS && cycle > burst_last_grant[b]) begin
          end_queue.push_back(b);
          active.delete(i);
        end
      end
      dmp_end_valid <= 1'b0;
      if (end_queue.size() != 0) begin
        int b;
        b = end_queue.pop_front();
        dmp_end_valid <= 1'b1;
        dmp_end_desc  <= burst_desc[b][DBD_DESC_W-1:0];
        dmp_end_code  <= DBD_END_DONE;
        dmp_end_esno  <= burst_esno[b];
        expected_order[burst_vno[b]].push_back(b);
        backlog[burst_vno[b]]++;
        ended++;
      end
    end
  end

  // DECODER MONITOR
  bit decoding = 0;
  int decode_desc;
  longint decode_start;
  int decode_held;
  int done_clocks[MAX_BURSTS];
  int decoded = 0;
  longint busy_clocks = 0;
  longint iteration_sum[NV];
  longint clock_sum[NV];
  int decoded_of[NV];
  int dstat_vno[$];
  int dstat_clocks[$];
  int dstat_iters[$];
  int evt_count[NV][DBD_NEVT];

  // decoder service intervals, relative to the traffic start
  int service_vno[$];
  longint service_start[$];
  longint service_end[$];

  always @(posedge clk) begin
    if (rst_n && traffic_on) begin
      if (decoding && ((ldpc_rd_req && !sch_ldpc_rgnt) || (ldpc_wr_req && !sch_ldpc_wgnt)))
        decode_held++;

      if (sch_dec_valid && ldpc_dec_ready) begin
        int d;
        d = sch_dec_desc;
        checks++;
        if (decoding) fail("dispatch while a codeword is in decode");
        if (!desc_live[d]) fail($sformatf("dispatch of descriptor %0d that holds nothing", d));
        if (sch_dec_icap != cap[DBD_ITER_W-1:0])
          fail($sformatf("dispatch cap %0d, VNO cap %0d", sch_dec_icap, cap));
        if (sch_dec_dir !== ldpc_dir[code_index*DBD_DIR_W+:DBD_DIR_W])
          fail($sformatf("dispatch directory copy %h", sch_dec_dir));
        decoding = 1;
        decode_desc = d;
        decode_start = now();
        decode_held = 0;
      end

      if (ldpc_done_valid) begin
        int d;
        int b;
        int v;
        d = ldpc_done_desc;
        b = desc_burst[d];
        v = burst_vno[b];
        checks++;
        if (!decoding || d != decode_desc) begin
          fail($sformatf("done for descriptor %0d, %0d in decode", d, decode_desc));
        end else begin
          if (ldpc_done_iters != burst_iters[b] || ldpc_done_synd_ok != burst_synd[b][0] ||
              ldpc_done_crc_ok != burst_crc[b][0])
            fail($sformatf(
                 "burst %0d decoded to %0d iterations, syndrome %0d, CRC %0d; model %0d, %0d, %0d",
                 b,
                 ldpc_done_iters,
                 ldpc_done_synd_ok,
                 ldpc_done_crc_ok,
                 burst_iters[b],
                 burst_synd[b],
                 burst_crc[b]
                 ));
          if (ldpc_done_clocks < burst_model_clocks[b] ||
              ldpc_done_clocks > burst_model_clocks[b] + decode_held)
            fail($sformatf(
                 "burst %0d took %0d decoder clocks, model %0d plus %0d held",
                 b,
                 ldpc_done_clocks,
                 burst_model_clocks[b],
                 decode_held
                 ));
          done_clocks[b] = ldpc_done_clocks;
          service_vno.push_back(v);
          service_start.push_back(decode_start);
          service_end.push_back(decode_start + ldpc_done_clocks);
          if (decode_start < arrivals_end)
            busy_clocks += (decode_start + ldpc_done_clocks < arrivals_end) ? ldpc_done_clocks :
                arrivals_end - decode_start;
          iteration_sum[v] += ldpc_done_iters;
          clock_sum[v] += ldpc_done_clocks;
          decoded_of[v]++;
          decoded++;
          backlog[v]--;
          dstat_vno.push_back(v);
          dstat_clocks.push_back(ldpc_done_clocks);
          dstat_iters.push_back(ldpc_done_iters);
        end
        decoding = 0;
      end

      if (sch_dstat_valid) begin
        checks++;
        if (dstat_vno.size() == 0) begin
          fail("decoder statistics without a decoded codeword");
        end else begin
          int v;
          int c;
          int i;
          v = dstat_vno.pop_front();
          c = dstat_clocks.pop_front();
          i = dstat_iters.pop_front();
          if (sch_dstat_vno != v || sch_dstat_clocks != c || sch_dstat_iters != i)
            fail($sformatf(
                 "decoder statistics VNO %0d, %0d clocks, %0d iterations; expected %0d, %0d, %0d",
                 sch_dstat_vno,
                 sch_dstat_clocks,
                 sch_dstat_iters,
                 v,
                 c,
                 i
                 ));
        end
      end

      if (sch_evt_valid) evt_count[sch_evt_vno][sch_evt_code]++;

      if (out_rel_valid) begin
        if (out_rel_err) fail($sformatf("descriptor %0d released with a bus error", out_rel_desc));
        if (!desc_live[out_rel_desc])
          fail($sformatf("release of free descriptor %0d", out_rel_desc));
        desc_live[out_rel_desc] = 0;
      end
    end
  end

  // BACKLOG TRACE
  // One flag per clock of the traffic span: both VNOs had a codeword demapped and not yet decoded.
  byte both_backlogged[$];
  always @(posedge clk) begin
    if (rst_n && traffic_on && vno_a >= 0 && now() < arrivals_end)
      both_backlogged.push_back((backlog[vno_a] > 0 && backlog[vno_b] > 0) ? 8'd1 : 8'd0);
  end

  // DRAIN
  task automatic wait_drained(output bit drained);
    logic [31:0] rdata;
    bit done;
    longint start;
    start = cycle;
    do begin
      done = (ended == admitted) && (next_admission == burst_count) && !admission_busy;
      for (int v = 0; v < NV; v++) begin
        if (!ring_used[v]) continue;
        apb_read(20'h00420 + v * 20'h40, rdata);
        if (rdata[15:0] != expected_order[v].size()) done = 0;
        apb_read(20'h00404 + v * 20'h40, rdata);
        if (!rdata[9]) done = 0;
      end
      if (!done) repeat (200) @(posedge clk);
    end while (!done && cycle - start < DRAIN_CLOCKS);
    drained = done;
    if (!done) fail("records did not drain");
  endtask

  // RECORD CHECK
  int records_of[NV];
  int crc_failures_of[NV];

  task automatic check_records();
    for (int v = 0; v < NV; v++) begin
      records_of[v] = 0;
      crc_failures_of[v] = 0;
      if (!ring_used[v]) continue;
      if (expected_order[v].size() > ring_entries[v])
        fail($sformatf("VNO %0d wrapped its ring", v));
      foreach (expected_order[v][n]) begin
        int b;
        longint addr;
        b = expected_order[v][n];
        addr = ring_base[v] + (n % ring_entries[v]) * ring_stride[v];
        for (int w = 0; w < REC_BEATS; w++) begin
          logic [63:0] expected;
          logic [63:0] seen;
          expected = burst_beat[b][w];
          if (w == 0) expected[15:0] = n[15:0];
          if (w == 3) expected[27:8] = done_clocks[b][19:0];
          seen = memory.read_word(addr + 8 * w);
          checks++;
          if (!memory.written(addr + 8 * w)) begin
            fail($sformatf("VNO %0d record %0d (burst %0d) beat %0d never written", v, n, b, w));
            break;
          end
          if (seen !== expected) begin
            fail($sformatf(
                 "VNO %0d record %0d (burst %0d) beat %0d: %h, expected %h",
                 v,
                 n,
                 b,
                 w,
                 seen,
                 expected
                 ));
          end
        end
        records_of[v]++;
        if (!burst_crc[b]) crc_failures_of[v]++;
      end
    end
  endtask

  // STATISTICS
  task automatic check_stats();
    logic [31:0] counter;
    logic [31:0] expected;
    for (int v = 0; v < NV; v++) begin
      if (!ring_used[v]) continue;
      for (int k = 0; k < 16; k++) begin
        case (k)
          DBD_EVT_QUOTA: expected = refused[v];
          DBD_EVT_RECORD: expected = records_of[v];
          DBD_EVT_CRC_FAIL: expected = crc_failures_of[v];
          13: expected = clock_sum[v][31:0];
          14: expected = iteration_sum[v][31:0];
          default: expected = 0;
        endcase
        apb_read(20'h00800 + v * 20'h40 + k * 4, counter);
        checks++;
        if (counter !== expected)
          fail($sformatf("VNO %0d counter %0d = %0d, expected %0d", v, k, counter, expected));
        if (drop_free[v] && k >= DBD_EVT_NO_DETECT && k <= DBD_EVT_BUS_ERROR && counter != 0)
          fail($sformatf("VNO %0d dropped %0d bursts (counter %0d)", v, counter, k));
      end
      for (int k = 0; k < DBD_NEVT; k++) begin
        checks++;
        if (k == DBD_EVT_QUOTA ? evt_count[v][k] != refused[v] : evt_count[v][k] != 0)
          fail($sformatf("VNO %0d: %0d scheduler events of code %0d", v, evt_count[v][k], k));
      end
      apb_read(20'h00428 + v * 20'h40, counter);
      checks++;
      if (counter[6:0] != 0)
        fail($sformatf("VNO %0d holds %0d pages after the drain", v, counter[6:0]));
    end
    apb_read(20'h5400c + code_index * 16, counter);
    checks++;
    if (counter[7:0] != 0)
      fail($sformatf("code %0d still counts %0d codewords in use", code_index, counter[7:0]));
  endtask

  // ISOLATION WINDOWS
  int windows_measured = 0;
  int windows_total = 0;
  real worst_share[2];
  longint worst_start[2];
  longint first_failure = -1;

  task automatic measure_windows();
    longint span;
    longint prefix[$];
    int vnos[2];
    vnos[0] = vno_a;
    vnos[1] = vno_b;
    worst_share[0] = 1.0;
    worst_share[1] = 1.0;
    span = both_backlogged.size();
    prefix.push_back(0);
    foreach (both_backlogged[t]) prefix.push_back(prefix[t] + both_backlogged[t]);
    for (longint start = 0; start + window_clocks <= span; start += window_step) begin
      longint served[2];
      longint total;
      windows_total++;
      if (prefix[start+window_clocks] - prefix[start] != window_clocks) continue;
      windows_measured++;
      served[0] = 0;
      served[1] = 0;
      foreach (service_vno[i]) begin
        longint overlap;
        overlap = ((service_end[i] < start + window_clocks) ? service_end[i] : start + window_clocks) -
                  ((service_start[i] > start) ? service_start[i] : start);
        if (overlap <= 0) continue;
        for (int k = 0; k < 2; k++) if (service_vno[i] == vnos[k]) served[k] += overlap;
      end
      total = served[0] + served[1];
      for (int k = 0; k < 2; k++) begin
        real share;
        real deviation;
        share = (total == 0) ? 0.0 : served[k] / (total / 2.0);
        deviation = (share > 1.0) ? share - 1.0 : 1.0 - share;
        if (deviation > ((worst_share[k] > 1.0) ? worst_share[k] - 1.0 : 1.0 - worst_share[k])) begin
          worst_share[k] = share;
          worst_start[k] = start;
        end
        if (deviation * 100.0 > tolerance_pct && first_failure < 0) begin
          first_failure = start;
          fail($sformatf(
               "window at clock %0d: VNO %0d served %0d of %0d decoder clocks (%.3f of its share)",
               start,
               vnos[k],
               served[k],
               total,
               share
               ));
        end
      end
    end
    checks++;
    // Most windows must see both VNOs backlogged, otherwise the share is never put to the test,
    // and a run too short for one window puts nothing to the test at all.
    if (windows_measured == 0)
      fail($sformatf("no window of %0d clocks with both VNOs backlogged in %0d clocks", window_clocks, span));
    else if (windows_measured * 2 < windows_total)
      fail($sformatf(
           "both VNOs backlogged in only %0d of %0d windows", windows_measured, windows_total));
  endtask

  // SEQUENCE
  initial begin
    bit drained;
    logic [31:0] id;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    hdr_adm_valid = 1'b0;
    dmp_wr_req = 1'b0;
    dmp_end_valid = 1'b0;
    vno_a = -1;
    vno_b = -1;
    arrivals_end = 0;
    for (int v = 0; v < NV; v++) begin
      refused[v] = 0;
      backlog[v] = 0;
      iteration_sum[v] = 0;
      clock_sum[v] = 0;
      decoded_of[v] = 0;
      for (int k = 0; k < DBD_NEVT; k++) evt_count[v][k] = 0;
    end
    for (int d = 0; d < DBD_NDESC; d++) desc_live[d] = 0;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    load_setup();
    load_bursts();
    $display("tb_backend: case %s, %0d bursts", case_name, burst_count);
    if (burst_count == 0) fail("no bursts");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    apb_read(20'h00000, id);
    checks++;
    if (id !== 32'h4442_4d01) fail($sformatf("ID register %h", id));

    run_config();

    watchdog_limit = cycle + arrivals_end + 2 * DRAIN_CLOCKS;
    traffic_start = cycle;
    traffic_on = 1;
    while (now() < arrivals_end) begin
      repeat (1000) @(posedge clk);
      if (now() % 100_000 < 1000) begin
        $display("tb_backend: clock %0d, %0d admitted, %0d decoded", now(), admitted, decoded);
        $fflush();
      end
    end

    wait_drained(drained);
    check_records();
    check_stats();
    if (vno_a >= 0) measure_windows();

    begin
      int records_total;
      int drops_total;
      longint iterations_total;
      longint clocks_total;
      real load;
      real offered[NV];
      for (int v = 0; v < NV; v++) offered[v] = 0.0;
      for (int b = 0; b < burst_count; b++)
      offered[burst_vno[b]] += 100.0 * burst_model_clocks[b] / arrivals_end;
      records_total = 0;
      drops_total = 0;
      iterations_total = 0;
      clocks_total = 0;
      for (int v = 0; v < NV; v++) begin
        clocks_total += clock_sum[v];
        records_total += records_of[v];
        drops_total += refused[v];
        iterations_total += iteration_sum[v];
      end
      load = 100.0 * busy_clocks / arrivals_end;
      if (vno_a < 0) begin
        $display(
            "TARGET throughput: %0d records of %0d bursts, %0d drops, mean iterations %.2f (model %.2f at Es/N0 %.2f dB), decoder load %.1f%%, %.1f decoder clocks per codeword",
            records_total, burst_count, drops_total,
            decoded == 0 ? 0.0 : real'(iterations_total) / decoded, model_mean_iterations,
            esno_centi_db / 100.0, load, decoded == 0 ? 0.0 : real'(clocks_total) / decoded);
      end else begin
        $display(
            "TARGET isolation: %0d of %0d windows of %0d clocks with both VNOs backlogged, worst share A %.3f (window at %0d), worst share B %.3f (window at %0d), first failing window %0d",
            windows_measured, windows_total, window_clocks, worst_share[0], worst_start[0],
            worst_share[1], worst_start[1], first_failure);
        $display(
            "TARGET isolation: offered A %.0f%% B %.0f%%, records A %0d B %0d, refused A %0d B %0d, mean iterations A %.2f B %.2f, decoder load %.1f%%",
            offered[vno_a], offered[vno_b], records_of[vno_a], records_of[vno_b], refused[vno_a],
            refused[vno_b],
            decoded_of[vno_a] == 0 ? 0.0 : real'(iteration_sum[vno_a]) / decoded_of[vno_a],
            decoded_of[vno_b] == 0 ? 0.0 : real'(iteration_sum[vno_b]) / decoded_of[vno_b], load);
      end
    end

    if (errors == 0 && memory.errors == 0 && checks > 0)
      $display("PASS tb_backend %s: %0d checks, %0d records", case_name, checks, decoded);
    else
      $display(
          "FAIL tb_backend %s: %0d errors, %0d memory errors, %0d checks",
          case_name,
          errors,
          memory.errors,
          checks
      );
    $finish;
  end

endmodule
