// Burst state of the tracker reader and its segment symbols toward the derotator.
module dbd_trk_rd_burst (
    clk,
    rst_n,
    busy,
    reading,
    job_type,
    job_car,
    job_step,
    pilot_rdata,
    store_rdata,
    est_out_valid,
    est_out_hdr,
    est_out_car,
    est_out_phase,
    est_out_gain,
    est_out_shift,
    est_out_scale,
    est_out_qsum,
    hdr_psum,
    hdr_nsum,
    hdr_mc,
    rot_valid,
    rot_car,
    rot_index,
    rot_first,
    rot_last,
    rot_i,
    rot_q,
    rot_anchor,
    rot_delta,
    rot_gain,
    rot_shift,
    rot_scale,
    rot_mc,
    burst_qsum,
    burst_psum,
    burst_nsum,
    burst_ksum
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam PILOT_W = TRK_PHASE_W + TRK_PIL_MAG_W + TRK_PIL_E_W;
  localparam STEP_W = 7;
  localparam [STEP_W-1:0] STEP_SEG_LAST = DBD_SEG_SYMS;
  localparam [TRK_NSUM_W-1:0] NSUM_PILOT = DBD_PILOT_SYMS;
  localparam [TRK_KSUM_W-1:0] KSUM_HDR = 2;
  localparam PIL_SQ_W = 2 * (TRK_PIL_MAG_W + 1);
  localparam QSUM_LO_W = TRK_QSUM_W / 2;
  localparam QSUM_HI_W = TRK_QSUM_W - QSUM_LO_W;
  localparam PSUM_LO_W = TRK_PSUM_W / 2;
  localparam PSUM_HI_W = TRK_PSUM_W - PSUM_LO_W;

  input wire clk;
  input wire rst_n;
  input wire busy;
  input wire reading;
  input wire [1:0] job_type;
  input wire [DBD_CAR_W-1:0] job_car;
  input wire [STEP_W-1:0] job_step;
  input wire [PILOT_W-1:0] pilot_rdata;
  input wire [TRK_STORE_W-1:0] store_rdata;
  input wire est_out_valid;
  input wire est_out_hdr;
  input wire [DBD_CAR_W-1:0] est_out_car;
  input wire [TRK_PHASE_W-1:0] est_out_phase;
  input wire [TRK_GAIN_W-1:0] est_out_gain;
  input wire [TRK_SHIFT_W-1:0] est_out_shift;
  input wire [DBD_SCALE_W-1:0] est_out_scale;
  input wire [TRK_QSUM_W-1:0] est_out_qsum;
  input wire [TRK_PSUM_W-1:0] hdr_psum;
  input wire [TRK_NSUM_W-1:0] hdr_nsum;
  input wire [DBD_MC_W-1:0] hdr_mc;
  output reg rot_valid;
  output reg [DBD_CAR_W-1:0] rot_car;
  output reg [5:0] rot_index;
  output reg rot_first;
  output reg rot_last;
  output wire [DBD_SAMP_W-1:0] rot_i;
  output wire [DBD_SAMP_W-1:0] rot_q;
  output reg [TRK_PHASE_W-1:0] rot_anchor;
  output reg [TRK_PHASE_W-1:0] rot_delta;
  output reg [TRK_GAIN_W-1:0] rot_gain;
  output reg [TRK_SHIFT_W-1:0] rot_shift;
  output reg [DBD_SCALE_W-1:0] rot_scale;
  output reg [DBD_MC_W-1:0] rot_mc;
  output wire [DBD_NCAR*TRK_QSUM_W-1:0] burst_qsum;
  output wire [DBD_NCAR*TRK_PSUM_W-1:0] burst_psum;
  output wire [DBD_NCAR*TRK_NSUM_W-1:0] burst_nsum;
  output wire [DBD_NCAR*TRK_KSUM_W-1:0] burst_ksum;

  integer c;

  // BURST STATE
  reg [TRK_PHASE_W-1:0] anchor[0:DBD_NCAR-1];
  reg [TRK_GAIN_W-1:0] gain[0:DBD_NCAR-1];
  reg [TRK_SHIFT_W-1:0] gain_shift[0:DBD_NCAR-1];
  reg [DBD_SCALE_W-1:0] scale[0:DBD_NCAR-1];
  reg [DBD_MC_W-1:0] burst_mc[0:DBD_NCAR-1];
  reg [QSUM_LO_W-1:0] qsum_lo[0:DBD_NCAR-1];
  reg [QSUM_HI_W-1:0] qsum_hi[0:DBD_NCAR-1];
  reg [PSUM_LO_W-1:0] psum_lo[0:DBD_NCAR-1];
  reg [PSUM_HI_W-1:0] psum_hi[0:DBD_NCAR-1];
  reg [TRK_NSUM_W-1:0] nsum[0:DBD_NCAR-1];
  reg [TRK_KSUM_W-1:0] ksum[0:DBD_NCAR-1];

  // SEGMENT SETUP
  wire setup_seen = busy && (job_step == 1);
  wire [TRK_PHASE_W-1:0] pilot_phase = pilot_rdata[PILOT_W-1-:TRK_PHASE_W];
  wire [TRK_PIL_MAG_W-1:0] pilot_mag = pilot_rdata[TRK_PIL_E_W+:TRK_PIL_MAG_W];
  wire [TRK_PIL_E_W-1:0] pilot_energy = pilot_rdata[TRK_PIL_E_W-1:0];
  wire segment_setup = setup_seen && (job_type == TRK_UNIT_SEG);

  always @(posedge clk) begin
    if (segment_setup) begin
      rot_anchor <= anchor[job_car];
      rot_delta <= pilot_phase - anchor[job_car];
      rot_gain <= gain[job_car];
      rot_shift <= gain_shift[job_car];
      rot_scale <= scale[job_car];
      rot_mc <= burst_mc[job_car];
    end
  end

  // Burst energy adds its low half at the segment setup and its high half, with the registered
  // carry, one clock later.
  wire [TRK_PSUM_W-1:0] pilot_energy_wide = {{(TRK_PSUM_W - TRK_PIL_E_W) {1'b0}}, pilot_energy};
  wire [PSUM_LO_W:0] psum_lo_next = {1'b0, psum_lo[job_car]} +
      {1'b0, pilot_energy_wide[PSUM_LO_W-1:0]};
  wire load_job_car = est_out_valid && est_out_hdr && (est_out_car == job_car);
  reg total_high;
  reg [DBD_CAR_W-1:0] total_car;
  reg psum_carry;
  reg [PSUM_HI_W-1:0] psum_term;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_high <= 1'b0;
    end else begin
      total_high <= segment_setup && !load_job_car;
    end
  end

  always @(posedge clk) begin
    total_car  <= job_car;
    psum_carry <= psum_lo_next[PSUM_LO_W];
    psum_term  <= pilot_energy_wide[TRK_PSUM_W-1:PSUM_LO_W];
  end

  // PILOT BLOCK POWER
  // The square leaves the multiplier two clocks after the setup. The power sum adds its low half
  // then and its high half one clock later, and a header estimate loaded for the carrier meanwhile
  // cancels the add.
  wire signed [PIL_SQ_W-1:0] pilot_square;

  dbd_mult #(
      .A_W(TRK_PIL_MAG_W + 1),
      .B_W(TRK_PIL_MAG_W + 1)
  ) u_pilot_square (
      .clk(clk),
      .a($signed({1'b0, pilot_mag})),
      .b($signed({1'b0, pilot_mag})),
      .product(pilot_square)
  );

  reg power_wait;
  reg power_low;
  reg power_high;
  reg [DBD_CAR_W-1:0] power_car[1:3];
  reg power_carry;
  reg [QSUM_HI_W-1:0] power_term;

  wire [TRK_QSUM_W-1:0] pilot_power = {
    {(TRK_QSUM_W - PIL_SQ_W + 2) {1'b0}}, pilot_square[PIL_SQ_W-1:2]
  };
  wire [QSUM_LO_W:0] qsum_lo_next = {1'b0, qsum_lo[power_car[2]]} +
      {1'b0, pilot_power[QSUM_LO_W-1:0]};
  wire load_car1 = est_out_valid && est_out_hdr && (est_out_car == power_car[1]);
  wire load_car2 = est_out_valid && est_out_hdr && (est_out_car == power_car[2]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_wait <= 1'b0;
      power_low  <= 1'b0;
      power_high <= 1'b0;
    end else begin
      power_wait <= segment_setup && !load_job_car;
      power_low  <= power_wait && !load_car1;
      power_high <= power_low && !load_car2;
    end
  end

  always @(posedge clk) begin
    power_car[1] <= job_car;
    power_car[2] <= power_car[1];
    power_car[3] <= power_car[2];
    power_carry  <= qsum_lo_next[QSUM_LO_W];
    power_term   <= pilot_power[TRK_QSUM_W-1:QSUM_LO_W];
  end

  always @(posedge clk) begin
    for (c = 0; c < DBD_NCAR; c = c + 1) begin
      if (est_out_valid && est_out_hdr && (est_out_car == c[DBD_CAR_W-1:0])) begin
        anchor[c] <= est_out_phase;
        gain[c] <= est_out_gain;
        gain_shift[c] <= est_out_shift;
        scale[c] <= est_out_scale;
        burst_mc[c] <= hdr_mc;
        {qsum_hi[c], qsum_lo[c]} <= est_out_qsum;
        {psum_hi[c], psum_lo[c]} <= hdr_psum;
        nsum[c] <= hdr_nsum;
        ksum[c] <= KSUM_HDR;
      end else if (segment_setup && (job_car == c[DBD_CAR_W-1:0])) begin
        anchor[c]  <= pilot_phase;
        psum_lo[c] <= psum_lo_next[PSUM_LO_W-1:0];
        nsum[c]    <= nsum[c] + NSUM_PILOT;
        ksum[c]    <= ksum[c] + 1'b1;
      end
      if (!(est_out_valid && est_out_hdr && (est_out_car == c[DBD_CAR_W-1:0]))) begin
        if (total_high && (total_car == c[DBD_CAR_W-1:0])) begin
          psum_hi[c] <= psum_hi[c] + psum_term + {{(PSUM_HI_W - 1) {1'b0}}, psum_carry};
        end
        if (power_low && (power_car[2] == c[DBD_CAR_W-1:0])) begin
          qsum_lo[c] <= qsum_lo_next[QSUM_LO_W-1:0];
        end
        if (power_high && (power_car[3] == c[DBD_CAR_W-1:0])) begin
          qsum_hi[c] <= qsum_hi[c] + power_term + {{(QSUM_HI_W - 1) {1'b0}}, power_carry};
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < DBD_NCAR; g = g + 1) begin : g_total
      assign burst_qsum[g*TRK_QSUM_W+:TRK_QSUM_W] = {qsum_hi[g], qsum_lo[g]};
      assign burst_psum[g*TRK_PSUM_W+:TRK_PSUM_W] = {psum_hi[g], psum_lo[g]};
      assign burst_nsum[g*TRK_NSUM_W+:TRK_NSUM_W] = nsum[g];
      assign burst_ksum[g*TRK_KSUM_W+:TRK_KSUM_W] = ksum[g];
    end
  endgenerate

  // SEGMENT SYMBOLS TOWARD THE DEROTATOR
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid <= 1'b0;
    end else begin
      rot_valid <= reading && (job_type == TRK_UNIT_SEG);
    end
  end

  always @(posedge clk) begin
    rot_car   <= job_car;
    rot_index <= job_step[5:0] - 1'b1;
    rot_first <= (job_step == 1);
    rot_last  <= (job_step == STEP_SEG_LAST);
  end

  assign rot_i = store_rdata[DBD_SAMP_W-1:0];
  assign rot_q = store_rdata[TRK_STORE_W-1:DBD_SAMP_W];

endmodule
