// Queues, carrier arbiter and job sequence of the tracker reader.
module dbd_trk_rd_sched (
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
    est_out_valid,
    est_out_hdr,
    est_out_car,
    store_re,
    store_raddr,
    trk_cred_valid,
    trk_cred_car,
    result_rdata,
    pilot_rdata,
    busy,
    reading,
    job_done,
    job_type,
    job_car,
    job_step,
    job_code,
    job_none,
    unit_count,
    result_count
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam PILOT_W = TRK_PHASE_W + TRK_PIL_MAG_W + TRK_PIL_E_W;
  localparam RESULT_W = 32 + DBD_MC_W + TRK_MAG_W + TRK_PRE_E_W + TRK_PRE_N_W;
  localparam STEP_W = 7;
  localparam [STEP_W-1:0] STEP_SEG_LAST = DBD_SEG_SYMS;
  localparam [TRK_PTR_W-1:0] PTR_LAST = TRK_REGION - 1;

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
  input wire est_out_valid;
  input wire est_out_hdr;
  input wire [DBD_CAR_W-1:0] est_out_car;
  output wire store_re;
  output wire [TRK_STORE_AW-1:0] store_raddr;
  output reg trk_cred_valid;
  output reg [DBD_CAR_W-1:0] trk_cred_car;
  output wire [RESULT_W-1:0] result_rdata;
  output wire [PILOT_W-1:0] pilot_rdata;
  output reg busy;
  output wire reading;
  output wire job_done;
  output reg [1:0] job_type;
  output reg [DBD_CAR_W-1:0] job_car;
  output reg [STEP_W-1:0] job_step;
  output reg [DBD_END_W-1:0] job_code;
  output reg job_none;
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

  // CARRIER STATE
  reg hdr_seen[0:DBD_NCAR-1];
  reg est_ready[0:DBD_NCAR-1];
  reg [TRK_PTR_W-1:0] rptr[0:DBD_NCAR-1];

  // SETUP STAGE
  reg setup_valid;
  reg [1:0] setup_type;
  reg [DBD_CAR_W-1:0] setup_car;
  reg [STEP_W-1:0] setup_len;
  reg [DBD_END_W-1:0] setup_code;
  reg setup_none;

  // JOB
  reg [STEP_W-1:0] job_len;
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
  assign job_done = busy && (job_step == job_len);
  wire job_ending = busy && (job_step >= job_len - 1'b1);
  wire dispatch = pick_any && !setup_valid && (!busy || job_ending);
  wire [TRK_UNIT_W-1:0] pick_entry = head[pick];
  wire [1:0] pick_type = pick_entry[1:0];
  wire [DBD_END_W-1:0] pick_code = pick_entry[3:2];
  wire [TRK_PART_W-1:0] pick_partial = pick_entry[10:4];

  // ENTRY STEPS
  assign reading = busy && ((job_type == TRK_UNIT_HDR) ||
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

  // BURST OPEN AND ESTIMATE READY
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

  // HEADER RESULTS AND PILOT BLOCKS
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

endmodule
