// Max-log demapper for QPSK, 8PSK and 16APSK, one symbol per clock.
module dbd_dmp_demap #(
    parameter TAG_W = 8
) (
    clk,
    rst_n,
    in_valid,
    in_i,
    in_q,
    in_mod,
    in_ring,
    in_scale,
    in_tag,
    out_valid,
    out_llr,
    out_tag
);

  `include "dbd_defs.vh"
  `include "dbd_dmp_defs.vh"

  localparam DEPTH = 11;
  localparam PROD_W = DBD_SAMP_W + DMP_TRIG_W;
  localparam RP_W = DMP_PROJ_W + DMP_RADIUS_W + 1;
  localparam SQ_W = 2 * (DMP_RADIUS_W + 1);
  localparam SCALED_W = DMP_D_W + DBD_SCALE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [DBD_SAMP_W-1:0] in_i;
  input wire [DBD_SAMP_W-1:0] in_q;
  input wire [1:0] in_mod;
  input wire [7:0] in_ring;
  input wire [DBD_SCALE_W-1:0] in_scale;
  input wire [TAG_W-1:0] in_tag;
  output wire out_valid;
  output reg [DMP_MAXBITS*DBD_LLR_W-1:0] out_llr;
  output wire [TAG_W-1:0] out_tag;

  integer s;
  integer k;
  integer p;
  integer b;

  // ANGLE CONSTANTS
  function signed [DMP_TRIG_W-1:0] cos_k;
    input integer index;
    begin
      case (index)
        0: cos_k = 16'sd16384;
        1: cos_k = 16'sd15826;
        2: cos_k = 16'sd14189;
        3: cos_k = 16'sd11585;
        4: cos_k = 16'sd8192;
        5: cos_k = 16'sd4240;
        6: cos_k = 16'sd0;
        7: cos_k = -16'sd4240;
        8: cos_k = -16'sd8192;
        9: cos_k = -16'sd11585;
        10: cos_k = -16'sd14189;
        default: cos_k = -16'sd15826;
      endcase
    end
  endfunction

  function signed [DMP_TRIG_W-1:0] sin_k;
    input integer index;
    begin
      sin_k = cos_k((index + 18) % 24 < 12 ? (index + 18) % 24 : (index + 18) % 24 - 12);
      if ((index + 18) % 24 >= 12) begin
        sin_k = -sin_k;
      end
    end
  endfunction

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

  // CONTROL DELAY LINE
  reg valid_q[1:DEPTH];
  reg [TAG_W-1:0] tag_q[1:DEPTH];
  reg [1:0] mod_q[1:4];
  reg [DBD_SCALE_W-1:0] scale_q[1:8];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 1; s <= DEPTH; s = s + 1) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[1] <= in_valid;
      for (s = 2; s <= DEPTH; s = s + 1) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always @(posedge clk) begin
    tag_q[1]   <= in_tag;
    mod_q[1]   <= in_mod;
    scale_q[1] <= in_scale;
    for (s = 2; s <= DEPTH; s = s + 1) begin
      tag_q[s] <= tag_q[s-1];
    end
    for (s = 2; s <= 4; s = s + 1) begin
      mod_q[s] <= mod_q[s-1];
    end
    for (s = 2; s <= 8; s = s + 1) begin
      scale_q[s] <= scale_q[s-1];
    end
  end

  assign out_valid = valid_q[DEPTH];
  assign out_tag   = tag_q[DEPTH];

  // PROJECTIONS
  wire signed [PROD_W-1:0] prod_i[0:DMP_NANGLE-1];
  wire signed [PROD_W-1:0] prod_q[0:DMP_NANGLE-1];
  reg signed [DMP_PROJ_W-1:0] proj[0:DMP_NANGLE-1];
  reg signed [DMP_PROJ_W-1:0] proj_next[0:DMP_NANGLE-1];
  reg signed [PROD_W:0] proj_sum;

  genvar g;
  generate
    for (g = 0; g < DMP_NANGLE; g = g + 1) begin : g_proj
      localparam signed [DMP_TRIG_W-1:0] COS = cos_k(g);
      localparam signed [DMP_TRIG_W-1:0] SIN = sin_k(g);

      dbd_mult #(
          .A_W(DBD_SAMP_W),
          .B_W(DMP_TRIG_W)
      ) u_cos (
          .clk(clk),
          .a($signed(in_i)),
          .b(COS),
          .product(prod_i[g])
      );

      dbd_mult #(
          .A_W(DBD_SAMP_W),
          .B_W(DMP_TRIG_W)
      ) u_sin (
          .clk(clk),
          .a($signed(in_q)),
          .b(SIN),
          .product(prod_q[g])
      );
    end
  endgenerate

  always @(*) begin
    for (k = 0; k < DMP_NANGLE; k = k + 1) begin
      proj_sum = prod_i[k] + prod_q[k] + 33'sd8192;
      proj_next[k] = $signed(proj_sum[DMP_PROJ_W+13:14]);
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < DMP_NANGLE; k = k + 1) begin
      proj[k] <= proj_next[k];
    end
  end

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

  // MAXIMA PER BIT VALUE

  reg signed [DMP_METRIC_W-1:0] half_max[0:DMP_MAXBITS-1][0:1][0:1];
  reg signed [DMP_METRIC_W-1:0] half_next[0:DMP_MAXBITS-1][0:1][0:1];
  reg signed [DMP_METRIC_W-1:0] set_max[0:1];
  reg signed [DMP_METRIC_W-1:0] pick[0:7];
  reg signed [DMP_METRIC_W-1:0] pair[0:3];
  reg signed [DMP_METRIC_W-1:0] diff;
  reg signed [DMP_D_W-1:0] shifted[0:DMP_MAXBITS-1];
  reg signed [DMP_D_W-1:0] shifted_next[0:DMP_MAXBITS-1];
  integer v;
  integer n;

  always @(*) begin
    for (b = 0; b < DMP_MAXBITS; b = b + 1) begin
      for (v = 0; v < 2; v = v + 1) begin
        n = 0;
        for (p = 0; p < DMP_NPOINT; p = p + 1) begin
          if (p[b] == v[0]) begin
            pick[n] = metric[p];
            n = n + 1;
          end
        end
        for (n = 0; n < 4; n = n + 1) begin
          pair[n] = (pick[2*n] > pick[2*n+1]) ? pick[2*n] : pick[2*n+1];
        end
        half_next[b][v][0] = (pair[0] > pair[1]) ? pair[0] : pair[1];
        half_next[b][v][1] = (pair[2] > pair[3]) ? pair[2] : pair[3];
      end
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < DMP_MAXBITS; b = b + 1) begin
      for (v = 0; v < 2; v = v + 1) begin
        half_max[b][v][0] <= half_next[b][v][0];
        half_max[b][v][1] <= half_next[b][v][1];
      end
    end
  end

  always @(*) begin
    for (b = 0; b < DMP_MAXBITS; b = b + 1) begin
      for (v = 0; v < 2; v = v + 1) begin
        set_max[v] = (half_max[b][v][0] > half_max[b][v][1]) ? half_max[b][v][0] : half_max[b][v][1];
      end
      diff = set_max[0] - set_max[1];
      shifted_next[b] = $signed(diff[DMP_D_W+DMP_DIFF_SHIFT-1:DMP_DIFF_SHIFT]);
    end
  end

  always @(posedge clk) begin
    for (b = 0; b < DMP_MAXBITS; b = b + 1) begin
      shifted[b] <= shifted_next[b];
    end
  end

  // SCALE AND SATURATION
  wire signed [SCALED_W-1:0] scaled[0:DMP_MAXBITS-1];

  generate
    for (g = 0; g < DMP_MAXBITS; g = g + 1) begin : g_bit
      dbd_mult #(
          .A_W(DMP_D_W),
          .B_W(DBD_SCALE_W + 1)
      ) u_scale (
          .clk(clk),
          .a(shifted[g]),
          .b($signed({1'b0, scale_q[8]})),
          .product(scaled[g])
      );
    end
  endgenerate

  reg signed [SCALED_W-1:0] rounded;
  reg signed [SCALED_W-22:0] level;
  reg [DMP_MAXBITS*DBD_LLR_W-1:0] llr_next;

  always @(*) begin
    for (b = 0; b < DMP_MAXBITS; b = b + 1) begin
      rounded = scaled[b] + (42'sd1 <<< 20);
      level   = $signed(rounded[SCALED_W-1:21]);
      if (level > DMP_LLR_MAX) begin
        llr_next[b*DBD_LLR_W+:DBD_LLR_W] = 6'sd31;
      end else if (level < -DMP_LLR_MAX) begin
        llr_next[b*DBD_LLR_W+:DBD_LLR_W] = -6'sd31;
      end else begin
        llr_next[b*DBD_LLR_W+:DBD_LLR_W] = level[DBD_LLR_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    out_llr <= llr_next;
  end

endmodule
