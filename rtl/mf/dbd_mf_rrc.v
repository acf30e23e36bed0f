// Shared 33-tap RRC filter with every carrier's delay line in RAM.
module dbd_mf_rrc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 7:0] car_en,
    input  wire        lead_valid,
    input  wire [ 2:0] lead_car,
    input  wire [15:0] y_i,
    input  wire [15:0] y_q,
    input  wire [ 1:0] rolloff,
    output reg  [15:0] out_i,
    output reg  [15:0] out_q
);

  `include "dbd_defs.vh"
  `include "dbd_mf_defs.vh"

  localparam LANES = MF_RRC_STORE;
  localparam LANE_W = 2 * DBD_SAMP_W;  // {q, i}
  localparam NCOEF = MF_RRC_HALF + 1;
  localparam GROUP = 5;  // products per first-level sum
  localparam NGROUP = (NCOEF + GROUP - 1) / GROUP;
  localparam ROM_COEFS = 17;  // taps 0 to 16 of the generated table
  localparam ROM_FIRST = ROM_COEFS - NCOEF;  // a shorter layout build takes the centre taps
  localparam signed [MF_RRC_ACC_W-MF_RRC_SHIFT-1:0] OUT_MAX = {
    {(MF_RRC_ACC_W - MF_RRC_SHIFT - DBD_SAMP_W + 1) {1'b0}}, {(DBD_SAMP_W - 1) {1'b1}}
  };
  localparam signed [MF_RRC_ACC_W-MF_RRC_SHIFT-1:0] OUT_MIN = $signed(
      {{(MF_RRC_ACC_W - MF_RRC_SHIFT - DBD_SAMP_W + 1) {1'b1}}, {(DBD_SAMP_W - 1) {1'b0}}}
  );

  // LANE CONTROL
  // Lane m holds z[m+1] of every carrier, the output m+1 samples before the new one. Each
  // lane keeps its own copy of the read and write carrier, so no select drives the whole
  // line, and the keep attribute stops synthesis from merging the copies.
  reg [LANES-1:0] read_valid;
  reg [LANES*DBD_CAR_W-1:0] read_car;
  reg [LANES-1:0] line_valid;
  reg [LANES*DBD_CAR_W-1:0] line_car;
  reg [LANES-1:0] bypass_valid;
  reg [LANES*DBD_CAR_W-1:0] bypass_car;

  integer l;
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid   <= {LANES{1'b0}};
      read_car     <= {(LANES * DBD_CAR_W) {1'b0}};
      line_valid   <= {LANES{1'b0}};
      line_car     <= {(LANES * DBD_CAR_W) {1'b0}};
      bypass_valid <= {LANES{1'b0}};
      bypass_car   <= {(LANES * DBD_CAR_W) {1'b0}};
    end else begin
      for (l = 0; l < LANES; l = l + 1) begin
        read_valid[l] <= lead_valid;
        read_car[l*DBD_CAR_W+:DBD_CAR_W] <= lead_car;
        line_valid[l] <= read_valid[l] && car_en[read_car[l*DBD_CAR_W+:DBD_CAR_W]];
        line_car[l*DBD_CAR_W+:DBD_CAR_W] <= read_car[l*DBD_CAR_W+:DBD_CAR_W];
        bypass_valid[l] <= line_valid[l];
        bypass_car[l*DBD_CAR_W+:DBD_CAR_W] <= line_car[l*DBD_CAR_W+:DBD_CAR_W];
      end
    end
  end

  // FRESH LINES
  // A line is zero after reset or disable. The flag stands in for the RAM words until the
  // carrier's first write, because the RAM cannot be cleared in one clock.
  wire [DBD_CAR_W-1:0] write_car = line_car[0+:DBD_CAR_W];
  reg [DBD_NCAR-1:0] fresh;

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= {DBD_NCAR{1'b1}};
    end else begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        if (!car_en[c]) begin
          fresh[c] <= 1'b1;
        end else if (line_valid[0] && write_car == c[DBD_CAR_W-1:0]) begin
          fresh[c] <= 1'b0;
        end
      end
    end
  end

  // DELAY LINE LANES
  // A carrier served in two consecutive clocks reads its line before the first write lands,
  // so each lane bypasses its last write.
  wire [LANES*LANE_W-1:0] old_line;
  wire [LANES*LANE_W-1:0] new_line = {old_line[(LANES-1)*LANE_W-1:0], y_q, y_i};

  genvar m;
  generate
    for (m = 0; m < LANES; m = m + 1) begin : g_lane
      wire [DBD_CAR_W-1:0] lane_car = line_car[m*DBD_CAR_W+:DBD_CAR_W];
      wire [MF_INDEX_W-1:0] lane_index = lane_car[MF_INDEX_W-1:0];
      wire [LANE_W-1:0] lane_ram;
      wire [LANE_W-1:0] lane_write = new_line[m*LANE_W+:LANE_W];
      reg [LANE_W-1:0] lane_bypass;
      wire use_bypass = bypass_valid[m] && (bypass_car[m*DBD_CAR_W+:DBD_CAR_W] == lane_car);
      wire use_zero = !use_bypass && fresh[lane_index];

      dbd_ram_1r1w #(
          .DEPTH(DBD_NCAR),
          .WIDTH(LANE_W),
          .AW   (MF_INDEX_W)
      ) u_line (
          .clk      (clk),
          .ram_re   (read_valid[m]),
          .ram_raddr(read_car[m*DBD_CAR_W+:MF_INDEX_W]),
          .ram_rdata(lane_ram),
          .ram_we   (line_valid[m]),
          .ram_waddr(lane_index),
          .ram_wdata(lane_write)
      );

      always @(posedge clk) begin
        lane_bypass <= lane_write;
      end

      assign old_line[m*LANE_W+:LANE_W] = use_bypass ? lane_bypass : use_zero ? {LANE_W{1'b0}} : lane_ram;
    end
  endgenerate

  // PRE-ADD OF SYMMETRIC TAPS
  wire signed [DBD_SAMP_W-1:0] tap_i[0:MF_RRC_TAPS-1];
  wire signed [DBD_SAMP_W-1:0] tap_q[0:MF_RRC_TAPS-1];

  assign tap_i[0] = $signed(y_i);
  assign tap_q[0] = $signed(y_q);

  generate
    for (m = 1; m < MF_RRC_TAPS; m = m + 1) begin : g_tap
      assign tap_i[m] = $signed(old_line[(m-1)*LANE_W+:DBD_SAMP_W]);
      assign tap_q[m] = $signed(old_line[(m-1)*LANE_W+DBD_SAMP_W+:DBD_SAMP_W]);
    end
  endgenerate

  reg signed [MF_PAIR_W-1:0] pair_i[0:NCOEF-1];
  reg signed [MF_PAIR_W-1:0] pair_q[0:NCOEF-1];

  integer p;
  always @(posedge clk) begin
    for (p = 0; p < MF_RRC_HALF; p = p + 1) begin
      pair_i[p] <= $signed(
          {tap_i[p][DBD_SAMP_W-1], tap_i[p]}
      ) + $signed(
          {tap_i[MF_RRC_TAPS-1-p][DBD_SAMP_W-1], tap_i[MF_RRC_TAPS-1-p]}
      );
      pair_q[p] <= $signed(
          {tap_q[p][DBD_SAMP_W-1], tap_q[p]}
      ) + $signed(
          {tap_q[MF_RRC_TAPS-1-p][DBD_SAMP_W-1], tap_q[MF_RRC_TAPS-1-p]}
      );
    end
    pair_i[MF_RRC_HALF] <= $signed({tap_i[MF_RRC_HALF][DBD_SAMP_W-1], tap_i[MF_RRC_HALF]});
    pair_q[MF_RRC_HALF] <= $signed({tap_q[MF_RRC_HALF][DBD_SAMP_W-1], tap_q[MF_RRC_HALF]});
  end

  // COEFFICIENTS
  // The set is registered beside the pre-add, so the roll-off select does not reach into
  // every multiplier.
  wire [ROM_COEFS*MF_COEF_W-1:0] coef_next;
  reg [NCOEF*MF_COEF_W-1:0] coef;

  dbd_mf_rrc_rom u_rom (
      .rolloff(rolloff),
      .coef   (coef_next)
  );

  always @(posedge clk) begin
    coef <= coef_next[ROM_FIRST*MF_COEF_W+:NCOEF*MF_COEF_W];
  end

  generate
    if (ROM_FIRST > 0) begin : g_outer_taps
      wire unused_outer = &{1'b0, coef_next[ROM_FIRST*MF_COEF_W-1:0]};
    end
  endgenerate

  // PRODUCTS, TWO STAGES
  wire signed [MF_RRC_PROD_W-1:0] prod_i[0:NCOEF-1];
  wire signed [MF_RRC_PROD_W-1:0] prod_q[0:NCOEF-1];

  generate
    for (m = 0; m < NCOEF; m = m + 1) begin : g_mult
      dbd_mult #(
          .A_W(MF_PAIR_W),
          .B_W(MF_COEF_W)
      ) u_mult_i (
          .clk    (clk),
          .a      (pair_i[m]),
          .b      ($signed(coef[m*MF_COEF_W+:MF_COEF_W])),
          .product(prod_i[m])
      );

      dbd_mult #(
          .A_W(MF_PAIR_W),
          .B_W(MF_COEF_W)
      ) u_mult_q (
          .clk    (clk),
          .a      (pair_q[m]),
          .b      ($signed(coef[m*MF_COEF_W+:MF_COEF_W])),
          .product(prod_q[m])
      );
    end
  endgenerate

  // ADDER TREE, TWO STAGES
  reg signed [MF_RRC_ACC_W-1:0] group_i[0:NGROUP-1];
  reg signed [MF_RRC_ACC_W-1:0] group_q[0:NGROUP-1];
  reg signed [MF_RRC_ACC_W-1:0] group_sum_i[0:NGROUP-1];
  reg signed [MF_RRC_ACC_W-1:0] group_sum_q[0:NGROUP-1];

  integer g;
  integer t;
  always @(*) begin
    for (g = 0; g < NGROUP; g = g + 1) begin
      group_sum_i[g] = {MF_RRC_ACC_W{1'b0}};
      group_sum_q[g] = {MF_RRC_ACC_W{1'b0}};
      for (t = g * GROUP; t < g * GROUP + GROUP && t < NCOEF; t = t + 1) begin
        group_sum_i[g] = group_sum_i[g] +
            $signed({{(MF_RRC_ACC_W - MF_RRC_PROD_W) {prod_i[t][MF_RRC_PROD_W-1]}}, prod_i[t]});
        group_sum_q[g] = group_sum_q[g] +
            $signed({{(MF_RRC_ACC_W - MF_RRC_PROD_W) {prod_q[t][MF_RRC_PROD_W-1]}}, prod_q[t]});
      end
    end
  end

  integer r;
  always @(posedge clk) begin
    for (r = 0; r < NGROUP; r = r + 1) begin
      group_i[r] <= group_sum_i[r];
      group_q[r] <= group_sum_q[r];
    end
  end

  reg signed [MF_RRC_ACC_W-1:0] acc_sum_i;
  reg signed [MF_RRC_ACC_W-1:0] acc_sum_q;
  reg signed [MF_RRC_ACC_W-1:0] acc_i;
  reg signed [MF_RRC_ACC_W-1:0] acc_q;

  integer a;
  always @(*) begin
    acc_sum_i = {MF_RRC_ACC_W{1'b0}};
    acc_sum_q = {MF_RRC_ACC_W{1'b0}};
    for (a = 0; a < NGROUP; a = a + 1) begin
      acc_sum_i = acc_sum_i + group_i[a];
      acc_sum_q = acc_sum_q + group_q[a];
    end
  end

  always @(posedge clk) begin
    acc_i <= acc_sum_i;
    acc_q <= acc_sum_q;
  end

  // ROUND AND SATURATE
  wire signed [MF_RRC_ACC_W-1:0] round_i = acc_i + (1 <<< (MF_RRC_SHIFT - 1));
  wire signed [MF_RRC_ACC_W-1:0] round_q = acc_q + (1 <<< (MF_RRC_SHIFT - 1));
  wire signed [MF_RRC_ACC_W-MF_RRC_SHIFT-1:0] wide_i = $signed(
      round_i[MF_RRC_ACC_W-1:MF_RRC_SHIFT]
  );
  wire signed [MF_RRC_ACC_W-MF_RRC_SHIFT-1:0] wide_q = $signed(
      round_q[MF_RRC_ACC_W-1:MF_RRC_SHIFT]
  );

  always @(posedge clk) begin
    out_i <= (wide_i > OUT_MAX) ? OUT_MAX[DBD_SAMP_W-1:0] : (wide_i < OUT_MIN) ? OUT_MIN[DBD_SAMP_W-1:0] : wide_i[DBD_SAMP_W-1:0];
    out_q <= (wide_q > OUT_MAX) ? OUT_MAX[DBD_SAMP_W-1:0] : (wide_q < OUT_MIN) ? OUT_MIN[DBD_SAMP_W-1:0] : wide_q[DBD_SAMP_W-1:0];
  end

endmodule
