// Halfband decimation engine of one carrier slot, serving up to 7 stages.
module dbd_ddc_hb (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        car_en,
    input  wire [ 2:0] car_decim,
    input  wire        in_valid,
    input  wire [19:0] in_i,
    input  wire [19:0] in_q,
    input  wire        in_mark,
    input  wire [ 1:0] in_sfn,
    output reg         out_valid,
    output reg  [15:0] out_i,
    output reg  [15:0] out_q,
    output reg         out_sf,
    output reg  [ 1:0] out_sfn
);

  `include "dbd_defs.vh"
  `include "dbd_ddc_defs.vh"

  localparam ROUND_W = DDC_ACC_W - DDC_HB_SHIFT;
  localparam OUT_W = DDC_DATA_W - DDC_OUT_SHIFT;
  localparam signed [DDC_DATA_W-1:0] DATA_MAX = {1'b0, {(DDC_DATA_W - 1) {1'b1}}};
  localparam signed [DDC_DATA_W-1:0] DATA_MIN = $signed({1'b1, {(DDC_DATA_W - 1) {1'b0}}});
  localparam signed [DBD_SAMP_W-1:0] SAMP_MAX = {1'b0, {(DBD_SAMP_W - 1) {1'b1}}};
  localparam signed [DBD_SAMP_W-1:0] SAMP_MIN = $signed({1'b1, {(DBD_SAMP_W - 1) {1'b0}}});
  localparam signed [ROUND_W-1:0] WIDE_MAX = {
    {(ROUND_W - DDC_DATA_W + 1) {1'b0}}, {(DDC_DATA_W - 1) {1'b1}}
  };
  localparam signed [ROUND_W-1:0] WIDE_MIN = $signed(
      {{(ROUND_W - DDC_DATA_W + 1) {1'b1}}, {(DDC_DATA_W - 1) {1'b0}}}
  );
  localparam signed [DDC_DATA_W:0] OUT_HALF = 1 <<< (DDC_OUT_SHIFT - 1);
  localparam signed [OUT_W:0] OUT_MAX = {
    {(OUT_W - DBD_SAMP_W + 2) {1'b0}}, {(DBD_SAMP_W - 1) {1'b1}}
  };
  localparam signed [OUT_W:0] OUT_MIN = $signed(
      {{(OUT_W - DBD_SAMP_W + 2) {1'b1}}, {(DBD_SAMP_W - 1) {1'b0}}}
  );

  // SHIFT-ADD COEFFICIENTS
  // Pair j holds the taps at distance 9 - 2j from the centre, so pair 4 takes a1 = 20403
  // and pair 0 takes a5 = 248. Each product is split into a high and a low group of
  // signed digits, summed one clock apart.
  function signed [DDC_TERM_W-1:0] coef_high;
    input integer pair;
    input signed [DDC_TERM_W-1:0] p;
    begin
      case (pair)
        0: coef_high = p <<< 8;
        1: coef_high = -(p <<< 10) + (p <<< 7);
        2: coef_high = (p <<< 11) + (p <<< 8);
        3: coef_high = -(p <<< 13) + (p <<< 11) + (p <<< 9);
        default: coef_high = (p <<< 14) + (p <<< 12) - (p <<< 6);
      endcase
    end
  endfunction

  function signed [DDC_TERM_W-1:0] coef_low;
    input integer pair;
    input signed [DDC_TERM_W-1:0] p;
    begin
      case (pair)
        0: coef_low = -(p <<< 3);
        1: coef_low = -(p <<< 3) - p;
        2: coef_low = (p <<< 5) + (p <<< 2) + p;
        3: coef_low = -(p <<< 6) - (p <<< 3) + p;
        default: coef_low = -(p <<< 4) + (p <<< 2) - p;
      endcase
    end
  endfunction

  // EFFECTIVE STAGE COUNT
  // In a layout build with fewer stages, a decimation beyond them gives no output.
  wire [DDC_DECIM_W-1:0] stages = (car_decim == {DDC_DECIM_W{1'b0}}) ? 3'd1 : car_decim;
  wire [DDC_DECIM_W-1:0] last_stage = stages - 3'd1;

  // STAGE STATE
  reg [DBD_SFN_W-1:0] pend_sfn[0:DDC_NSTAGE-1];
  reg [DBD_SFN_W-1:0] even_sfn[0:DDC_NSTAGE-1];
  reg [DDC_NSTAGE-1:0] odd_next;  // next input of the stage is odd
  reg [DDC_NSTAGE-1:0] pending;
  reg [DDC_NSTAGE-1:0] pend_mark;
  reg [DDC_NSTAGE-1:0] even_mark;
  reg en_q;

  // ENGINE PIPELINE
  reg x1_valid;
  reg [DDC_STAGE_W-1:0] x1_stage;
  reg x1_mark;
  reg [DBD_SFN_W-1:0] x1_sfn;
  reg signed [DDC_PAIR_W-1:0] x1_pair_i[0:DDC_NPAIR-1];
  reg signed [DDC_PAIR_W-1:0] x1_pair_q[0:DDC_NPAIR-1];
  reg signed [DDC_DATA_W-1:0] x1_center_i;
  reg signed [DDC_DATA_W-1:0] x1_center_q;
  reg x2_valid;
  reg [DDC_STAGE_W-1:0] x2_stage;
  reg x2_mark;
  reg [DBD_SFN_W-1:0] x2_sfn;
  reg signed [DDC_TERM_W-1:0] x2_high_i[0:DDC_NPAIR-1];
  reg signed [DDC_TERM_W-1:0] x2_high_q[0:DDC_NPAIR-1];
  reg signed [DDC_TERM_W-1:0] x2_low_i[0:DDC_NPAIR-1];
  reg signed [DDC_TERM_W-1:0] x2_low_q[0:DDC_NPAIR-1];
  reg signed [DDC_DATA_W-1:0] x2_center_i;
  reg signed [DDC_DATA_W-1:0] x2_center_q;
  reg x3_valid;
  reg [DDC_STAGE_W-1:0] x3_stage;
  reg x3_mark;
  reg [DBD_SFN_W-1:0] x3_sfn;
  reg signed [DDC_TERM_W-1:0] x3_term_i[0:DDC_NPAIR-1];
  reg signed [DDC_TERM_W-1:0] x3_term_q[0:DDC_NPAIR-1];
  reg signed [DDC_DATA_W-1:0] x3_center_i;
  reg signed [DDC_DATA_W-1:0] x3_center_q;
  reg x4_valid;
  reg [DDC_STAGE_W-1:0] x4_stage;
  reg x4_mark;
  reg [DBD_SFN_W-1:0] x4_sfn;
  reg signed [DDC_ACC_W-1:0] x4_part_i[0:1];
  reg signed [DDC_ACC_W-1:0] x4_part_q[0:1];
  reg x5_valid;
  reg [DDC_STAGE_W-1:0] x5_stage;
  reg x5_mark;
  reg [DBD_SFN_W-1:0] x5_sfn;
  reg signed [DDC_ACC_W-1:0] x5_acc_i;
  reg signed [DDC_ACC_W-1:0] x5_acc_q;

  // ROUND AND SATURATE THE ENGINE RESULT
  wire signed [DDC_ACC_W-1:0] round_i = x5_acc_i + (1 <<< (DDC_HB_SHIFT - 1));
  wire signed [DDC_ACC_W-1:0] round_q = x5_acc_q + (1 <<< (DDC_HB_SHIFT - 1));
  wire signed [ROUND_W-1:0] wide_i = $signed(round_i[DDC_ACC_W-1:DDC_HB_SHIFT]);
  wire signed [ROUND_W-1:0] wide_q = $signed(round_q[DDC_ACC_W-1:DDC_HB_SHIFT]);
  wire signed [DDC_DATA_W-1:0] result_i = (wide_i > WIDE_MAX) ? DATA_MAX : (wide_i < WIDE_MIN) ? DATA_MIN : $signed(
      wide_i[DDC_DATA_W-1:0]
  );
  wire signed [DDC_DATA_W-1:0] result_q = (wide_q > WIDE_MAX) ? DATA_MAX : (wide_q < WIDE_MIN) ? DATA_MIN : $signed(
      wide_q[DDC_DATA_W-1:0]
  );
  wire result_last = (x5_stage == last_stage);
  wire result_next = x5_valid && !result_last;

  // STAGE INPUTS
  reg stage_in_valid[0:DDC_NSTAGE-1];
  reg signed [DDC_DATA_W-1:0] stage_in_i[0:DDC_NSTAGE-1];
  reg signed [DDC_DATA_W-1:0] stage_in_q[0:DDC_NSTAGE-1];
  reg stage_in_mark[0:DDC_NSTAGE-1];
  reg [DBD_SFN_W-1:0] stage_in_sfn[0:DDC_NSTAGE-1];

  integer s1;
  always @(*) begin
    stage_in_valid[0] = in_valid;
    stage_in_i[0] = $signed(in_i);
    stage_in_q[0] = $signed(in_q);
    stage_in_mark[0] = in_mark;
    stage_in_sfn[0] = in_sfn;
    for (s1 = 1; s1 < DDC_NSTAGE; s1 = s1 + 1) begin
      stage_in_valid[s1] = result_next && (x5_stage == s1[DDC_STAGE_W-1:0] - 3'd1);
      stage_in_i[s1] = result_i;
      stage_in_q[s1] = result_q;
      stage_in_mark[s1] = x5_mark;
      stage_in_sfn[s1] = x5_sfn;
    end
  end

  // STAGE SELECT, LOWEST PENDING FIRST
  localparam INDEX_W = (DDC_NSTAGE > 4) ? 3 : (DDC_NSTAGE > 2) ? 2 : 1;  // stage array index

  reg                       select_valid;
  reg     [DDC_STAGE_W-1:0] select_stage;
  wire    [    INDEX_W-1:0] select_index = select_stage[INDEX_W-1:0];

  integer                   s2;
  always @(*) begin
    select_valid = 1'b0;
    select_stage = {DDC_STAGE_W{1'b0}};
    for (s2 = DDC_NSTAGE - 1; s2 >= 0; s2 = s2 - 1) begin
      if (pending[s2]) begin
        select_valid = 1'b1;
        select_stage = s2[DDC_STAGE_W-1:0];
      end
    end
  end

  // STAGE CONTROL
  // The clear follows the registered enable, one clock after EN falls. The engine takes no
  // stage while that register is low, and no input reaches a stage in that clock, so the
  // late clear changes no value.
  reg [DDC_NSTAGE-1:0] pending_next;
  reg [DDC_NSTAGE-1:0] odd_shift;  // the stage input of this clock is odd
  reg [DDC_NSTAGE-1:0] even_shift;

  integer s3;
  always @(*) begin
    pending_next = pending;
    if (select_valid) begin
      pending_next[select_index] = 1'b0;
    end
    for (s3 = 0; s3 < DDC_NSTAGE; s3 = s3 + 1) begin
      odd_shift[s3]  = stage_in_valid[s3] && odd_next[s3];
      even_shift[s3] = stage_in_valid[s3] && !odd_next[s3];
      if (odd_shift[s3]) begin
        pending_next[s3] = 1'b1;
      end
    end
    if (!en_q) begin
      pending_next = {DDC_NSTAGE{1'b0}};
    end
  end

  integer s4;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q <= 1'b0;
      for (s4 = 0; s4 < DDC_NSTAGE; s4 = s4 + 1) begin
        pend_sfn[s4] <= {DBD_SFN_W{1'b0}};
        even_sfn[s4] <= {DBD_SFN_W{1'b0}};
      end
      odd_next  <= {DDC_NSTAGE{1'b0}};
      pending   <= {DDC_NSTAGE{1'b0}};
      pend_mark <= {DDC_NSTAGE{1'b0}};
      even_mark <= {DDC_NSTAGE{1'b0}};
    end else begin
      en_q    <= car_en;
      pending <= pending_next;
      if (!en_q) begin
        odd_next  <= {DDC_NSTAGE{1'b0}};
        pend_mark <= {DDC_NSTAGE{1'b0}};
        even_mark <= {DDC_NSTAGE{1'b0}};
      end else begin
        for (s4 = 0; s4 < DDC_NSTAGE; s4 = s4 + 1) begin
          if (stage_in_valid[s4]) begin
            odd_next[s4] <= !odd_next[s4];
          end
          if (odd_shift[s4]) begin
            pend_mark[s4] <= even_mark[s4] || stage_in_mark[s4];
            pend_sfn[s4]  <= stage_in_mark[s4] ? stage_in_sfn[s4] : even_sfn[s4];
            even_mark[s4] <= 1'b0;
          end else if (even_shift[s4] && stage_in_mark[s4]) begin
            even_mark[s4] <= 1'b1;
            even_sfn[s4]  <= stage_in_sfn[s4];
          end
        end
      end
    end
  end

  // LANE CONTROL COPIES
  // Every tap position of every stage has its own copy of the enable and of the odd flag,
  // and every read lane its own copy of the pending flags, so that no control register
  // drives the whole stage store. The keep attribute stops synthesis from merging them.
  localparam NLANE = DDC_ODD_TAPS + DDC_EVEN_TAPS + 1;  // odd taps, even taps, centre
  localparam NREAD = DDC_ODD_TAPS + 1;  // odd taps and centre
  localparam CENTER_LANE = NLANE - 1;
  localparam CENTER_READ = NREAD - 1;

  reg [NLANE*DDC_NSTAGE-1:0] lane_en;
  reg [NLANE*DDC_NSTAGE-1:0] lane_odd;
  reg [NREAD*DDC_NSTAGE-1:0] read_pend;

  integer l5;
  integer s5;
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_en   <= {(NLANE * DDC_NSTAGE) {1'b0}};
      lane_odd  <= {(NLANE * DDC_NSTAGE) {1'b0}};
      read_pend <= {(NREAD * DDC_NSTAGE) {1'b0}};
    end else begin
      for (l5 = 0; l5 < NLANE; l5 = l5 + 1) begin
        for (s5 = 0; s5 < DDC_NSTAGE; s5 = s5 + 1) begin
          lane_en[l5*DDC_NSTAGE+s5] <= car_en;
          if (!lane_en[l5*DDC_NSTAGE+s5]) begin
            lane_odd[l5*DDC_NSTAGE+s5] <= 1'b0;
          end else if (stage_in_valid[s5]) begin
            lane_odd[l5*DDC_NSTAGE+s5] <= !lane_odd[l5*DDC_NSTAGE+s5];
          end
        end
      end
      for (l5 = 0; l5 < NREAD; l5 = l5 + 1) begin
        read_pend[l5*DDC_NSTAGE+:DDC_NSTAGE] <= pending_next;
      end
    end
  end

  // STAGE LINES
  // Lane j of the odd line holds odd tap j of every stage, and lane j of the even line even
  // tap j. The centre is taken from the oldest even tap at every odd input, because the next
  // even input shifts it out before the engine may reach the stage.
  wire [DDC_NSTAGE*DDC_ODD_TAPS*DDC_DATA_W-1:0] odd_line_i;
  wire [DDC_NSTAGE*DDC_ODD_TAPS*DDC_DATA_W-1:0] odd_line_q;
  wire [DDC_NSTAGE*DDC_EVEN_TAPS*DDC_DATA_W-1:0] even_line_i;
  wire [DDC_NSTAGE*DDC_EVEN_TAPS*DDC_DATA_W-1:0] even_line_q;
  wire [DDC_NSTAGE*DDC_DATA_W-1:0] center_line_i;
  wire [DDC_NSTAGE*DDC_DATA_W-1:0] center_line_q;

  genvar gs;
  genvar gj;
  generate
    for (gs = 0; gs < DDC_NSTAGE; gs = gs + 1) begin : g_stage
      for (gj = 0; gj < DDC_ODD_TAPS; gj = gj + 1) begin : g_odd
        localparam LANE = gj * DDC_NSTAGE + gs;
        localparam BASE = (gs * DDC_ODD_TAPS + gj) * DDC_DATA_W;
        wire [DDC_DATA_W-1:0] shift_i;
        wire [DDC_DATA_W-1:0] shift_q;
        reg  [DDC_DATA_W-1:0] tap_i;
        reg  [DDC_DATA_W-1:0] tap_q;

        if (gj == 0) begin : g_head
          assign shift_i = $unsigned(stage_in_i[gs]);
          assign shift_q = $unsigned(stage_in_q[gs]);
        end else begin : g_body
          assign shift_i = odd_line_i[BASE-DDC_DATA_W+:DDC_DATA_W];
          assign shift_q = odd_line_q[BASE-DDC_DATA_W+:DDC_DATA_W];
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tap_i <= {DDC_DATA_W{1'b0}};
            tap_q <= {DDC_DATA_W{1'b0}};
          end else if (!lane_en[LANE]) begin
            tap_i <= {DDC_DATA_W{1'b0}};
            tap_q <= {DDC_DATA_W{1'b0}};
          end else if (stage_in_valid[gs] && lane_odd[LANE]) begin
            tap_i <= shift_i;
            tap_q <= shift_q;
          end
        end

        assign odd_line_i[BASE+:DDC_DATA_W] = tap_i;
        assign odd_line_q[BASE+:DDC_DATA_W] = tap_q;
      end

      for (gj = 0; gj < DDC_EVEN_TAPS; gj = gj + 1) begin : g_even
        localparam LANE = (DDC_ODD_TAPS + gj) * DDC_NSTAGE + gs;
        localparam BASE = (gs * DDC_EVEN_TAPS + gj) * DDC_DATA_W;
        wire [DDC_DATA_W-1:0] shift_i;
        wire [DDC_DATA_W-1:0] shift_q;
        reg  [DDC_DATA_W-1:0] tap_i;
        reg  [DDC_DATA_W-1:0] tap_q;

        if (gj == 0) begin : g_head
          assign shift_i = $unsigned(stage_in_i[gs]);
          assign shift_q = $unsigned(stage_in_q[gs]);
        end else begin : g_body
          assign shift_i = even_line_i[BASE-DDC_DATA_W+:DDC_DATA_W];
          assign shift_q = even_line_q[BASE-DDC_DATA_W+:DDC_DATA_W];
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tap_i <= {DDC_DATA_W{1'b0}};
            tap_q <= {DDC_DATA_W{1'b0}};
          end else if (!lane_en[LANE]) begin
            tap_i <= {DDC_DATA_W{1'b0}};
            tap_q <= {DDC_DATA_W{1'b0}};
          end else if (stage_in_valid[gs] && !lane_odd[LANE]) begin
            tap_i <= shift_i;
            tap_q <= shift_q;
          end
        end

        assign even_line_i[BASE+:DDC_DATA_W] = tap_i;
        assign even_line_q[BASE+:DDC_DATA_W] = tap_q;
      end

      // centre tap
      localparam CENTER_INDEX = CENTER_LANE * DDC_NSTAGE + gs;
      localparam OLDEST = (gs * DDC_EVEN_TAPS + DDC_EVEN_TAPS - 1) * DDC_DATA_W;
      reg [DDC_DATA_W-1:0] center_i;
      reg [DDC_DATA_W-1:0] center_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          center_i <= {DDC_DATA_W{1'b0}};
          center_q <= {DDC_DATA_W{1'b0}};
        end else if (!lane_en[CENTER_INDEX]) begin
          center_i <= {DDC_DATA_W{1'b0}};
          center_q <= {DDC_DATA_W{1'b0}};
        end else if (stage_in_valid[gs] && lane_odd[CENTER_INDEX]) begin
          center_i <= even_line_i[OLDEST+:DDC_DATA_W];
          center_q <= even_line_q[OLDEST+:DDC_DATA_W];
        end
      end

      assign center_line_i[gs*DDC_DATA_W+:DDC_DATA_W] = center_i;
      assign center_line_q[gs*DDC_DATA_W+:DDC_DATA_W] = center_q;
    end
  endgenerate

  // READ LANES
  // Each read lane picks the lowest pending stage from its own copy of the flags.
  wire [DDC_ODD_TAPS*DDC_DATA_W-1:0] read_odd_i;
  wire [DDC_ODD_TAPS*DDC_DATA_W-1:0] read_odd_q;
  wire [DDC_DATA_W-1:0] read_center_i;
  wire [DDC_DATA_W-1:0] read_center_q;

  genvar gr;
  generate
    for (gr = 0; gr < NREAD; gr = gr + 1) begin : g_read
      wire [DDC_NSTAGE-1:0] flags = read_pend[gr*DDC_NSTAGE+:DDC_NSTAGE];
      wire [DDC_NSTAGE-1:0] pick = flags & ~(flags - 1'b1);  // lowest set flag
      reg [DDC_DATA_W-1:0] word_i;
      reg [DDC_DATA_W-1:0] word_q;

      integer s6;
      always @(*) begin
        word_i = {DDC_DATA_W{1'b0}};
        word_q = {DDC_DATA_W{1'b0}};
        for (s6 = 0; s6 < DDC_NSTAGE; s6 = s6 + 1) begin
          if (pick[s6]) begin
            if (gr == CENTER_READ) begin
              word_i = word_i | center_line_i[s6*DDC_DATA_W+:DDC_DATA_W];
              word_q = word_q | center_line_q[s6*DDC_DATA_W+:DDC_DATA_W];
            end else begin
              word_i = word_i | odd_line_i[(s6*DDC_ODD_TAPS+gr)*DDC_DATA_W+:DDC_DATA_W];
              word_q = word_q | odd_line_q[(s6*DDC_ODD_TAPS+gr)*DDC_DATA_W+:DDC_DATA_W];
            end
          end
        end
      end

      if (gr == CENTER_READ) begin : g_center_word
        assign read_center_i = word_i;
        assign read_center_q = word_q;
      end else begin : g_odd_word
        assign read_odd_i[gr*DDC_DATA_W+:DDC_DATA_W] = word_i;
        assign read_odd_q[gr*DDC_DATA_W+:DDC_DATA_W] = word_q;
      end
    end
  endgenerate

  // X1, PRE-ADD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_valid <= 1'b0;
      x1_mark  <= 1'b0;
    end else begin
      x1_valid <= select_valid && car_en && en_q;
      x1_mark  <= pend_mark[select_index];
    end
  end

  integer j4;
  always @(posedge clk) begin
    x1_stage <= select_stage;
    x1_sfn <= pend_sfn[select_index];
    x1_center_i <= $signed(read_center_i);
    x1_center_q <= $signed(read_center_q);
    for (j4 = 0; j4 < DDC_NPAIR; j4 = j4 + 1) begin
      x1_pair_i[j4] <= $signed(
          read_odd_i[j4*DDC_DATA_W+:DDC_DATA_W]
      ) + $signed(
          read_odd_i[(DDC_ODD_TAPS-1-j4)*DDC_DATA_W+:DDC_DATA_W]
      );
      x1_pair_q[j4] <= $signed(
          read_odd_q[j4*DDC_DATA_W+:DDC_DATA_W]
      ) + $signed(
          read_odd_q[(DDC_ODD_TAPS-1-j4)*DDC_DATA_W+:DDC_DATA_W]
      );
    end
  end

  // X2, DIGIT GROUPS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x2_valid <= 1'b0;
      x2_mark  <= 1'b0;
    end else begin
      x2_valid <= x1_valid && car_en;
      x2_mark  <= x1_mark;
    end
  end

  integer j5;
  always @(posedge clk) begin
    x2_stage <= x1_stage;
    x2_sfn <= x1_sfn;
    x2_center_i <= x1_center_i;
    x2_center_q <= x1_center_q;
    for (j5 = 0; j5 < DDC_NPAIR; j5 = j5 + 1) begin
      x2_high_i[j5] <= coef_high(
          j5, $signed({{(DDC_TERM_W - DDC_PAIR_W) {x1_pair_i[j5][DDC_PAIR_W-1]}}, x1_pair_i[j5]})
      );
      x2_high_q[j5] <= coef_high(
          j5, $signed({{(DDC_TERM_W - DDC_PAIR_W) {x1_pair_q[j5][DDC_PAIR_W-1]}}, x1_pair_q[j5]})
      );
      x2_low_i[j5] <= coef_low(
          j5, $signed({{(DDC_TERM_W - DDC_PAIR_W) {x1_pair_i[j5][DDC_PAIR_W-1]}}, x1_pair_i[j5]})
      );
      x2_low_q[j5] <= coef_low(
          j5, $signed({{(DDC_TERM_W - DDC_PAIR_W) {x1_pair_q[j5][DDC_PAIR_W-1]}}, x1_pair_q[j5]})
      );
    end
  end

  // X3, PRODUCTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x3_valid <= 1'b0;
      x3_mark  <= 1'b0;
    end else begin
      x3_valid <= x2_valid && car_en;
      x3_mark  <= x2_mark;
    end
  end

  integer j6;
  always @(posedge clk) begin
    x3_stage <= x2_stage;
    x3_sfn <= x2_sfn;
    x3_center_i <= x2_center_i;
    x3_center_q <= x2_center_q;
    for (j6 = 0; j6 < DDC_NPAIR; j6 = j6 + 1) begin
      x3_term_i[j6] <= x2_high_i[j6] + x2_low_i[j6];
      x3_term_q[j6] <= x2_high_q[j6] + x2_low_q[j6];
    end
  end

  // X4, PARTIAL SUMS
  // The six terms are summed over two clocks, the centre and the two largest pairs first.
  localparam SPLIT_PAIR = 3;
  wire signed [DDC_ACC_W-1:0] center_term_i = $signed(
      {
        {(DDC_ACC_W - DDC_DATA_W - DDC_CENTER_SHIFT) {x3_center_i[DDC_DATA_W-1]}},
        x3_center_i,
        {DDC_CENTER_SHIFT{1'b0}}
      }
  );
  wire signed [DDC_ACC_W-1:0] center_term_q = $signed(
      {
        {(DDC_ACC_W - DDC_DATA_W - DDC_CENTER_SHIFT) {x3_center_q[DDC_DATA_W-1]}},
        x3_center_q,
        {DDC_CENTER_SHIFT{1'b0}}
      }
  );
  reg signed [DDC_ACC_W-1:0] wide_term_i[0:DDC_NPAIR-1];
  reg signed [DDC_ACC_W-1:0] wide_term_q[0:DDC_NPAIR-1];
  reg signed [DDC_ACC_W-1:0] part_i[0:1];
  reg signed [DDC_ACC_W-1:0] part_q[0:1];

  integer j7;
  always @(*) begin
    for (j7 = 0; j7 < DDC_NPAIR; j7 = j7 + 1) begin
      wide_term_i[j7] =
          $signed({{(DDC_ACC_W - DDC_TERM_W) {x3_term_i[j7][DDC_TERM_W-1]}}, x3_term_i[j7]});
      wide_term_q[j7] =
          $signed({{(DDC_ACC_W - DDC_TERM_W) {x3_term_q[j7][DDC_TERM_W-1]}}, x3_term_q[j7]});
    end
    part_i[0] = center_term_i;
    part_q[0] = center_term_q;
    part_i[1] = {DDC_ACC_W{1'b0}};
    part_q[1] = {DDC_ACC_W{1'b0}};
    for (j7 = 0; j7 < DDC_NPAIR; j7 = j7 + 1) begin
      if (j7 >= SPLIT_PAIR) begin
        part_i[0] = part_i[0] + wide_term_i[j7];
        part_q[0] = part_q[0] + wide_term_q[j7];
      end else begin
        part_i[1] = part_i[1] + wide_term_i[j7];
        part_q[1] = part_q[1] + wide_term_q[j7];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x4_valid <= 1'b0;
      x4_mark  <= 1'b0;
    end else begin
      x4_valid <= x3_valid && car_en;
      x4_mark  <= x3_mark;
    end
  end

  always @(posedge clk) begin
    x4_stage <= x3_stage;
    x4_sfn <= x3_sfn;
    x4_part_i[0] <= part_i[0];
    x4_part_i[1] <= part_i[1];
    x4_part_q[0] <= part_q[0];
    x4_part_q[1] <= part_q[1];
  end

  // X5, ACCUMULATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x5_valid <= 1'b0;
      x5_mark  <= 1'b0;
    end else begin
      x5_valid <= x4_valid && car_en;
      x5_mark  <= x4_mark;
    end
  end

  always @(posedge clk) begin
    x5_stage <= x4_stage;
    x5_sfn   <= x4_sfn;
    x5_acc_i <= x4_part_i[0] + x4_part_i[1];
    x5_acc_q <= x4_part_q[0] + x4_part_q[1];
  end

  // OUTPUT, GAIN 1/2
  wire signed [DDC_DATA_W:0] out_round_i = $signed({result_i[DDC_DATA_W-1], result_i}) + OUT_HALF;
  wire signed [DDC_DATA_W:0] out_round_q = $signed({result_q[DDC_DATA_W-1], result_q}) + OUT_HALF;
  wire signed [OUT_W:0] out_wide_i = $signed(out_round_i[DDC_DATA_W:DDC_OUT_SHIFT]);
  wire signed [OUT_W:0] out_wide_q = $signed(out_round_q[DDC_DATA_W:DDC_OUT_SHIFT]);
  wire signed [DBD_SAMP_W-1:0] out_sat_i = (out_wide_i > OUT_MAX) ? SAMP_MAX : (out_wide_i < OUT_MIN) ? SAMP_MIN : $signed(
      out_wide_i[DBD_SAMP_W-1:0]
  );
  wire signed [DBD_SAMP_W-1:0] out_sat_q = (out_wide_q > OUT_MAX) ? SAMP_MAX : (out_wide_q < OUT_MIN) ? SAMP_MIN : $signed(
      out_wide_q[DBD_SAMP_W-1:0]
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_i     <= {DBD_SAMP_W{1'b0}};
      out_q     <= {DBD_SAMP_W{1'b0}};
      out_sf    <= 1'b0;
      out_sfn   <= {DBD_SFN_W{1'b0}};
    end else begin
      out_valid <= x5_valid && result_last && car_en;
      out_sf    <= x5_valid && result_last && car_en && x5_mark;
      if (x5_valid && result_last) begin
        out_i   <= $unsigned(out_sat_i);
        out_q   <= $unsigned(out_sat_q);
        out_sfn <= x5_sfn;
      end
    end
  end

endmodule
