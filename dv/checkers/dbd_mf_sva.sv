module dbd_mf_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] ddc_mf_valid,
    input logic [  7:0] cfg_car_en,
    input logic [255:0] cfg_car_mfstep,
    input logic         cfg_mf_valid,
    input logic         mf_cfg_ready,
    input logic         mf_cfg_err,
    input logic         mf_valid,
    input logic [  2:0] mf_car,
    input logic         mf_sf,
    input logic [  7:0] mf_ovf,
    input logic         due,
    input logic [  2:0] slot_car,
    input logic [  1:0] need,
    input logic         high_valid,
    input logic [  3:0] high_index,
    input logic [  3:0] phase_index
);

  // CONFIGURATION PORT
  a_ready_answers :
  assert property (@(posedge clk) disable iff (!rst_n) mf_cfg_ready |-> $past(cfg_mf_valid));

  a_ready_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) mf_cfg_ready |=> !mf_cfg_ready);

  a_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) (cfg_mf_valid && !mf_cfg_ready) |=> mf_cfg_ready);

  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) mf_cfg_err && !mf_cfg_ready |-> $stable(
      mf_cfg_err
  ));

  // OUTPUT STREAM
  logic [7:0] en_prev;
  always_ff @(posedge clk) en_prev <= cfg_car_en;

  a_disabled_silent :
  assert property (@(posedge clk) disable iff (!rst_n) mf_valid |-> cfg_car_en[mf_car] || en_prev[mf_car]);

  a_mark_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mf_sf |-> mf_valid);

  // SLOT DECISION
  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n) due |-> need == 2'd1 || need == 2'd2);

  // A phase word is read only after the high half of its last step has been written.
  a_phase_landed :
  assert property (@(posedge clk) disable iff (!rst_n) due |-> !(high_valid && high_index == phase_index));

  c_two_samples :
  cover property (@(posedge clk) disable iff (!rst_n) due && need == 2'd2);

  genvar c;
  generate
    for (c = 0; c < 8; c++) begin : g_car
      a_ovf_enabled :
      assert property (@(posedge clk) disable iff (!rst_n) mf_ovf[c] |-> $past(
          cfg_car_en[c] && ddc_mf_valid[c]
      ));

      // A step outside 1.0 to 2.0 is clamped, and a_step_range still holds.
      c_step_clamped :
      cover property (@(posedge clk) disable iff (!rst_n)
          cfg_car_en[c] && (cfg_car_mfstep[c*32+:32] < 32'h4000_0000 || cfg_car_mfstep[c*32+:32] > 32'h8000_0000));

      c_overflow :
      cover property (@(posedge clk) disable iff (!rst_n) mf_ovf[c]);
    end
  endgenerate

endmodule

module dbd_mf_fifo_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       car_en,
    input logic       in_valid,
    input logic [1:0] pop,
    input logic [4:0] count,
    input logic       full,
    input logic       overflow,
    input logic       in_mark,
    input logic       held_mark,
    input logic       write,
    input logic       write_mark
);

  a_pop_available :
  assert property (@(posedge clk) disable iff (!rst_n) car_en |-> {3'd0, pop} <= count);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= 5'd16);

  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) (car_en && in_valid && full) |=> overflow || !car_en);

  a_no_silent_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (car_en && in_valid && !full) |=> count == $past(
      count
  ) + 5'd1 - {3'd0, $past(
      pop
  )} || !car_en);

  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) !car_en |=> count == 5'd0);

  // MARK ON OVERFLOW
  a_mark_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (car_en && in_valid && full && in_mark) |=> held_mark || !car_en);

  a_mark_written :
  assert property (@(posedge clk) disable iff (!rst_n) (write && held_mark) |-> write_mark);

  a_mark_released :
  assert property (@(posedge clk) disable iff (!rst_n) write |=> !held_mark);

  c_mark_held :
  cover property (@(posedge clk) disable iff (!rst_n) write && held_mark);

endmodule

bind dbd_mf_ctl dbd_mf_sva u_dbd_mf_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ddc_mf_valid  (ddc_mf_valid),
    .cfg_car_en    (cfg_car_en),
    .cfg_car_mfstep(cfg_car_mfstep),
    .cfg_mf_valid  (cfg_mf_valid),
    .mf_cfg_ready  (mf_cfg_ready),
    .mf_cfg_err    (mf_cfg_err),
    .mf_valid      (mf_valid),
    .mf_car        (mf_car),
    .mf_sf         (mf_sf),
    .mf_ovf        (mf_ovf),
    .due           (due),
    .slot_car      (slot_car),
    .need          (need),
    .high_valid    (high_valid),
    .high_index    (high_index),
    .phase_index   (phase_index)
);

bind dbd_mf_fifo dbd_mf_fifo_sva u_dbd_mf_fifo_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .car_en    (car_en),
    .in_valid  (in_valid),
    .pop       (pop),
    .count     (count),
    .full      (full),
    .overflow  (overflow),
    .in_mark   (in_mark),
    .held_mark (held_mark),
    .write     (write),
    .write_mark(write_mark)
);
