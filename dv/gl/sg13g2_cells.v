// Behavioural SG13G2 standard cells for Verilator, with the functions of the liberty.
// Latches, scan flops, clock gates and tristate drivers are left out because synthesis does not
// use them, so a netlist that holds one fails to build.

module sg13g2_a21o_1 (X, A1, A2, B1);
  output X;
  input A1;
  input A2;
  input B1;
  assign X = ((A1 & A2) | B1);
endmodule

module sg13g2_a21o_2 (X, A1, A2, B1);
  output X;
  input A1;
  input A2;
  input B1;
  assign X = ((A1 & A2) | B1);
endmodule

module sg13g2_a21oi_1 (Y, A1, A2, B1);
  output Y;
  input A1;
  input A2;
  input B1;
  assign Y = ~((A1 & A2) | B1);
endmodule

module sg13g2_a21oi_2 (Y, A1, A2, B1);
  output Y;
  input A1;
  input A2;
  input B1;
  assign Y = ~((A1 & A2) | B1);
endmodule

module sg13g2_a221oi_1 (Y, A1, A2, B1, B2, C1);
  output Y;
  input A1;
  input A2;
  input B1;
  input B2;
  input C1;
  assign Y = ~((A1 & A2) | (B1 & B2) | C1);
endmodule

module sg13g2_a22oi_1 (Y, A1, A2, B1, B2);
  output Y;
  input A1;
  input A2;
  input B1;
  input B2;
  assign Y = ~((A1 & A2) | (B1 & B2));
endmodule

module sg13g2_and2_1 (X, A, B);
  output X;
  input A;
  input B;
  assign X = (A & B);
endmodule

module sg13g2_and2_2 (X, A, B);
  output X;
  input A;
  input B;
  assign X = (A & B);
endmodule

module sg13g2_and3_1 (X, A, B, C);
  output X;
  input A;
  input B;
  input C;
  assign X = (A & B & C);
endmodule

module sg13g2_and3_2 (X, A, B, C);
  output X;
  input A;
  input B;
  input C;
  assign X = (A & B & C);
endmodule

module sg13g2_and4_1 (X, A, B, C, D);
  output X;
  input A;
  input B;
  input C;
  input D;
  assign X = (A & B & C & D);
endmodule

module sg13g2_and4_2 (X, A, B, C, D);
  output X;
  input A;
  input B;
  input C;
  input D;
  assign X = (A & B & C & D);
endmodule

module sg13g2_buf_1 (X, A);
  output X;
  input A;
  assign X = A;
endmodule

module sg13g2_buf_16 (X, A);
  output X;
  input A;
  assign X = A;
endmodule

module sg13g2_buf_2 (X, A);
  output X;
  input A;
  assign X = A;
endmodule

module sg13g2_buf_4 (X, A);
  output X;
  input A;
  assign X = A;
endmodule

module sg13g2_buf_8 (X, A);
  output X;
  input A;
  assign X = A;
endmodule

module sg13g2_dfrbp_1 (Q, Q_N, CLK, D, RESET_B);
  output Q;
  output Q_N;
  input CLK;
  input D;
  input RESET_B;
  reg state;
  always @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) state <= 1'b0;
    else state <= D;
  end
  assign Q = state;
  assign Q_N = ~state;
endmodule

module sg13g2_dfrbp_2 (Q, Q_N, CLK, D, RESET_B);
  output Q;
  output Q_N;
  input CLK;
  input D;
  input RESET_B;
  reg state;
  always @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) state <= 1'b0;
    else state <= D;
  end
  assign Q = state;
  assign Q_N = ~state;
endmodule

module sg13g2_dfrbpq_1 (Q, CLK, D, RESET_B);
  output Q;
  input CLK;
  input D;
  input RESET_B;
  reg state;
  always @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) state <= 1'b0;
    else state <= D;
  end
  assign Q = state;
endmodule

module sg13g2_dfrbpq_2 (Q, CLK, D, RESET_B);
  output Q;
  input CLK;
  input D;
  input RESET_B;
  reg state;
  always @(posedge CLK or negedge RESET_B) begin
    if (!RESET_B) state <= 1'b0;
    else state <= D;
  end
  assign Q = state;
endmodule

module sg13g2_dlygate4sd1_1 (X, A);
  output X;
  input A;
  assign X = A;
endmodule

module sg13g2_dlygate4sd2_1 (X, A);
  output X;
  input A;
  assign X = A;
endmodule

module sg13g2_dlygate4sd3_1 (X, A);
  output X;
  input A;
  assign X = A;
endmodule

module sg13g2_inv_1 (Y, A);
  output Y;
  input A;
  assign Y = ~(A);
endmodule

module sg13g2_inv_16 (Y, A);
  output Y;
  input A;
  assign Y = ~(A);
endmodule

module sg13g2_inv_2 (Y, A);
  output Y;
  input A;
  assign Y = ~(A);
endmodule

module sg13g2_inv_4 (Y, A);
  output Y;
  input A;
  assign Y = ~(A);
endmodule

module sg13g2_inv_8 (Y, A);
  output Y;
  input A;
  assign Y = ~(A);
endmodule

module sg13g2_mux2_1 (X, A0, A1, S);
  output X;
  input A0;
  input A1;
  input S;
  assign X = (~S & A0) | (S & A1);
endmodule

module sg13g2_mux2_2 (X, A0, A1, S);
  output X;
  input A0;
  input A1;
  input S;
  assign X = (~S & A0) | (S & A1);
endmodule

module sg13g2_mux4_1 (X, A0, A1, A2, A3, S0, S1);
  output X;
  input A0;
  input A1;
  input A2;
  input A3;
  input S0;
  input S1;
  assign X = (A0 & (~S0 & ~S1)) | (A1 & (S0 & ~S1)) | (A2 & (~S0 & S1)) | (A3 & (S0 & S1));
endmodule

module sg13g2_nand2_1 (Y, A, B);
  output Y;
  input A;
  input B;
  assign Y = ~(A & B);
endmodule

module sg13g2_nand2_2 (Y, A, B);
  output Y;
  input A;
  input B;
  assign Y = ~(A & B);
endmodule

module sg13g2_nand2b_1 (Y, A_N, B);
  output Y;
  input A_N;
  input B;
  assign Y = ~(~A_N & B);
endmodule

module sg13g2_nand2b_2 (Y, A_N, B);
  output Y;
  input A_N;
  input B;
  assign Y = ~(~A_N & B);
endmodule

module sg13g2_nand3_1 (Y, A, B, C);
  output Y;
  input A;
  input B;
  input C;
  assign Y = ~(A & B & C);
endmodule

module sg13g2_nand3b_1 (Y, A_N, B, C);
  output Y;
  input A_N;
  input B;
  input C;
  assign Y = ~(~A_N & B & C);
endmodule

module sg13g2_nand4_1 (Y, A, B, C, D);
  output Y;
  input A;
  input B;
  input C;
  input D;
  assign Y = ~(A & B & C & D);
endmodule

module sg13g2_nor2_1 (Y, A, B);
  output Y;
  input A;
  input B;
  assign Y = ~(A | B);
endmodule

module sg13g2_nor2_2 (Y, A, B);
  output Y;
  input A;
  input B;
  assign Y = ~(A | B);
endmodule

module sg13g2_nor2b_1 (Y, A, B_N);
  output Y;
  input A;
  input B_N;
  assign Y = ~(A | ~B_N);
endmodule

module sg13g2_nor2b_2 (Y, A, B_N);
  output Y;
  input A;
  input B_N;
  assign Y = ~(A | ~B_N);
endmodule

module sg13g2_nor3_1 (Y, A, B, C);
  output Y;
  input A;
  input B;
  input C;
  assign Y = ~(A | B | C);
endmodule

module sg13g2_nor3_2 (Y, A, B, C);
  output Y;
  input A;
  input B;
  input C;
  assign Y = ~(A | B | C);
endmodule

module sg13g2_nor4_1 (Y, A, B, C, D);
  output Y;
  input A;
  input B;
  input C;
  input D;
  assign Y = ~(A | B | C | D);
endmodule

module sg13g2_nor4_2 (Y, A, B, C, D);
  output Y;
  input A;
  input B;
  input C;
  input D;
  assign Y = ~(A | B | C | D);
endmodule

module sg13g2_o21ai_1 (Y, A1, A2, B1);
  output Y;
  input A1;
  input A2;
  input B1;
  assign Y = ~((A1 | A2) & B1);
endmodule

module sg13g2_or2_1 (X, A, B);
  output X;
  input A;
  input B;
  assign X = (A | B);
endmodule

module sg13g2_or2_2 (X, A, B);
  output X;
  input A;
  input B;
  assign X = (A | B);
endmodule

module sg13g2_or3_1 (X, A, B, C);
  output X;
  input A;
  input B;
  input C;
  assign X = (A | B | C);
endmodule

module sg13g2_or3_2 (X, A, B, C);
  output X;
  input A;
  input B;
  input C;
  assign X = (A | B | C);
endmodule

module sg13g2_or4_1 (X, A, B, C, D);
  output X;
  input A;
  input B;
  input C;
  input D;
  assign X = (A | B | C | D);
endmodule

module sg13g2_or4_2 (X, A, B, C, D);
  output X;
  input A;
  input B;
  input C;
  input D;
  assign X = (A | B | C | D);
endmodule

module sg13g2_tiehi (L_HI);
  output L_HI;
  assign L_HI = 1'b1;
endmodule

module sg13g2_tielo (L_LO);
  output L_LO;
  assign L_LO = 1'b0;
endmodule

module sg13g2_xnor2_1 (Y, A, B);
  output Y;
  input A;
  input B;
  assign Y = ~(A^B);
endmodule

module sg13g2_xor2_1 (X, A, B);
  output X;
  input A;
  input B;
  assign X = (A^B);
endmodule
