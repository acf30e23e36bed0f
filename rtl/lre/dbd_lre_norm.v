// Strips the UW symbol from one preamble word and scales it to the correlator width.
module dbd_lre_norm (
    word,
    exponent,
    wq_re,
    wq_im
);

  `include "dbd_lre_defs.vh"

  input wire [LRE_BUF_W-1:0] word;
  input wire [LRE_EXP_W-1:0] exponent;
  output signed [LRE_WQ_W-1:0] wq_re;
  output signed [LRE_WQ_W-1:0] wq_im;

  localparam RAW_W = 17;
  localparam SHIFTED_W = 32;
  localparam ROUND_SHIFT = 6;

  wire [1:0] tag = word[33:32];
  wire signed [RAW_W-1:0] in_i = $signed({word[15], word[15:0]});
  wire signed [RAW_W-1:0] in_q = $signed({word[31], word[31:16]});

  // UW REMOVAL, w = r (-j)^g
  reg signed [RAW_W-1:0] raw_re;
  reg signed [RAW_W-1:0] raw_im;

  always @(*) begin
    case (tag)
      2'd0: begin
        raw_re = in_i;
        raw_im = in_q;
      end
      2'd1: begin
        raw_re = in_q;
        raw_im = -in_i;
      end
      2'd3: begin
        raw_re = -in_i;
        raw_im = -in_q;
      end
      default: begin
        raw_re = -in_q;
        raw_im = in_i;
      end
    endcase
  end

  // BLOCK SCALING
  wire signed [SHIFTED_W-1:0] wide_re = $signed({{(SHIFTED_W - RAW_W) {raw_re[RAW_W-1]}}, raw_re});
  wire signed [SHIFTED_W-1:0] wide_im = $signed({{(SHIFTED_W - RAW_W) {raw_im[RAW_W-1]}}, raw_im});
  wire signed [SHIFTED_W-1:0] shifted_re = wide_re <<< exponent;
  wire signed [SHIFTED_W-1:0] shifted_im = wide_im <<< exponent;
  wire signed [SHIFTED_W-1:0] rounded_re = (shifted_re + 32'sd32) >>> ROUND_SHIFT;
  wire signed [SHIFTED_W-1:0] rounded_im = (shifted_im + 32'sd32) >>> ROUND_SHIFT;

  function automatic signed [LRE_WQ_W-1:0] clamp;
    input signed [SHIFTED_W-1:0] value;
    begin
      if (value > LRE_WQ_MAX) begin
        clamp = LRE_WQ_MAX;
      end else if (value < -LRE_WQ_MAX) begin
        clamp = -LRE_WQ_MAX;
      end else begin
        clamp = $signed(value[LRE_WQ_W-1:0]);
      end
    end
  endfunction

  assign wq_re = clamp(rounded_re);
  assign wq_im = clamp(rounded_im);

endmodule
