// Gate-level reset check of the hdr unit netlist from unknown initial state.
`timescale 1ns / 1ps
module tb_gl_reset_hdr;

  localparam HALF_PERIOD = 6.25;
  localparam RESET_CLOCKS = 8;
  localparam CHECK_CLOCKS = 64;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // IDLE INPUTS
  wire [527:0] ldpc_dir = {528{1'b0}};

  // OUTPUTS
  wire [7:0] hdr_free;
  wire hdr_res_valid;
  wire [2:0] hdr_res_car;
  wire hdr_res_pass;
  wire [31:0] hdr_res_bits;
  wire [16:0] hdr_res_mc;
  wire hdr_evt_valid;
  wire [2:0] hdr_evt_vno;
  wire [3:0] hdr_evt_code;
  wire hdr_adm_valid;
  wire [2:0] hdr_adm_car;
  wire [2:0] hdr_adm_vno;
  wire [10:0] hdr_adm_slot;
  wire [2:0] hdr_adm_modcod;
  wire [16:0] hdr_adm_mc;
  wire [32:0] hdr_adm_dir;
  wire [31:0] hdr_adm_timing;
  wire [1:0] hdr_adm_sfn;
  wire [47:0] hdr_adm_sftime;
  wire [23:0] hdr_adm_freq;
  wire [15:0] hdr_code_pend;
  wire hdr_cfg_ready;
  wire [31:0] hdr_cfg_rdata;
  wire hdr_cfg_err;

  dbd_hdr dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lre_sym_valid (1'b0),
      .lre_sym_car   (3'd0),
      .lre_sym_kind  (2'd0),
      .lre_sym_last  (1'b0),
      .lre_sym_i     (16'd0),
      .lre_sym_q     (16'd0),
      .lre_est_valid (1'b0),
      .lre_est_car   (3'd0),
      .lre_est_freq  (24'd0),
      .det_bst_valid (1'b0),
      .det_bst_car   (3'd0),
      .det_bst_vno   (3'd0),
      .det_bst_slot  (11'd0),
      .det_bst_len   (16'd0),
      .det_bst_mcmask(8'd0),
      .det_bst_l0    (7'd0),
      .det_bst_timing(32'd0),
      .det_bst_sfn   (2'd0),
      .det_bst_sftime(48'd0),
      .hdr_free      (hdr_free),
      .hdr_res_valid (hdr_res_valid),
      .hdr_res_car   (hdr_res_car),
      .hdr_res_pass  (hdr_res_pass),
      .hdr_res_bits  (hdr_res_bits),
      .hdr_res_mc    (hdr_res_mc),
      .hdr_evt_valid (hdr_evt_valid),
      .hdr_evt_vno   (hdr_evt_vno),
      .hdr_evt_code  (hdr_evt_code),
      .hdr_adm_valid (hdr_adm_valid),
      .sch_adm_ready (1'b0),
      .hdr_adm_car   (hdr_adm_car),
      .hdr_adm_vno   (hdr_adm_vno),
      .hdr_adm_slot  (hdr_adm_slot),
      .hdr_adm_modcod(hdr_adm_modcod),
      .hdr_adm_mc    (hdr_adm_mc),
      .hdr_adm_dir   (hdr_adm_dir),
      .hdr_adm_timing(hdr_adm_timing),
      .hdr_adm_sfn   (hdr_adm_sfn),
      .hdr_adm_sftime(hdr_adm_sftime),
      .hdr_adm_freq  (hdr_adm_freq),
      .hdr_code_pend (hdr_code_pend),
      .ldpc_dir      (ldpc_dir),
      .cfg_hdr_dmax  (3'd0),
      .cfg_addr      (14'd0),
      .cfg_wdata     (32'd0),
      .cfg_write     (1'b0),
      .cfg_hdr_valid (1'b0),
      .hdr_cfg_ready (hdr_cfg_ready),
      .hdr_cfg_rdata (hdr_cfg_rdata),
      .hdr_cfg_err   (hdr_cfg_err)
  );

  // CONTROL OUTPUTS
  // Result, event and admission fields are qualified by their valid and are not listed.
  wire [29:0] control = {
    hdr_free, hdr_res_valid, hdr_evt_valid, hdr_adm_valid, hdr_code_pend, hdr_cfg_ready, hdr_cfg_err
  };

  integer errors = 0;
  integer clock;

  task check_known(input [8*16-1:0] phase, input integer at);
    begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 20) $display("tb_gl_reset_hdr: %0s clock %0d: control outputs %b", phase, at, control);
      end
    end
  endtask

  // SEQUENCE
  initial begin
    for (clock = 0; clock < RESET_CLOCKS; clock = clock + 1) begin
      @(negedge clk);
      check_known("in reset", clock);
    end
    rst_n = 1'b1;
    for (clock = 0; clock < CHECK_CLOCKS; clock = clock + 1) begin
      @(negedge clk);
      check_known("after reset", clock);
    end
    if (errors == 0) begin
      $display("PASS gl_reset dbd_hdr: control outputs known in reset and for %0d clocks after", CHECK_CLOCKS);
      $finish;
    end
    $display("FAIL gl_reset dbd_hdr: %0d errors", errors);
    $fatal(1);
  end

endmodule
