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
    est_out_msum,
    est_out_psum,
    est_out_nsum,
    est_out_mc,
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
    burst_msum,
    burst_psum,
    burst_nsum
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam PILOT_W = TRK_PHASE_W + TRK_PIL_MAG_W + TRK_PIL_E_W;
  localparam STEP_W = 7;
  localparam [STEP_W-1:0] STEP_SEG_LAST = DBD_SEG_SYMS;
  localparam [TRK_NSUM_W-1:0] NSUM_PILOT = DBD_PILOT_SYMS;
  localparam MSUM_LO_W = TRK_MSUM_W / 2;
  localparam MSUM_HI_W = TRK_MSUM_W - MSUM_LO_W;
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
  input wire [TRK_MSUM_W-1:0] est_out_msum;
  input wire [TRK_PSUM_W-1:0] est_out_psum;
  input wire [TRK_NSUM_W-1:0] est_out_nsum;
  input wire [DBD_MC_W-1:0] est_out_mc;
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
  output wire [DBD_NCAR*TRK_MSUM_W-1:0] burst_msum;
  output wire [DBD_NCAR*TRK_PSUM_W-1:0] burst_psum;
  output wire [DBD_NCAR*TRK_NSUM_W-1:0] burst_nsum;

  integer c;

  // BURST STATE
  reg [TRK_PHASE_W-1:0] anchor[0:DBD_NCAR-1];
  reg [TRK_GAIN_W-1:0] gain[0:DBD_NCAR-1];
  reg [TRK_SHIFT_W-1:0] gain_shift[0:DBD_NCAR-1];
  reg [DBD_SCALE_W-1:0] scale[0:DBD_NCAR-1];
  reg [DBD_MC_W-1:0] burst_mc[0:DBD_NCAR-1];
  reg [MSUM_LO_W-1:0] msum_lo[0:DBD_NCAR-1];
  reg [MSUM_HI_W-1:0] msum_hi[0:DBD_NCAR-1];
  reg [PSUM_LO_W-1:0] psum_lo[0:DBD_NCAR-1];
  reg [PSUM_HI_W-1:0] psum_hi[0:DBD_NCAR-1];
  reg [TRK_NSUM_W-1:0] nsum[0:DBD_NCAR-1];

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

  // Burst totals add their low halves at the segment setup and their high halves, with the
  // registered carry, one clock later.
  wire [TRK_MSUM_W-1:0] pilot_mag_wide = {{(TRK_MSUM_W - TRK_PIL_MAG_W) {1'b0}}, pilot_mag};
  wire [TRK_PSUM_W-1:0] pilot_energy_wide = {{(TRK_PSUM_W - TRK_PIL_E_W) {1'b0}}, pilot_energy};
  wire [MSUM_LO_W:0] msum_lo_next = {1'b0, msum_lo[job_car]} +
      {1'b0, pilot_mag_wide[MSUM_LO_W-1:0]};
  wire [PSUM_LO_W:0] psum_lo_next = {1'b0, psum_lo[job_car]} +
      {1'b0, pilot_energy_wide[PSUM_LO_W-1:0]};
  wire load_job_car = est_out_valid && est_out_hdr && (est_out_car == job_car);
  reg total_high;
  reg [DBD_CAR_W-1:0] total_car;
  reg msum_carry;
  reg psum_carry;
  reg [MSUM_HI_W-1:0] msum_term;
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
    msum_carry <= msum_lo_next[MSUM_LO_W];
    psum_carry <= psum_lo_next[PSUM_LO_W];
    msum_term  <= pilot_mag_wide[TRK_MSUM_W-1:MSUM_LO_W];
    psum_term  <= pilot_energy_wide[TRK_PSUM_W-1:PSUM_LO_W];
  end

  always @(posedge clk) begin
    for (c = 0; c < DBD_NCAR; c = c + 1) begin
      if (est_out_valid && est_out_hdr && (est_out_car == c[DBD_CAR_W-1:0])) begin
        anchor[c] <= est_out_phase;
        gain[c] <= est_out_gain;
        gain_shift[c] <= est_out_shift;
        scale[c] <= est_out_scale;
        burst_mc[c] <= est_out_mc;
        {msum_hi[c], msum_lo[c]} <= est_out_msum;
        {psum_hi[c], psum_lo[c]} <= est_out_psum;
        nsum[c] <= est_out_nsum;
      end else if (segment_setup && (job_car == c[DBD_CAR_W-1:0])) begin
        anchor[c]  <= pilot_phase;
        msum_lo[c] <= msum_lo_next[MSUM_LO_W-1:0];
        psum_lo[c] <= psum_lo_next[PSUM_LO_W-1:0];
        nsum[c]    <= nsum[c] + NSUM_PILOT;
      end
      if (total_high && (total_car == c[DBD_CAR_W-1:0]) &&
          !(est_out_valid && est_out_hdr && (est_out_car == c[DBD_CAR_W-1:0]))) begin
        msum_hi[c] <= msum_hi[c] + msum_term + {{(MSUM_HI_W - 1) {1'b0}}, msum_carry};
        psum_hi[c] <= psum_hi[c] + psum_term + {{(PSUM_HI_W - 1) {1'b0}}, psum_carry};
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < DBD_NCAR; g = g + 1) begin : g_total
      assign burst_msum[g*TRK_MSUM_W+:TRK_MSUM_W] = {msum_hi[g], msum_lo[g]};
      assign burst_psum[g*TRK_PSUM_W+:TRK_PSUM_W] = {psum_hi[g], psum_lo[g]};
      assign burst_nsum[g*TRK_NSUM_W+:TRK_NSUM_W] = nsum[g];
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
