// Max-log LLRs from the point metrics, scaled and saturated, one symbol per clock.
module dbd_dmp_demap #(
    parameter TAG_W = 8
) (
    clk,
    rst_n,
    in_valid,
    in_metric,
    in_scale,
    in_tag,
    out_valid,
    out_llr,
    out_tag
);

  `include "dbd_defs.vh"
  `include "dbd_dmp_defs.vh"

  localparam DEPTH = 11;
  localparam SCALED_W = DMP_D_W + DBD_SCALE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [DMP_NPOINT*DMP_METRIC_W-1:0] in_metric;  // six clocks after in_valid
  input wire [DBD_SCALE_W-1:0] in_scale;
  input wire [TAG_W-1:0] in_tag;
  output wire out_valid;
  output reg [DMP_MAXBITS*DBD_LLR_W-1:0] out_llr;
  output wire [TAG_W-1:0] out_tag;

  integer s;
  integer p;
  integer b;

  // CONTROL DELAY LINE
  reg valid_q[1:DEPTH];
  reg [TAG_W-1:0] tag_q[1:DEPTH];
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
    scale_q[1] <= in_scale;
    for (s = 2; s <= DEPTH; s = s + 1) begin
      tag_q[s] <= tag_q[s-1];
    end
    for (s = 2; s <= 8; s = s + 1) begin
      scale_q[s] <= scale_q[s-1];
    end
  end

  assign out_valid = valid_q[DEPTH];
  assign out_tag   = tag_q[DEPTH];

  // POINT METRICS
  wire signed [DMP_METRIC_W-1:0] metric[0:DMP_NPOINT-1];

  genvar g;
  generate
    for (g = 0; g < DMP_NPOINT; g = g + 1) begin : g_metric
      assign metric[g] = $signed(in_metric[g*DMP_METRIC_W+:DMP_METRIC_W]);
    end
  endgenerate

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
