// Gardner timing error and loop filter with a context per carrier and the delay ring of loop outputs.
module dbd_det_gardner (
    input  wire            clk,
    input  wire            rst_n,
    input  wire [ 8*8-1:0] cfg_car_loop,
    input  wire            in_valid,
    input  wire [     2:0] in_car,
    input  wire            in_loop,
    input  wire [     2:0] in_slot,
    input  wire [    15:0] in_y_i,
    input  wire [    15:0] in_y_q,
    input  wire [    15:0] in_h_i,
    input  wire [    15:0] in_h_q,
    input  wire            clear_valid,
    input  wire [     2:0] clear_car,
    input  wire [ 8*3-1:0] rd_slot,
    output reg  [8*17-1:0] rd_v
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  localparam DIFF_W = DBD_SAMP_W + 1;
  localparam PROD_W = DBD_SAMP_W + DIFF_W;
  localparam SUM_W = PROD_W + 1;
  localparam WIDE_W = DET_ERR_W + 1;

  integer                     c;
  integer                     s;

  // PREVIOUS ON-TIME SAMPLE AND DIFFERENCE
  reg        [DBD_SAMP_W-1:0] prev_i    [0:DBD_NCAR-1];
  reg        [DBD_SAMP_W-1:0] prev_q    [0:DBD_NCAR-1];

  reg                         g1_valid;
  reg        [ DBD_CAR_W-1:0] g1_car;
  reg        [           2:0] g1_slot;
  reg signed [    DIFF_W-1:0] g1_diff_i;
  reg signed [    DIFF_W-1:0] g1_diff_q;
  reg signed [DBD_SAMP_W-1:0] g1_h_i;
  reg signed [DBD_SAMP_W-1:0] g1_h_q;

  always @(posedge clk) begin
    if (in_valid) begin
      prev_i[in_car] <= in_y_i;
      prev_q[in_car] <= in_y_q;
    end
    g1_car <= in_car;
    g1_slot <= in_slot;
    g1_diff_i <= $signed(
        {prev_i[in_car][DBD_SAMP_W-1], prev_i[in_car]} - {in_y_i[DBD_SAMP_W-1], in_y_i}
    );
    g1_diff_q <= $signed(
        {prev_q[in_car][DBD_SAMP_W-1], prev_q[in_car]} - {in_y_q[DBD_SAMP_W-1], in_y_q}
    );
    g1_h_i <= $signed(in_h_i);
    g1_h_q <= $signed(in_h_q);
  end

  // PRODUCTS
  // Each product takes two clocks, and the side band follows in stages 2 and 3.
  reg                         g2_valid;
  reg         [DBD_CAR_W-1:0] g2_car;
  reg         [          2:0] g2_slot;
  reg                         g3_valid;
  reg         [DBD_CAR_W-1:0] g3_car;
  reg         [          2:0] g3_slot;
  wire signed [   PROD_W-1:0] g3_prod_i;
  wire signed [   PROD_W-1:0] g3_prod_q;

  always @(posedge clk) begin
    g2_car  <= g1_car;
    g2_slot <= g1_slot;
    g3_car  <= g2_car;
    g3_slot <= g2_slot;
  end

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DIFF_W)
  ) u_mult_i (
      .clk    (clk),
      .a      (g1_h_i),
      .b      (g1_diff_i),
      .product(g3_prod_i)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DIFF_W)
  ) u_mult_q (
      .clk    (clk),
      .a      (g1_h_q),
      .b      (g1_diff_q),
      .product(g3_prod_q)
  );

  // ERROR
  wire signed [SUM_W-1:0] err_sum = $signed(
      {g3_prod_i[PROD_W-1], g3_prod_i}
  ) + $signed(
      {g3_prod_q[PROD_W-1], g3_prod_q}
  );

  reg g4_valid;
  reg [DBD_CAR_W-1:0] g4_car;
  reg [2:0] g4_slot;
  reg signed [DET_ERR_W-1:0] g4_err;

  always @(posedge clk) begin
    g4_car  <= g3_car;
    g4_slot <= g3_slot;
    g4_err  <= $signed(err_sum[SUM_W-1:DET_ERR_SHIFT]);
  end

  // LOOP FILTER
  // The filter takes four clocks after the error: the two rounded terms, the integrator, the
  // loop output, then the ring write. A clear of a carrier drops its operations still in these
  // stages, so the last symbols of an old burst never write into the new burst's loop.
  reg signed [DET_V_W-1:0] integ[         0:DBD_NCAR-1];
  reg        [DET_V_W-1:0] ring [0:DBD_NCAR*DET_RING-1];

  function automatic signed [DET_V_W-1:0] clamp_v;
    input signed [WIDE_W-1:0] x;
    begin
      if (x > DET_V_MAX) begin
        clamp_v = DET_V_MAX[DET_V_W-1:0];
      end else if (x < -DET_V_MAX) begin
        clamp_v = -DET_V_MAX[DET_V_W-1:0];
      end else begin
        clamp_v = $signed(x[DET_V_W-1:0]);
      end
    end
  endfunction

  // Both loop terms round half up, because a floor biases the integrator by half an LSB per symbol.
  function automatic signed [WIDE_W-1:0] round_shift;
    input signed [DET_ERR_W-1:0] x;
    input [3:0] shift;
    reg signed [WIDE_W-1:0] half;
    reg signed [WIDE_W-1:0] biased;
    begin
      half = $signed({{(WIDE_W - 1) {1'b0}}, 1'b1} << shift) >>> 1;
      biased = $signed({x[DET_ERR_W-1], x}) + half;
      round_shift = biased >>> shift;
    end
  endfunction

  // The loop shifts are configuration, so they are taken from a register copy.
  reg [8*DBD_NCAR-1:0] loop_shifts;

  always @(posedge clk) begin
    loop_shifts <= cfg_car_loop;
  end

  wire [7:0] loop_of[0:DBD_NCAR-1];

  genvar gl;
  generate
    for (gl = 0; gl < DBD_NCAR; gl = gl + 1) begin : g_loop_view
      assign loop_of[gl] = loop_shifts[gl*8+:8];
    end
  endgenerate

  wire       [          7:0] loop_cfg = loop_of[g4_car];

  reg                        g5_valid;
  reg        [DBD_CAR_W-1:0] g5_car;
  reg        [          2:0] g5_slot;
  reg signed [   WIDE_W-1:0] g5_kp;
  reg signed [   WIDE_W-1:0] g5_ki;

  always @(posedge clk) begin
    g5_car  <= g4_car;
    g5_slot <= g4_slot;
    g5_kp   <= round_shift(g4_err, loop_cfg[3:0]);
    g5_ki   <= round_shift(g4_err, loop_cfg[7:4]);
  end

  wire signed [WIDE_W-1:0] integ_wide = $signed(
      {{(WIDE_W - DET_V_W) {integ[g5_car][DET_V_W-1]}}, integ[g5_car]}
  );
  wire signed [DET_V_W-1:0] integ_new = clamp_v(integ_wide + g5_ki);
  reg g6_valid;
  reg [DBD_CAR_W-1:0] g6_car;
  reg [2:0] g6_slot;
  reg signed [DET_V_W-1:0] g6_integ;
  reg signed [WIDE_W-1:0] g6_kp;

  always @(posedge clk) begin
    g6_car   <= g5_car;
    g6_slot  <= g5_slot;
    g6_integ <= integ_new;
    g6_kp    <= g5_kp;
  end

  wire signed [WIDE_W-1:0] g6_integ_wide = $signed(
      {{(WIDE_W - DET_V_W) {g6_integ[DET_V_W-1]}}, g6_integ}
  );

  reg g7_valid;
  reg [DBD_CAR_W-1:0] g7_car;
  reg [2:0] g7_slot;
  reg [DET_V_W-1:0] g7_v;

  always @(posedge clk) begin
    g7_car  <= g6_car;
    g7_slot <= g6_slot;
    g7_v    <= $unsigned(clamp_v(g6_integ_wide + g6_kp));
  end

  wire g1_kill = clear_valid && clear_car == g1_car;
  wire g2_kill = clear_valid && clear_car == g2_car;
  wire g3_kill = clear_valid && clear_car == g3_car;
  wire g4_kill = clear_valid && clear_car == g4_car;
  wire g5_kill = clear_valid && clear_car == g5_car;
  wire g6_kill = clear_valid && clear_car == g6_car;
  wire g7_kill = clear_valid && clear_car == g7_car;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid <= 1'b0;
      g2_valid <= 1'b0;
      g3_valid <= 1'b0;
      g4_valid <= 1'b0;
      g5_valid <= 1'b0;
      g6_valid <= 1'b0;
      g7_valid <= 1'b0;
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        integ[c] <= {DET_V_W{1'b0}};
        for (s = 0; s < DET_RING; s = s + 1) begin
          ring[c*DET_RING+s] <= {DET_V_W{1'b0}};
        end
      end
    end else begin
      g1_valid <= in_valid && in_loop;
      g2_valid <= g1_valid && !g1_kill;
      g3_valid <= g2_valid && !g2_kill;
      g4_valid <= g3_valid && !g3_kill;
      g5_valid <= g4_valid && !g4_kill;
      g6_valid <= g5_valid && !g5_kill;
      g7_valid <= g6_valid && !g6_kill;
      if (g5_valid && !g5_kill) begin
        integ[g5_car] <= integ_new;
      end
      if (g7_valid && !g7_kill) begin
        ring[{g7_car, g7_slot}] <= g7_v;
      end

      if (clear_valid) begin
        integ[clear_car] <= {DET_V_W{1'b0}};
        for (s = 0; s < DET_RING; s = s + 1) begin
          ring[{clear_car, s[2:0]}] <= {DET_V_W{1'b0}};
        end
      end
    end
  end

  // READ AHEAD
  // Loop output of the next step of each carrier, read from the ring by the slot after the
  // carrier's current symbol.
  genvar g;
  generate
    for (g = 0; g < DBD_NCAR; g = g + 1) begin : g_read
      localparam [DBD_CAR_W-1:0] CAR = g;
      wire [DBD_CAR_W+2:0] read_index = {CAR, rd_slot[g*3+:3]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_v[g*DET_V_W+:DET_V_W] <= {DET_V_W{1'b0}};
        end else if (clear_valid && clear_car == CAR) begin
          rd_v[g*DET_V_W+:DET_V_W] <= {DET_V_W{1'b0}};
        end else begin
          rd_v[g*DET_V_W+:DET_V_W] <= ring[read_index];
        end
      end
    end
  endgenerate

endmodule
