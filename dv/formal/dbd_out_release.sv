module dbd_out_release (
    clk,
    sch_rec_valid,
    sch_rec_desc,
    sch_rec_vno,
    sch_rec_crc_ok,
    sch_out_gnt,
    m_axi_awready,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid
);

  `include "dbd_defs.vh"
  `include "dbd_out_defs.vh"

  localparam int NV = DBD_NVNO;
  localparam int ND = DBD_NDESC;
  localparam int BASE_W = DBD_AXI_AW - 6;
  localparam int READ_LATENCY = 2;  // LLR buffer read data after the grant
  localparam int ENTRIES = 4;  // largest ring
  localparam int OPEN = 4;  // bursts of one ID addressed and not answered

  input wire clk;
  input wire sch_rec_valid;
  input wire [DBD_DESC_W-1:0] sch_rec_desc;
  input wire [DBD_VNO_W-1:0] sch_rec_vno;
  input wire sch_rec_crc_ok;
  input wire sch_out_gnt;
  input wire m_axi_awready;
  input wire m_axi_wready;
  input wire [DBD_AXI_IDW-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // DUT
  wire out_rec_ready;
  wire out_rel_valid;
  wire [DBD_DESC_W-1:0] out_rel_desc;
  wire out_rel_err;
  wire out_rd_req;
  wire [DBD_AXI_IDW-1:0] m_axi_awid;
  wire [DBD_AXI_AW-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire m_axi_awvalid;
  wire m_axi_bready;
  reg [READ_LATENCY-1:0] read_pipe;

  // Records carry no payload, so a record is its 8 metadata beats in one burst. The APB port
  // is idle and the register block is a free stand-in, so the ring configuration below is
  // set by assumption.
  dbd_out u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (1'b0),
      .penable         (1'b0),
      .pwrite          (1'b0),
      .paddr           ({DBD_APB_AW{1'b0}}),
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
      .cfg_vno_en      (),
      .cfg_vno_quota   (),
      .cfg_vno_quantum (),
      .cfg_vno_icap    (),
      .cfg_det_eta     (),
      .cfg_hdr_dmax    (),
      .det_evt0_valid  (1'b0),
      .det_evt0_vno    ({DBD_VNO_W{1'b0}}),
      .det_evt0_code   (4'd0),
      .det_evt1_valid  (1'b0),
      .det_evt1_vno    ({DBD_VNO_W{1'b0}}),
      .det_evt1_code   (4'd0),
      .hdr_evt_valid   (1'b0),
      .hdr_evt_vno     ({DBD_VNO_W{1'b0}}),
      .hdr_evt_code    (4'd0),
      .sch_evt_valid   (1'b0),
      .sch_evt_vno     ({DBD_VNO_W{1'b0}}),
      .sch_evt_code    (4'd0),
      .btp_ooo_valid   (1'b0),
      .btp_ooo_vno     ({DBD_VNO_W{1'b0}}),
      .sch_dstat_valid (1'b0),
      .sch_dstat_vno   ({DBD_VNO_W{1'b0}}),
      .sch_dstat_clocks(20'd0),
      .sch_dstat_iters (6'd0),
      .mf_ovf          (8'd0),
      .out_ring_avail  (),
      .sch_resv_valid  (1'b0),
      .sch_resv_vno    ({DBD_VNO_W{1'b0}}),
      .sch_unresv_valid(1'b0),
      .sch_unresv_vno  ({DBD_VNO_W{1'b0}}),
      .sch_rec_valid   (sch_rec_valid),
      .out_rec_ready   (out_rec_ready),
      .sch_rec_desc    (sch_rec_desc),
      .sch_rec_page    ({DBD_PAGE_W{1'b0}}),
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
      .sch_rec_bytes   (16'd0),
      .out_rel_valid   (out_rel_valid),
      .out_rel_desc    (out_rel_desc),
      .out_rel_err     (out_rel_err),
      .out_rd_req      (out_rd_req),
      .sch_out_gnt     (sch_out_gnt),
      .out_rd_page     (),
      .out_rd_word     (),
      .sch_out_rvalid  (read_pipe[READ_LATENCY-1]),
      .sch_out_rdata   ({DBD_WORD_W{1'b0}}),
      .sch_vno_idle    ({NV{1'b0}}),
      .sch_vno_pages   ({(NV * DBD_QUOTA_W) {1'b0}}),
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
      .m_axi_wdata     (),
      .m_axi_wstrb     (),
      .m_axi_wlast     (),
      .m_axi_wvalid    (),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .irq             ()
  );

  // RING STATE OF THE SPECIFICATION
  wire [NV*BASE_W-1:0] ring_base = u_dut.ring_base;
  wire [NV*OUT_LOG2_W-1:0] ring_log2 = u_dut.ring_log2;
  wire [NV*OUT_STRIDE_W-1:0] ring_stride = u_dut.ring_stride;
  wire [NV*OUT_IDX_W-1:0] ring_cons = u_dut.ring_cons;
  wire [NV-1:0] cfg_vno_en = u_dut.cfg_vno_en;
  wire [NV*OUT_IDX_W-1:0] ring_prod = u_dut.ring_prod;
  wire [NV-1:0] ring_halted = u_dut.ring_halted;

  integer v;
  integer d;
  integer k;

  // ENVIRONMENT
  wire accept = sch_rec_valid && out_rec_ready;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire b_take = m_axi_bvalid && m_axi_bready;
  reg [ND-1:0] held;
  reg [2:0] aw_open[0:NV-1];

  always @(posedge clk) begin
    read_pipe <= rst_n ? {read_pipe[READ_LATENCY-2:0], sch_out_gnt} : {READ_LATENCY{1'b0}};
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assume (ring_base == $past(ring_base));
      assume (ring_log2 == $past(ring_log2));
      assume (ring_stride == $past(ring_stride));
      assume (ring_cons == $past(ring_cons));
      assume (cfg_vno_en == $past(cfg_vno_en));
    end
    for (v = 0; v < NV; v = v + 1) begin
      assume (ring_log2[v*OUT_LOG2_W+:OUT_LOG2_W] <= 4'd2);
      assume ((ring_stride[v*OUT_STRIDE_W+:OUT_STRIDE_W] != 8'd0) &&
              (ring_stride[v*OUT_STRIDE_W+:OUT_STRIDE_W] <= 8'd3));
      assume (ring_base[v*BASE_W+BASE_W-1-:4] == 4'd0);
    end

    // A record request names a descriptor out does not hold, for a VNO of the ring.
    if (sch_rec_valid) assume (rst_n && (sch_rec_desc < ND) && !held[sch_rec_desc]);

    // buffer grants only to a request
    if (sch_out_gnt) assume (out_rd_req);

    // a response only for an ID with a burst addressed and not answered
    if (!rst_n) assume (!m_axi_bvalid);
    if (m_axi_bvalid) assume ((m_axi_bid < NV) && (aw_open[m_axi_bid[DBD_VNO_W-1:0]] != 3'd0));
  end

  // RECORDS HELD BY OUT
  // Per descriptor: its VNO and the records of the same VNO accepted before it and not yet
  // released.
  reg [DBD_VNO_W-1:0] desc_vno[0:ND-1];
  reg [ND-1:0] older[0:ND-1];
  wire [DBD_VNO_W-1:0] rel_vno = desc_vno[out_rel_desc];
  wire good_release = out_rel_valid && !out_rel_err;
  reg [ND-1:0] same_vno;

  always @(*) begin
    for (d = 0; d < ND; d = d + 1) same_vno[d] = held[d] && (desc_vno[d] == sch_rec_vno);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= {ND{1'b0}};
    end else begin
      if (out_rel_valid) held[out_rel_desc] <= 1'b0;
      if (accept) held[sch_rec_desc] <= 1'b1;
    end
    for (d = 0; d < ND; d = d + 1) begin
      if (out_rel_valid) older[d][out_rel_desc] <= 1'b0;
    end
    if (accept) begin
      desc_vno[sch_rec_desc] <= sch_rec_vno;
      older[sch_rec_desc] <= same_vno & ~(out_rel_valid ? (ND'(1) << out_rel_desc) : {ND{1'b0}});
    end
  end

  // WRITES AND RESPONSES
  // Per ID, the addresses of bursts not yet answered in issue order, and per ring entry
  // whether the latest burst written to it was answered OKAY.
  reg [DBD_AXI_AW-1:0] open_addr[0:NV-1][0:OPEN-1];
  reg [ENTRIES-1:0] entry_good[0:NV-1];
  wire [DBD_VNO_W-1:0] aw_vno = m_axi_awid[DBD_VNO_W-1:0];
  wire [DBD_VNO_W-1:0] b_vno = m_axi_bid[DBD_VNO_W-1:0];

  function automatic [DBD_AXI_AW-1:0] entry_addr;
    input integer vno;
    input integer index;
    begin
      entry_addr = {ring_base[vno*BASE_W+:BASE_W], 6'd0} +
                   {18'd0, ring_stride[vno*OUT_STRIDE_W+:OUT_STRIDE_W], 6'd0} * index;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (v = 0; v < NV; v = v + 1) begin
        aw_open[v] <= 3'd0;
        entry_good[v] <= {ENTRIES{1'b0}};
      end
    end else begin
      for (v = 0; v < NV; v = v + 1) begin : l_open
        reg [2:0] count;
        count = aw_open[v];
        if (b_take && (b_vno == v)) begin
          for (k = 0; k < ENTRIES; k = k + 1) begin
            if (open_addr[v][0] == entry_addr(v, k)) entry_good[v][k] <= !m_axi_bresp[1];
          end
          for (k = 0; k < OPEN - 1; k = k + 1) open_addr[v][k] <= open_addr[v][k+1];
          count = count - 3'd1;
        end
        if (aw_take && (aw_vno == v)) begin
          for (k = 0; k < ENTRIES; k = k + 1) begin
            if (m_axi_awaddr == entry_addr(v, k)) entry_good[v][k] <= 1'b0;
          end
          open_addr[v][count[1:0]] <= m_axi_awaddr;
          count = count + 3'd1;
        end
        aw_open[v] <= count;
      end
    end
  end

  // PRODUCER INDEX
  reg [NV*OUT_IDX_W-1:0] past_prod;
  reg [NV-1:0] past_good;
  reg [NV-1:0] bad_seen;  // a record of the VNO was released bad since the ring last ran
  always @(posedge clk) begin
    past_prod <= ring_prod;
    for (v = 0; v < NV; v = v + 1) begin
      past_good[v] <= good_release && (rel_vno == v);
      if (!rst_n || !ring_halted[v]) bad_seen[v] <= 1'b0;
      else if (out_rel_valid && out_rel_err && (rel_vno == v)) bad_seen[v] <= 1'b1;
    end
  end

  // CHECKS
`ifndef REACH
  generate
    genvar gv;
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_vno
      wire [OUT_IDX_W-1:0] prod = ring_prod[gv*OUT_IDX_W+:OUT_IDX_W];
      wire [1:0] prod_entry = prod[1:0] & ((2'd1 << ring_log2[gv*OUT_LOG2_W+:2]) - 2'd1);
      wire this_good = good_release && (rel_vno == gv);

      always @(posedge clk) begin
        if (rst_n && $past(rst_n)) begin
          a_prod_step :
          assert (prod == past_prod[gv*OUT_IDX_W+:OUT_IDX_W] + {{(OUT_IDX_W - 1) {1'b0}}, past_good[gv]});
        end
        if (rst_n) begin
          a_good_after_bad : assert (!this_good || !bad_seen[gv]);
          a_good_written : assert (!this_good || entry_good[gv][prod_entry]);
        end
      end
    end
  endgenerate

  wire [DBD_AXI_AW-1:0] aw_low = {ring_base[aw_vno*BASE_W+:BASE_W], 6'd0};
  wire [DBD_AXI_AW+1:0] aw_high = {2'd0, aw_low} +
      ({26'd0, ring_stride[aw_vno*OUT_STRIDE_W+:OUT_STRIDE_W], 6'd0} << ring_log2[aw_vno*OUT_LOG2_W+:OUT_LOG2_W]);
  wire [DBD_AXI_AW+1:0] aw_end = {2'd0, m_axi_awaddr} + {23'd0, m_axi_awlen + 8'd1, 3'd0};

  always @(posedge clk) begin
    if (rst_n) begin
      a_release_held : assert (!out_rel_valid || held[out_rel_desc]);
      a_good_oldest : assert (!good_release || (older[out_rel_desc] == {ND{1'b0}}));
      if (m_axi_awvalid) begin
        a_aw_id : assert (m_axi_awid < NV);
        a_aw_ring : assert ((m_axi_awaddr >= aw_low) && (aw_end <= aw_high));
      end
    end
  end
`endif

  // REACH
  // The reach task expects this check to fail, which shows a trace with a good release
  // inside the depth of the release task.
  reg [1:0] good_count[0:NV-1];
  always @(posedge clk) begin
    for (v = 0; v < NV; v = v + 1) begin
      if (!rst_n) good_count[v] <= 2'd0;
      else if (good_release && (rel_vno == v) && (good_count[v] != 2'd3)) good_count[v] <= good_count[v] + 2'd1;
    end
  end

`ifdef REACH
  always @(posedge clk) begin
    if (rst_n) r_good_release : assert ((good_count[0] == 2'd0) && (good_count[1] == 2'd0));
  end
`endif

endmodule
