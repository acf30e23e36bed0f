// Estimate requests of the tracker reader, one per finished HDR or END job.
module dbd_trk_rd_req (
    clk,
    rst_n,
    job_done,
    job_type,
    job_car,
    job_code,
    job_none,
    job_mc,
    job_pre_mag,
    job_pre_energy,
    job_pre_count,
    hdr_x_total,
    hdr_y_total,
    hdr_e_total,
    burst_qsum,
    burst_psum,
    burst_nsum,
    burst_ksum,
    est_in_valid,
    est_in_hdr,
    est_in_car,
    est_in_x,
    est_in_y,
    est_in_code,
    est_in_none,
    est_late_hdr,
    est_late_car,
    est_late_msum,
    est_late_qsum,
    est_late_psum,
    est_late_nsum,
    est_late_ksum,
    hdr_psum,
    hdr_nsum,
    hdr_mc
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam [TRK_NSUM_W-1:0] NSUM_HDR = DBD_HDR_SYMS;
  localparam [TRK_KSUM_W-1:0] KSUM_HDR = 2;
  localparam SQ_W = 2 * (TRK_MAG_W + 1);
  localparam POWER_PROD_W = SQ_W + TRK_RECIP_W + 1;
  localparam [TRK_PRE_LEAD_W-1:0] LEAD_TOP = TRK_PRE_N_W - 1;
  localparam POWER_SHIFT_W = $clog2(TRK_RECIP_W + TRK_PRE_N_W - 1);
  localparam [POWER_SHIFT_W-1:0] POWER_SHIFT = TRK_RECIP_W - 1;  // RC[64] = 2^17

  input wire clk;
  input wire rst_n;
  input wire job_done;
  input wire [1:0] job_type;
  input wire [DBD_CAR_W-1:0] job_car;
  input wire [DBD_END_W-1:0] job_code;
  input wire job_none;
  input wire [DBD_MC_W-1:0] job_mc;
  input wire [TRK_MAG_W-1:0] job_pre_mag;
  input wire [TRK_PRE_E_W-1:0] job_pre_energy;
  input wire [TRK_PRE_N_W-1:0] job_pre_count;
  input wire [TRK_C_W-1:0] hdr_x_total;
  input wire [TRK_C_W-1:0] hdr_y_total;
  input wire [TRK_HDR_E_W-1:0] hdr_e_total;
  input wire [DBD_NCAR*TRK_QSUM_W-1:0] burst_qsum;
  input wire [DBD_NCAR*TRK_PSUM_W-1:0] burst_psum;
  input wire [DBD_NCAR*TRK_NSUM_W-1:0] burst_nsum;
  input wire [DBD_NCAR*TRK_KSUM_W-1:0] burst_ksum;
  output reg est_in_valid;
  output reg est_in_hdr;
  output reg [DBD_CAR_W-1:0] est_in_car;
  output reg signed [TRK_C_W-1:0] est_in_x;
  output reg signed [TRK_C_W-1:0] est_in_y;
  output reg [DBD_END_W-1:0] est_in_code;
  output reg est_in_none;
  input wire est_late_hdr;
  input wire [DBD_CAR_W-1:0] est_late_car;
  output wire [TRK_MSUM_W-1:0] est_late_msum;
  output wire [TRK_QSUM_W-1:0] est_late_qsum;
  output wire [TRK_PSUM_W-1:0] est_late_psum;
  output wire [TRK_NSUM_W-1:0] est_late_nsum;
  output wire [TRK_KSUM_W-1:0] est_late_ksum;
  output reg [TRK_PSUM_W-1:0] hdr_psum;
  output reg [TRK_NSUM_W-1:0] hdr_nsum;
  output reg [DBD_MC_W-1:0] hdr_mc;

  integer c;

  // BURST TOTALS BY CARRIER
  wire [TRK_QSUM_W-1:0] qsum[0:DBD_NCAR-1];
  wire [TRK_PSUM_W-1:0] psum[0:DBD_NCAR-1];
  wire [TRK_NSUM_W-1:0] nsum[0:DBD_NCAR-1];
  wire [TRK_KSUM_W-1:0] ksum[0:DBD_NCAR-1];

  genvar g;
  generate
    for (g = 0; g < DBD_NCAR; g = g + 1) begin : g_total
      assign qsum[g] = burst_qsum[g*TRK_QSUM_W+:TRK_QSUM_W];
      assign psum[g] = burst_psum[g*TRK_PSUM_W+:TRK_PSUM_W];
      assign nsum[g] = burst_nsum[g*TRK_NSUM_W+:TRK_NSUM_W];
      assign ksum[g] = burst_ksum[g*TRK_KSUM_W+:TRK_KSUM_W];
    end
  endgenerate

  // PREAMBLE BLOCK POWER
  // The chain runs freely on the header job's preamble fields, which hold from the job's first
  // step, so its result has settled long before the job's last step.
  reg [TRK_PRE_LEAD_W-1:0] pre_lead;
  integer b;

  always @(*) begin
    pre_lead = {TRK_PRE_LEAD_W{1'b0}};
    for (b = 1; b < TRK_PRE_N_W; b = b + 1) begin
      if (job_pre_count[b]) begin
        pre_lead = b[TRK_PRE_LEAD_W-1:0];
      end
    end
  end

  wire [TRK_PRE_N_W-1:0] pre_norm = job_pre_count << (LEAD_TOP - pre_lead);
  reg [TRK_RECIP_AW-1:0] recip_index;
  reg [TRK_PRE_LEAD_W-1:0] lead_q[1:4];
  integer stage;
  wire [TRK_RECIP_W-1:0] recip_value;
  reg [TRK_RECIP_W-1:0] recip_q;

  dbd_trk_recip_rom u_recip (
      .index(recip_index),
      .value(recip_value)
  );

  always @(posedge clk) begin
    recip_index <= pre_norm[TRK_RECIP_AW-1:0];
    recip_q <= recip_value;
    lead_q[1] <= pre_lead;
    for (stage = 2; stage <= 4; stage = stage + 1) begin
      lead_q[stage] <= lead_q[stage-1];
    end
  end

  wire signed [SQ_W-1:0] pre_square;
  wire signed [POWER_PROD_W-1:0] pre_product;

  dbd_mult #(
      .A_W(TRK_MAG_W + 1),
      .B_W(TRK_MAG_W + 1)
  ) u_pre_square (
      .clk(clk),
      .a($signed({1'b0, job_pre_mag})),
      .b($signed({1'b0, job_pre_mag})),
      .product(pre_square)
  );

  dbd_mult #(
      .A_W(SQ_W),
      .B_W(TRK_RECIP_W + 1)
  ) u_pre_power (
      .clk(clk),
      .a(pre_square),
      .b($signed({1'b0, recip_q})),
      .product(pre_product)
  );

  wire [POWER_SHIFT_W-1:0] lead_wide = {{(POWER_SHIFT_W - TRK_PRE_LEAD_W) {1'b0}}, lead_q[4]};
  wire [POWER_PROD_W-1:0] pre_shifted = $unsigned(pre_product) >> (POWER_SHIFT + lead_wide);
  reg [TRK_QSUM_W-1:0] pre_power;

  always @(posedge clk) begin
    pre_power <= pre_shifted[TRK_QSUM_W-1:0];
  end

  // A job's request leaves five clocks after its last step, when the header sum is complete.
  // The header fields are kept from that last step, because a following HDR job loads its own
  // one clock later.
  reg [4:0] finish_q;
  reg [1:0] finish_type[0:4];
  reg [DBD_CAR_W-1:0] finish_car[0:4];
  reg [DBD_END_W-1:0] finish_code[0:4];
  reg finish_none[0:4];
  reg [DBD_MC_W-1:0] finish_mc;
  reg [TRK_MAG_W-1:0] finish_pre_mag;
  reg [TRK_QSUM_W-1:0] finish_pre_power;
  reg [TRK_PRE_E_W-1:0] finish_pre_energy;
  reg [TRK_PRE_N_W-1:0] finish_pre_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_q <= 5'd0;
    end else begin
      finish_q <= {finish_q[3:0], job_done && (job_type != TRK_UNIT_SEG)};
    end
  end

  always @(posedge clk) begin
    finish_type[0] <= job_type;
    finish_car[0]  <= job_car;
    finish_code[0] <= job_code;
    finish_none[0] <= job_none;
    for (c = 1; c < 5; c = c + 1) begin
      finish_type[c] <= finish_type[c-1];
      finish_car[c]  <= finish_car[c-1];
      finish_code[c] <= finish_code[c-1];
      finish_none[c] <= finish_none[c-1];
    end
    if (job_done && (job_type == TRK_UNIT_HDR)) begin
      finish_mc         <= job_mc;
      finish_pre_mag    <= job_pre_mag;
      finish_pre_power  <= pre_power;
      finish_pre_energy <= job_pre_energy;
      finish_pre_count  <= job_pre_count;
    end
  end

  // REQUEST
  wire finish_hdr = (finish_type[4] == TRK_UNIT_HDR);
  wire [DBD_CAR_W-1:0] finish_at = finish_car[4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_in_valid <= 1'b0;
    end else begin
      est_in_valid <= finish_q[4];
    end
  end

  always @(posedge clk) begin
    est_in_hdr  <= finish_hdr;
    est_in_car  <= finish_at;
    est_in_code <= finish_code[4];
    est_in_none <= finish_none[4] && !finish_hdr;
    if (finish_hdr) begin
      est_in_x <= $signed(hdr_x_total);
      est_in_y <= $signed(hdr_y_total);
    end else begin
      est_in_x <= {TRK_C_W{1'b0}};
      est_in_y <= {TRK_C_W{1'b0}};
    end
  end

  // HEADER REQUEST SUMS
  // Kept from the request until its estimate has loaded the burst state 29 clocks later. A header
  // job takes 32 steps, so the next header request cannot come sooner.
  always @(posedge clk) begin
    if (finish_q[4] && finish_hdr) begin
      hdr_psum <= {{(TRK_PSUM_W - TRK_PRE_E_W) {1'b0}}, finish_pre_energy} +
          {{(TRK_PSUM_W - TRK_HDR_E_W) {1'b0}}, hdr_e_total};
      hdr_nsum <= {{(TRK_NSUM_W - TRK_PRE_N_W) {1'b0}}, finish_pre_count} + NSUM_HDR;
      hdr_mc <= finish_mc;
    end
  end

  // SUMS FETCHED AT THE CORDIC OUTPUT
  // A header estimate takes the preamble terms, which hold until the next header job ends, and
  // the sums above. A burst estimate takes the carrier's burst sums. No pilot block or header
  // estimate can change them while the END request is in flight, because both wait for the
  // carrier's next header job, and that job starts only after the END is served.
  assign est_late_msum = est_late_hdr ? {{(TRK_MSUM_W - TRK_MAG_W) {1'b0}}, finish_pre_mag} :
      {TRK_MSUM_W{1'b0}};
  assign est_late_qsum = est_late_hdr ? finish_pre_power : qsum[est_late_car];
  assign est_late_psum = est_late_hdr ? hdr_psum : psum[est_late_car];
  assign est_late_nsum = est_late_hdr ? hdr_nsum : nsum[est_late_car];
  assign est_late_ksum = est_late_hdr ? KSUM_HDR : ksum[est_late_car];

endmodule
