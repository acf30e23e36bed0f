// Radius products and the metrics of the 16 constellation points.
module dbd_dmp_metric (
    clk,
    in_mod,
    in_ring,
    in_proj,
    out_metric
);

  `include "dbd_defs.vh"
  `include "dbd_dmp_defs.vh"

  localparam RP_W = DMP_PROJ_W + DMP_RADIUS_W + 1;
  localparam SQ_W = 2 * (DMP_RADIUS_W + 1);

  input wire clk;
  input wire [1:0] in_mod;
  input wire [7:0] in_ring;
  input wire [DMP_NANGLE*DMP_PROJ_W-1:0] in_proj;  // three clocks after in_mod
  output wire [DMP_NPOINT*DMP_METRIC_W-1:0] out_metric;

  integer s;
  integer k;
  integer p;

  // POINT TABLES
  // Index p holds label bit b in p[b]. Each entry is {inner ring, angle index k}.
  function [5:0] point;
    input [1:0] modulation;
    input integer index;
    begin
      point = 6'd0;
      case (modulation)
        DBD_MOD_QPSK: begin
          case (index)
            0: point = {1'b0, 5'd3};
            1: point = {1'b0, 5'd21};
            2: point = {1'b0, 5'd9};
            default: point = {1'b0, 5'd15};
          endcase
        end
        DBD_MOD_8PSK: begin
          case (index)
            0: point = {1'b0, 5'd0};
            1: point = {1'b0, 5'd21};
            2: point = {1'b0, 5'd9};
            3: point = {1'b0, 5'd12};
            4: point = {1'b0, 5'd3};
            5: point = {1'b0, 5'd18};
            6: point = {1'b0, 5'd6};
            default: point = {1'b0, 5'd15};
          endcase
        end
        default: begin
          case (index)
            0: point = {1'b0, 5'd3};
            1: point = {1'b0, 5'd5};
            2: point = {1'b0, 5'd1};
            3: point = {1'b1, 5'd3};
            4: point = {1'b0, 5'd21};
            5: point = {1'b0, 5'd19};
            6: point = {1'b0, 5'd23};
            7: point = {1'b1, 5'd21};
            8: point = {1'b0, 5'd9};
            9: point = {1'b0, 5'd7};
            10: point = {1'b0, 5'd11};
            11: point = {1'b1, 5'd9};
            12: point = {1'b0, 5'd15};
            13: point = {1'b0, 5'd17};
            14: point = {1'b0, 5'd13};
            default: point = {1'b1, 5'd15};
          endcase
        end
      endcase
    end
  endfunction

  function point_used;
    input [1:0] modulation;
    input integer index;
    begin
      case (modulation)
        DBD_MOD_QPSK: point_used = (index < 4);
        DBD_MOD_8PSK: point_used = (index < 8);
        default: point_used = 1'b1;
      endcase
    end
  endfunction

  // MODULATION DELAY LINE
  reg [1:0] mod_q[1:4];

  always @(posedge clk) begin
    mod_q[1] <= in_mod;
    for (s = 2; s <= 4; s = s + 1) begin
      mod_q[s] <= mod_q[s-1];
    end
  end

  // PROJECTIONS
  wire signed [DMP_PROJ_W-1:0] proj[0:DMP_NANGLE-1];

  genvar g;
  generate
    for (g = 0; g < DMP_NANGLE; g = g + 1) begin : g_proj
      assign proj[g] = $signed(in_proj[g*DMP_PROJ_W+:DMP_PROJ_W]);
    end
  endgenerate

  // RING RADII
  wire [DMP_RADIUS_W-1:0] ring_inner;
  wire [DMP_RADIUS_W-1:0] ring_outer;
  reg  [             7:0] ring1;
  reg  [DMP_RADIUS_W-1:0] inner2;
  reg  [DMP_RADIUS_W-1:0] outer2;
  reg  [DMP_RADIUS_W-1:0] radius_in3;
  reg  [DMP_RADIUS_W-1:0] radius_out3;

  dbd_dmp_ring_rom u_ring (
      .ratio(ring1),
      .inner(ring_inner),
      .outer(ring_outer)
  );

  always @(posedge clk) begin
    ring1  <= in_ring;
    inner2 <= ring_inner;
    outer2 <= ring_outer;
    if (mod_q[2] == DBD_MOD_QPSK || mod_q[2] == DBD_MOD_8PSK) begin
      radius_in3  <= DMP_UNIT_RADIUS;
      radius_out3 <= DMP_UNIT_RADIUS;
    end else begin
      radius_in3  <= inner2;
      radius_out3 <= outer2;
    end
  end

  // RADIUS PRODUCTS
  wire signed [RP_W-1:0] outer_rp[0:DMP_NANGLE-1];
  wire signed [RP_W-1:0] inner_rp3;
  wire signed [RP_W-1:0] inner_rp9;
  wire signed [SQ_W-1:0] outer_sq;
  wire signed [SQ_W-1:0] inner_sq;
  reg signed [DMP_PROJ_W-1:0] proj4[0:DMP_NANGLE-1];
  reg signed [DMP_PROJ_W-1:0] proj5[0:DMP_NANGLE-1];

  always @(posedge clk) begin
    for (k = 0; k < DMP_NANGLE; k = k + 1) begin
      proj4[k] <= proj[k];
      proj5[k] <= proj4[k];
    end
  end

  generate
    for (g = 0; g < DMP_NANGLE; g = g + 1) begin : g_angle
      if (g % 2 == 1) begin : g_odd
        dbd_mult #(
            .A_W(DMP_PROJ_W),
            .B_W(DMP_RADIUS_W + 1)
        ) u_outer (
            .clk(clk),
            .a(proj[g]),
            .b($signed({1'b0, radius_out3})),
            .product(outer_rp[g])
        );
      end else begin : g_even
        assign outer_rp[g] = $signed(
            {{(RP_W - DMP_PROJ_W - 12) {proj5[g][DMP_PROJ_W-1]}}, proj5[g], 12'd0}
        );
      end
    end
  endgenerate

  dbd_mult #(
      .A_W(DMP_PROJ_W),
      .B_W(DMP_RADIUS_W + 1)
  ) u_inner3 (
      .clk(clk),
      .a(proj[3]),
      .b($signed({1'b0, radius_in3})),
      .product(inner_rp3)
  );

  dbd_mult #(
      .A_W(DMP_PROJ_W),
      .B_W(DMP_RADIUS_W + 1)
  ) u_inner9 (
      .clk(clk),
      .a(proj[9]),
      .b($signed({1'b0, radius_in3})),
      .product(inner_rp9)
  );

  dbd_mult #(
      .A_W(DMP_RADIUS_W + 1),
      .B_W(DMP_RADIUS_W + 1)
  ) u_outer_sq (
      .clk(clk),
      .a($signed({1'b0, radius_out3})),
      .b($signed({1'b0, radius_out3})),
      .product(outer_sq)
  );

  dbd_mult #(
      .A_W(DMP_RADIUS_W + 1),
      .B_W(DMP_RADIUS_W + 1)
  ) u_inner_sq (
      .clk(clk),
      .a($signed({1'b0, radius_in3})),
      .b($signed({1'b0, radius_in3})),
      .product(inner_sq)
  );

  // POINT METRICS
  localparam signed [DMP_METRIC_W-1:0] FLOOR = $signed({1'b1, {(DMP_METRIC_W - 1) {1'b0}}});
  localparam SOURCE_W = 4;
  localparam SOURCES = DMP_NANGLE + 2;
  localparam [SOURCE_W-1:0] SOURCE_INNER3 = DMP_NANGLE;
  localparam [SOURCE_W-1:0] SOURCE_INNER9 = DMP_NANGLE + 1;

  reg signed [DMP_METRIC_W-1:0] metric[0:DMP_NPOINT-1];
  reg signed [DMP_METRIC_W-1:0] metric_next[0:DMP_NPOINT-1];
  reg [5:0] entry;
  reg [4:0] angle;
  reg [SOURCE_W-1:0] point_source[0:DMP_NPOINT-1];
  reg point_negate[0:DMP_NPOINT-1];
  reg point_inner[0:DMP_NPOINT-1];
  reg point_live[0:DMP_NPOINT-1];
  wire signed [RP_W-1:0] source_rp[0:SOURCES-1];
  reg signed [RP_W-1:0] rp;
  reg signed [DMP_METRIC_W-1:0] rp_wide;
  reg signed [DMP_METRIC_W-1:0] sq_wide;

  reg [SOURCE_W-1:0] source_next[0:DMP_NPOINT-1];
  reg inner_next[0:DMP_NPOINT-1];
  reg negate_next[0:DMP_NPOINT-1];
  reg live_next[0:DMP_NPOINT-1];

  always @(*) begin
    for (p = 0; p < DMP_NPOINT; p = p + 1) begin
      entry = point(mod_q[4], p);
      angle = entry[4:0];
      inner_next[p] = entry[5];
      negate_next[p] = (angle >= 5'd12);
      live_next[p] = point_used(mod_q[4], p);
      if (entry[5]) begin
        source_next[p] = (angle == 5'd9 || angle == 5'd21) ? SOURCE_INNER9 : SOURCE_INNER3;
      end else if (angle >= 5'd12) begin
        source_next[p] = angle[SOURCE_W-1:0] - 4'd12;
      end else begin
        source_next[p] = angle[SOURCE_W-1:0];
      end
    end
  end

  // The point table of the modulation is looked up one stage early and registered per point,
  // so the modulation does not fan out into the metric adders.
  always @(posedge clk) begin
    for (p = 0; p < DMP_NPOINT; p = p + 1) begin
      point_source[p] <= source_next[p];
      point_inner[p]  <= inner_next[p];
      point_negate[p] <= negate_next[p];
      point_live[p]   <= live_next[p];
    end
  end

  generate
    for (g = 0; g < DMP_NANGLE; g = g + 1) begin : g_source
      assign source_rp[g] = outer_rp[g];
    end
  endgenerate
  assign source_rp[SOURCE_INNER3] = inner_rp3;
  assign source_rp[SOURCE_INNER9] = inner_rp9;

  always @(*) begin
    for (p = 0; p < DMP_NPOINT; p = p + 1) begin
      rp = source_rp[point_source[p]];
      sq_wide = $signed({{(DMP_METRIC_W - SQ_W) {1'b0}}, point_inner[p] ? inner_sq : outer_sq});
      rp_wide = $signed({{(DMP_METRIC_W - RP_W) {rp[RP_W-1]}}, rp});
      if (point_negate[p]) begin
        rp_wide = -rp_wide;
      end
      metric_next[p] = point_live[p] ? (rp_wide <<< 1) - sq_wide : FLOOR;
    end
  end

  always @(posedge clk) begin
    for (p = 0; p < DMP_NPOINT; p = p + 1) begin
      metric[p] <= metric_next[p];
    end
  end

  generate
    for (g = 0; g < DMP_NPOINT; g = g + 1) begin : g_out
      assign out_metric[g*DMP_METRIC_W+:DMP_METRIC_W] = $unsigned(metric[g]);
    end
  endgenerate

endmodule
