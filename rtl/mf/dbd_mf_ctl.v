// Matched filter control: input FIFOs, calendar, Farrow phase and sample history, stage tags.
module dbd_mf_ctl (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] ddc_mf_valid,
    input  wire [127:0] ddc_mf_i,
    input  wire [127:0] ddc_mf_q,
    input  wire [  7:0] ddc_mf_sf,
    input  wire [ 15:0] ddc_mf_sfn,
    input  wire [  7:0] cfg_car_en,
    input  wire [ 15:0] cfg_car_rolloff,
    input  wire [255:0] cfg_car_mfstep,
    input  wire [ 13:0] cfg_addr,
    input  wire [ 31:0] cfg_wdata,
    input  wire         cfg_write,
    input  wire         cfg_mf_valid,
    output wire         mf_cfg_ready,
    output wire [ 31:0] mf_cfg_rdata,
    output wire         mf_cfg_err,
    output reg  [ 63:0] far_x_i,
    output reg  [ 63:0] far_x_q,
    output reg  [ 15:0] far_mu,
    output wire         rrc_lead_valid,
    output wire [  2:0] rrc_lead_car,
    output wire [  1:0] rrc_rolloff,
    output reg          mf_valid,
    output reg  [  2:0] mf_car,
    output reg  [ 31:0] mf_count,
    output reg          mf_sf,
    output reg  [  1:0] mf_sfn,
    output wire [  7:0] mf_ovf
);

  `include "dbd_defs.vh"
  `include "dbd_mf_defs.vh"

  localparam ENTRY_W = 2 * DBD_SAMP_W + 1 + DBD_SFN_W;  // {sfn, sf, q, i}
  localparam SF_BIT = 2 * DBD_SAMP_W;
  localparam SFN_LSB = SF_BIT + 1;
  localparam LEAD_STAGE = 9;  // RRC line copies loaded
  localparam LINE_STAGE = 11;  // Farrow result and line write, roll-off to the coefficients
  localparam LAST_STAGE = 16;  // RRC result
  localparam [1:0] NEED_START = 2'd2;
  localparam HALF_W = MF_STEP_W / 2;
  localparam [MF_STEP_W-1:0] STEP_MIN = 32'h4000_0000;  // 1.0
  localparam [MF_STEP_W-1:0] STEP_MAX = 32'h8000_0000;  // 2.0

  // CALENDAR
  wire                                slot_en;
  wire [MF_SLOT_COPIES*DBD_CAR_W-1:0] slot_copy;
  wire [               DBD_CAR_W-1:0] slot_car = slot_copy[MF_COPY_CTRL*DBD_CAR_W+:DBD_CAR_W];
  wire [              MF_INDEX_W-1:0] slot_index = slot_car[MF_INDEX_W-1:0];
  wire [              MF_INDEX_W-1:0] car_head0 = slot_copy[MF_COPY_HEAD0*DBD_CAR_W+:MF_INDEX_W];
  wire [              MF_INDEX_W-1:0] car_head1 = slot_copy[MF_COPY_HEAD1*DBD_CAR_W+:MF_INDEX_W];
  wire [              MF_INDEX_W-1:0] car_hist_i = slot_copy[MF_COPY_HIST_I*DBD_CAR_W+:MF_INDEX_W];
  wire [              MF_INDEX_W-1:0] car_hist_q = slot_copy[MF_COPY_HIST_Q*DBD_CAR_W+:MF_INDEX_W];
  wire [              MF_INDEX_W-1:0] car_phase = slot_copy[MF_COPY_PHASE*DBD_CAR_W+:MF_INDEX_W];
  wire [              MF_INDEX_W-1:0] car_word = slot_copy[MF_COPY_WORD*DBD_CAR_W+:MF_INDEX_W];

  dbd_mf_calendar u_calendar (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_addr    (cfg_addr),
      .cfg_wdata   (cfg_wdata),
      .cfg_write   (cfg_write),
      .cfg_mf_valid(cfg_mf_valid),
      .mf_cfg_ready(mf_cfg_ready),
      .mf_cfg_rdata(mf_cfg_rdata),
      .mf_cfg_err  (mf_cfg_err),
      .slot_en     (slot_en),
      .slot_car    (slot_copy)
  );

  // INPUT FIFOS
  wire [      ENTRY_W-1:0] head0     [0:DBD_NCAR-1];
  wire [      ENTRY_W-1:0] head1     [0:DBD_NCAR-1];
  wire [MF_FIFO_CNT_W-1:0] fifo_count[0:DBD_NCAR-1];
  reg  [              1:0] pop       [0:DBD_NCAR-1];

  genvar c;
  generate
    for (c = 0; c < DBD_NCAR; c = c + 1) begin : g_fifo
      dbd_mf_fifo u_fifo (
          .clk(clk),
          .rst_n(rst_n),
          .car_en(cfg_car_en[c]),
          .in_valid(ddc_mf_valid[c]),
          .in_data({
            ddc_mf_sfn[c*DBD_SFN_W+:DBD_SFN_W],
            ddc_mf_sf[c],
            ddc_mf_q[c*DBD_SAMP_W+:DBD_SAMP_W],
            ddc_mf_i[c*DBD_SAMP_W+:DBD_SAMP_W]
          }),
          .pop(pop[c]),
          .head0(head0[c]),
          .head1(head1[c]),
          .count(fifo_count[c]),
          .overflow(mf_ovf[c])
      );
    end
  endgenerate

  // CARRIER STATE
  reg [1:0] need_q[0:DBD_NCAR-1];
  reg [DBD_SAMP_W-1:0] hist_i[0:4*DBD_NCAR-1];  // entry 4c+k is h_k of carrier c
  reg [DBD_SAMP_W-1:0] hist_q[0:4*DBD_NCAR-1];

  // SLOT DECISION
  wire [1:0] need = need_q[slot_index];
  wire [ENTRY_W-1:0] first = head0[car_head0];
  wire [ENTRY_W-1:0] second = head1[car_head1];
  wire due = slot_en && cfg_car_en[slot_car] && (fifo_count[slot_index] >= {3'd0, need});

  // PER-CARRIER SETTINGS
  wire [MF_STEP_W-1:0] car_step[0:DBD_NCAR-1];
  wire [1:0] car_rolloff[0:DBD_NCAR-1];

  generate
    for (c = 0; c < DBD_NCAR; c = c + 1) begin : g_setting
      assign car_step[c]    = cfg_car_mfstep[c*MF_STEP_W+:MF_STEP_W];
      assign car_rolloff[c] = cfg_car_rolloff[c*2+:2];
    end
  endgenerate

  // A step outside 1.0 to 2.0 is used as the nearer limit, so need stays 1 or 2. The limited
  // step is registered per carrier to keep the compares off the phase path; the field changes
  // only while its carrier is disabled, so the clock of delay is never seen.
  reg [MF_STEP_W-1:0] step_limited[0:DBD_NCAR-1];
  integer l;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < DBD_NCAR; l = l + 1) begin
        step_limited[l] <= STEP_MIN;
      end
    end else begin
      for (l = 0; l < DBD_NCAR; l = l + 1) begin
        if (car_step[l] < STEP_MIN) begin
          step_limited[l] <= STEP_MIN;
        end else if (car_step[l] > STEP_MAX) begin
          step_limited[l] <= STEP_MAX;
        end else begin
          step_limited[l] <= car_step[l];
        end
      end
    end
  end

  wire [MF_STEP_W-1:0] step = step_limited[car_phase];

  // FARROW PHASE
  // Output k of a carrier sits at T(k) = k step (Q2.30, mod 4). Even and odd outputs keep
  // their own phase word, and each word moves on by twice the step over two clocks, the low
  // half in the due clock and the high half with its carry in the next. A word is read again
  // two outputs later, never before its high half has landed, so the accumulator needs no
  // bypass. Only the integer part of the other word, which gives the next need, is taken
  // from the high half in flight when the carrier was also due in the last clock.
  reg [MF_STEP_W-1:0] phase_word[0:2*DBD_NCAR-1];  // entry 2c+1 holds the odd outputs
  reg [DBD_NCAR-1:0] phase_odd;  // the next output of the carrier is odd
  reg [DBD_NCAR-1:0] phase_fresh;  // no output yet in this epoch
  reg high_valid;
  reg [MF_INDEX_W:0] high_index;
  reg high_carry;
  reg [HALF_W-1:0] high_step;

  wire [MF_INDEX_W:0] phase_index = {car_word, phase_odd[car_word]};
  wire [MF_INDEX_W:0] other_index = {car_word, !phase_odd[car_word]};
  wire [MF_STEP_W-1:0] phase_now = phase_word[phase_index];
  wire [MF_STEP_W-1:0] step_twice = {step[MF_STEP_W-2:0], 1'b0};
  wire [HALF_W:0] low_sum = {1'b0, phase_now[HALF_W-1:0]} + {1'b0, step_twice[HALF_W-1:0]};
  wire [   HALF_W-1:0] high_sum = phase_word[high_index][MF_STEP_W-1:HALF_W] + high_step
      + {{(HALF_W - 1) {1'b0}}, high_carry};
  wire other_in_flight = high_valid && (high_index == other_index);

  // integer part of T(k+1), which with that of T(k) gives the need of the next output
  reg [1:0] next_int;
  always @(*) begin
    if (phase_fresh[car_word]) begin
      next_int = step[MF_STEP_W-1-:2];
    end else if (other_in_flight) begin
      next_int = high_sum[HALF_W-1-:2];
    end else begin
      next_int = phase_word[other_index][MF_STEP_W-1-:2];
    end
  end

  wire [1:0] next_need = next_int - phase_now[MF_STEP_W-1-:2];

  integer w;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (w = 0; w < 2 * DBD_NCAR; w = w + 1) begin
        phase_word[w] <= {MF_STEP_W{1'b0}};
      end
      for (w = 0; w < DBD_NCAR; w = w + 1) begin
        need_q[w] <= NEED_START;
      end
      phase_odd   <= {DBD_NCAR{1'b0}};
      phase_fresh <= {DBD_NCAR{1'b1}};
      high_valid  <= 1'b0;
      high_index  <= {(MF_INDEX_W + 1) {1'b0}};
      high_carry  <= 1'b0;
      high_step   <= {HALF_W{1'b0}};
    end else begin
      high_valid <= due;
      high_index <= phase_index;
      high_carry <= low_sum[HALF_W];
      high_step  <= step_twice[MF_STEP_W-1:HALF_W];
      for (w = 0; w < DBD_NCAR; w = w + 1) begin
        if (!cfg_car_en[w]) begin
          phase_word[2*w]   <= {MF_STEP_W{1'b0}};
          phase_word[2*w+1] <= {MF_STEP_W{1'b0}};
          phase_odd[w]      <= 1'b0;
          phase_fresh[w]    <= 1'b1;
          need_q[w]         <= NEED_START;
        end else begin
          if (high_valid && high_index == {w[MF_INDEX_W-1:0], 1'b0}) begin
            phase_word[2*w][MF_STEP_W-1:HALF_W] <= high_sum;
          end
          if (high_valid && high_index == {w[MF_INDEX_W-1:0], 1'b1}) begin
            phase_word[2*w+1][MF_STEP_W-1:HALF_W] <= high_sum;
          end
          if (due && slot_car == w[DBD_CAR_W-1:0]) begin
            if (phase_odd[w]) begin
              phase_word[2*w+1][HALF_W-1:0] <= low_sum[HALF_W-1:0];
            end else begin
              phase_word[2*w][HALF_W-1:0] <= low_sum[HALF_W-1:0];
            end
            // The first output is at T(0) = 0, and T(1) is the step itself.
            if (phase_fresh[w]) begin
              phase_word[2*w+1] <= step;
            end
            phase_odd[w]   <= !phase_odd[w];
            phase_fresh[w] <= 1'b0;
            need_q[w]      <= next_need;
          end
        end
      end
    end
  end

  reg [DBD_SAMP_W-1:0] next_i[0:3];
  reg [DBD_SAMP_W-1:0] next_q[0:3];
  reg next_mark;
  reg [DBD_SFN_W-1:0] next_sfn;

  always @(*) begin
    next_i[0] = hist_i[{car_hist_i, 2'd0}];
    next_i[1] = hist_i[{car_hist_i, 2'd1}];
    next_i[2] = hist_i[{car_hist_i, 2'd2}];
    next_i[3] = hist_i[{car_hist_i, 2'd3}];
    next_q[0] = hist_q[{car_hist_q, 2'd0}];
    next_q[1] = hist_q[{car_hist_q, 2'd1}];
    next_q[2] = hist_q[{car_hist_q, 2'd2}];
    next_q[3] = hist_q[{car_hist_q, 2'd3}];
    next_mark = 1'b0;
    next_sfn  = first[SFN_LSB+:DBD_SFN_W];
    case (need)
      2'd1: begin
        next_i[3] = hist_i[{car_hist_i, 2'd2}];
        next_i[2] = hist_i[{car_hist_i, 2'd1}];
        next_i[1] = hist_i[{car_hist_i, 2'd0}];
        next_i[0] = first[0+:DBD_SAMP_W];
        next_q[3] = hist_q[{car_hist_q, 2'd2}];
        next_q[2] = hist_q[{car_hist_q, 2'd1}];
        next_q[1] = hist_q[{car_hist_q, 2'd0}];
        next_q[0] = first[DBD_SAMP_W+:DBD_SAMP_W];
        next_mark = first[SF_BIT];
      end
      2'd2: begin
        next_i[3] = hist_i[{car_hist_i, 2'd1}];
        next_i[2] = hist_i[{car_hist_i, 2'd0}];
        next_i[1] = first[0+:DBD_SAMP_W];
        next_i[0] = second[0+:DBD_SAMP_W];
        next_q[3] = hist_q[{car_hist_q, 2'd1}];
        next_q[2] = hist_q[{car_hist_q, 2'd0}];
        next_q[1] = first[DBD_SAMP_W+:DBD_SAMP_W];
        next_q[0] = second[DBD_SAMP_W+:DBD_SAMP_W];
        next_mark = first[SF_BIT] || second[SF_BIT];
        if (second[SF_BIT]) begin
          next_sfn = second[SFN_LSB+:DBD_SFN_W];
        end
      end
      default: ;
    endcase
  end

  integer k;
  always @(*) begin
    for (k = 0; k < DBD_NCAR; k = k + 1) begin
      pop[k] = (due && slot_car == k[DBD_CAR_W-1:0]) ? need : 2'd0;
    end
  end

  // CARRIER STATE UPDATE
  integer n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (n = 0; n < 4 * DBD_NCAR; n = n + 1) begin
        hist_i[n] <= {DBD_SAMP_W{1'b0}};
        hist_q[n] <= {DBD_SAMP_W{1'b0}};
      end
    end else begin
      for (n = 0; n < DBD_NCAR; n = n + 1) begin
        if (!cfg_car_en[n]) begin
          hist_i[4*n]   <= {DBD_SAMP_W{1'b0}};
          hist_i[4*n+1] <= {DBD_SAMP_W{1'b0}};
          hist_i[4*n+2] <= {DBD_SAMP_W{1'b0}};
          hist_i[4*n+3] <= {DBD_SAMP_W{1'b0}};
          hist_q[4*n]   <= {DBD_SAMP_W{1'b0}};
          hist_q[4*n+1] <= {DBD_SAMP_W{1'b0}};
          hist_q[4*n+2] <= {DBD_SAMP_W{1'b0}};
          hist_q[4*n+3] <= {DBD_SAMP_W{1'b0}};
        end else if (due && slot_car == n[DBD_CAR_W-1:0]) begin
          hist_i[4*n]   <= next_i[0];
          hist_i[4*n+1] <= next_i[1];
          hist_i[4*n+2] <= next_i[2];
          hist_i[4*n+3] <= next_i[3];
          hist_q[4*n]   <= next_q[0];
          hist_q[4*n+1] <= next_q[1];
          hist_q[4*n+2] <= next_q[2];
          hist_q[4*n+3] <= next_q[3];
        end
      end
    end
  end

  // PIPELINE CONTROL
  reg                     stage_valid  [1:LAST_STAGE];
  reg     [DBD_CAR_W-1:0] stage_car    [1:LAST_STAGE];
  reg                     stage_mark   [1:LAST_STAGE];
  reg     [DBD_SFN_W-1:0] stage_sfn    [1:LAST_STAGE];
  reg     [          1:0] stage_rolloff[1:LINE_STAGE];

  integer                 s;
  integer                 t;
  integer                 u;
  integer                 m;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 1; s <= LAST_STAGE; s = s + 1) begin
        stage_valid[s] <= 1'b0;
        stage_mark[s]  <= 1'b0;
      end
    end else begin
      stage_valid[1] <= due;
      stage_mark[1]  <= due && next_mark;
      for (s = 2; s <= LAST_STAGE; s = s + 1) begin
        stage_valid[s] <= stage_valid[s-1] && cfg_car_en[stage_car[s-1]];
        stage_mark[s]  <= stage_mark[s-1] && cfg_car_en[stage_car[s-1]];
      end
    end
  end

  always @(posedge clk) begin
    stage_car[1] <= slot_car;
    stage_sfn[1] <= next_sfn;
    stage_rolloff[1] <= car_rolloff[car_phase];
    for (t = 2; t <= LAST_STAGE; t = t + 1) begin
      stage_car[t] <= stage_car[t-1];
      stage_sfn[t] <= stage_sfn[t-1];
    end
    for (t = 2; t <= LINE_STAGE; t = t + 1) begin
      stage_rolloff[t] <= stage_rolloff[t-1];
    end
  end

  // FARROW INPUTS
  // far_x_i and far_x_q hold x(-1) in the top word down to x(2) in the bottom word.
  always @(posedge clk) begin
    for (u = 0; u < 4; u = u + 1) begin
      far_x_i[u*DBD_SAMP_W+:DBD_SAMP_W] <= next_i[u];
      far_x_q[u*DBD_SAMP_W+:DBD_SAMP_W] <= next_q[u];
    end
    far_mu <= phase_now[MF_FRAC_W-1-:MF_MU_W];
  end

  // RRC TAGS
  assign rrc_lead_valid = stage_valid[LEAD_STAGE] && cfg_car_en[stage_car[LEAD_STAGE]];
  assign rrc_lead_car   = stage_car[LEAD_STAGE];
  assign rrc_rolloff    = stage_rolloff[LINE_STAGE];

  // OUTPUT COUNTS AND MARKS
  reg [DBD_CNT_W-1:0] out_count[0:DBD_NCAR-1];
  wire last_valid = stage_valid[LAST_STAGE] && cfg_car_en[stage_car[LAST_STAGE]];
  wire [MF_INDEX_W-1:0] last_index = stage_car[LAST_STAGE][MF_INDEX_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (m = 0; m < DBD_NCAR; m = m + 1) begin
        out_count[m] <= {DBD_CNT_W{1'b0}};
      end
      mf_valid <= 1'b0;
      mf_car   <= {DBD_CAR_W{1'b0}};
      mf_count <= {DBD_CNT_W{1'b0}};
      mf_sf    <= 1'b0;
      mf_sfn   <= {DBD_SFN_W{1'b0}};
    end else begin
      for (m = 0; m < DBD_NCAR; m = m + 1) begin
        if (!cfg_car_en[m]) begin
          out_count[m] <= {DBD_CNT_W{1'b0}};
        end else if (last_valid && stage_car[LAST_STAGE] == m[DBD_CAR_W-1:0]) begin
          out_count[m] <= out_count[m] + 1'b1;
        end
      end
      mf_valid <= last_valid;
      mf_sf    <= last_valid && stage_mark[LAST_STAGE];
      if (last_valid) begin
        mf_car   <= stage_car[LAST_STAGE];
        mf_count <= out_count[last_index] + 1'b1;
        mf_sfn   <= stage_sfn[LAST_STAGE];
      end
    end
  end

  // CARRIERS LEFT OUT
  // A layout build with fewer carriers indexes its arrays with the low bits of the carrier,
  // which the calendar keeps below the carrier count, and drives the flags of the missing
  // carriers low.
  localparam PORT_CARRIERS = 1 << DBD_CAR_W;

  generate
    if (DBD_NCAR < PORT_CARRIERS) begin : g_left_out
      assign mf_ovf[PORT_CARRIERS-1:DBD_NCAR] = {(PORT_CARRIERS - DBD_NCAR) {1'b0}};

      wire unused_missing = &{
        1'b0,
        slot_copy,
        ddc_mf_valid[PORT_CARRIERS-1:DBD_NCAR],
        ddc_mf_i[PORT_CARRIERS*DBD_SAMP_W-1:DBD_NCAR*DBD_SAMP_W],
        ddc_mf_q[PORT_CARRIERS*DBD_SAMP_W-1:DBD_NCAR*DBD_SAMP_W],
        ddc_mf_sf[PORT_CARRIERS-1:DBD_NCAR],
        ddc_mf_sfn[PORT_CARRIERS*DBD_SFN_W-1:DBD_NCAR*DBD_SFN_W],
        cfg_car_rolloff[PORT_CARRIERS*2-1:DBD_NCAR*2],
        cfg_car_mfstep[PORT_CARRIERS*MF_STEP_W-1:DBD_NCAR*MF_STEP_W]
      };
    end
  endgenerate

endmodule
