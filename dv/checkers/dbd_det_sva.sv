// Queue, credit, stream and event invariants of dbd_det.
module dbd_det_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         btp_win_valid,
    input logic         det_evt0_valid,
    input logic [ 23:0] queue_count,
    input logic         det_sym_valid,
    input logic [  2:0] det_sym_car,
    input logic [  1:0] det_sym_kind,
    input logic         det_sym_last,
    input logic         det_bst_valid,
    input logic [  2:0] det_bst_car,
    input logic [  6:0] det_bst_l0,
    input logic [  7:0] hdr_free,
    input logic         lre_pre_cred,
    input logic         trk_cred_valid,
    input logic [  2:0] trk_cred_car,
    input logic         cfg_det_valid,
    input logic         det_cfg_ready,
    input logic [ 95:0] cfg_car_rsize,
    input logic [  7:0] cfg_car_en,
    input logic [239:0] buf_nw,
    input logic [  7:0] buf_filled,
    input logic [ 31:0] mark_valid,
    input logic [ 31:0] mark_missed,
    input logic         ddc_sf_pulse,
    input logic [  1:0] ddc_sfn,
    input logic         mf_valid,
    input logic         mf_sf,
    input logic [  2:0] mf_car,
    input logic         wr_busy,
    input logic         fill_req,
    input logic         fill_gnt,
    input logic         fill_ovr,
    input logic [  2:0] fill_car,
    input logic [ 29:0] fill_word,
    input logic         acq_req,
    input logic         acq_gnt,
    input logic         acq_ovr,
    input logic         acq_take,
    input logic [  2:0] acq_car,
    input logic [ 29:0] acq_word,
    input logic         acq_start,
    input logic [  2:0] acq_pick,
    input logic         acq_after_reads,
    input logic         slot_write,
    input logic [  2:0] slot_car,
    input logic [  7:0] end_valid,
    input logic         iss_valid,
    input logic [  2:0] iss_car,
    input logic [  1:0] iss_op,
    input logic         iss_loop,
    input logic         loop_clear_valid,
    input logic [  2:0] loop_clear_car,
    input logic         ring_write,
    input logic [  2:0] ring_car
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  localparam TRK_CREDITS = 136;
  localparam PRE_CREDITS = 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // WINDOWS AND QUEUES
  a_window_event :
  assert property (btp_win_valid |=> det_evt0_valid);
  a_event_needs_window :
  assert property (det_evt0_valid |-> $past(btp_win_valid));

  genvar g;
  generate
    for (g = 0; g < 8; g++) begin : g_queue
      a_queue_bound :
      assert property (queue_count[3*g+:3] <= 3'd4);
    end
  endgenerate

  // CREDITS AND BURSTS
  int trk_credit[8];
  int pre_credit;
  bit open_burst[8];
  bit context_sent[8];
  int hdr_count[8];
  int burst_l0[8];
  int pre_count;
  logic pre_run;
  logic [2:0] pre_car;

  wire sym_spends = det_sym_valid && det_sym_kind != DBD_KIND_PRE;
  wire run_start = det_sym_valid && det_sym_kind == DBD_KIND_PRE && !pre_run;
  wire [31:0] pre_length = run_start ? 1 : pre_count + 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_credit <= PRE_CREDITS;
      pre_run    <= 1'b0;
      pre_car    <= '0;
      pre_count  <= 0;
      for (int c = 0; c < 8; c++) begin
        trk_credit[c]   <= TRK_CREDITS;
        open_burst[c]   <= 1'b0;
        context_sent[c] <= 1'b0;
        hdr_count[c]    <= 0;
        burst_l0[c]     <= 0;
      end
    end else begin
      pre_credit <= pre_credit + int'(lre_pre_cred) - int'(run_start);
      if (det_sym_valid && det_sym_kind == DBD_KIND_PRE) begin
        pre_run <= !det_sym_last;
        pre_car <= det_sym_car;
        pre_count <= pre_length;
      end
      for (int c = 0; c < 8; c++) begin
        trk_credit[c] <= trk_credit[c] + int'(trk_cred_valid && trk_cred_car == c)
                       - int'(sym_spends && det_sym_car == c);
      end
      if (det_bst_valid) begin
        context_sent[det_bst_car] <= 1'b1;
        burst_l0[det_bst_car]     <= int'(det_bst_l0);
      end
      if (run_start) begin
        open_burst[det_sym_car]   <= 1'b1;
        context_sent[det_sym_car] <= 1'b0;
        hdr_count[det_sym_car]    <= 0;
      end
      if (det_sym_valid && det_sym_kind == DBD_KIND_HDR)
        hdr_count[det_sym_car] <= hdr_count[det_sym_car] + 1;
      if (det_sym_valid && det_sym_kind == DBD_KIND_END) open_burst[det_sym_car] <= 1'b0;
    end
  end

  a_pre_credit :
  assert property (pre_credit >= 0 && pre_credit <= PRE_CREDITS);
  a_trk_credit :
  assert property (sym_spends |-> trk_credit[det_sym_car] > 0);
  a_bst_when_free :
  assert property (det_bst_valid |-> hdr_free[det_bst_car]);
  a_bst_between_bursts :
  assert property (det_bst_valid |-> !open_burst[det_bst_car] && !context_sent[det_bst_car]);
  a_pre_after_context :
  assert property (run_start |-> context_sent[det_sym_car]);
  a_pre_contiguous :
  assert property (det_sym_valid && det_sym_kind == DBD_KIND_PRE && !det_sym_last
                   |=> det_sym_valid && det_sym_kind == DBD_KIND_PRE && det_sym_car == $past(
      det_sym_car
  ));
  a_one_end_per_burst :
  assert property (det_sym_valid && det_sym_kind == DBD_KIND_END |-> open_burst[det_sym_car] && det_sym_last);
  a_no_second_preamble :
  assert property (run_start |-> !open_burst[det_sym_car]);
  a_symbols_inside_burst :
  assert property (det_sym_valid && det_sym_kind != DBD_KIND_PRE |-> open_burst[det_sym_car]);
  a_header_length :
  assert property (det_sym_valid && det_sym_kind == DBD_KIND_HDR |-> det_sym_last == (hdr_count[det_sym_car] == 31));
  // L0 of the burst context, whatever the carrier fields hold by now
  a_preamble_length :
  assert property (det_sym_valid && det_sym_kind == DBD_KIND_PRE
                   |-> det_sym_last == (pre_length == burst_l0[det_sym_car]));

  // DETECTIONS OF ONE EPOCH
  // A detection is written into the burst slot and E(c) only when the carrier stayed enabled from
  // the pick of its window to the clock before the result. A disable in the clock of the result
  // is left to the burst slot.
  logic [2:0] win_car;
  logic       win_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_car <= '0;
      win_cut <= 1'b0;
    end else if (acq_start) begin
      win_car <= acq_pick;
      win_cut <= !cfg_car_en[acq_pick];
    end else if (!cfg_car_en[win_car]) begin
      win_cut <= 1'b1;
    end
  end

  a_slot_of_one_epoch :
  assert property (slot_write |-> slot_car == win_car && !$past(win_cut));

  // SAMPLE BUFFER READS
  // Word indices wrap at 2^30, so a granted word is checked by its distance behind nw. The buffer
  // checks a read in the clock of its request and answers in the next clock, so a grant is
  // checked against the request and buffer state of the clock before. A refill owns the port in
  // a clock without a write, and the engine in a clock without a write or a refill request.
  wire        fill_read = fill_req && !wr_busy;
  wire        acq_read = acq_req && !wr_busy && !fill_req;
  wire [ 2:0] rd_car = fill_read ? fill_car : acq_car;
  wire [29:0] rd_word = fill_read ? fill_word : acq_word;
  wire [29:0] rd_dist = buf_nw[rd_car*30+:30] - rd_word;
  wire [29:0] rd_size = {18'd0, cfg_car_rsize[rd_car*12+:12]};
  wire        rd_in_region = rd_dist != 30'd0 && rd_dist <= rd_size;
  wire        rd_written = buf_filled[rd_car] || !rd_word[29];

  a_read_distance :
  assert property (fill_gnt || acq_gnt |-> $past(rd_in_region));
  a_read_before_first :
  assert property (fill_gnt || acq_gnt |-> $past(rd_written));
  a_one_read :
  assert property (!(fill_gnt && acq_gnt));
  a_filled_holds :
  assert property (($past(buf_filled) & ~buf_filled & $past(cfg_car_en)) == 8'd0);

  // DISABLED CARRIERS
  generate
    for (g = 0; g < 8; g++) begin : g_disabled
      a_disabled_restarts :
      assert property (!cfg_car_en[g] |=> buf_nw[30*g+:30] == 30'd0 && !buf_filled[g]);
      a_disabled_misses :
      assert property (!cfg_car_en[g] |=> mark_valid[4*g+:4] == 4'd0 && mark_missed[4*g+:4] == 4'hf);
      // the ddc took this strobe's sample while the carrier was still disabled
      a_end_with_detection :
      assert property ($rose(end_valid[g]) |-> slot_write && slot_car == g);
      a_enable_at_strobe_misses :
      assert property (ddc_sf_pulse && cfg_car_en[g] && !$past(cfg_car_en[g]) && !(mf_valid && mf_sf && mf_car == g)
                       |=> mark_missed[4*g+$past(ddc_sfn)]);
    end
  endgenerate
  a_marker_or_missed :
  assert property ((mark_valid & mark_missed) == 32'd0);

  // A refill request is registered, held while the port is written and settled in the first
  // clock without a write, so no carrier is left waiting for a word.
  a_fill_settles :
  assert property (fill_req && !wr_busy |=> fill_gnt || fill_ovr);
  a_fill_held :
  assert property (fill_req && wr_busy |=> fill_req && $stable(fill_car) && $stable(fill_word));
  a_fill_answer :
  assert property (fill_gnt || fill_ovr |-> $past(fill_read));
  // The engine moves to its next word at every read it takes, so the buffer must own the port for
  // it and grant it or find it overwritten, never not yet written.
  a_acq_owner :
  assert property (acq_take == acq_read);
  a_acq_settles :
  assert property (acq_take |=> acq_gnt || acq_ovr);
  a_acq_alone :
  assert property (acq_gnt |-> $past(acq_read));

  // GARDNER LOOP DELAY
  // The step after symbol i reads the loop output of symbol i - 7 from the ring in the clock
  // before the issue of symbol i, so at that issue at most six loop symbols of the carrier may
  // still be on their way to the ring, and the scheduling rule alone leaves no spare clock.
  // The sample window holds a carrier to four. A window word serves at most three of its symbols
  // (a step is at least 1.5 samples) 2 clocks apart, and the refill puts at least 6 clocks between
  // the last symbol of a word and the first of the next, so the 13 clocks before an issue hold at
  // most four.
  localparam LOOP_DEPTH = 4;

  int loop_issued[8];
  int loop_written[8];
  int loop_seen[8];
  int loop_depth_max;  // deepest seen at an issue, read by the unit testbench

  wire iss_compute = iss_valid && (iss_op == DET_OP_KEEP || iss_op == DET_OP_COMPUTE);
  wire signed [31:0] loop_depth = loop_issued[iss_car] - loop_seen[iss_car];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_depth_max <= 0;
      for (int c = 0; c < 8; c++) begin
        loop_issued[c]  <= 0;
        loop_written[c] <= 0;
        loop_seen[c]    <= 0;
      end
    end else begin
      if (iss_compute && loop_depth > loop_depth_max) loop_depth_max <= loop_depth;
      for (int c = 0; c < 8; c++) begin
        loop_seen[c] <= loop_written[c];
        if (loop_clear_valid && loop_clear_car == c) begin
          loop_issued[c]  <= 0;
          loop_written[c] <= 0;
          loop_seen[c]    <= 0;
        end else begin
          loop_issued[c]  <= loop_issued[c] + int'(iss_valid && iss_loop && iss_car == c);
          loop_written[c] <= loop_written[c] + int'(ring_write && ring_car == c);
        end
      end
    end
  end

  a_loop_in_time :
  assert property (iss_compute |-> loop_depth <= LOOP_DEPTH);

  // CONFIGURATION BUS
  a_cfg_answer :
  assert property ($rose(cfg_det_valid) |=> det_cfg_ready);
  a_cfg_ready_pulse :
  assert property (det_cfg_ready |=> !det_cfg_ready);

  // COVERAGE
  c_end_abort :
  cover property (det_sym_valid && det_sym_kind == DBD_KIND_END && det_sym_last);
  // a full window queue on any carrier, not only carrier 0's
  logic any_queue_full;
  always_comb begin
    any_queue_full = 1'b0;
    for (int q = 0; q < 8; q++) if (queue_count[3*q+:3] == 3'd4) any_queue_full = 1'b1;
  end
  c_full_queue :
  cover property (any_queue_full);
  c_fill_before_first :
  cover property (fill_req && fill_word[29] && !buf_filled[fill_car]);
  c_loop_depth_max :
  cover property (iss_compute && loop_depth == LOOP_DEPTH);
  c_disable_after_reads :
  cover property (acq_after_reads && !cfg_car_en[win_car]);

endmodule

bind dbd_det dbd_det_sva u_det_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .btp_win_valid   (btp_win_valid),
    .det_evt0_valid  (det_evt0_valid),
    .queue_count     (queue_count),
    .det_sym_valid   (det_sym_valid),
    .det_sym_car     (det_sym_car),
    .det_sym_kind    (det_sym_kind),
    .det_sym_last    (det_sym_last),
    .det_bst_valid   (det_bst_valid),
    .det_bst_car     (det_bst_car),
    .det_bst_l0      (det_bst_l0),
    .hdr_free        (hdr_free),
    .lre_pre_cred    (lre_pre_cred),
    .trk_cred_valid  (trk_cred_valid),
    .trk_cred_car    (trk_cred_car),
    .cfg_det_valid   (cfg_det_valid),
    .det_cfg_ready   (det_cfg_ready),
    .cfg_car_rsize   (cfg_car_rsize),
    .cfg_car_en      (cfg_car_en),
    .buf_nw          (buf_nw),
    .buf_filled      (buf_filled),
    .mark_valid      (mark_valid),
    .mark_missed     (mark_missed),
    .ddc_sf_pulse    (ddc_sf_pulse),
    .ddc_sfn         (ddc_sfn),
    .mf_valid        (mf_valid),
    .mf_sf           (mf_sf),
    .mf_car          (mf_car),
    .wr_busy         (wr_busy),
    .fill_req        (fill_req),
    .fill_gnt        (fill_gnt),
    .fill_ovr        (fill_ovr),
    .fill_car        (fill_car),
    .fill_word       (fill_word),
    .acq_req         (acq_req),
    .acq_gnt         (acq_gnt),
    .acq_ovr         (acq_ovr),
    .acq_take        (u_acq.acq_take),
    .acq_car         (acq_car),
    .acq_word        (acq_word),
    .acq_start       (u_acq.start_window),
    .acq_pick        (u_acq.pick),
    .acq_after_reads (u_acq.state == u_acq.ST_WAIT || u_acq.state == u_acq.ST_FRAC
                      || u_acq.state == u_acq.ST_DIV || (u_acq.state == u_acq.ST_RESULT && u_acq.evt_read)),
    .slot_write      (slot_write),
    .slot_car        (slot_car),
    .end_valid       (u_acq.last_end_valid),
    .iss_valid       (iss_valid),
    .iss_car         (iss_car),
    .iss_op          (iss_op),
    .iss_loop        (iss_loop),
    .loop_clear_valid(loop_clear_valid),
    .loop_clear_car  (loop_clear_car),
    .ring_write      (u_gardner.g7_valid && !u_gardner.g7_kill),
    .ring_car        (u_gardner.g7_car)
);

// PIPELINE VALIDS
// A stage valid is asserted only in the clock after the valid of the stage before it.
module dbd_det_corr_sva #(
    parameter STAGES = 14
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              in_valid,
    input logic              r_valid,
    input logic [STAGES-1:0] valid_pipe,
    input logic              out_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STAGE ORDER
  a_input_stage :
  assert property (r_valid |-> $past(in_valid));
  a_first_stage :
  assert property (valid_pipe[0] |-> $past(r_valid));
  a_output_stage :
  assert property (out_valid |-> $past(valid_pipe[STAGES-1]));

  // A new window finds the pipeline empty, which the drain clocks of the engine must ensure.
  a_empty_at_clear :
  assert property (clear |-> valid_pipe == '0 && !r_valid);

  genvar s;
  generate
    for (s = 1; s < STAGES; s++) begin : g_stage
      a_stage :
      assert property (valid_pipe[s] |-> $past(valid_pipe[s-1]));
    end
  endgenerate

endmodule

bind dbd_det_corr dbd_det_corr_sva #(
    .STAGES(STAGES)
) u_corr_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .in_valid  (in_valid),
    .r_valid   (r_valid),
    .valid_pipe(valid_pipe),
    .out_valid (out_valid)
);

module dbd_det_interp_sva (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic s_valid,
    input logic m_valid,
    input logic a_valid,
    input logic b_valid,
    input logic out_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STAGE ORDER
  a_coef_stage :
  assert property (s_valid |-> $past(in_valid));
  a_partial_stage :
  assert property (m_valid |-> $past(s_valid));
  a_product_stage :
  assert property (a_valid |-> $past(m_valid));
  a_sum_stage :
  assert property (b_valid |-> $past(a_valid));
  a_output_stage :
  assert property (out_valid |-> $past(b_valid));

endmodule

bind dbd_det_interp dbd_det_interp_sva u_interp_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .s_valid  (s_valid),
    .m_valid  (m_valid),
    .a_valid  (a_valid),
    .b_valid  (b_valid),
    .out_valid(out_valid)
);

module dbd_det_sym_sva #(
    parameter DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             iss_valid,
    input logic [DEPTH-1:0] side_valid,
    input logic             det_sym_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STAGE ORDER
  a_first_stage :
  assert property (side_valid[0] |-> $past(iss_valid));
  a_output_stage :
  assert property (det_sym_valid |-> $past(side_valid[DEPTH-1]));

  genvar s;
  generate
    for (s = 1; s < DEPTH; s++) begin : g_stage
      a_stage :
      assert property (side_valid[s] |-> $past(side_valid[s-1]));
    end
  endgenerate

endmodule

bind dbd_det_sym dbd_det_sym_sva #(
    .DEPTH(DEPTH)
) u_sym_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .iss_valid    (iss_valid),
    .side_valid   (side_valid),
    .det_sym_valid(det_sym_valid)
);

module dbd_det_gardner_sva (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_loop,
    input logic g1_valid,
    input logic g2_valid,
    input logic g3_valid,
    input logic g4_valid,
    input logic g5_valid,
    input logic g6_valid,
    input logic g7_valid
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STAGE ORDER
  a_difference_stage :
  assert property (g1_valid |-> $past(in_valid && in_loop));
  a_partial_stage :
  assert property (g2_valid |-> $past(g1_valid));
  a_product_stage :
  assert property (g3_valid |-> $past(g2_valid));
  a_error_stage :
  assert property (g4_valid |-> $past(g3_valid));
  a_terms_stage :
  assert property (g5_valid |-> $past(g4_valid));
  a_integrator_stage :
  assert property (g6_valid |-> $past(g5_valid));
  a_output_stage :
  assert property (g7_valid |-> $past(g6_valid));

endmodule

bind dbd_det_gardner dbd_det_gardner_sva u_gardner_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .in_loop (in_loop),
    .g1_valid(g1_valid),
    .g2_valid(g2_valid),
    .g3_valid(g3_valid),
    .g4_valid(g4_valid),
    .g5_valid(g5_valid),
    .g6_valid(g6_valid),
    .g7_valid(g7_valid)
);

// POSITION STEP
// The increment of the upper position bits is registered a clock ahead of a step, so a carrier's
// position must not change in the clock before its step.
module dbd_det_ctx_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] step_hot,
    input logic [255:0] pos_int
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STEP AFTER A SETTLED POSITION
  genvar g;
  generate
    for (g = 0; g < 8; g++) begin : g_car
      a_step_after_settled :
      assert property (step_hot[g] |-> $stable(pos_int[32*g+:32]));
    end
  endgenerate

endmodule

bind dbd_det_ctx dbd_det_ctx_sva u_ctx_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .step_hot(step_hot),
    .pos_int (pos_int)
);
