// Sequencer, preamble reads, CORDIC and frequency scale of the estimator engine.
module dbd_lre_ctrl (
    clk,
    rst_n,
    start,
    start_l0,
    start_exp,
    busy,
    rd_en_a,
    rd_addr_a,
    rd_data_a,
    rd_en_b,
    rd_addr_b,
    rd_data_b,
    done,
    done_freq,
    done_phase,
    l0,
    lags,
    idle,
    za_re,
    za_im,
    zb_re,
    zb_im,
    norm_b_re,
    norm_b_im,
    c1_valid,
    c1_step,
    c1_m0,
    c4_valid,
    c4_first,
    c5_valid,
    c5_first,
    c5_last,
    c5_m0,
    c6_valid,
    c6_last,
    weigh_busy,
    sum_re,
    sum_im,
    phase_load,
    phase_advance,
    phase_freq,
    p6_valid,
    p7_valid,
    psum_re,
    psum_im
);

  `include "dbd_defs.vh"
  `include "dbd_lre_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [DBD_L0_W-1:0] start_l0;
  input wire [LRE_EXP_W-1:0] start_exp;
  output wire busy;
  output wire rd_en_a;
  output wire [LRE_BUF_AW-1:0] rd_addr_a;
  input wire [LRE_BUF_W-1:0] rd_data_a;
  output wire rd_en_b;
  output wire [LRE_BUF_AW-1:0] rd_addr_b;
  input wire [LRE_BUF_W-1:0] rd_data_b;
  output reg done;
  output reg [DBD_FREQ_W-1:0] done_freq;
  output reg [DBD_PHASE_W-1:0] done_phase;
  output reg [DBD_L0_W-1:0] l0;
  output reg [LRE_N_W-1:0] lags;
  output wire idle;
  output reg signed [LRE_WQ_W-1:0] za_re;
  output reg signed [LRE_WQ_W-1:0] za_im;
  output reg signed [LRE_WQ_W-1:0] zb_re;
  output reg signed [LRE_WQ_W-1:0] zb_im;
  output signed [LRE_WQ_W-1:0] norm_b_re;
  output signed [LRE_WQ_W-1:0] norm_b_im;
  output reg c1_valid;
  output reg [DBD_L0_W-1:0] c1_step;
  output reg [DBD_L0_W-1:0] c1_m0;
  output reg c4_valid;
  output reg c4_first;
  output reg c5_valid;
  output reg c5_first;
  output reg c5_last;
  output reg [DBD_L0_W-1:0] c5_m0;
  output reg c6_valid;
  output reg c6_last;
  input wire weigh_busy;
  input wire [LRE_SUM_W-1:0] sum_re;
  input wire [LRE_SUM_W-1:0] sum_im;
  output wire phase_load;
  output wire phase_advance;
  output wire [DBD_FREQ_W-1:0] phase_freq;
  output reg p6_valid;
  output reg p7_valid;
  input wire [LRE_PSUM_W-1:0] psum_re;
  input wire [LRE_PSUM_W-1:0] psum_im;

  localparam ST_IDLE = 3'd0;
  localparam ST_CORR = 3'd1;
  localparam ST_CORR_DRAIN = 3'd2;
  localparam ST_FREQ_ANGLE = 3'd3;
  localparam ST_FREQ_SCALE = 3'd4;
  localparam ST_PHASE = 3'd5;
  localparam ST_PHASE_DRAIN = 3'd6;
  localparam ST_PHASE_ANGLE = 3'd7;

  localparam FREQ_SHIFT = 16;
  localparam FPROD_W = FREQ_SHIFT + DBD_FREQ_W;
  localparam FMULT_W = LRE_ANGLE_W + LRE_SCALE_W + 1;  // angle times scale
  localparam signed [FPROD_W-1:0] FREQ_ROUND = 1 << (FREQ_SHIFT - 1);
  localparam [LRE_ANGLE_W-1:0] PHASE_OFFSET = 1 << (LRE_ANGLE_W - 3);  // eighth of a cycle
  localparam [LRE_ANGLE_W-1:0] PHASE_ROUND = 8;
  localparam [DBD_L0_W:0] LANE_COUNT = LRE_LANES;

  reg [2:0] state;
  reg [LRE_EXP_W-1:0] exponent;

  // ISSUE COUNTERS
  reg [DBD_L0_W-1:0] group_m0;
  reg [DBD_L0_W-1:0] index_k;

  wire corr_issue = (state == ST_CORR);
  wire phase_issue = (state == ST_PHASE);
  wire [DBD_L0_W-1:0] corr_step = index_k - group_m0;
  wire corr_group_end = (index_k == l0 - 1'b1);
  wire corr_all_end = corr_group_end && ({1'b0, group_m0} + LANE_COUNT > {2'b00, lags});
  wire phase_end = (index_k == l0 - 7'd2);

  assign busy = (state != ST_IDLE);
  assign rd_en_a = corr_issue || phase_issue;
  assign rd_en_b = corr_issue || phase_issue;
  assign rd_addr_a = index_k;
  assign rd_addr_b = corr_issue ? corr_step : index_k + 1'b1;

  // PIPELINE FLAGS
  // Correlator reads are normalized and registered in cr, one clock before c1, so the lag line
  // of the correlator loads z(k - m0) from zb instead of through the normalization. z(k) waits a
  // clock in za_cr. The phase pass still registers its reads in p1.
  reg cr_valid;
  reg cr_first, cr_last;
  reg [DBD_L0_W-1:0] cr_m0, cr_step;
  reg c2_valid, c3_valid;
  reg c1_first, c2_first, c3_first;
  reg c1_last, c2_last, c3_last, c4_last;
  reg [DBD_L0_W-1:0] c2_m0, c3_m0, c4_m0;
  reg p1_valid, p2_valid, p3_valid, p4_valid, p5_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_valid <= 1'b0;
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
      c3_valid <= 1'b0;
      c4_valid <= 1'b0;
      c5_valid <= 1'b0;
      c6_valid <= 1'b0;
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      p4_valid <= 1'b0;
      p5_valid <= 1'b0;
      p6_valid <= 1'b0;
      p7_valid <= 1'b0;
    end else begin
      cr_valid <= corr_issue;
      c1_valid <= cr_valid;
      c2_valid <= c1_valid;
      c3_valid <= c2_valid;
      c4_valid <= c3_valid;
      c5_valid <= c4_valid;
      c6_valid <= c5_valid;
      p1_valid <= phase_issue;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
      p4_valid <= p3_valid;
      p5_valid <= p4_valid;
      p6_valid <= p5_valid;
      p7_valid <= p6_valid;
    end
  end

  always @(posedge clk) begin
    cr_first <= (index_k == group_m0);
    cr_last  <= corr_group_end;
    cr_m0    <= group_m0;
    cr_step  <= corr_step;
    c1_first <= cr_first;
    c1_last  <= cr_last;
    c1_m0    <= cr_m0;
    c1_step  <= cr_step;
    c2_first <= c1_first;
    c2_last  <= c1_last;
    c2_m0    <= c1_m0;
    c3_first <= c2_first;
    c3_last  <= c2_last;
    c3_m0    <= c2_m0;
    c4_first <= c3_first;
    c4_last  <= c3_last;
    c4_m0    <= c3_m0;
    c5_first <= c4_first;
    c5_last  <= c4_last;
    c5_m0    <= c4_m0;
    c6_last  <= c5_last;
  end

  // NORMALIZED READS
  wire signed [LRE_WQ_W-1:0] norm_a_re;
  wire signed [LRE_WQ_W-1:0] norm_a_im;
  wire signed [LRE_WQ_W-1:0] norm_read_b_re;
  wire signed [LRE_WQ_W-1:0] norm_read_b_im;
  reg signed  [LRE_WQ_W-1:0] za_cr_re;
  reg signed  [LRE_WQ_W-1:0] za_cr_im;

  dbd_lre_norm u_norm_a (
      .word    (rd_data_a),
      .exponent(exponent),
      .wq_re   (norm_a_re),
      .wq_im   (norm_a_im)
  );

  dbd_lre_norm u_norm_b (
      .word    (rd_data_b),
      .exponent(exponent),
      .wq_re   (norm_read_b_re),
      .wq_im   (norm_read_b_im)
  );

  always @(posedge clk) begin
    if (cr_valid) begin
      za_cr_re <= norm_a_re;
      za_cr_im <= norm_a_im;
    end
    if (c1_valid) begin
      za_re <= za_cr_re;
      za_im <= za_cr_im;
    end else if (p1_valid) begin
      za_re <= norm_a_re;
      za_im <= norm_a_im;
    end
    if (cr_valid || p1_valid) begin
      zb_re <= norm_read_b_re;
      zb_im <= norm_read_b_im;
    end
  end

  // LAG LINE INPUT
  assign norm_b_re = zb_re;
  assign norm_b_im = zb_im;

  // STAGE CONTROLS
  reg scale_phase;
  wire signed [FPROD_W-1:0] freq_rounded;

  assign idle = (state == ST_IDLE);
  assign phase_load = (state == ST_FREQ_SCALE) && scale_phase;
  assign phase_advance = (state == ST_PHASE);
  assign phase_freq = freq_rounded[FPROD_W-1:FREQ_SHIFT];

  // ANGLE AND FREQUENCY SCALE
  reg cordic_start;
  wire cordic_done;
  wire signed [LRE_ANGLE_W-1:0] cordic_angle;
  wire [LRE_SCALE_W-1:0] freq_scale;
  wire signed [FMULT_W-1:0] freq_product;
  reg signed [LRE_CORDIC_IN_W-1:0] cordic_x;
  reg signed [LRE_CORDIC_IN_W-1:0] cordic_y;

  always @(*) begin
    if (state == ST_PHASE_DRAIN || state == ST_PHASE_ANGLE) begin
      cordic_x = $signed({{(LRE_CORDIC_IN_W - LRE_PSUM_W) {psum_re[LRE_PSUM_W-1]}}, psum_re});
      cordic_y = $signed({{(LRE_CORDIC_IN_W - LRE_PSUM_W) {psum_im[LRE_PSUM_W-1]}}, psum_im});
    end else begin
      cordic_x = $signed(sum_re);
      cordic_y = $signed(sum_im);
    end
  end

  dbd_lre_cordic u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .start(cordic_start),
      .in_x (cordic_x),
      .in_y (cordic_y),
      .done (cordic_done),
      .angle(cordic_angle)
  );

  reg [LRE_SCALE_W-1:0] freq_scale_q;

  dbd_lre_freq_rom u_freq_rom (
      .lags (lags),
      .scale(freq_scale)
  );

  always @(posedge clk) begin
    freq_scale_q <= freq_scale;
  end

  // The angle is held after the CORDIC finishes, so the product is ready in the second
  // scale clock without an enable.
  dbd_mult #(
      .A_W(LRE_ANGLE_W),
      .B_W(LRE_SCALE_W + 1)
  ) u_freq (
      .clk    (clk),
      .a      (cordic_angle),
      .b      ($signed({1'b0, freq_scale_q})),
      .product(freq_product)
  );

  assign freq_rounded = $signed(
      {{(FPROD_W - FMULT_W) {freq_product[FMULT_W-1]}}, freq_product}
  ) + FREQ_ROUND;
  wire [LRE_ANGLE_W-1:0] phase_rounded = $unsigned(cordic_angle) - PHASE_OFFSET + PHASE_ROUND;

  wire corr_drained = !(cr_valid || c1_valid || c2_valid || c3_valid || c4_valid || c5_valid
      || c6_valid || weigh_busy);
  wire phase_drained = !(p1_valid || p2_valid || p3_valid || p4_valid || p5_valid || p6_valid
      || p7_valid);

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      cordic_start <= 1'b0;
      scale_phase  <= 1'b0;
      done         <= 1'b0;
      l0           <= {DBD_L0_W{1'b0}};
      lags         <= {LRE_N_W{1'b0}};
      exponent     <= {LRE_EXP_W{1'b0}};
      group_m0     <= {DBD_L0_W{1'b0}};
      index_k      <= {DBD_L0_W{1'b0}};
    end else begin
      cordic_start <= 1'b0;
      done         <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state    <= ST_CORR;
            l0       <= start_l0;
            lags     <= start_l0[DBD_L0_W-1:1];
            exponent <= start_exp;
            group_m0 <= {{(DBD_L0_W - 1) {1'b0}}, 1'b1};
            index_k  <= {{(DBD_L0_W - 1) {1'b0}}, 1'b1};
          end
        end
        ST_CORR: begin
          if (corr_all_end) begin
            state <= ST_CORR_DRAIN;
          end else if (corr_group_end) begin
            group_m0 <= group_m0 + LANE_COUNT[DBD_L0_W-1:0];
            index_k  <= group_m0 + LANE_COUNT[DBD_L0_W-1:0];
          end else begin
            index_k <= index_k + 1'b1;
          end
        end
        ST_CORR_DRAIN: begin
          if (corr_drained) begin
            state        <= ST_FREQ_ANGLE;
            cordic_start <= 1'b1;
          end
        end
        ST_FREQ_ANGLE: begin
          if (cordic_done) begin
            state       <= ST_FREQ_SCALE;
            scale_phase <= 1'b0;
          end
        end
        ST_FREQ_SCALE: begin
          scale_phase <= 1'b1;
          if (scale_phase) begin
            state   <= ST_PHASE;
            index_k <= {DBD_L0_W{1'b0}};
          end
        end
        ST_PHASE: begin
          index_k <= index_k + 7'd2;
          if (phase_end) begin
            state <= ST_PHASE_DRAIN;
          end
        end
        ST_PHASE_DRAIN: begin
          if (phase_drained) begin
            state        <= ST_PHASE_ANGLE;
            cordic_start <= 1'b1;
          end
        end
        ST_PHASE_ANGLE: begin
          if (cordic_done) begin
            state <= ST_IDLE;
            done  <= 1'b1;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // FREQUENCY AND PHASE RESULTS
  always @(posedge clk) begin
    if (state == ST_FREQ_SCALE && scale_phase) begin
      done_freq <= freq_rounded[FPROD_W-1:FREQ_SHIFT];
    end
    if (state == ST_PHASE_ANGLE && cordic_done) begin
      done_phase <= phase_rounded[LRE_ANGLE_W-1:LRE_ANGLE_W-DBD_PHASE_W];
    end
  end

endmodule
