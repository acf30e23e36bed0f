module dbd_out_formal (
    input wire clk,
    input wire sch_rec_valid,
    input wire [6:0] sch_rec_desc,
    input wire [6:0] sch_rec_page,
    input wire [2:0] sch_rec_vno,
    input wire sch_rec_crc_ok,
    input wire [15:0] sch_rec_bytes,
    input wire sch_out_gnt,
    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire [2:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid
);

  `include "dbd_defs.vh"
  `include "dbd_out_defs.vh"

  localparam int NV = DBD_NVNO;
  localparam int ND = DBD_NDESC;
  localparam int BASE_W = DBD_AXI_AW - 6;
  localparam int READ_LATENCY = 3;  // LLR buffer read data after the grant

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // DUT
  wire out_rec_ready;
  wire out_rel_valid;
  wire [DBD_DESC_W-1:0] out_rel_desc;
  wire out_rel_err;
  wire out_rd_req;
  wire [DBD_PAGE_W-1:0] out_rd_page;
  wire [DBD_CW_WORD_W-1:0] out_rd_word;
  wire [NV-1:0] out_ring_avail;
  wire [DBD_AXI_IDW-1:0] m_axi_awid;
  wire [DBD_AXI_AW-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire m_axi_awvalid;
  wire [DBD_AXI_DW-1:0] m_axi_wdata;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  reg [READ_LATENCY-1:0] rvalid_pipe;

  // The APB port is idle and the register block is a free stand-in, so the ring
  // configuration below is set by assumption.
  dbd_out u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (1'b0),
      .penable         (1'b0),
      .pwrite          (1'b0),
      .paddr           (20'd0),
      .pwdata          (32'd0),
      .pstrb           (4'd0),
      .pprot           (3'd0),
      .prdata          (),
      .pready          (),
      .pslverr         (),
      .cfg_addr        (),
      .cfg_wdata       (),
      .cfg_write       (),
      .cfg_mf_valid    (),
      .cfg_btp_valid   (),
      .cfg_det_valid   (),
      .cfg_hdr_valid   (),
      .cfg_ldpc_valid  (),
      .mf_cfg_ready    (1'b0),
      .mf_cfg_rdata    (32'd0),
      .mf_cfg_err      (1'b0),
      .btp_cfg_ready   (1'b0),
      .btp_cfg_rdata   (32'd0),
      .btp_cfg_err     (1'b0),
      .det_cfg_ready   (1'b0),
      .det_cfg_rdata   (32'd0),
      .det_cfg_err     (1'b0),
      .hdr_cfg_ready   (1'b0),
      .hdr_cfg_rdata   (32'd0),
      .hdr_cfg_err     (1'b0),
      .ldpc_cfg_ready  (1'b0),
      .ldpc_cfg_rdata  (32'd0),
      .ldpc_cfg_err    (1'b0),
      .cfg_car_en      (),
      .cfg_car_decim   (),
      .cfg_car_rolloff (),
      .cfg_car_uwsel   (),
      .cfg_car_l0      (),
      .cfg_car_win     (),
      .cfg_car_nco     (),
      .cfg_car_mfstep  (),
      .cfg_car_cps     (),
      .cfg_car_dueofs  (),
      .cfg_car_rbase   (),
      .cfg_car_rsize   (),
      .cfg_car_loop    (),
      .cfg_car_fdelay  (),
      .cfg_vno_en      (),
      .cfg_vno_quota   (),
      .cfg_vno_quantum (),
      .cfg_vno_icap    (),
      .cfg_det_eta     (),
      .cfg_hdr_dmax    (),
      .det_evt0_valid  (1'b0),
      .det_evt0_vno    (3'd0),
      .det_evt0_code   (4'd0),
      .det_evt1_valid  (1'b0),
      .det_evt1_vno    (3'd0),
      .det_evt1_code   (4'd0),
      .hdr_evt_valid   (1'b0),
      .hdr_evt_vno     (3'd0),
      .hdr_evt_code    (4'd0),
      .sch_evt_valid   (1'b0),
      .sch_evt_vno     (3'd0),
      .sch_evt_code    (4'd0),
      .btp_ooo_valid   (1'b0),
      .btp_ooo_vno     (3'd0),
      .sch_dstat_valid (1'b0),
      .sch_dstat_vno   (3'd0),
      .sch_dstat_clocks(20'd0),
      .sch_dstat_iters (6'd0),
      .mf_ovf          (8'd0),
      .out_ring_avail  (out_ring_avail),
      .sch_resv_valid  (1'b0),
      .sch_resv_vno    (3'd0),
      .sch_unresv_valid(1'b0),
      .sch_unresv_vno  (3'd0),
      .sch_rec_valid   (sch_rec_valid),
      .out_rec_ready   (out_rec_ready),
      .sch_rec_desc    (sch_rec_desc),
      .sch_rec_page    (sch_rec_page),
      .sch_rec_vno     (sch_rec_vno),
      .sch_rec_car     (3'd0),
      .sch_rec_sfn     (2'd0),
      .sch_rec_slot    (11'd0),
      .sch_rec_modcod  (3'd0),
      .sch_rec_mod     (2'd0),
      .sch_rec_code    (4'd0),
      .sch_rec_long    (1'b0),
      .sch_rec_sftime  (48'd0),
      .sch_rec_esno    (16'd0),
      .sch_rec_timing  (32'd0),
      .sch_rec_freq    (24'd0),
      .sch_rec_iters   (6'd0),
      .sch_rec_synd_ok (1'b0),
      .sch_rec_crc_ok  (sch_rec_crc_ok),
      .sch_rec_clocks  (20'd0),
      .sch_rec_bytes   (sch_rec_bytes),
      .out_rel_valid   (out_rel_valid),
      .out_rel_desc    (out_rel_desc),
      .out_rel_err     (out_rel_err),
      .out_rd_req      (out_rd_req),
      .sch_out_gnt     (sch_out_gnt),
      .out_rd_page     (out_rd_page),
      .out_rd_word     (out_rd_word),
      .sch_out_rvalid  (rvalid_pipe[READ_LATENCY-1]),
      .sch_out_rdata   ({DBD_WORD_W{1'b0}}),
      .sch_vno_idle    (8'd0),
      .sch_vno_pages   (56'd0),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (),
      .m_axi_awburst   (),
      .m_axi_awlock    (),
      .m_axi_awcache   (),
      .m_axi_awprot    (),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .irq             ()
  );

  // RING CONFIGURATION
  wire [NV*BASE_W-1:0] ring_base = u_dut.ring_base;
  wire [NV*OUT_LOG2_W-1:0] ring_log2 = u_dut.ring_log2;
  wire [NV*OUT_STRIDE_W-1:0] ring_stride = u_dut.ring_stride;
  wire [NV*OUT_IDX_W-1:0] ring_cons = u_dut.ring_cons;
  wire [NV-1:0] cfg_vno_en = u_dut.cfg_vno_en;
  wire axi_stop = u_dut.axi_stop;
  wire [NV-1:0] vno_restart = u_dut.vno_restart;

  // RECORD STATE SEEN FROM OUTSIDE THE TRACKER
  wire start_valid = u_dut.start_valid;
  wire [2:0] start_vno = u_dut.start_vno;
  wire [6:0] start_desc = u_dut.start_desc;
  wire awq_push = u_dut.awq_push;
  wire [2:0] awq_id = u_dut.awq_id;
  wire rel_evt_valid = u_dut.rel_evt_valid;
  wire [2:0] rel_evt_vno = u_dut.rel_evt_vno;
  wire rel_evt_ok = u_dut.rel_evt_ok;
  wire [NV-1:0] ring_halted = u_dut.ring_halted;
  wire [NV*OUT_IDX_W-1:0] ring_prod = u_dut.ring_prod;

  // ENVIRONMENT
  reg [ND-1:0] held;  // descriptors accepted and not yet released
  reg [3:0] aw_open[0:NV-1];  // bursts addressed and not yet answered, per ID
  integer v;

  always @(posedge clk) begin
    rvalid_pipe <= rst_n ? {rvalid_pipe[READ_LATENCY-2:0], sch_out_gnt} : {READ_LATENCY{1'b0}};
    if (!rst_n) begin
      held <= {ND{1'b0}};
      for (v = 0; v < NV; v = v + 1) aw_open[v] <= 4'd0;
    end else begin
      if (sch_rec_valid && out_rec_ready) held[sch_rec_desc] <= 1'b1;
      if (out_rel_valid) held[out_rel_desc] <= 1'b0;
      for (v = 0; v < NV; v = v + 1) begin
        aw_open[v] <= aw_open[v] +
            {3'd0, m_axi_awvalid && m_axi_awready && (m_axi_awid == v[2:0])} -
            {3'd0, m_axi_bvalid && m_axi_bready && (m_axi_bid == v[2:0])};
      end
    end
  end

  integer c;
  always @(posedge clk) begin
    // configuration held, ring inside the address space, a stride that holds the record
    if (rst_n) begin
      assume (ring_base == $past(ring_base));
      assume (ring_log2 == $past(ring_log2));
      assume (ring_stride == $past(ring_stride));
      assume (ring_cons == $past(ring_cons));
      assume (cfg_vno_en == $past(cfg_vno_en));
    end
    for (c = 0; c < NV; c = c + 1) begin
      assume (ring_log2[c*OUT_LOG2_W+:OUT_LOG2_W] != 4'd15);
      assume ({6'd0, ring_base[c*BASE_W+:BASE_W]} +
              ({17'd0, ring_stride[c*OUT_STRIDE_W+:OUT_STRIDE_W]} <<
               ring_log2[c*OUT_LOG2_W+:OUT_LOG2_W]) <= 32'h0400_0000);
    end

    // Record requests come for VNOs 0 and 1 and descriptors 0 to 7, with at most 16 payload
    // beats, to keep the depth within reach. A descriptor is not reused while out holds it.
    if (sch_rec_valid) begin
      assume (rst_n && !held[sch_rec_desc]);
      assume ((sch_rec_vno < 3'd2) && (sch_rec_desc < 7'd8));
      assume (sch_rec_page < DBD_NPAGE);
      assume ((sch_rec_bytes[2:0] == 3'd0) && (sch_rec_bytes <= 16'd128));
      assume (sch_rec_bytes + 16'd64 <=
              {2'd0, ring_stride[sch_rec_vno*OUT_STRIDE_W+:OUT_STRIDE_W], 6'd0});
    end

    // buffer grants only to a request, data READ_LATENCY clocks later
    if (sch_out_gnt) assume (out_rd_req);

    // a response only for an ID with a burst addressed
    if (m_axi_bvalid) assume (aw_open[m_axi_bid] != 4'd0);
    if (!rst_n) assume (!m_axi_bvalid);
  end

  // SHADOW OF STARTED RECORDS
  // Per VNO, the started records in start order, the bursts each has addressed and not
  // had answered, and whether an error response came since the ring last restarted.
  reg [1:0] started[0:NV-1];
  reg [6:0] first_desc[0:NV-1];
  reg [6:0] second_desc[0:NV-1];
  reg [4:0] first_open[0:NV-1];
  reg [4:0] second_open[0:NV-1];
  reg [NV-1:0] error_seen;
  reg [NV-1:0] good_release;
  reg [NV-1:0] started_release;

  always @(*) begin
    for (v = 0; v < NV; v = v + 1) begin
      good_release[v] = rel_evt_valid && rel_evt_ok && (rel_evt_vno == v[2:0]);
      started_release[v] = out_rel_valid && (rel_evt_vno == v[2:0]) && (started[v] != 2'd0) &&
                           (out_rel_desc == first_desc[v]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      error_seen <= {NV{1'b0}};
      for (v = 0; v < NV; v = v + 1) begin
        started[v]     <= 2'd0;
        first_open[v]  <= 5'd0;
        second_open[v] <= 5'd0;
      end
    end else begin
      for (v = 0; v < NV; v = v + 1) begin
        if (m_axi_bvalid && m_axi_bready && (m_axi_bid == v[2:0]) && m_axi_bresp[1]) begin
          error_seen[v] <= 1'b1;
        end else if (!ring_halted[v]) begin
          error_seen[v] <= 1'b0;
        end
      end
      for (v = 0; v < NV; v = v + 1) begin : l_shadow
        reg [1:0] n_started;
        reg [6:0] n_first;
        reg [6:0] n_second;
        reg [4:0] n_first_open;
        reg [4:0] n_second_open;
        n_started = started[v];
        n_first = first_desc[v];
        n_second = second_desc[v];
        n_first_open = first_open[v];
        n_second_open = second_open[v];
        if (awq_push && (awq_id == v[2:0])) begin
          if (started[v] == 2'd2) n_second_open = n_second_open + 1'b1;
          else n_first_open = n_first_open + 1'b1;
        end
        if (m_axi_bvalid && m_axi_bready && (m_axi_bid == v[2:0])) begin
          if (first_open[v] != 5'd0) n_first_open = n_first_open - 1'b1;
          else n_second_open = n_second_open - 1'b1;
        end
        if (started_release[v]) begin
          n_started = n_started - 1'b1;
          n_first = n_second;
          n_first_open = n_second_open;
          n_second_open = 5'd0;
        end
        if (start_valid && (start_vno == v[2:0])) begin
          if (n_started == 2'd0) n_first = start_desc;
          else n_second = start_desc;
          n_started = n_started + 1'b1;
        end
        started[v] <= n_started;
        first_desc[v] <= n_first;
        second_desc[v] <= n_second;
        first_open[v] <= n_first_open;
        second_open[v] <= n_second_open;
      end
    end
  end

  // ORDER OF RELEASES AND THE PRODUCER INDEX
  reg [NV*OUT_IDX_W-1:0] past_prod;
  reg [NV-1:0] past_good;
  always @(posedge clk) begin
    past_prod <= ring_prod;
    past_good <= good_release;
  end

  genvar gv;
  generate
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_vno
      wire [OUT_IDX_W-1:0] prod_now = ring_prod[gv*OUT_IDX_W+:OUT_IDX_W];
      wire [OUT_IDX_W-1:0] prod_before = past_prod[gv*OUT_IDX_W+:OUT_IDX_W];

      always @(posedge clk) begin
        if (rst_n && $past(rst_n)) begin
          a_prod_step : assert ((prod_now == prod_before + {15'd0, past_good[gv]}));
        end
        if (rst_n) begin
          a_good_oldest : assert (!good_release[gv] || started_release[gv]);
          a_good_answered : assert (!good_release[gv] || (first_open[gv] == 5'd0));
          a_good_no_error : assert (!good_release[gv] || !error_seen[gv]);
          a_two_records : assert (started[gv] <= 2'd2);
          a_start_room : assert (!(start_valid && (start_vno == gv) && (started[gv] == 2'd2)));
        end
      end
    end
  endgenerate

  // BURST SHAPE
  wire [BASE_W-1:0] aw_base = ring_base[m_axi_awid*BASE_W+:BASE_W];
  wire [OUT_LOG2_W-1:0] aw_log2 = ring_log2[m_axi_awid*OUT_LOG2_W+:OUT_LOG2_W];
  wire [OUT_STRIDE_W-1:0] aw_stride = ring_stride[m_axi_awid*OUT_STRIDE_W+:OUT_STRIDE_W];
  wire [33:0] ring_low = {2'd0, aw_base, 6'd0};
  wire [33:0] ring_high = ring_low + (({26'd0, aw_stride} << aw_log2) << 6);
  wire [33:0] burst_end = {2'd0, m_axi_awaddr} + {23'd0, m_axi_awlen + 8'd1, 3'd0};

  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid) begin
      a_burst_len : assert (m_axi_awlen < 8'd16);
      a_burst_4k :
      assert ({1'b0, m_axi_awaddr[11:0]} + {2'd0, m_axi_awlen + 8'd1, 3'd0} <= 13'h1000);
      a_burst_ring : assert (({2'd0, m_axi_awaddr} >= ring_low) && (burst_end <= ring_high));
    end
  end

  // REACH
  always @(posedge clk) begin
    if (rst_n) begin
      c_accept : cover (sch_rec_valid && out_rec_ready);
      c_start : cover (start_valid);
      c_address : cover (m_axi_awvalid);
      c_good_release : cover (|good_release);
      c_two_started : cover (started[0] == 2'd2);
      c_cut_4k : cover (m_axi_awvalid && (m_axi_awlen < 8'd15) && (burst_end[11:0] == 12'd0));
      c_error_release : cover (out_rel_valid && out_rel_err);
    end
  end

endmodule
