module dbd_sch_wait (
    clk,
    watch,
    vno_en,
    quantum_pick,
    cost_pick,
    out_ring_avail,
    fifo_nonempty,
    fifo_head,
    clocks_pick
);

  `include "dbd_defs.vh"
  `include "dbd_sch_defs.vh"

  localparam int NV = DBD_NVNO;
  localparam int QUANTUM_MAX = 2;  // quantum(u) lies in [C(u), QUANTUM_MAX]
  localparam int COST_MAX = 2;  // C(u) lies in [1, COST_MAX]
  localparam int GAP = 6;  // clocks from ldpc_done_valid to the next sch_dec_valid
  localparam int COUNT_W = 8;

  input wire clk;
  input wire [DBD_VNO_W-1:0] watch;  // the VNO whose wait is measured
  input wire [NV-1:0] vno_en;
  input wire [NV*2-1:0] quantum_pick;
  input wire [NV*2-1:0] cost_pick;
  input wire [NV-1:0] out_ring_avail;
  input wire [NV-1:0] fifo_nonempty;
  input wire [NV*DBD_DESC_W-1:0] fifo_head;
  input wire [1:0] clocks_pick;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // CONFIGURATION
  // Each VNO has a quantum and a cost C, the decoder clocks of one codeword at its cap,
  // with quantum >= C. Both are free constants.
  wire [NV*DBD_QUANTUM_W-1:0] cfg_vno_quantum;
  genvar gv;
  generate
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_cfg
      assign cfg_vno_quantum[gv*DBD_QUANTUM_W+:DBD_QUANTUM_W] =
          {{(DBD_QUANTUM_W - 2) {1'b0}}, quantum_pick[gv*2+:2]};
    end
  endgenerate

  integer u;
  always @(posedge clk) begin
    if (rst_n) begin
      assume (watch == $past(watch));
      assume (vno_en == $past(vno_en));
      assume (quantum_pick == $past(quantum_pick));
      assume (cost_pick == $past(cost_pick));
    end
    for (u = 0; u < NV; u = u + 1) begin
      assume ((cost_pick[u*2+:2] >= 2'd1) && (cost_pick[u*2+:2] <= COST_MAX));
      assume ((quantum_pick[u*2+:2] >= cost_pick[u*2+:2]) && (quantum_pick[u*2+:2] <= QUANTUM_MAX));
    end
  end

  // DUT
  wire pop_valid;
  wire [DBD_VNO_W-1:0] pop_vno;
  wire sch_dec_valid;
  wire [DBD_DESC_W-1:0] sch_dec_desc;
  wire rec_pt_req;
  wire sch_rec_valid;
  reg decoding;
  reg [DBD_VNO_W-1:0] decode_vno;
  reg [1:0] decode_age;
  reg [1:0] decode_clocks;
  wire ldpc_done_valid = decoding && (decode_age + 2'd1 == decode_clocks);

  // The decoder takes every dispatch at once and ends after the clocks it reports. out takes
  // the record request at once and the page table port is free, the case the gap is stated for.
  dbd_sch_drr u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_vno_en       (vno_en),
      .cfg_vno_quantum  (cfg_vno_quantum),
      .cfg_vno_icap     ({(NV * DBD_ITER_W) {1'b0}}),
      .out_ring_avail   (out_ring_avail),
      .fifo_head        (fifo_head),
      .fifo_nonempty    (fifo_nonempty),
      .pop_valid        (pop_valid),
      .pop_vno          (pop_vno),
      .meta_wr_en       (1'b0),
      .meta_wr_addr     ({DBD_DESC_W{1'b0}}),
      .meta_wr_data     ({SCH_META_W{1'b0}}),
      .dmp_end_valid    (1'b0),
      .dmp_end_desc     ({DBD_DESC_W{1'b0}}),
      .dmp_end_esno     ({DBD_ESNO_W{1'b0}}),
      .sch_dec_valid    (sch_dec_valid),
      .ldpc_dec_ready   (1'b1),
      .sch_dec_desc     (sch_dec_desc),
      .sch_dec_dir      (),
      .sch_dec_icap     (),
      .sch_resv_valid   (),
      .sch_resv_vno     (),
      .ldpc_done_valid  (ldpc_done_valid),
      .ldpc_done_desc   (sch_dec_desc),
      .ldpc_done_iters  ({DBD_ITER_W{1'b0}}),
      .ldpc_done_clocks ({{(DBD_DCLK_W - 2) {1'b0}}, decode_clocks}),
      .ldpc_done_synd_ok(1'b1),
      .ldpc_done_crc_ok (1'b1),
      .sch_dstat_valid  (),
      .sch_dstat_vno    (),
      .sch_dstat_clocks (),
      .sch_dstat_iters  (),
      .sch_unresv_valid (),
      .sch_unresv_vno   (),
      .done_flush_valid (),
      .done_flush_desc  (),
      .rec_pt_req       (rec_pt_req),
      .rec_pt_addr      (),
      .rec_pt_gnt       (rec_pt_req),
      .pt_rd_page       ({DBD_PAGE_W{1'b0}}),
      .sch_rec_valid    (sch_rec_valid),
      .out_rec_ready    (1'b1),
      .sch_rec_desc     (),
      .sch_rec_page     (),
      .sch_rec_vno      (),
      .sch_rec_car      (),
      .sch_rec_sfn      (),
      .sch_rec_slot     (),
      .sch_rec_modcod   (),
      .sch_rec_mod      (),
      .sch_rec_code     (),
      .sch_rec_long     (),
      .sch_rec_sftime   (),
      .sch_rec_esno     (),
      .sch_rec_timing   (),
      .sch_rec_freq     (),
      .sch_rec_iters    (),
      .sch_rec_synd_ok  (),
      .sch_rec_crc_ok   (),
      .sch_rec_clocks   (),
      .sch_rec_bytes    ()
  );

  // DECODER AND QUEUES
  // A codeword of VNO u takes 1 to C(u) clocks. A queue that is not empty stays so until
  // it is popped, and any queue can fill at any time.
  wire dec_take = sch_dec_valid;
  reg [DBD_VNO_W-1:0] dispatch_vno;

  always @(posedge clk) begin
    if (!rst_n) begin
      decoding <= 1'b0;
      decode_age <= 2'd0;
    end else begin
      decode_age <= decoding ? decode_age + 2'd1 : 2'd0;
      if (dec_take) decoding <= 1'b1;
      if (ldpc_done_valid) decoding <= 1'b0;
    end
    if (pop_valid) dispatch_vno <= pop_vno;
    if (dec_take) begin
      decode_vno <= dispatch_vno;
      decode_clocks <= clocks_pick;
    end
  end

  always @(posedge clk) begin
    if (dec_take) begin
      assume ((clocks_pick >= 2'd1) && (clocks_pick <= cost_pick[dispatch_vno*2+:2]));
    end
    if (rst_n && $past(rst_n)) begin
      for (u = 0; u < NV; u = u + 1) begin
        if ($past(fifo_nonempty[u]) && !$past(pop_valid && (pop_vno == u))) begin
          assume (fifo_nonempty[u]);
        end
      end
    end
  end

  // BOUNDS
  // The other VNOs may use quantum(u) + C(u) decoder clocks in total while the watched VNO
  // waits. In clocks, the watched VNO's own codeword may still be in decode when the wait
  // begins, every decoder clock carries at most one codeword and its gap, and every VNO can
  // be examined once without a dispatch.
  reg [COUNT_W-1:0] others_sum;
  always @(*) begin
    others_sum = {COUNT_W{1'b0}};
    for (u = 0; u < NV; u = u + 1) begin
      if (u != watch) begin
        others_sum = others_sum + quantum_pick[u*2+:2] + cost_pick[u*2+:2];
      end
    end
  end

  wire [COUNT_W-1:0] clock_bound = (others_sum + cost_pick[watch*2+:2]) * (GAP + 1) + NV + GAP;

  // WAIT OF THE WATCHED VNO
  wire watch_eligible = vno_en[watch] && fifo_nonempty[watch] && out_ring_avail[watch];
  wire watch_pop = pop_valid && (pop_vno == watch);
  reg [COUNT_W-1:0] wait_clocks;
  reg [COUNT_W-1:0] wait_decoder;

  always @(posedge clk) begin
    if (!rst_n || !watch_eligible || watch_pop) begin
      wait_clocks  <= {COUNT_W{1'b0}};
      wait_decoder <= {COUNT_W{1'b0}};
    end else begin
      if (wait_clocks != {COUNT_W{1'b1}}) wait_clocks <= wait_clocks + 1'b1;
      if (decoding && (decode_vno != watch) && (wait_decoder != {COUNT_W{1'b1}})) begin
        wait_decoder <= wait_decoder + 1'b1;
      end
    end
  end

  // A deficit stays above -C(u) and at most quantum(u), and only the VNO in its visit holds
  // a positive one, so a visit never skips an eligible VNO. The induction needs these and the
  // agreement of the scheduler state with the decoder.
  wire [SCH_DRR_W-1:0] drr_state = u_dut.drr_state;
  wire [SCH_REC_W-1:0] rec_state = u_dut.rec_state;
  wire [DBD_VNO_W-1:0] round_vno = u_dut.round_vno;
  wire visit_fresh = u_dut.visit_fresh;

  generate
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_deficit
      wire signed [DBD_DEFICIT_W-1:0] deficit = u_dut.deficit[gv];
      always @(posedge clk) begin
        if (rst_n) begin
          a_deficit_range : assert ((deficit > -$signed({1'b0, cost_pick[gv*2+:2]})) &&
                                    (deficit <= $signed({1'b0, quantum_pick[gv*2+:2]})));
          a_deficit_visit : assert ((deficit <= 0) || ((round_vno == gv) && !visit_fresh));
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      a_state_legal : assert (drr_state != 2'd3);
      a_busy_decoding : assert ((drr_state == SCH_DRR_BUSY) == decoding);
      a_dec_valid_disp : assert (!sch_dec_valid || (drr_state == SCH_DRR_DISP));
      a_record_idle : assert ((drr_state == SCH_DRR_SCAN) || (rec_state == SCH_REC_IDLE));
      a_decode_age : assert (!decoding || (decode_age < decode_clocks));
      a_decode_cost :
      assert (!decoding || ((decode_clocks >= 2'd1) && (decode_clocks <= cost_pick[decode_vno*2+:2])));
      a_decode_vno : assert (!decoding || (decode_vno == round_vno));
      a_dispatch_vno : assert ((drr_state != SCH_DRR_DISP) || (dispatch_vno == round_vno));
      a_wait_order : assert (wait_decoder <= wait_clocks);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_wait_decoder : assert (wait_decoder <= others_sum);
      a_wait_clocks : assert (wait_clocks <= clock_bound);
    end
  end

`ifdef REACH
  // The reach task expects this check to fail, which shows a trace in which the watched VNO waits
  // while the decoder serves another VNO, so the wait bounds above are not met only vacuously.
  always @(posedge clk) begin
    if (rst_n) r_waits_for_others : assert (wait_decoder == {COUNT_W{1'b0}});
  end
`endif

endmodule
