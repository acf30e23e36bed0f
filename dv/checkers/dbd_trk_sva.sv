module dbd_trk_sva (
    input logic clk,
    input logic rst_n,
    input logic lre_sym_valid,
    input logic [2:0] lre_sym_car,
    input logic [1:0] lre_sym_kind,
    input logic hdr_res_valid,
    input logic [2:0] hdr_res_car,
    input logic trk_cred_valid,
    input logic [2:0] trk_cred_car,
    input logic trk_seg_valid,
    input logic [2:0] trk_seg_car,
    input logic trk_seg_first,
    input logic trk_seg_last,
    input logic trk_bend_valid,
    input logic [2:0] trk_bend_car,
    input logic [39:0] unit_count,
    input logic [23:0] result_count
);

  // CREDITS IN FLIGHT
  int in_flight[8];
  logic [7:0] over;
  logic [7:0] under;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 8; c++) in_flight[c] <= 0;
    end else begin
      for (int c = 0; c < 8; c++) begin
        in_flight[c] <= in_flight[c] + ((lre_sym_valid && lre_sym_car == c && lre_sym_kind != 2'd0) ? 1 : 0)
            - ((trk_cred_valid && trk_cred_car == c) ? 1 : 0);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 8; c++) begin
      over[c]  = in_flight[c] > 136;
      under[c] = in_flight[c] < 0;
    end
  end

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) over == 8'd0)
  else $error("more than 136 symbols of one carrier in flight");

  a_credit_source :
  assert property (@(posedge clk) disable iff (!rst_n) under == 8'd0)
  else $error("credit returned for a symbol never sent");

  // QUEUES
  logic [7:0] unit_over;
  logic [7:0] result_over;

  always_comb begin
    for (int c = 0; c < 8; c++) begin
      unit_over[c]   = unit_count[c*5+:5] > 5'd16;
      result_over[c] = result_count[c*3+:3] > 3'd4;
    end
  end

  a_unit_queue :
  assert property (@(posedge clk) disable iff (!rst_n) unit_over == 8'd0)
  else $error("unit queue overflow");

  a_result_queue :
  assert property (@(posedge clk) disable iff (!rst_n) result_over == 8'd0)
  else $error("header result queue overflow");

  // SEGMENTS
  a_seg_length :
  assert property (@(posedge clk) disable iff (!rst_n) trk_seg_valid && trk_seg_first |-> ##63 (trk_seg_valid && trk_seg_last))
  else $error("segment is not 64 consecutive symbols");

  int seg_pos;
  logic [2:0] seg_car;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_pos <= 0;
      seg_car <= 3'd0;
    end else if (trk_seg_valid) begin
      seg_pos <= trk_seg_last ? 0 : seg_pos + 1;
      seg_car <= trk_seg_car;
    end
  end

  a_seg_gapless :
  assert property (@(posedge clk) disable iff (!rst_n) (seg_pos != 0) |-> trk_seg_valid)
  else $error("gap inside a segment");

  a_seg_first :
  assert property (@(posedge clk) disable iff (!rst_n) trk_seg_valid |-> (trk_seg_first == (seg_pos == 0)))
  else $error("first flag out of place");

  a_bend_between :
  assert property (@(posedge clk) disable iff (!rst_n) trk_bend_valid && (seg_pos != 0) |-> (trk_bend_car != seg_car))
  else $error("burst end inside a segment");

endmodule

bind dbd_trk dbd_trk_sva u_trk_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lre_sym_valid(lre_sym_valid),
    .lre_sym_car(lre_sym_car),
    .lre_sym_kind(lre_sym_kind),
    .hdr_res_valid(hdr_res_valid),
    .hdr_res_car(hdr_res_car),
    .trk_cred_valid(trk_cred_valid),
    .trk_cred_car(trk_cred_car),
    .trk_seg_valid(trk_seg_valid),
    .trk_seg_car(trk_seg_car),
    .trk_seg_first(trk_seg_first),
    .trk_seg_last(trk_seg_last),
    .trk_bend_valid(trk_bend_valid),
    .trk_bend_car(trk_bend_car),
    .unit_count(unit_count),
    .result_count(result_count)
);

module dbd_trk_rd_sched_sva (
    input logic clk,
    input logic rst_n,
    input logic dmp_seg_ready,
    input logic seg_start,
    input logic setup_clash
);

  // SEGMENT STARTS
  a_seg_ready :
  assert property (@(posedge clk) disable iff (!rst_n) seg_start |-> dmp_seg_ready)
  else $error("segment started without dmp_seg_ready");

  // dmp relies on this spacing to see the previous segment's buffer taken
  int since_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start <= 1000;
    end else if (seg_start) begin
      since_start <= 1;
    end else if (since_start < 1000) begin
      since_start <= since_start + 1;
    end
  end

  a_seg_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) seg_start |-> since_start >= 68)
  else $error("segment started less than 68 clocks after the previous one");

  a_setup_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !setup_clash)
  else $error("job set up while the previous job still has steps left");

  c_segment :
  cover property (@(posedge clk) disable iff (!rst_n) seg_start);

  c_segment_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) seg_start && (since_start == 68));

endmodule

bind dbd_trk_rd_sched dbd_trk_rd_sched_sva u_sched_sva (
    .clk(clk),
    .rst_n(rst_n),
    .dmp_seg_ready(dmp_seg_ready),
    .seg_start(dispatch && (pick_type == TRK_UNIT_SEG)),
    .setup_clash(setup_valid && busy && !job_done)
);
