// Header correlation of the tracker reader over the stored header symbols.
module dbd_trk_rd_hdr (
    clk,
    rst_n,
    busy,
    reading,
    job_type,
    job_step,
    result_rdata,
    store_rdata,
    job_mc,
    job_pre_mag,
    job_pre_energy,
    job_pre_count,
    hdr_x_total,
    hdr_y_total,
    hdr_e_total
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam RESULT_W = 32 + DBD_MC_W + TRK_MAG_W + TRK_PRE_E_W + TRK_PRE_N_W;
  localparam STEP_W = 7;
  localparam C_LO_W = (TRK_C_W + 1) / 2;
  localparam C_HI_W = TRK_C_W - C_LO_W;
  localparam HE_LO_W = TRK_HDR_E_W / 2;
  localparam HE_HI_W = TRK_HDR_E_W - HE_LO_W;

  input wire clk;
  input wire rst_n;
  input wire busy;
  input wire reading;
  input wire [1:0] job_type;
  input wire [STEP_W-1:0] job_step;
  input wire [RESULT_W-1:0] result_rdata;
  input wire [TRK_STORE_W-1:0] store_rdata;
  output reg [DBD_MC_W-1:0] job_mc;
  output reg [TRK_MAG_W-1:0] job_pre_mag;
  output reg [TRK_PRE_E_W-1:0] job_pre_energy;
  output reg [TRK_PRE_N_W-1:0] job_pre_count;
  output wire [TRK_C_W-1:0] hdr_x_total;
  output wire [TRK_C_W-1:0] hdr_y_total;
  output wire [TRK_HDR_E_W-1:0] hdr_e_total;

  // FIELDS OF THE HEADER JOB
  reg [31:0] job_bits;
  wire setup_seen = busy && (job_step == 1);

  always @(posedge clk) begin
    if (setup_seen && (job_type == TRK_UNIT_HDR)) begin
      {job_bits, job_mc, job_pre_mag, job_pre_energy, job_pre_count} <= result_rdata;
    end
  end

  // STORE READS
  reg read_q;
  reg [1:0] read_type_q;
  reg [5:0] read_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= reading;
    end
  end

  always @(posedge clk) begin
    read_type_q  <= job_type;
    read_index_q <= job_step[5:0] - 1'b1;
  end

  // HEADER CORRELATION
  // The store registers its read word, because the RAM output arrives late in the clock, so the
  // word reaches stage h0 two clocks after the read and the signs are registered beside it.
  wire hdr_data = read_q && (read_type_q == TRK_UNIT_HDR);
  wire hdr_bit = job_bits[read_index_q[4:0]];
  reg h0_valid;
  reg h0_first;
  reg h0_neg_a;
  reg h0_neg_b;
  wire [TRK_STORE_W-1:0] h0_word = store_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h0_valid <= 1'b0;
    end else begin
      h0_valid <= hdr_data;
    end
  end

  // (a, b) = (1 - 2c)(1 + j) j^k
  always @(posedge clk) begin
    h0_first <= (read_index_q == 0);
    h0_neg_a <= hdr_bit ^ (read_index_q[1] ^ read_index_q[0]);
    h0_neg_b <= hdr_bit ^ read_index_q[1];
  end

  wire signed [TRK_Z_W-1:0] hdr_i = $signed(
      {{(TRK_Z_W - DBD_SAMP_W) {h0_word[DBD_SAMP_W-1]}}, h0_word[DBD_SAMP_W-1:0]}
  );
  wire signed [TRK_Z_W-1:0] hdr_q = $signed(
      {{(TRK_Z_W - DBD_SAMP_W) {h0_word[TRK_STORE_W-1]}}, h0_word[TRK_STORE_W-1:DBD_SAMP_W]}
  );
  wire signed [TRK_Z_W-1:0] a_i = h0_neg_a ? -hdr_i : hdr_i;
  wire signed [TRK_Z_W-1:0] a_q = h0_neg_a ? -hdr_q : hdr_q;
  wire signed [TRK_Z_W-1:0] b_i = h0_neg_b ? -hdr_i : hdr_i;
  wire signed [TRK_Z_W-1:0] b_q = h0_neg_b ? -hdr_q : hdr_q;

  reg h1_valid;
  reg h1_first;
  reg signed [TRK_Z_W-1:0] h1_zi;
  reg signed [TRK_Z_W-1:0] h1_zq;
  reg h2_valid;
  reg h2_first;
  reg signed [TRK_Z_W-1:0] h2_zi;
  reg signed [TRK_Z_W-1:0] h2_zq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h1_valid <= 1'b0;
      h2_valid <= 1'b0;
    end else begin
      h1_valid <= h0_valid;
      h2_valid <= h1_valid;
    end
  end

  always @(posedge clk) begin
    h1_first <= h0_first;
    h1_zi    <= a_i + b_q;
    h1_zq    <= a_q - b_i;
    h2_first <= h1_first;
    h2_zi    <= h1_zi;
    h2_zq    <= h1_zq;
  end

  wire signed [2*DBD_SAMP_W-1:0] square_i;
  wire signed [2*DBD_SAMP_W-1:0] square_q;

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DBD_SAMP_W)
  ) u_square_i (
      .clk(clk),
      .a($signed(h0_word[DBD_SAMP_W-1:0])),
      .b($signed(h0_word[DBD_SAMP_W-1:0])),
      .product(square_i)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DBD_SAMP_W)
  ) u_square_q (
      .clk(clk),
      .a($signed(h0_word[TRK_STORE_W-1:DBD_SAMP_W])),
      .b($signed(h0_word[TRK_STORE_W-1:DBD_SAMP_W])),
      .product(square_q)
  );

  wire [2*DBD_SAMP_W:0] square_sum = {1'b0, square_i} + {1'b0, square_q};
  wire [TRK_E1_W-1:0] hdr_term_e = square_sum[TRK_E1_W+7:8];

  // Header sums add their low halves in stage h2 and their high halves, with the registered
  // carry, in stage h3. Sums are kept as bit patterns.
  wire [TRK_C_W-1:0] hdr_term_x = {{(TRK_C_W - TRK_Z_W) {h2_zi[TRK_Z_W-1]}}, h2_zi};
  wire [TRK_C_W-1:0] hdr_term_y = {{(TRK_C_W - TRK_Z_W) {h2_zq[TRK_Z_W-1]}}, h2_zq};
  wire [TRK_HDR_E_W-1:0] hdr_term_e_wide = {{(TRK_HDR_E_W - TRK_E1_W) {1'b0}}, hdr_term_e};
  reg [C_LO_W-1:0] hdr_x_lo;
  reg [C_LO_W-1:0] hdr_y_lo;
  reg [HE_LO_W-1:0] hdr_e_lo;

  wire [C_LO_W:0] hdr_x_lo_next = {1'b0, h2_first ? {C_LO_W{1'b0}} : hdr_x_lo} +
      {1'b0, hdr_term_x[C_LO_W-1:0]};
  wire [C_LO_W:0] hdr_y_lo_next = {1'b0, h2_first ? {C_LO_W{1'b0}} : hdr_y_lo} +
      {1'b0, hdr_term_y[C_LO_W-1:0]};
  wire [HE_LO_W:0] hdr_e_lo_next = {1'b0, h2_first ? {HE_LO_W{1'b0}} : hdr_e_lo} +
      {1'b0, hdr_term_e_wide[HE_LO_W-1:0]};

  always @(posedge clk) begin
    if (h2_valid) begin
      hdr_x_lo <= hdr_x_lo_next[C_LO_W-1:0];
      hdr_y_lo <= hdr_y_lo_next[C_LO_W-1:0];
      hdr_e_lo <= hdr_e_lo_next[HE_LO_W-1:0];
    end
  end

  reg h3_valid;
  reg h3_first;
  reg [C_LO_W-1:0] h3_x_lo;
  reg [C_LO_W-1:0] h3_y_lo;
  reg [HE_LO_W-1:0] h3_e_lo;
  reg h3_x_carry;
  reg h3_y_carry;
  reg h3_e_carry;
  reg [C_HI_W-1:0] h3_x_term;
  reg [C_HI_W-1:0] h3_y_term;
  reg [HE_HI_W-1:0] h3_e_term;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h3_valid <= 1'b0;
    end else begin
      h3_valid <= h2_valid;
    end
  end

  always @(posedge clk) begin
    h3_first <= h2_first;
    {h3_x_carry, h3_x_lo} <= hdr_x_lo_next;
    {h3_y_carry, h3_y_lo} <= hdr_y_lo_next;
    {h3_e_carry, h3_e_lo} <= hdr_e_lo_next;
    h3_x_term <= hdr_term_x[TRK_C_W-1:C_LO_W];
    h3_y_term <= hdr_term_y[TRK_C_W-1:C_LO_W];
    h3_e_term <= hdr_term_e_wide[TRK_HDR_E_W-1:HE_LO_W];
  end

  reg [C_HI_W-1:0] hdr_x_hi;
  reg [C_HI_W-1:0] hdr_y_hi;
  reg [HE_HI_W-1:0] hdr_e_hi;

  wire [C_HI_W-1:0] hdr_x_hi_next = (h3_first ? {C_HI_W{1'b0}} : hdr_x_hi) + h3_x_term +
      {{(C_HI_W - 1) {1'b0}}, h3_x_carry};
  wire [C_HI_W-1:0] hdr_y_hi_next = (h3_first ? {C_HI_W{1'b0}} : hdr_y_hi) + h3_y_term +
      {{(C_HI_W - 1) {1'b0}}, h3_y_carry};
  wire [HE_HI_W-1:0] hdr_e_hi_next = (h3_first ? {HE_HI_W{1'b0}} : hdr_e_hi) + h3_e_term +
      {{(HE_HI_W - 1) {1'b0}}, h3_e_carry};

  always @(posedge clk) begin
    if (h3_valid) begin
      hdr_x_hi <= hdr_x_hi_next;
      hdr_y_hi <= hdr_y_hi_next;
      hdr_e_hi <= hdr_e_hi_next;
    end
  end

  assign hdr_x_total = {hdr_x_hi_next, h3_x_lo};
  assign hdr_y_total = {hdr_y_hi_next, h3_y_lo};
  assign hdr_e_total = {hdr_e_hi_next, h3_e_lo};

endmodule
