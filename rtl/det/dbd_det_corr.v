// Differential unique-word correlator, one hypothesis per clock, with the power-normalized threshold.
module dbd_det_corr (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            clear,
    input  wire            in_valid,
    input  wire [    15:0] in_i,
    input  wire [    15:0] in_q,
    input  wire [     9:0] in_tau,
    input  wire            in_last,
    input  wire [2*95-1:0] coef_m,
    input  wire [  95-1:0] coef_en,
    input  wire [     6:0] l0,
    input  wire [    15:0] eta,
    output reg             out_valid,
    output reg  [     9:0] out_tau,
    output reg  [    49:0] out_g,
    output reg             out_pass,
    output reg             out_last
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  localparam STAGES = 15;

  integer                     k3;

  // SIDE BAND
  reg        [    STAGES-1:0] valid_pipe;
  reg        [    STAGES-1:0] last_pipe;
  reg        [ DET_TAU_W-1:0] tau_pipe   [0:STAGES-1];
  reg        [           1:0] seen;

  // The input sample is registered first, so the products start from flops.
  reg                         r_valid;
  reg signed [DBD_SAMP_W-1:0] r_i;
  reg signed [DBD_SAMP_W-1:0] r_q;
  reg        [ DET_TAU_W-1:0] r_tau;
  reg                         r_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_last  <= 1'b0;
    end else begin
      r_valid <= in_valid && !clear;
      r_last  <= in_last;
    end
  end

  always @(posedge clk) begin
    r_i   <= $signed(in_i);
    r_q   <= $signed(in_q);
    r_tau <= in_tau;
  end

  wire take = r_valid && seen == 2'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 2'd0;
    end else if (clear) begin
      seen <= 2'd0;
    end else if (r_valid && seen != 2'd2) begin
      seen <= seen + 1'b1;
    end
  end

  // TAP ARRAY
  wire signed [DET_C_W-1:0] corr_re;
  wire signed [DET_C_W-1:0] corr_im;
  wire        [DET_C_W-1:0] power_s4;

  dbd_det_taps u_taps (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .in_valid  (r_valid),
      .in_i      (r_i),
      .in_q      (r_q),
      .shift     (valid_pipe[1]),
      .accumulate(valid_pipe[4]),
      .coef_m    (coef_m),
      .coef_en   (coef_en),
      .l0        (l0),
      .corr_re   (corr_re),
      .corr_im   (corr_im),
      .power_s4  (power_s4)
  );

  // METRIC
  wire [DET_G_W-1:0] metric_d;
  wire               pass_d;

  dbd_det_metric u_metric (
      .clk     (clk),
      .corr_re (corr_re),
      .corr_im (corr_im),
      .power_s4(power_s4),
      .eta     (eta),
      .metric_d(metric_d),
      .pass_d  (pass_d)
  );

  // PIPELINE CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {STAGES{1'b0}};
      last_pipe  <= {STAGES{1'b0}};
      out_valid  <= 1'b0;
      out_last   <= 1'b0;
      out_pass   <= 1'b0;
      out_g      <= {DET_G_W{1'b0}};
      out_tau    <= {DET_TAU_W{1'b0}};
      for (k3 = 0; k3 < STAGES; k3 = k3 + 1) begin
        tau_pipe[k3] <= {DET_TAU_W{1'b0}};
      end
    end else begin
      valid_pipe  <= {valid_pipe[STAGES-2:0], take && !clear};
      last_pipe   <= {last_pipe[STAGES-2:0], r_last};
      tau_pipe[0] <= r_tau;
      for (k3 = 1; k3 < STAGES; k3 = k3 + 1) begin
        tau_pipe[k3] <= tau_pipe[k3-1];
      end
      out_valid <= valid_pipe[STAGES-1];
      out_last  <= last_pipe[STAGES-1] && valid_pipe[STAGES-1];
      out_tau   <= tau_pipe[STAGES-1];
      out_g     <= metric_d;
      out_pass  <= pass_d;
    end
  end

endmodule
