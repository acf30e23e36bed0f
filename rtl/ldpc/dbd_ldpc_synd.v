// Hard-decision banks and the per-layer syndrome of the hard decisions of the previous iteration.
module dbd_ldpc_synd (
    clk,
    rst_n,
    ld_we,
    ld_col,
    ld_llr,
    is_fire,
    is_col,
    is_bank,
    s1_valid,
    s1_first_occ,
    s1_synd,
    s1_shift,
    s1_col,
    s1_bank,
    post_sign,
    s2_valid,
    s2_first,
    s2_last,
    s2_first_pass,
    s3_valid,
    s3_last_pass,
    pass_done,
    pass_zero,
    wb_act,
    wb_re,
    wb_col,
    wb_bank,
    wb_data
);

  `include "dbd_defs.vh"
  `include "dbd_ldpc_defs.vh"

  input wire clk;
  input wire rst_n;
  // channel load, written to both banks
  input wire ld_we;
  input wire [LDPC_COL_W-1:0] ld_col;
  input wire [LDPC_LLR_ROW_W-1:0] ld_llr;
  // issue
  input wire is_fire;
  input wire [LDPC_COL_W-1:0] is_col;
  input wire is_bank;
  // stage 1
  input wire s1_valid;
  input wire s1_first_occ;
  input wire s1_synd;
  input wire [LDPC_SHIFT_W-1:0] s1_shift;
  input wire [LDPC_COL_W-1:0] s1_col;
  input wire s1_bank;
  input wire [LDPC_LANES-1:0] post_sign;
  // stage 2
  input wire s2_valid;
  input wire s2_first;
  input wire s2_last;
  input wire s2_first_pass;
  // stage 3
  input wire s3_valid;
  input wire s3_last_pass;
  output wire pass_done;
  output wire pass_zero;
  // write-back: wb_act for the whole write-back phase, in which the issue stage does not fire
  input wire wb_act;
  input wire wb_re;
  input wire [LDPC_COL_W-1:0] wb_col;
  input wire wb_bank;
  output wire [LDPC_LANES-1:0] wb_data;

  localparam HD_AW = 7;

  genvar i;

  // CHANNEL SIGNS
  wire [LDPC_LANES-1:0] ld_sign;

  generate
    for (i = 0; i < LDPC_LANES; i = i + 1) begin : g_sign
      assign ld_sign[i] = ld_llr[i*LDPC_CH_W+LDPC_CH_W-1];
    end
  endgenerate

  // BANKS
  reg cap_we;
  reg cap_bank;
  reg [LDPC_COL_W-1:0] cap_col;
  reg [LDPC_LANES-1:0] cap_data;
  reg rd_bank;
  wire [LDPC_LANES-1:0] bank0_rdata;
  wire [LDPC_LANES-1:0] bank1_rdata;
  // The read address follows the phase, not the read enable, because wb_re depends on the LLR
  // buffer write grant late in the clock and the address fans out over the whole bank.
  wire hd_re = is_fire | wb_re;
  wire [LDPC_COL_W-1:0] hd_raddr = wb_act ? wb_col : is_col;

  dbd_ram_1r1w #(
      .DEPTH(LDPC_MAX_COLS),
      .WIDTH(LDPC_LANES),
      .AW   (HD_AW)
  ) u_bank0 (
      .clk      (clk),
      .ram_re   (hd_re),
      .ram_raddr(hd_raddr),
      .ram_rdata(bank0_rdata),
      .ram_we   (ld_we | (cap_we & ~cap_bank)),
      .ram_waddr(ld_we ? ld_col : cap_col),
      .ram_wdata(ld_we ? ld_sign : cap_data)
  );

  dbd_ram_1r1w #(
      .DEPTH(LDPC_MAX_COLS),
      .WIDTH(LDPC_LANES),
      .AW   (HD_AW)
  ) u_bank1 (
      .clk      (clk),
      .ram_re   (hd_re),
      .ram_raddr(hd_raddr),
      .ram_rdata(bank1_rdata),
      .ram_we   (ld_we | (cap_we & cap_bank)),
      .ram_waddr(ld_we ? ld_col : cap_col),
      .ram_wdata(ld_we ? ld_sign : cap_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_bank <= 1'b0;
    end else if (hd_re) begin
      rd_bank <= wb_act ? wb_bank : is_bank;
    end
  end

  wire [LDPC_LANES-1:0] bank_rdata = rd_bank ? bank1_rdata : bank0_rdata;

  assign wb_data = bank_rdata;

  // STAGE 1, HARD DECISIONS OF THE PREVIOUS ITERATION
  // The posterior holds the previous iteration's value only at the first read of a column in
  // a pass, so later reads take the signs kept at that read. A read-only pass writes nothing.
  wire [LDPC_LANES-1:0] hd_nat = (s1_first_occ | s1_synd) ? post_sign : bank_rdata;
  wire [LDPC_LANES-1:0] hd_rot;

  dbd_ldpc_rotate #(
      .ELEM_W(1),
      .NELEM (LDPC_LANES)
  ) u_rot (
      .rot_in   (hd_nat),
      .rot_shift(s1_shift),
      .rot_out  (hd_rot)
  );

  reg [LDPC_LANES-1:0] s2_hd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_we <= 1'b0;
    end else begin
      cap_we <= s1_valid & s1_first_occ;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      cap_bank <= s1_bank;
      cap_col  <= s1_col;
      cap_data <= hd_nat;
      s2_hd    <= hd_rot;
    end
  end

  // STAGE 2, LAYER PARITY
  reg [LDPC_LANES-1:0] layer_par;
  reg pass_bad;
  wire [LDPC_LANES-1:0] par_next = (s2_first ? {LDPC_LANES{1'b0}} : layer_par) ^ s2_hd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_par <= {LDPC_LANES{1'b0}};
      pass_bad  <= 1'b0;
    end else if (s2_valid) begin
      layer_par <= par_next;
      pass_bad  <= (pass_bad & ~s2_first_pass) | (s2_last & (|par_next));
    end
  end

  // STAGE 3, PASS DECISION
  assign pass_done = s3_valid & s3_last_pass;
  assign pass_zero = ~pass_bad;

endmodule
