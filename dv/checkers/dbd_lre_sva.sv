// Handshake, queue and ordering assertions for dbd_lre.
module dbd_lre_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       det_sym_valid,
    input logic [2:0] det_sym_car,
    input logic [1:0] det_sym_kind,
    input logic       det_sym_last,
    input logic       lre_pre_cred,
    input logic       lre_est_valid,
    input logic [2:0] lre_est_car,
    input logic       lre_sym_valid,
    input logic [2:0] lre_sym_car,
    input logic [1:0] lre_sym_kind,
    input logic       lre_sym_last,
    input logic [2:0] fill_state,
    input logic [6:0] fill_count,
    input logic       fwd_push,
    input logic       fwd_pop,
    input logic [8:0] fwd_level,
    input logic       replay_valid,
    input logic       fwd_valid,
    input logic [2:0] send_state,
    input logic       replay_active,
    input logic       replay_start,
    input logic       engine_start,
    input logic       engine_busy
);

  `include "dbd_defs.vh"
  `include "dbd_lre_defs.vh"

  localparam BUF_FREE = 3'd0;
  localparam BUF_FILL = 3'd1;
  localparam BUF_SENDQ = 3'd4;
  localparam EST_TO_PRE = 6;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // INPUT PROTOCOL
  a_pre_run_contiguous :
  assert property (
      det_sym_valid && det_sym_kind == DBD_KIND_PRE && !det_sym_last
      |=> det_sym_valid && det_sym_kind == DBD_KIND_PRE && det_sym_car == $past(
      det_sym_car
  ));

  a_pre_has_buffer :
  assert property (
      det_sym_valid && det_sym_kind == DBD_KIND_PRE |-> fill_state == BUF_FREE || fill_state == BUF_FILL);

  a_pre_length_max :
  assert property (det_sym_valid && det_sym_kind == DBD_KIND_PRE |-> fill_count < 7'd96);

  a_pre_length_legal :
  assert property (
      det_sym_valid && det_sym_kind == DBD_KIND_PRE && det_sym_last
      |-> fill_count >= 7'd31 && fill_count[0]);

  // FORWARD QUEUE
  a_queue_no_overflow :
  assert property (fwd_push && !fwd_pop |-> fwd_level < LRE_FWD_DEPTH);

  // Only replay clocks hold the queue, and each preamble's replay is paid for by its own run,
  // during which det sends nothing else. Two buffers give the peak.
  a_queue_peak :
  assert property (fwd_level <= LRE_FWD_PEAK);
  a_queue_no_underflow :
  assert property (fwd_pop |-> fwd_level != 0);
  a_merge_exclusive :
  assert property (!(replay_valid && fwd_valid));

  // REPLAY WAIT
  // A ready replay waits only for the symbols queued ahead of its run, one clock each.
  int replay_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_wait <= 0;
    end else if (send_state == BUF_SENDQ && !replay_active && !replay_start) begin
      replay_wait <= replay_wait + 1;
    end else begin
      replay_wait <= 0;
    end
  end

  a_replay_wait_bound :
  assert property (replay_wait <= LRE_FWD_PEAK);

  c_replay_waits :
  cover property (send_state == BUF_SENDQ && !replay_active && !replay_start);

  // ENGINE
  a_engine_start_idle :
  assert property (engine_start |-> !engine_busy);

  // OUTPUT ORDER
  a_est_then_pre :
  assert property (
      lre_est_valid |-> ##EST_TO_PRE lre_sym_valid && lre_sym_kind == DBD_KIND_PRE
      && lre_sym_car == $past(
      lre_est_car, EST_TO_PRE
  ));

  a_out_pre_contiguous :
  assert property (
      lre_sym_valid && lre_sym_kind == DBD_KIND_PRE && !lre_sym_last
      |=> lre_sym_valid && lre_sym_kind == DBD_KIND_PRE && lre_sym_car == $past(
      lre_sym_car
  ));

  a_known_controls :
  assert property (!$isunknown({lre_pre_cred, lre_est_valid, lre_sym_valid}));

  // CREDITS
  int credits_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_out <= 0;
    end else begin
      credits_out <= credits_out
          + ((det_sym_valid && det_sym_kind == DBD_KIND_PRE && det_sym_last) ? 1 : 0)
          - (lre_pre_cred ? 1 : 0);
    end
  end

  a_credit_bound :
  assert property (credits_out >= 0 && credits_out <= 2);

  c_replay_meets_queue :
  cover property (replay_valid && fwd_level != 0);
  c_queue_past_half :
  cover property (fwd_level > LRE_FWD_DEPTH / 2);

endmodule

bind dbd_lre dbd_lre_sva u_dbd_lre_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .det_sym_valid(det_sym_valid),
    .det_sym_car  (det_sym_car),
    .det_sym_kind (det_sym_kind),
    .det_sym_last (det_sym_last),
    .lre_pre_cred (lre_pre_cred),
    .lre_est_valid(lre_est_valid),
    .lre_est_car  (lre_est_car),
    .lre_sym_valid(lre_sym_valid),
    .lre_sym_car  (lre_sym_car),
    .lre_sym_kind (lre_sym_kind),
    .lre_sym_last (lre_sym_last),
    .fill_state   (u_buf.buf_state[u_buf.fill_sel]),
    .fill_count   (u_buf.fill_count),
    .fwd_push     (u_buf.fwd_push),
    .fwd_pop      (u_buf.fwd_pop),
    .fwd_level    (u_buf.fwd_level),
    .replay_valid (u_buf.replay_valid),
    .fwd_valid    (u_buf.fwd_valid),
    .send_state   (u_buf.buf_state[u_buf.send_sel]),
    .replay_active(u_buf.replay_active),
    .replay_start (u_buf.replay_start),
    .engine_start (engine_start),
    .engine_busy  (engine_busy)
);
