// Estimate pipeline: block phase, Es/N0 in dB, LLR scale and amplitude gain.
module dbd_trk_est (
    clk,
    rst_n,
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
    est_out_valid,
    est_out_hdr,
    est_out_car,
    est_out_phase,
    est_out_gain,
    est_out_shift,
    est_out_scale,
    est_out_esno,
    est_out_qsum,
    est_out_code
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam TAG_W = 1 + DBD_CAR_W + DBD_END_W + 1;
  localparam MC_PROD_W = TRK_MSUM_W + 1 + 17;
  localparam TK_PROD_W = TRK_PSUM_W + 1 + 20;
  localparam HSQ_W = 2 * (TRK_MAG_W + 1);
  localparam NQ_W = TRK_QSUM_W + TRK_NSUM_W + 2;
  localparam KT_W = TRK_QSUM_W + TRK_KSUM_W + 2;
  localparam ESNO_PROD_W = TRK_LR_W + 16;
  localparam DEPTH = 13;

  input wire clk;
  input wire rst_n;
  input wire est_in_valid;
  input wire est_in_hdr;
  input wire [DBD_CAR_W-1:0] est_in_car;
  input wire [TRK_C_W-1:0] est_in_x;
  input wire [TRK_C_W-1:0] est_in_y;
  input wire [DBD_END_W-1:0] est_in_code;
  input wire est_in_none;
  output wire est_late_hdr;
  output wire [DBD_CAR_W-1:0] est_late_car;
  input wire [TRK_MSUM_W-1:0] est_late_msum;
  input wire [TRK_QSUM_W-1:0] est_late_qsum;
  input wire [TRK_PSUM_W-1:0] est_late_psum;
  input wire [TRK_NSUM_W-1:0] est_late_nsum;
  input wire [TRK_KSUM_W-1:0] est_late_ksum;
  output reg est_out_valid;
  output wire est_out_hdr;
  output wire [DBD_CAR_W-1:0] est_out_car;
  output reg [TRK_PHASE_W-1:0] est_out_phase;
  output reg [TRK_GAIN_W-1:0] est_out_gain;
  output reg [TRK_SHIFT_W-1:0] est_out_shift;
  output reg [DBD_SCALE_W-1:0] est_out_scale;
  output reg [DBD_ESNO_W-1:0] est_out_esno;
  output reg [TRK_QSUM_W-1:0] est_out_qsum;
  output wire [DBD_END_W-1:0] est_out_code;

  // CORDIC
  wire cordic_valid;
  wire [TRK_PHASE_W-1:0] cordic_phase;
  wire [TRK_MAG_W-1:0] cordic_mag;
  wire [TAG_W-1:0] cordic_tag;

  dbd_trk_cordic #(
      .TAG_W(TAG_W)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(est_in_valid),
      .in_x(est_in_x),
      .in_y(est_in_y),
      .in_tag({est_in_hdr, est_in_car, est_in_code, est_in_none}),
      .out_valid(cordic_valid),
      .out_phase(cordic_phase),
      .out_mag(cordic_mag),
      .out_tag(cordic_tag)
  );

  // REQUEST SUMS
  // The sums of a request are fetched from the reader in the clock its CORDIC result leaves,
  // so only the request's own fields ride the CORDIC.
  assign est_late_hdr = cordic_tag[TAG_W-1];
  assign est_late_car = cordic_tag[TAG_W-2-:DBD_CAR_W];

  // TAG DELAY LINE
  reg valid_q[1:DEPTH-1];
  reg [TAG_W-1:0] tag_q[1:DEPTH];
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 1; s < DEPTH; s = s + 1) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[1] <= cordic_valid;
      for (s = 2; s < DEPTH; s = s + 1) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always @(posedge clk) begin
    tag_q[1] <= cordic_tag;
    for (s = 2; s <= DEPTH; s = s + 1) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // MAGNITUDE SUM WITHOUT CORDIC GAIN
  reg [TRK_MSUM_W-1:0] msum1;

  always @(posedge clk) begin
    msum1 <= est_late_msum + {{(TRK_MSUM_W - TRK_MAG_W) {1'b0}}, cordic_mag};
  end

  wire signed [MC_PROD_W-1:0] mc_product;

  dbd_mult #(
      .A_W(TRK_MSUM_W + 1),
      .B_W(17)
  ) u_mc (
      .clk(clk),
      .a($signed({1'b0, msum1})),
      .b(17'sd39797),
      .product(mc_product)
  );

  reg  [ TRK_MC_W-1:0] mc4;
  wire [MC_PROD_W-1:0] mc_rounded = $unsigned(mc_product) + 45'd32768;

  always @(posedge clk) begin
    mc4 <= mc_rounded[TRK_MC_W+15:16];
  end

  // BLOCK POWERS AND ENERGY TERM
  reg [TRK_PSUM_W-1:0] psum1;

  always @(posedge clk) begin
    psum1 <= est_late_psum;
  end

  wire signed [HSQ_W-1:0] hdr_square;
  wire signed [TK_PROD_W-1:0] tk_product;

  dbd_mult #(
      .A_W(TRK_MAG_W + 1),
      .B_W(TRK_MAG_W + 1)
  ) u_hdr_square (
      .clk(clk),
      .a($signed({1'b0, cordic_mag})),
      .b($signed({1'b0, cordic_mag})),
      .product(hdr_square)
  );

  dbd_mult #(
      .A_W(TRK_PSUM_W + 1),
      .B_W(20)
  ) u_tk (
      .clk(clk),
      .a($signed({1'b0, psum1})),
      .b(20'sd355444),
      .product(tk_product)
  );

  reg [TRK_QSUM_W-1:0] qbase1;
  reg [TRK_QSUM_W-1:0] qbase2;
  reg [TRK_KSUM_W-1:0] ksum_q[1:4];
  reg [TRK_NSUM_W-1:0] nsum_q[1:4];
  reg [TRK_QSUM_W-1:0] qsum_q[3:4];
  reg [TRK_QSUM_W-1:0] tk4;
  wire [HSQ_W-1:0] hdr_square_bits = $unsigned(hdr_square);
  wire [TK_PROD_W-1:0] tk_rounded = $unsigned(tk_product) + 53'd128;

  always @(posedge clk) begin
    qbase1 <= est_late_qsum;
    qbase2 <= qbase1;
    ksum_q[1] <= est_late_ksum;
    nsum_q[1] <= est_late_nsum;
    for (s = 2; s <= 4; s = s + 1) begin
      ksum_q[s] <= ksum_q[s-1];
      nsum_q[s] <= nsum_q[s-1];
    end
    qsum_q[3] <= qbase2 + hdr_square_bits[TRK_QSUM_W+4:5];
    qsum_q[4] <= qsum_q[3];
    tk4 <= tk_rounded[TRK_QSUM_W+7:8];
  end

  // HEADER PHASE AND POWER SUM
  // Header requests come at least 32 clocks apart, so these hold until the estimate leaves.
  always @(posedge clk) begin
    if (cordic_valid && est_late_hdr) begin
      est_out_phase <= cordic_phase;
    end
    if (valid_q[4] && tag_q[4][TAG_W-1]) begin
      est_out_qsum <= qsum_q[4];
    end
  end

  // SIGNAL AND NOISE TERMS
  wire signed [NQ_W-1:0] nq_product;
  wire signed [KT_W-1:0] kt_product;

  dbd_mult #(
      .A_W(TRK_QSUM_W + 1),
      .B_W(TRK_NSUM_W + 1)
  ) u_nq (
      .clk(clk),
      .a($signed({1'b0, qsum_q[4]})),
      .b($signed({1'b0, nsum_q[4]})),
      .product(nq_product)
  );

  dbd_mult #(
      .A_W(TRK_QSUM_W + 1),
      .B_W(TRK_KSUM_W + 1)
  ) u_kt (
      .clk(clk),
      .a($signed({1'b0, tk4})),
      .b($signed({1'b0, ksum_q[4]})),
      .product(kt_product)
  );

  wire signed [TRK_QSUM_W:0] v_raw = $signed({1'b0, tk4}) - $signed({1'b0, qsum_q[4]});
  wire signed [TRK_U_W-1:0] u_raw = $signed(
      {{(TRK_U_W - NQ_W) {nq_product[NQ_W-1]}}, nq_product}
  ) - $signed(
      {{(TRK_U_W - KT_W) {kt_product[KT_W-1]}}, kt_product}
  );
  reg [TRK_QSUM_W-1:0] v5;
  reg [TRK_U_W-2:0] u7;

  always @(posedge clk) begin
    v5 <= (v_raw < 1) ? {{(TRK_QSUM_W - 1) {1'b0}}, 1'b1} : v_raw[TRK_QSUM_W-1:0];
    u7 <= (u_raw < 1) ? {{(TRK_U_W - 2) {1'b0}}, 1'b1} : u_raw[TRK_U_W-2:0];
  end

  // LOGS
  wire [TRK_LG_W-1:0] lg_m;
  wire [TRK_LG_W-1:0] lg_n;
  wire [TRK_LG_W-1:0] lg_v;
  wire [TRK_LG_W-1:0] lg_u;

  dbd_trk_lg #(
      .IN_W(TRK_MC_W)
  ) u_lg_m (
      .clk(clk),
      .in_value(mc4),
      .out_lg(lg_m)
  );

  dbd_trk_lg #(
      .IN_W(TRK_NSUM_W)
  ) u_lg_n (
      .clk(clk),
      .in_value(nsum_q[4]),
      .out_lg(lg_n)
  );

  dbd_trk_lg #(
      .IN_W(TRK_QSUM_W)
  ) u_lg_v (
      .clk(clk),
      .in_value(v5),
      .out_lg(lg_v)
  );

  dbd_trk_lg #(
      .IN_W(TRK_U_W - 1)
  ) u_lg_u (
      .clk(clk),
      .in_value(u7),
      .out_lg(lg_u)
  );

  reg [TRK_LG_W-1:0] lg_m7;
  reg [TRK_LG_W-1:0] lg_n7;
  reg [TRK_LG_W-1:0] lg_v8;
  reg [TRK_LG_W-1:0] lg_m8;
  reg [TRK_LG_W-1:0] lg_n8;
  reg [TRK_LG_W-1:0] lg_v9;
  reg [TRK_LG_W-1:0] lg_m9;
  reg [TRK_LG_W-1:0] lg_n9;

  always @(posedge clk) begin
    lg_m7 <= lg_m;
    lg_n7 <= lg_n;
    lg_v8 <= lg_v;
    lg_m8 <= lg_m7;
    lg_n8 <= lg_n7;
    lg_v9 <= lg_v8;
    lg_m9 <= lg_m8;
    lg_n9 <= lg_n8;
  end

  // LOG RATIOS
  wire signed [TRK_LR_W-1:0] lg_m_s = $signed({{(TRK_LR_W - TRK_LG_W) {1'b0}}, lg_m9});
  wire signed [TRK_LR_W-1:0] lg_n_s = $signed({{(TRK_LR_W - TRK_LG_W) {1'b0}}, lg_n9});
  wire signed [TRK_LR_W-1:0] lg_v_s = $signed({{(TRK_LR_W - TRK_LG_W) {1'b0}}, lg_v9});
  wire signed [TRK_LR_W-1:0] lg_u_s = $signed({{(TRK_LR_W - TRK_LG_W) {1'b0}}, lg_u});
  reg signed  [TRK_LR_W-1:0] ratio10;
  reg signed  [TRK_LR_W-1:0] gain_log10;

  always @(posedge clk) begin
    ratio10 <= lg_u_s - lg_v_s - lg_n_s;
    gain_log10 <= TRK_GAIN_OFS + lg_n_s - lg_m_s;
  end

  // ES/N0 IN DB
  wire signed [ESNO_PROD_W-1:0] esno_product;

  dbd_mult #(
      .A_W(TRK_LR_W),
      .B_W(16)
  ) u_esno (
      .clk(clk),
      .a(ratio10),
      .b(16'sd12330),
      .product(esno_product)
  );

  wire signed [ESNO_PROD_W-1:0] esno_rounded = esno_product + 36'sd32768;
  wire signed [ESNO_PROD_W-17:0] esno_db = $signed(esno_rounded[ESNO_PROD_W-1:16]);

  // SCALE AND GAIN FROM THE EXPONENT TABLE
  wire signed [TRK_LR_W-1:0] scale_log = ratio10 + TRK_SCALE_OFS;
  wire signed [TRK_LR_W-13:0] scale_exp = $signed(scale_log[TRK_LR_W-1:12]);
  wire [15:0] scale_mant;
  wire signed [TRK_LR_W-13:0] gain_exp = $signed(gain_log10[TRK_LR_W-1:12]);
  wire [15:0] gain_mant;

  dbd_trk_ex_rom u_ex_scale (
      .index(scale_log[11:4]),
      .value(scale_mant)
  );

  dbd_trk_ex_rom u_ex_gain (
      .index(gain_log10[11:4]),
      .value(gain_mant)
  );

  wire [30:0] scale_wide = {15'd0, scale_mant} << scale_exp[3:0];
  wire signed [TRK_LR_W-12:0] gain_exp_wide = $signed({gain_exp[TRK_LR_W-13], gain_exp});
  wire signed [TRK_LR_W-12:0] shift_raw = 9'sd15 - gain_exp_wide;

  reg [DBD_SCALE_W-1:0] scale11;
  reg [TRK_GAIN_W-1:0] gain11;
  reg [TRK_SHIFT_W-1:0] shift11;
  reg [DBD_SCALE_W-1:0] scale12;
  reg [TRK_GAIN_W-1:0] gain12;
  reg [TRK_SHIFT_W-1:0] shift12;

  always @(posedge clk) begin
    scale12 <= scale11;
    gain12  <= gain11;
    shift12 <= shift11;
  end

  always @(posedge clk) begin
    if (scale_log < 0) begin
      scale11 <= {DBD_SCALE_W{1'b0}};
    end else if (scale_exp >= 16) begin
      scale11 <= {DBD_SCALE_W{1'b1}};
    end else begin
      scale11 <= scale_wide[30:15];
    end
    gain11 <= gain_mant;
    if (shift_raw < 1) begin
      shift11 <= 5'd1;
    end else if (shift_raw > 31) begin
      shift11 <= 5'd31;
    end else begin
      shift11 <= shift_raw[TRK_SHIFT_W-1:0];
    end
  end

  // OUTPUT
  wire last_none = tag_q[DEPTH-1][0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_out_valid <= 1'b0;
    end else begin
      est_out_valid <= valid_q[DEPTH-1];
    end
  end

  always @(posedge clk) begin
    est_out_gain  <= gain12;
    est_out_shift <= shift12;
    est_out_scale <= scale12;
    if (last_none) begin
      est_out_esno <= TRK_ESNO_NONE;
    end else if (esno_db > 32767) begin
      est_out_esno <= 16'h7fff;
    end else if (esno_db < -32768) begin
      est_out_esno <= 16'h8000;
    end else begin
      est_out_esno <= esno_db[DBD_ESNO_W-1:0];
    end
  end

  assign est_out_hdr  = tag_q[DEPTH][TAG_W-1];
  assign est_out_car  = tag_q[DEPTH][TAG_W-2-:DBD_CAR_W];
  assign est_out_code = tag_q[DEPTH][1+:DBD_END_W];

endmodule
