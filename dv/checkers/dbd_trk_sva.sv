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

module dbd_trk_rd_req_sva (
    input logic clk,
    input logic rst_n,
    input logic request,
    input logic request_hdr,
    input logic [2:0] request_car,
    input logic request_none,
    input logic [25:0] pre_mag,
    input logic [43:0] pre_power,
    input logic [29:0] pre_energy,
    input logic [6:0] pre_count,
    input logic [16:0] pre_mc,
    input logic [28:0] hdr_e_total,
    input logic [351:0] burst_qsum,
    input logic [255:0] burst_psum,
    input logic [71:0] burst_nsum,
    input logic [55:0] burst_ksum,
    input logic est_late_hdr,
    input logic [2:0] est_late_car,
    input logic [26:0] est_late_msum,
    input logic [43:0] est_late_qsum,
    input logic [31:0] est_late_psum,
    input logic [8:0] est_late_nsum,
    input logic [6:0] est_late_ksum,
    input logic [31:0] hdr_psum,
    input logic [8:0] hdr_nsum,
    input logic [16:0] hdr_mc
);

  // Clocks from a request to its CORDIC result in dbd_trk_est, and to its burst state load
  localparam int FETCH = 16;
  localparam int LOAD = 29;

  typedef struct packed {
    logic valid;
    logic hdr;
    logic none;
    logic [2:0] car;
    logic [26:0] msum;
    logic [43:0] qsum;
    logic [31:0] psum;
    logic [8:0] nsum;
    logic [6:0] ksum;
    logic [16:0] mc;
  } request_t;

  // REQUEST TERMS AS ISSUED
  request_t issued;
  request_t pipe[0:LOAD];

  always_comb begin
    issued.valid = request;
    issued.hdr   = request_hdr;
    issued.none  = request_none && !request_hdr;
    issued.car   = request_car;
    issued.mc    = pre_mc;
    if (request_hdr) begin
      issued.msum = {1'b0, pre_mag};
      issued.qsum = pre_power;
      issued.psum = {2'b00, pre_energy} + {3'b000, hdr_e_total};
      issued.nsum = {2'b00, pre_count} + 9'd32;
      issued.ksum = 7'd2;
    end else begin
      issued.msum = 27'd0;
      issued.qsum = burst_qsum[request_car*44+:44];
      issued.psum = burst_psum[request_car*32+:32];
      issued.nsum = burst_nsum[request_car*9+:9];
      issued.ksum = burst_ksum[request_car*7+:7];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k <= LOAD; k++) pipe[k] <= '0;
    end else begin
      pipe[0] <= issued;
      for (int k = 1; k <= LOAD; k++) pipe[k] <= pipe[k-1];
    end
  end

  // SUMS AT THE CORDIC OUTPUT
  request_t fetched;
  request_t loaded;

  assign fetched = pipe[FETCH];
  assign loaded  = pipe[LOAD];

  a_fetch_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetched.valid |-> (est_late_hdr == fetched.hdr) && (est_late_car == fetched.car))
  else $error("estimate sums fetched for another request");

  // A burst estimate of a burst without header estimate reports no Es/N0, so its sums are free.
  a_fetch_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetched.valid && !fetched.none |-> (est_late_msum == fetched.msum) &&
      (est_late_qsum == fetched.qsum) && (est_late_psum == fetched.psum) &&
      (est_late_nsum == fetched.nsum) && (est_late_ksum == fetched.ksum))
  else $error("estimate sums changed between the request and the CORDIC output");

  a_header_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
    loaded.valid && loaded.hdr |-> (hdr_psum == loaded.psum) && (hdr_nsum == loaded.nsum) &&
      (hdr_mc == loaded.mc))
  else $error("header request sums changed before the burst state load");

  // HEADER REQUEST SPACING
  // The header sums and the held results of dbd_trk_est are single registers.
  int since_header;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_header <= 1000;
    end else if (request && request_hdr) begin
      since_header <= 1;
    end else if (since_header < 1000) begin
      since_header <= since_header + 1;
    end
  end

  a_header_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) request && request_hdr |-> since_header > LOAD)
  else $error("header request less than 30 clocks after the previous one");

  c_burst_estimate :
  cover property (@(posedge clk) disable iff (!rst_n) fetched.valid && !fetched.hdr && !fetched.none);

endmodule

bind dbd_trk_rd_req dbd_trk_rd_req_sva u_req_sva (
    .clk(clk),
    .rst_n(rst_n),
    .request(finish_q[4]),
    .request_hdr(finish_hdr),
    .request_car(finish_at),
    .request_none(finish_none[4]),
    .pre_mag(finish_pre_mag),
    .pre_power(finish_pre_power),
    .pre_energy(finish_pre_energy),
    .pre_count(finish_pre_count),
    .pre_mc(finish_mc),
    .hdr_e_total(hdr_e_total),
    .burst_qsum(burst_qsum),
    .burst_psum(burst_psum),
    .burst_nsum(burst_nsum),
    .burst_ksum(burst_ksum),
    .est_late_hdr(est_late_hdr),
    .est_late_car(est_late_car),
    .est_late_msum(est_late_msum),
    .est_late_qsum(est_late_qsum),
    .est_late_psum(est_late_psum),
    .est_late_nsum(est_late_nsum),
    .est_late_ksum(est_late_ksum),
    .hdr_psum(hdr_psum),
    .hdr_nsum(hdr_nsum),
    .hdr_mc(hdr_mc)
);

module dbd_trk_est_sva (
    input logic clk,
    input logic rst_n,
    input logic [15:0] cordic_phase,
    input logic [43:0] power_sum,
    input logic est_out_valid,
    input logic est_out_hdr,
    input logic [15:0] est_out_phase,
    input logic [43:0] est_out_qsum
);

  // HEADER RESULTS HELD TO THE OUTPUT
  // The phase leaves the CORDIC 13 clocks and the power sum 9 clocks before the estimate.
  logic [15:0] phase_q[1:13];
  logic [43:0] power_q[5:13];

  always_ff @(posedge clk) begin
    phase_q[1] <= cordic_phase;
    for (int k = 2; k <= 13; k++) phase_q[k] <= phase_q[k-1];
    power_q[5] <= power_sum;
    for (int k = 6; k <= 13; k++) power_q[k] <= power_q[k-1];
  end

  a_header_results :
  assert property (@(posedge clk) disable iff (!rst_n)
    est_out_valid && est_out_hdr |-> (est_out_phase == phase_q[13]) && (est_out_qsum == power_q[13]))
  else $error("header phase or power sum replaced before the estimate left");

endmodule

bind dbd_trk_est dbd_trk_est_sva u_est_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cordic_phase(cordic_phase),
    .power_sum(qsum_q[4]),
    .est_out_valid(est_out_valid),
    .est_out_hdr(est_out_hdr),
    .est_out_phase(est_out_phase),
    .est_out_qsum(est_out_qsum)
);
