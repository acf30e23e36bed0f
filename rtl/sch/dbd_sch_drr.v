// Deficit round robin dispatch, completion and record requests.
module dbd_sch_drr (
    clk,
    rst_n,
    cfg_vno_en,
    cfg_vno_quantum,
    cfg_vno_icap,
    out_ring_avail,
    fifo_head,
    fifo_nonempty,
    pop_valid,
    pop_vno,
    meta_wr_en,
    meta_wr_addr,
    meta_wr_data,
    dmp_end_valid,
    dmp_end_desc,
    dmp_end_esno,
    sch_dec_valid,
    ldpc_dec_ready,
    sch_dec_desc,
    sch_dec_dir,
    sch_dec_icap,
    sch_resv_valid,
    sch_resv_vno,
    ldpc_done_valid,
    ldpc_done_desc,
    ldpc_done_iters,
    ldpc_done_clocks,
    ldpc_done_synd_ok,
    ldpc_done_crc_ok,
    sch_dstat_valid,
    sch_dstat_vno,
    sch_dstat_clocks,
    sch_dstat_iters,
    sch_unresv_valid,
    sch_unresv_vno,
    done_flush_valid,
    done_flush_desc,
    rec_pt_req,
    rec_pt_addr,
    rec_pt_gnt,
    pt_rd_page,
    sch_rec_valid,
    out_rec_ready,
    sch_rec_desc,
    sch_rec_page,
    sch_rec_vno,
    sch_rec_car,
    sch_rec_sfn,
    sch_rec_slot,
    sch_rec_modcod,
    sch_rec_mod,
    sch_rec_code,
    sch_rec_long,
    sch_rec_sftime,
    sch_rec_esno,
    sch_rec_timing,
    sch_rec_freq,
    sch_rec_iters,
    sch_rec_synd_ok,
    sch_rec_crc_ok,
    sch_rec_clocks,
    sch_rec_bytes
);

  `include "dbd_defs.vh"
  `include "dbd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [DBD_NVNO-1:0] cfg_vno_en;
  input wire [DBD_NVNO*DBD_QUANTUM_W-1:0] cfg_vno_quantum;
  input wire [DBD_NVNO*DBD_ITER_W-1:0] cfg_vno_icap;
  input wire [DBD_NVNO-1:0] out_ring_avail;
  // queues
  input wire [DBD_NVNO*DBD_DESC_W-1:0] fifo_head;
  input wire [DBD_NVNO-1:0] fifo_nonempty;
  output wire pop_valid;
  output wire [DBD_VNO_W-1:0] pop_vno;
  // descriptor metadata and Es/N0
  input wire meta_wr_en;
  input wire [DBD_DESC_W-1:0] meta_wr_addr;
  input wire [SCH_META_W-1:0] meta_wr_data;
  input wire dmp_end_valid;
  input wire [DBD_DESC_W-1:0] dmp_end_desc;
  input wire [DBD_ESNO_W-1:0] dmp_end_esno;
  // dispatch
  output reg sch_dec_valid;
  input wire ldpc_dec_ready;
  output reg [DBD_DESC_W-1:0] sch_dec_desc;
  output reg [DBD_DIR_W-1:0] sch_dec_dir;
  output reg [DBD_ITER_W-1:0] sch_dec_icap;
  output reg sch_resv_valid;
  output reg [DBD_VNO_W-1:0] sch_resv_vno;
  // completion
  input wire ldpc_done_valid;
  input wire [DBD_DESC_W-1:0] ldpc_done_desc;
  input wire [DBD_ITER_W-1:0] ldpc_done_iters;
  input wire [DBD_DCLK_W-1:0] ldpc_done_clocks;
  input wire ldpc_done_synd_ok;
  input wire ldpc_done_crc_ok;
  output reg sch_dstat_valid;
  output reg [DBD_VNO_W-1:0] sch_dstat_vno;
  output reg [DBD_DCLK_W-1:0] sch_dstat_clocks;
  output reg [DBD_ITER_W-1:0] sch_dstat_iters;
  output reg sch_unresv_valid;
  output reg [DBD_VNO_W-1:0] sch_unresv_vno;
  output reg done_flush_valid;
  output reg [DBD_DESC_W-1:0] done_flush_desc;
  // first page lookup
  output wire rec_pt_req;
  output wire [SCH_PT_AW-1:0] rec_pt_addr;
  input wire rec_pt_gnt;
  input wire [DBD_PAGE_W-1:0] pt_rd_page;
  // record request
  output reg sch_rec_valid;
  input wire out_rec_ready;
  output reg [DBD_DESC_W-1:0] sch_rec_desc;
  output reg [DBD_PAGE_W-1:0] sch_rec_page;
  output reg [DBD_VNO_W-1:0] sch_rec_vno;
  output reg [DBD_CAR_W-1:0] sch_rec_car;
  output reg [DBD_SFN_W-1:0] sch_rec_sfn;
  output reg [DBD_SLOT_W-1:0] sch_rec_slot;
  output reg [DBD_MODCOD_W-1:0] sch_rec_modcod;
  output reg [1:0] sch_rec_mod;
  output reg [DBD_CODE_W-1:0] sch_rec_code;
  output reg sch_rec_long;
  output reg [DBD_TIME_W-1:0] sch_rec_sftime;
  output reg [DBD_ESNO_W-1:0] sch_rec_esno;
  output reg [DBD_TIMING_W-1:0] sch_rec_timing;
  output reg [DBD_FREQ_W-1:0] sch_rec_freq;
  output reg [DBD_ITER_W-1:0] sch_rec_iters;
  output reg sch_rec_synd_ok;
  output reg sch_rec_crc_ok;
  output reg [DBD_DCLK_W-1:0] sch_rec_clocks;
  output reg [15:0] sch_rec_bytes;

  integer                  i;

  // DESCRIPTOR RAMS
  wire                     meta_re;
  wire    [DBD_DESC_W-1:0] meta_raddr;
  wire    [SCH_META_W-1:0] meta_rdata;
  wire    [DBD_ESNO_W-1:0] esno_rdata;
  reg     [DBD_DESC_W-1:0] rec_read_desc;  // completion read address

  // DESCRIPTOR ENTRY
  function automatic [SCH_DESC_IW-1:0] desc_entry;
    input [DBD_DESC_W-1:0] desc;
    begin
      desc_entry = desc[SCH_DESC_IW-1:0];
      if (SCH_DESC_GUARD && ({1'b0, desc} >= SCH_DESC_COUNT)) desc_entry = {SCH_DESC_IW{1'b0}};
    end
  endfunction

  dbd_ram_1r1w #(
      .DEPTH(SCH_NDESC),
      .WIDTH(SCH_META_W),
      .AW   (SCH_DESC_IW)
  ) u_meta (
      .clk      (clk),
      .ram_re   (meta_re),
      .ram_raddr(desc_entry(meta_raddr)),
      .ram_rdata(meta_rdata),
      .ram_we   (meta_wr_en),
      .ram_waddr(desc_entry(meta_wr_addr)),
      .ram_wdata(meta_wr_data)
  );

  dbd_ram_1r1w #(
      .DEPTH(SCH_NDESC),
      .WIDTH(DBD_ESNO_W),
      .AW   (SCH_DESC_IW)
  ) u_esno (
      .clk      (clk),
      .ram_re   (rec_pt_req),
      .ram_raddr(desc_entry(rec_read_desc)),
      .ram_rdata(esno_rdata),
      .ram_we   (dmp_end_valid),
      .ram_waddr(desc_entry(dmp_end_desc)),
      .ram_wdata(dmp_end_esno)
  );

  // ROUND STATE
  reg [SCH_DRR_W-1:0] drr_state;
  reg [DBD_VNO_W-1:0] round_vno;
  reg visit_fresh;
  reg [DBD_DEFICIT_W-1:0] deficit[0:DBD_NVNO-1];
  reg [SCH_REC_W-1:0] rec_state;

  // The quanta are registered first to take the port delay off the dispatch decision, so a
  // new quantum applies one clock later.
  reg [DBD_NVNO*DBD_QUANTUM_W-1:0] quantum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum <= {(DBD_NVNO * DBD_QUANTUM_W) {1'b0}};
    end else begin
      quantum <= cfg_vno_quantum;
    end
  end

  // field strides of the per-VNO vectors, unsigned for the index products
  localparam [31:0] QUANTUM_STEP = DBD_QUANTUM_W;
  localparam [31:0] DESC_STEP = DBD_DESC_W;
  localparam [31:0] ITER_STEP = DBD_ITER_W;

  wire [31:0] round_index = {{(32 - DBD_VNO_W) {1'b0}}, round_vno};
  wire [DBD_QUANTUM_W-1:0] round_quantum = quantum[round_index*QUANTUM_STEP+:DBD_QUANTUM_W];
  wire round_eligible = cfg_vno_en[round_vno] && fifo_nonempty[round_vno] &&
                        out_ring_avail[round_vno];
  wire [DBD_DEFICIT_W-1:0] round_deficit = deficit[round_vno];
  wire [DBD_DEFICIT_W-1:0] visit_deficit = visit_fresh ?
      round_deficit + {{(DBD_DEFICIT_W - DBD_QUANTUM_W) {1'b0}}, round_quantum} : round_deficit;
  wire visit_positive = !visit_deficit[DBD_DEFICIT_W-1] && (visit_deficit != {DBD_DEFICIT_W{1'b0}});
  wire [DBD_DEFICIT_W-1:0] leave_deficit = (fifo_nonempty[round_vno] &&
                                            round_deficit[DBD_DEFICIT_W-1]) ?
                                            round_deficit : {DBD_DEFICIT_W{1'b0}};

  wire scan_active = (drr_state == SCH_DRR_SCAN) && (rec_state == SCH_REC_IDLE);
  wire scan_pop = scan_active && round_eligible && visit_positive;
  wire done_take = (drr_state == SCH_DRR_BUSY) && ldpc_done_valid;
  wire done_record = done_take && cfg_vno_en[round_vno];

  assign pop_valid  = scan_pop;
  assign pop_vno    = round_vno;
  assign meta_re    = scan_pop || rec_pt_req;
  assign meta_raddr = scan_pop ? fifo_head[round_index*DESC_STEP+:DBD_DESC_W] : rec_read_desc;

  // A completion reads its metadata and Es/N0 during the page lookup, from a registered copy of
  // the descriptor, so the ldpc_done inputs never address a RAM. The copy is kept apart from
  // sch_rec_desc because port buffering leaves a flop that also drives an output unrepaired.
  // Synthesis merged the two when both were plain flops, so the copy has a reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_read_desc <= {DBD_DESC_W{1'b0}};
    end else if (done_record) begin
      rec_read_desc <= ldpc_done_desc;
    end
  end

  // SCHEDULER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drr_state        <= SCH_DRR_SCAN;
      round_vno        <= {DBD_VNO_W{1'b0}};
      visit_fresh      <= 1'b1;
      sch_dec_valid    <= 1'b0;
      sch_resv_valid   <= 1'b0;
      sch_resv_vno     <= {DBD_VNO_W{1'b0}};
      sch_dstat_valid  <= 1'b0;
      sch_unresv_valid <= 1'b0;
      done_flush_valid <= 1'b0;
      for (i = 0; i < DBD_NVNO; i = i + 1) deficit[i] <= {DBD_DEFICIT_W{1'b0}};
    end else begin
      sch_resv_valid   <= 1'b0;
      sch_dstat_valid  <= 1'b0;
      sch_unresv_valid <= 1'b0;
      done_flush_valid <= 1'b0;
      case (drr_state)
        SCH_DRR_SCAN: begin
          if (scan_active) begin
            if (scan_pop) begin
              deficit[round_vno] <= visit_deficit;
              visit_fresh        <= 1'b0;
              sch_resv_valid     <= 1'b1;
              sch_resv_vno       <= round_vno;
              drr_state          <= SCH_DRR_DISP;
            end else begin
              deficit[round_vno] <= round_eligible ? visit_deficit : leave_deficit;
              visit_fresh        <= 1'b1;
              round_vno          <= round_vno + 1'b1;
            end
          end
        end
        SCH_DRR_DISP: begin
          if (!sch_dec_valid) begin
            sch_dec_valid <= 1'b1;
          end else if (ldpc_dec_ready) begin
            sch_dec_valid <= 1'b0;
            drr_state     <= SCH_DRR_BUSY;
          end
        end
        SCH_DRR_BUSY: begin
          if (ldpc_done_valid) begin
            deficit[round_vno] <= round_deficit -
                {{(DBD_DEFICIT_W - DBD_DCLK_W) {1'b0}}, ldpc_done_clocks};
            sch_dstat_valid <= 1'b1;
            sch_unresv_valid <= !cfg_vno_en[round_vno];
            done_flush_valid <= !cfg_vno_en[round_vno];
            drr_state <= SCH_DRR_SCAN;
          end
        end
        default: drr_state <= SCH_DRR_SCAN;
      endcase
    end
  end

  always @(posedge clk) begin
    if (scan_pop) begin
      sch_dec_desc <= fifo_head[round_index*DESC_STEP+:DBD_DESC_W];
      sch_dec_icap <= cfg_vno_icap[round_index*ITER_STEP+:DBD_ITER_W];
    end
    if ((drr_state == SCH_DRR_DISP) && !sch_dec_valid) begin
      sch_dec_dir <= meta_rdata[SCH_META_DIR_LSB+:DBD_DIR_W];
    end
    if (done_take) begin
      sch_dstat_vno    <= round_vno;
      sch_dstat_clocks <= ldpc_done_clocks;
      sch_dstat_iters  <= ldpc_done_iters;
      sch_unresv_vno   <= round_vno;
      done_flush_desc  <= ldpc_done_desc;
    end
  end

  // RECORD REQUEST
  reg rec_page_due;

  assign rec_pt_req  = (rec_state == SCH_REC_PAGE);
  assign rec_pt_addr = {desc_entry(sch_rec_desc), {SCH_PIDX_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state     <= SCH_REC_IDLE;
      rec_page_due  <= 1'b0;
      sch_rec_valid <= 1'b0;
    end else begin
      case (rec_state)
        SCH_REC_IDLE: begin
          if (done_record) rec_state <= SCH_REC_PAGE;
        end
        SCH_REC_PAGE: begin
          if (rec_pt_gnt) begin
            rec_page_due <= 1'b1;
            rec_state    <= SCH_REC_OFFER;
          end
        end
        SCH_REC_OFFER: begin
          if (rec_page_due) begin
            rec_page_due  <= 1'b0;
            sch_rec_valid <= 1'b1;
          end else if (out_rec_ready) begin
            sch_rec_valid <= 1'b0;
            rec_state     <= SCH_REC_IDLE;
          end
        end
        default: rec_state <= SCH_REC_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (done_record) begin
      sch_rec_desc    <= ldpc_done_desc;
      sch_rec_vno     <= round_vno;
      sch_rec_iters   <= ldpc_done_iters;
      sch_rec_clocks  <= ldpc_done_clocks;
      sch_rec_synd_ok <= ldpc_done_synd_ok;
      sch_rec_crc_ok  <= ldpc_done_crc_ok;
    end
    if ((rec_state == SCH_REC_OFFER) && rec_page_due) begin
      sch_rec_page   <= pt_rd_page;
      sch_rec_car    <= meta_rdata[SCH_META_CAR_LSB+:DBD_CAR_W];
      sch_rec_slot   <= meta_rdata[SCH_META_SLOT_LSB+:DBD_SLOT_W];
      sch_rec_modcod <= meta_rdata[SCH_META_MODCOD_LSB+:DBD_MODCOD_W];
      sch_rec_mod    <= meta_rdata[SCH_META_MC_LSB+DBD_MC_MOD_LSB+:2];
      sch_rec_code   <= meta_rdata[SCH_META_MC_LSB+DBD_MC_CODE_LSB+:DBD_CODE_W];
      sch_rec_long   <= meta_rdata[SCH_META_MC_LSB+DBD_MC_LONG_BIT];
      sch_rec_bytes  <= {6'd0, meta_rdata[SCH_META_DIR_LSB+DBD_DIR_KCOLS_LSB+:DBD_COLS_W], 3'b000};
      sch_rec_timing <= meta_rdata[SCH_META_TIMING_LSB+:DBD_TIMING_W];
      sch_rec_sfn    <= meta_rdata[SCH_META_SFN_LSB+:DBD_SFN_W];
      sch_rec_sftime <= meta_rdata[SCH_META_SFTIME_LSB+:DBD_TIME_W];
      sch_rec_freq   <= meta_rdata[SCH_META_FREQ_LSB+:DBD_FREQ_W];
      sch_rec_esno   <= esno_rdata;
    end
  end

endmodule
