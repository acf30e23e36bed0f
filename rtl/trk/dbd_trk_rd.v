// Reader of the tracker: unit queues, job setup and steps, header correlation and burst state.
module dbd_trk_rd (
    clk,
    rst_n,
    unit_push_valid,
    unit_push_car,
    unit_push_entry,
    pilot_push_valid,
    pilot_push_car,
    pilot_push_data,
    result_push_valid,
    result_push_car,
    result_push_data,
    dmp_seg_ready,
    store_re,
    store_raddr,
    store_rdata,
    trk_cred_valid,
    trk_cred_car,
    est_in_valid,
    est_in_hdr,
    est_in_car,
    est_in_x,
    est_in_y,
    est_in_msum,
    est_in_psum,
    est_in_nsum,
    est_in_mc,
    est_in_code,
    est_in_none,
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
    unit_count,
    result_count
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam PILOT_W = TRK_PHASE_W + TRK_PIL_MAG_W + TRK_PIL_E_W;
  localparam RESULT_W = 32 + DBD_MC_W + TRK_MAG_W + TRK_PRE_E_W + TRK_PRE_N_W;
  localparam STEP_W = 7;
  localparam HDR_E_W = 29;
  localparam [STEP_W-1:0] STEP_SEG_LAST = DBD_SEG_SYMS;
  localparam [TRK_PTR_W-1:0] PTR_LAST = TRK_REGION - 1;
  localparam [TRK_NSUM_W-1:0] NSUM_PILOT = DBD_PILOT_SYMS;
  localparam [TRK_NSUM_W-1:0] NSUM_HDR = DBD_HDR_SYMS;
  localparam C_LO_W = (TRK_C_W + 1) / 2;
  localparam C_HI_W = TRK_C_W - C_LO_W;
  localparam HE_LO_W = HDR_E_W / 2;
  localparam HE_HI_W = HDR_E_W - HE_LO_W;
  localparam MSUM_LO_W = TRK_MSUM_W / 2;
  localparam MSUM_HI_W = TRK_MSUM_W - MSUM_LO_W;
  localparam PSUM_LO_W = TRK_PSUM_W / 2;
  localparam PSUM_HI_W = TRK_PSUM_W - PSUM_LO_W;

  input wire clk;
  input wire rst_n;
  input wire unit_push_valid;
  input wire [DBD_CAR_W-1:0] unit_push_car;
  input wire [TRK_UNIT_W-1:0] unit_push_entry;
  input wire pilot_push_valid;
  input wire [DBD_CAR_W-1:0] pilot_push_car;
  input wire [PILOT_W-1:0] pilot_push_data;
  input wire result_push_valid;
  input wire [DBD_CAR_W-1:0] result_push_car;
  input wire [RESULT_W-1:0] result_push_data;
  input wire dmp_seg_ready;
  output wire store_re;
  output wire [TRK_STORE_AW-1:0] store_raddr;
  input wire [TRK_STORE_W-1:0] store_rdata;
  output reg trk_cred_valid;
  output reg [DBD_CAR_W-1:0] trk_cred_car;
  output reg est_in_valid;
  output reg est_in_hdr;
  output reg [DBD_CAR_W-1:0] est_in_car;
  output reg signed [TRK_C_W-1:0] est_in_x;
  output reg signed [TRK_C_W-1:0] est_in_y;
  output reg [TRK_MSUM_W-1:0] est_in_msum;
  output reg [TRK_PSUM_W-1:0] est_in_psum;
  output reg [TRK_NSUM_W-1:0] est_in_nsum;
  output reg [DBD_MC_W-1:0] est_in_mc;
  output reg [DBD_END_W-1:0] est_in_code;
  output reg est_in_none;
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
  output wire [DBD_NCAR*5-1:0] unit_count;
  output wire [DBD_NCAR*3-1:0] result_count;

  integer c;

  // UNIT QUEUES
  reg [TRK_UNIT_W-1:0] unit_mem[0:DBD_NCAR*TRK_UQ_DEPTH-1];
  reg [TRK_UQ_AW-1:0] unit_wptr[0:DBD_NCAR-1];
  reg [TRK_UQ_AW-1:0] unit_rptr[0:DBD_NCAR-1];
  reg [TRK_UQ_AW:0] unit_fill[0:DBD_NCAR-1];

  // QUEUE POINTERS OF THE RAMS
  reg [TRK_RQ_AW-1:0] result_wptr[0:DBD_NCAR-1];
  reg [TRK_RQ_AW-1:0] result_rptr[0:DBD_NCAR-1];
  reg [TRK_RQ_AW:0] result_fill[0:DBD_NCAR-1];
  reg [TRK_PQ_AW-1:0] pilot_wptr[0:DBD_NCAR-1];
  reg [TRK_PQ_AW-1:0] pilot_rptr[0:DBD_NCAR-1];

  // BURST STATE
  reg hdr_seen[0:DBD_NCAR-1];
  reg est_ready[0:DBD_NCAR-1];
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
  reg [TRK_PTR_W-1:0] rptr[0:DBD_NCAR-1];

  // SETUP STAGE
  reg setup_valid;
  reg [1:0] setup_type;
  reg [DBD_CAR_W-1:0] setup_car;
  reg [STEP_W-1:0] setup_len;
  reg [DBD_END_W-1:0] setup_code;
  reg setup_none;

  // JOB
  reg busy;
  reg [1:0] job_type;
  reg [DBD_CAR_W-1:0] job_car;
  reg [STEP_W-1:0] job_step;
  reg [STEP_W-1:0] job_len;
  reg [DBD_END_W-1:0] job_code;
  reg job_none;
  reg [DBD_CAR_W-1:0] last_car;

  // READY CARRIERS
  reg [DBD_NCAR-1:0] ready;
  reg [TRK_UNIT_W-1:0] head[0:DBD_NCAR-1];

  always @(*) begin
    for (c = 0; c < DBD_NCAR; c = c + 1) begin
      head[c]  = unit_mem[{c[DBD_CAR_W-1:0], unit_rptr[c]}];
      ready[c] = 1'b0;
      if (unit_fill[c] != 0) begin
        case (head[c][1:0])
          TRK_UNIT_HDR: ready[c] = (result_fill[c] != 0);
          TRK_UNIT_SEG: ready[c] = est_ready[c] && dmp_seg_ready;
          default: ready[c] = !hdr_seen[c] || est_ready[c];
        endcase
      end
    end
  end

  // ROUND ROBIN AFTER THE LAST CARRIER
  reg pick_any;
  reg [DBD_CAR_W-1:0] pick;
  reg [DBD_CAR_W-1:0] candidate;
  integer k;

  always @(*) begin
    pick_any = 1'b0;
    pick = {DBD_CAR_W{1'b0}};
    for (k = DBD_NCAR; k >= 1; k = k - 1) begin
      candidate = last_car + k[DBD_CAR_W-1:0];
      if (ready[candidate]) begin
        pick_any = 1'b1;
        pick = candidate;
      end
    end
  end

  // A unit is picked one clock before the job ahead of it takes its last step, so its setup read
  // overlaps that step and its own first step follows without a gap.
  wire job_done = busy && (job_step == job_len);
  wire job_ending = busy && (job_step >= job_len - 1'b1);
  wire dispatch = pick_any && !setup_valid && (!busy || job_ending);
  wire [TRK_UNIT_W-1:0] pick_entry = head[pick];
  wire [1:0] pick_type = pick_entry[1:0];
  wire [DBD_END_W-1:0] pick_code = pick_entry[3:2];
  wire [TRK_PART_W-1:0] pick_partial = pick_entry[10:4];

  // ENTRY STEPS
  wire reading = busy && ((job_type == TRK_UNIT_HDR) ||
      ((job_type == TRK_UNIT_SEG) && (job_step <= STEP_SEG_LAST)));
  wire [TRK_PTR_W-1:0] cur_rptr = rptr[job_car];
  wire [TRK_STORE_AW-1:0] region_base = {1'b0, job_car, 7'd0} + {5'd0, job_car, 3'd0};

  assign store_re = reading;
  assign store_raddr = region_base + {3'd0, cur_rptr};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid <= 1'b0;
      setup_type <= TRK_UNIT_HDR;
      setup_car <= {DBD_CAR_W{1'b0}};
      setup_len <= {STEP_W{1'b0}};
      setup_code <= DBD_END_DONE;
      setup_none <= 1'b0;
      last_car <= {DBD_CAR_W{1'b0}};
    end else begin
      setup_valid <= dispatch;
      if (dispatch) begin
        setup_type <= pick_type;
        setup_car  <= pick;
        setup_code <= pick_code;
        setup_none <= !hdr_seen[pick];
        last_car   <= pick;
        case (pick_type)
          TRK_UNIT_HDR: setup_len <= DBD_HDR_SYMS;
          TRK_UNIT_SEG: setup_len <= DBD_SEG_SYMS + DBD_PILOT_SYMS;
          default: setup_len <= pick_partial + 1'b1;
        endcase
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      job_type <= TRK_UNIT_HDR;
      job_car <= {DBD_CAR_W{1'b0}};
      job_step <= {STEP_W{1'b0}};
      job_len <= {STEP_W{1'b0}};
      job_code <= DBD_END_DONE;
      job_none <= 1'b0;
      trk_cred_valid <= 1'b0;
      trk_cred_car <= {DBD_CAR_W{1'b0}};
    end else begin
      trk_cred_valid <= busy;
      trk_cred_car   <= job_car;
      if (setup_valid) begin
        busy <= 1'b1;
        job_type <= setup_type;
        job_car <= setup_car;
        job_step <= {{(STEP_W - 1) {1'b0}}, 1'b1};
        job_len <= setup_len;
        job_code <= setup_code;
        job_none <= setup_none;
      end else if (job_done) begin
        busy <= 1'b0;
      end else if (busy) begin
        job_step <= job_step + 1'b1;
      end
    end
  end

  // QUEUE AND POINTER UPDATES
  reg [DBD_NCAR-1:0] unit_pop;
  reg [DBD_NCAR-1:0] result_pop;
  reg [DBD_NCAR-1:0] pilot_pop;

  // The header result and pilot block of a job are read in the setup stage, from registers, so
  // dmp_seg_ready and the arbiter do not reach the queue read port.
  wire result_read = setup_valid && (setup_type == TRK_UNIT_HDR);
  wire pilot_read = setup_valid && (setup_type == TRK_UNIT_SEG);

  always @(*) begin
    unit_pop   = {DBD_NCAR{1'b0}};
    result_pop = {DBD_NCAR{1'b0}};
    pilot_pop  = {DBD_NCAR{1'b0}};
    if (dispatch) begin
      unit_pop[pick] = 1'b1;
    end
    result_pop[setup_car] = result_read;
    pilot_pop[setup_car]  = pilot_read;
  end

  always @(posedge clk) begin
    if (unit_push_valid) begin
      unit_mem[{unit_push_car, unit_wptr[unit_push_car]}] <= unit_push_entry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        unit_wptr[c] <= {TRK_UQ_AW{1'b0}};
        unit_rptr[c] <= {TRK_UQ_AW{1'b0}};
        unit_fill[c] <= {(TRK_UQ_AW + 1) {1'b0}};
        result_wptr[c] <= {TRK_RQ_AW{1'b0}};
        result_rptr[c] <= {TRK_RQ_AW{1'b0}};
        result_fill[c] <= {(TRK_RQ_AW + 1) {1'b0}};
        pilot_wptr[c] <= {TRK_PQ_AW{1'b0}};
        pilot_rptr[c] <= {TRK_PQ_AW{1'b0}};
        rptr[c] <= {TRK_PTR_W{1'b0}};
      end
    end else begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        if (unit_push_valid && (unit_push_car == c[DBD_CAR_W-1:0])) begin
          unit_wptr[c] <= unit_wptr[c] + 1'b1;
        end
        if (unit_pop[c]) begin
          unit_rptr[c] <= unit_rptr[c] + 1'b1;
        end
        if ((unit_push_valid && (unit_push_car == c[DBD_CAR_W-1:0])) != unit_pop[c]) begin
          unit_fill[c] <= unit_pop[c] ? unit_fill[c] - 1'b1 : unit_fill[c] + 1'b1;
        end
        if (result_push_valid && (result_push_car == c[DBD_CAR_W-1:0])) begin
          result_wptr[c] <= result_wptr[c] + 1'b1;
        end
        if (result_pop[c]) begin
          result_rptr[c] <= result_rptr[c] + 1'b1;
        end
        if ((result_push_valid && (result_push_car == c[DBD_CAR_W-1:0])) != result_pop[c]) begin
          result_fill[c] <= result_pop[c] ? result_fill[c] - 1'b1 : result_fill[c] + 1'b1;
        end
        if (pilot_push_valid && (pilot_push_car == c[DBD_CAR_W-1:0])) begin
          pilot_wptr[c] <= pilot_wptr[c] + 1'b1;
        end
        if (pilot_pop[c]) begin
          pilot_rptr[c] <= pilot_rptr[c] + 1'b1;
        end
      end
      if (busy) begin
        rptr[job_car] <= (cur_rptr == PTR_LAST) ? {TRK_PTR_W{1'b0}} : cur_rptr + 1'b1;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < DBD_NCAR; g = g + 1) begin : g_count
      assign unit_count[g*5+:5]   = unit_fill[g];
      assign result_count[g*3+:3] = result_fill[g];
    end
  endgenerate

  // HEADER RESULTS AND PILOT BLOCKS
  wire [RESULT_W-1:0] result_rdata;
  wire [ PILOT_W-1:0] pilot_rdata;

  dbd_ram_1r1w #(
      .DEPTH(DBD_NCAR << TRK_RQ_AW),
      .WIDTH(RESULT_W),
      .AW(DBD_CAR_W + TRK_RQ_AW)
  ) u_results (
      .clk(clk),
      .ram_re(result_read),
      .ram_raddr({setup_car, result_rptr[setup_car]}),
      .ram_rdata(result_rdata),
      .ram_we(result_push_valid),
      .ram_waddr({result_push_car, result_wptr[result_push_car]}),
      .ram_wdata(result_push_data)
  );

  dbd_ram_1r1w #(
      .DEPTH(DBD_NCAR << TRK_PQ_AW),
      .WIDTH(PILOT_W),
      .AW(DBD_CAR_W + TRK_PQ_AW)
  ) u_pilots (
      .clk(clk),
      .ram_re(pilot_read),
      .ram_raddr({setup_car, pilot_rptr[setup_car]}),
      .ram_rdata(pilot_rdata),
      .ram_we(pilot_push_valid),
      .ram_waddr({pilot_push_car, pilot_wptr[pilot_push_car]}),
      .ram_wdata(pilot_push_data)
  );

  // FIELDS OF THE HEADER JOB
  reg [31:0] job_bits;
  reg [DBD_MC_W-1:0] job_mc;
  reg [TRK_MAG_W-1:0] job_pre_mag;
  reg [TRK_PRE_E_W-1:0] job_pre_energy;
  reg [TRK_PRE_N_W-1:0] job_pre_count;
  wire setup_seen = busy && (job_step == 1);

  always @(posedge clk) begin
    if (setup_seen && (job_type == TRK_UNIT_HDR)) begin
      {job_bits, job_mc, job_pre_mag, job_pre_energy, job_pre_count} <= result_rdata;
    end
  end

  // SEGMENT SETUP AND BURST STATE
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        hdr_seen[c]  <= 1'b0;
        est_ready[c] <= 1'b0;
      end
    end else begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        if (dispatch && (pick == c[DBD_CAR_W-1:0]) && (pick_type != TRK_UNIT_SEG)) begin
          hdr_seen[c]  <= (pick_type == TRK_UNIT_HDR);
          est_ready[c] <= 1'b0;
        end else if (est_out_valid && est_out_hdr && (est_out_car == c[DBD_CAR_W-1:0])) begin
          est_ready[c] <= 1'b1;
        end
      end
    end
  end

  // SEGMENT SYMBOLS TOWARD THE DEROTATOR
  reg read_q;
  reg [1:0] read_type_q;
  reg [5:0] read_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      rot_valid <= 1'b0;
    end else begin
      read_q <= reading;
      rot_valid <= reading && (job_type == TRK_UNIT_SEG);
    end
  end

  always @(posedge clk) begin
    read_type_q <= job_type;
    read_index_q <= job_step[5:0] - 1'b1;
    rot_car <= job_car;
    rot_index <= job_step[5:0] - 1'b1;
    rot_first <= (job_step == 1);
    rot_last <= (job_step == STEP_SEG_LAST);
  end

  assign rot_i = store_rdata[DBD_SAMP_W-1:0];
  assign rot_q = store_rdata[TRK_STORE_W-1:DBD_SAMP_W];

  // HEADER CORRELATION
  // Store data is registered with its signs before any arithmetic, because the RAM output
  // arrives late in the clock.
  wire hdr_data = read_q && (read_type_q == TRK_UNIT_HDR);
  wire hdr_bit = job_bits[read_index_q[4:0]];
  reg h0_valid;
  reg h0_first;
  reg h0_neg_a;
  reg h0_neg_b;
  reg [TRK_STORE_W-1:0] h0_word;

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
    h0_word  <= store_rdata;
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
  wire [HDR_E_W-1:0] hdr_term_e_wide = {{(HDR_E_W - TRK_E1_W) {1'b0}}, hdr_term_e};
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
    h3_e_term <= hdr_term_e_wide[HDR_E_W-1:HE_LO_W];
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

  wire [HDR_E_W-1:0] hdr_e_total = {hdr_e_hi_next, h3_e_lo};

  // ESTIMATE REQUESTS
  // A job's request leaves five clocks after its last step, when the header sum is complete.
  // The header fields are kept from that last step, because a following HDR job loads its own
  // one clock later.
  reg [4:0] finish_q;
  reg [1:0] finish_type[0:4];
  reg [DBD_CAR_W-1:0] finish_car[0:4];
  reg [DBD_END_W-1:0] finish_code[0:4];
  reg finish_none[0:4];
  reg [DBD_MC_W-1:0] finish_mc;
  reg [TRK_MAG_W-1:0] finish_pre_mag;
  reg [TRK_PRE_E_W-1:0] finish_pre_energy;
  reg [TRK_PRE_N_W-1:0] finish_pre_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_q <= 5'd0;
    end else begin
      finish_q <= {finish_q[3:0], job_done && (job_type != TRK_UNIT_SEG)};
    end
  end

  always @(posedge clk) begin
    finish_type[0] <= job_type;
    finish_car[0]  <= job_car;
    finish_code[0] <= job_code;
    finish_none[0] <= job_none;
    for (c = 1; c < 5; c = c + 1) begin
      finish_type[c] <= finish_type[c-1];
      finish_car[c]  <= finish_car[c-1];
      finish_code[c] <= finish_code[c-1];
      finish_none[c] <= finish_none[c-1];
    end
    if (job_done && (job_type == TRK_UNIT_HDR)) begin
      finish_mc         <= job_mc;
      finish_pre_mag    <= job_pre_mag;
      finish_pre_energy <= job_pre_energy;
      finish_pre_count  <= job_pre_count;
    end
  end

  wire finish_hdr = (finish_type[4] == TRK_UNIT_HDR);
  wire [DBD_CAR_W-1:0] finish_at = finish_car[4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_in_valid <= 1'b0;
    end else begin
      est_in_valid <= finish_q[4];
    end
  end

  always @(posedge clk) begin
    est_in_hdr  <= finish_hdr;
    est_in_car  <= finish_at;
    est_in_code <= finish_code[4];
    est_in_none <= finish_none[4] && !finish_hdr;
    est_in_mc   <= finish_mc;
    if (finish_hdr) begin
      est_in_x <= $signed({hdr_x_hi_next, h3_x_lo});
      est_in_y <= $signed({hdr_y_hi_next, h3_y_lo});
      est_in_msum <= {{(TRK_MSUM_W - TRK_MAG_W) {1'b0}}, finish_pre_mag};
      est_in_psum <= {{(TRK_PSUM_W - TRK_PRE_E_W) {1'b0}}, finish_pre_energy} +
          {{(TRK_PSUM_W - HDR_E_W) {1'b0}}, hdr_e_total};
      est_in_nsum <= {{(TRK_NSUM_W - TRK_PRE_N_W) {1'b0}}, finish_pre_count} + NSUM_HDR;
    end else begin
      est_in_x <= {TRK_C_W{1'b0}};
      est_in_y <= {TRK_C_W{1'b0}};
      est_in_msum <= {msum_hi[finish_at], msum_lo[finish_at]};
      est_in_psum <= {psum_hi[finish_at], psum_lo[finish_at]};
      est_in_nsum <= nsum[finish_at];
    end
  end

endmodule
