// Per-carrier burst contexts and the round-robin scheduler of the symbol pipeline.
module dbd_det_ctx (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [      7:0] cfg_car_en,
    input  wire [  8*2-1:0] cfg_car_uwsel,
    input  wire [  8*7-1:0] cfg_car_l0,
    input  wire [4*192-1:0] uw_table,
    input  wire             lre_pre_cred,
    input  wire             lre_est_valid,
    input  wire [      2:0] lre_est_car,
    input  wire [      7:0] hdr_free,
    input  wire             hdr_res_valid,
    input  wire [      2:0] hdr_res_car,
    input  wire             hdr_res_pass,
    input  wire [     16:0] hdr_res_mc,
    input  wire             sch_adm_valid,
    input  wire [      2:0] sch_adm_car,
    input  wire             sch_adm_grant,
    input  wire             trk_cred_valid,
    input  wire [      2:0] trk_cred_car,
    input  wire             slot_write,
    input  wire [      2:0] slot_car,
    input  wire [     63:0] slot_entry,
    input  wire [     31:0] slot_timing,
    input  wire [     47:0] slot_pos,
    output reg  [      7:0] slot_full,
    input  wire [ 4*48-1:0] sf_time,
    output wire [ 8*32-1:0] pos_int,
    output reg  [      7:0] active,
    output reg  [      7:0] win_flush,
    input  wire [      7:0] samp_ready,
    input  wire             samp_ovr_valid,
    input  wire [      2:0] samp_ovr_car,
    output reg  [ 16*3-1:0] pick_car,
    output reg  [  8*3-1:0] loop_rd_slot,
    input  wire [ 8*17-1:0] loop_rd_v,
    output reg              loop_clear_valid,
    output reg  [      2:0] loop_clear_car,
    input  wire             retire_valid,
    input  wire [      2:0] retire_car,
    output reg              iss_valid,
    output reg  [      2:0] iss_car,
    output reg  [      1:0] iss_op,
    output reg  [      1:0] iss_kind,
    output reg              iss_last,
    output reg  [      1:0] iss_tag,
    output reg  [      9:0] iss_addr,
    output reg              iss_loop,
    output reg  [      2:0] iss_slot,
    output reg  [      5:0] iss_mu,
    output reg              det_bst_valid,
    output reg  [      2:0] det_bst_car,
    output reg  [      2:0] det_bst_vno,
    output reg  [     10:0] det_bst_slot,
    output reg  [     15:0] det_bst_len,
    output reg  [      7:0] det_bst_mcmask,
    output reg  [      6:0] det_bst_l0,
    output reg  [     31:0] det_bst_timing,
    output reg  [      1:0] det_bst_sfn,
    output reg  [     47:0] det_bst_sftime,
    output reg              evt_req,
    output reg  [      2:0] evt_vno,
    output reg  [      3:0] evt_code,
    input  wire             evt_ack
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  integer                    c;
  integer                    ce;
  integer                    cs;
  integer                    cd;
  integer                    cb;
  integer                    ci;
  integer                    carrier;
  integer                    read_car;

  // CONTEXTS
  reg     [    DET_PH_W-1:0] phase      [0:DBD_NCAR-1];
  reg     [   DET_SYM_W-1:0] sym        [0:DBD_NCAR-1];
  reg     [    DBD_L0_W-1:0] send       [0:DBD_NCAR-1];
  reg     [   DET_PAY_W-1:0] pay_left   [0:DBD_NCAR-1];
  reg     [   DET_POS_W-1:0] pos        [0:DBD_NCAR-1];
  reg     [  DET_CRED_W-1:0] trk_cred   [0:DBD_NCAR-1];
  reg     [  DET_INFL_W-1:0] inflight   [0:DBD_NCAR-1];
  reg     [   DBD_END_W-1:0] end_code   [0:DBD_NCAR-1];
  reg     [   DBD_EVT_W-1:0] drop_code  [0:DBD_NCAR-1];
  reg     [   DBD_VNO_W-1:0] drop_vno   [0:DBD_NCAR-1];
  reg     [DET_WENTRY_W-1:0] bst_entry  [0:DBD_NCAR-1];
  reg     [DBD_TIMING_W-1:0] bst_timing [0:DBD_NCAR-1];
  reg     [    DBD_L0_W-1:0] bst_l0     [0:DBD_NCAR-1];
  reg     [ DBD_UWSEL_W-1:0] bst_uwsel  [0:DBD_NCAR-1];
  reg     [    DBD_NCAR-1:0] est_seen;
  reg     [    DBD_NCAR-1:0] res_seen;
  reg     [    DBD_NCAR-1:0] res_pass;
  reg     [    DBD_MC_W-1:0] res_mc     [0:DBD_NCAR-1];
  reg     [    DBD_NCAR-1:0] adm_seen;
  reg     [    DBD_NCAR-1:0] adm_grant;
  reg     [    DBD_NCAR-1:0] slot_gone;
  reg     [    DBD_NCAR-1:0] burst_gone;
  reg     [             1:0] pre_cred;

  // BURST SLOT
  reg     [DET_WENTRY_W-1:0] slot_e     [0:DBD_NCAR-1];
  reg     [DBD_TIMING_W-1:0] slot_t     [0:DBD_NCAR-1];
  reg     [   DET_POS_W-1:0] slot_p     [0:DBD_NCAR-1];

  always @(posedge clk) begin
    if (slot_write) begin
      slot_e[slot_car] <= slot_entry;
      slot_t[slot_car] <= slot_timing;
      slot_p[slot_car] <= slot_pos;
    end
  end

  // PAYLOAD LENGTH
  // S + S/16 symbols for S = N/m, from the MODCOD copy of the header result.
  function automatic [DET_PAY_W-1:0] pay_symbols;
    input [DBD_MC_W-1:0] mc;
    begin
      case ({
        mc[DBD_MC_LONG_BIT], mc[DBD_MC_MOD_LSB+:2]
      })
        3'b000:  pay_symbols = DBD_PAY_QPSK_SHORT;
        3'b001:  pay_symbols = DBD_PAY_8PSK_SHORT;
        3'b100:  pay_symbols = DBD_PAY_QPSK_LONG;
        3'b101:  pay_symbols = DBD_PAY_8PSK_LONG;
        3'b110:  pay_symbols = DBD_PAY_16APSK_LONG;
        3'b111:  pay_symbols = DBD_PAY_16APSK_LONG;
        default: pay_symbols = DBD_PAY_16APSK_SHORT;
      endcase
    end
  endfunction

  // ELIGIBILITY
  // The phase decisions take the carrier enables from a register copy, which follows a change one
  // clock later. L0 and UWSEL are copied into the context at the burst start, because software
  // may rewrite them in a disable that a burst past its PRE run outlives.
  reg [DBD_NCAR-1:0] en_cfg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_cfg <= {DBD_NCAR{1'b0}};
    end else begin
      en_cfg <= cfg_car_en;
    end
  end

  // per-carrier views of the flat vectors
  localparam [DET_SYM_W-1:0] HDR_SYMS = DBD_HDR_SYMS;

  wire [DBD_L0_W-1:0] l0_of[0:DBD_NCAR-1];
  wire [DET_UW_BITS-1:0] uw_of[0:3];
  wire [DBD_UWSEL_W-1:0] uwsel_of[0:DBD_NCAR-1];
  wire [DBD_TIME_W-1:0] sf_time_of[0:3];

  genvar gv;
  generate
    for (gv = 0; gv < DBD_NCAR; gv = gv + 1) begin : g_car_view
      assign l0_of[gv]    = bst_l0[gv];
      assign uwsel_of[gv] = bst_uwsel[gv];
    end
    for (gv = 0; gv < 4; gv = gv + 1) begin : g_table_view
      assign uw_of[gv]      = uw_table[gv*DET_UW_BITS+:DET_UW_BITS];
      assign sf_time_of[gv] = sf_time[gv*DBD_TIME_W+:DBD_TIME_W];
    end
  endgenerate

  reg [ DBD_NCAR-1:0] last_issued;
  reg                 run_active;
  reg [DBD_CAR_W-1:0] run_car;
  reg [ DBD_L0_W-1:0] run_k;
  reg [ DBD_NCAR-1:0] can_compute;
  reg [ DBD_NCAR-1:0] can_send;
  reg [ DBD_NCAR-1:0] can_end;
  reg [ DBD_NCAR-1:0] can_issue;
  reg [ DBD_NCAR-1:0] can_run;
  reg [ DBD_NCAR-1:0] collect_done;
  reg [ DBD_NCAR-1:0] send_done;
  reg [ DBD_NCAR-1:0] loop_on;
  reg [ DBD_NCAR-1:0] pay_one;
  reg [ DBD_L0_W-1:0] l0_e;
  reg                 has_cred;

  always @(*) begin
    for (ce = 0; ce < DBD_NCAR; ce = ce + 1) begin
      l0_e = bst_l0[ce];
      has_cred = trk_cred[ce] != {DET_CRED_W{1'b0}};
      collect_done[ce] = sym[ce] == {6'd0, l0_e} + HDR_SYMS - 1'b1;
      send_done[ce] = send[ce] == l0_e + HDR_SYMS[DBD_L0_W-1:0] - 1'b1;
      loop_on[ce] = sym[ce] >= {6'd0, l0_e};
      pay_one[ce] = pay_left[ce] == 12'd1;
      can_compute[ce] = samp_ready[ce]
                     && ((phase[ce] == DET_PH_COLLECT && en_cfg[ce])
                      || (phase[ce] == DET_PH_PAY && pay_left[ce] != {DET_PAY_W{1'b0}} && has_cred));
      can_send[ce] = phase[ce] == DET_PH_HDR && has_cred;
      can_end[ce] = phase[ce] == DET_PH_END && has_cred;
      can_issue[ce] = (can_compute[ce] || can_send[ce] || can_end[ce]) && !last_issued[ce];
      can_run[ce]     = phase[ce] == DET_PH_READY && en_cfg[ce] && inflight[ce] == {DET_INFL_W{1'b0}}
                     && hdr_free[ce];
      win_flush[ce] = phase[ce] == DET_PH_ADM && adm_seen[ce];
      active[ce] = (phase[ce] == DET_PH_COLLECT) || (phase[ce] == DET_PH_PAY && pay_left[ce] != 0);
      if (phase[ce] == DET_PH_COLLECT && sym[ce] >= {6'd0, l0_e} + HDR_SYMS) begin
        active[ce] = 1'b0;
      end
    end
  end

  // SCHEDULER
  reg [DBD_CAR_W-1:0] sched_last;
  reg [DBD_CAR_W-1:0] sched_pick;
  reg [ DBD_NCAR-1:0] sched_hot;  // sched_pick, one-hot
  reg                 sched_any;
  reg [DBD_CAR_W-1:0] sched_try;
  reg [DBD_CAR_W-1:0] run_pick;
  reg                 run_any;

  always @(*) begin
    sched_hot = {DBD_NCAR{1'b0}};
    sched_any = 1'b0;
    run_pick  = {DBD_CAR_W{1'b0}};
    run_any   = 1'b0;
    for (cs = 1; cs <= DBD_NCAR; cs = cs + 1) begin
      sched_try = sched_last + cs[DBD_CAR_W-1:0];
      if (!sched_any && can_issue[sched_try]) begin
        sched_hot[sched_try] = 1'b1;
        sched_any            = 1'b1;
      end
      if (!run_any && can_run[sched_try]) begin
        run_pick = sched_try;
        run_any  = 1'b1;
      end
    end
    sched_pick = {DBD_CAR_W{1'b0}};
    for (cs = 0; cs < DBD_NCAR; cs = cs + 1) begin
      if (sched_hot[cs]) begin
        sched_pick = sched_pick | cs[DBD_CAR_W-1:0];
      end
    end
  end

  // The operation of the picked carrier is decided per carrier, so the context update does not
  // wait for the encoded pick.
  wire [DBD_NCAR-1:0] pick_compute = sched_hot & can_compute;
  wire [DBD_NCAR-1:0] pick_send = sched_hot & ~can_compute & can_send;
  wire [DBD_NCAR-1:0] pick_end = sched_hot & ~can_compute & ~can_send;
  reg  [DBD_NCAR-1:0] issue_hot;

  always @(*) begin
    for (carrier = 0; carrier < DBD_NCAR; carrier = carrier + 1) begin
      issue_hot[carrier] = run_active ? run_car == carrier[DBD_CAR_W-1:0] : sched_hot[carrier];
    end
  end

  wire                 run_start = !run_active && run_any && pre_cred != 2'd0;
  wire                 do_issue = run_active || sched_any;
  wire [DBD_CAR_W-1:0] do_car = run_active ? run_car : sched_pick;
  wire                 do_compute = !run_active && (pick_compute != {DBD_NCAR{1'b0}});
  wire                 do_send = !run_active && (pick_send != {DBD_NCAR{1'b0}});

  // ISSUE SELECTS
  // The issuing carrier's fields are taken by the one-hot issue_hot, so the encoded do_car
  // never drives the wide context muxes after the round-robin pick.
  reg  [DET_SYM_W-1:0] do_sym_full;
  reg  [DET_POS_W-1:0] do_pos;
  reg  [ DBD_L0_W-1:0] do_send_index;
  reg  [DBD_END_W-1:0] do_end;
  reg                  do_collect;

  always @(*) begin
    do_sym_full   = {DET_SYM_W{1'b0}};
    do_pos        = {DET_POS_W{1'b0}};
    do_send_index = {DBD_L0_W{1'b0}};
    do_end        = {DBD_END_W{1'b0}};
    do_collect    = 1'b0;
    for (ci = 0; ci < DBD_NCAR; ci = ci + 1) begin
      if (issue_hot[ci]) begin
        do_sym_full   = do_sym_full | sym[ci];
        do_pos        = do_pos | pos[ci];
        do_send_index = do_send_index | send[ci];
        do_end        = do_end | end_code[ci];
        do_collect    = do_collect | (phase[ci] == DET_PH_COLLECT);
      end
    end
  end

  wire [DET_BB_SYMS_W-1:0] do_sym = do_sym_full[DET_BB_SYMS_W-1:0];
  wire [DBD_L0_W-1:0] run_l0 = l0_of[run_car];
  wire [DET_UW_BITS-1:0] run_uw = uw_of[uwsel_of[run_car]];
  wire run_last = run_k == run_l0 - 1'b1;
  wire send_last = (pick_send & send_done) != {DBD_NCAR{1'b0}};
  wire pay_last = (pick_compute & pay_one) != {DBD_NCAR{1'b0}};
  wire compute_loop = (pick_compute & loop_on) != {DBD_NCAR{1'b0}};

  // SAMPLE PICK COPIES
  // The sample mux takes its select one clock later, from a copy per slice of the window. Each
  // copy has its own always block with keep, which stops Yosys from merging the copies into one
  // flop of high fan-out.
  genvar copy;
  generate
    for (copy = 0; copy < DET_PICK_COPIES; copy = copy + 1) begin : g_pick
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pick_car[copy*DBD_CAR_W+:DBD_CAR_W] <= {DBD_CAR_W{1'b0}};
        end else begin
          pick_car[copy*DBD_CAR_W+:DBD_CAR_W] <= sched_pick;
        end
      end
    end
  endgenerate

  // ISSUE REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid <= 1'b0;
      iss_car   <= {DBD_CAR_W{1'b0}};
      iss_op    <= DET_OP_END;
      iss_kind  <= DBD_KIND_END;
      iss_last  <= 1'b0;
      iss_tag   <= 2'd0;
      iss_addr  <= {DET_BB_AW{1'b0}};
      iss_loop  <= 1'b0;
      iss_slot  <= 3'd0;
      iss_mu    <= {DET_MU_W{1'b0}};
    end else begin
      iss_valid <= do_issue;
      iss_car   <= do_car;
      iss_loop  <= !run_active && compute_loop;
      iss_slot  <= do_sym[2:0];
      iss_mu    <= do_pos[DET_FRAC_W-1:DET_FRAC_W-DET_MU_W];
      iss_tag   <= 2'd0;
      if (run_active) begin
        iss_op   <= DET_OP_SEND;
        iss_kind <= DBD_KIND_PRE;
        iss_last <= run_last;
        iss_tag  <= run_uw[{run_k, 1'b0}+:2];
        iss_addr <= {run_car, run_k};
      end else if (do_compute) begin
        iss_op   <= do_collect ? DET_OP_KEEP : DET_OP_COMPUTE;
        iss_kind <= DBD_KIND_PAY;
        iss_last <= pay_last;
        iss_addr <= {do_car, do_sym[DET_BB_SYMS_W-1:0]};
      end else if (do_send) begin
        iss_op   <= DET_OP_SEND;
        iss_kind <= DBD_KIND_HDR;
        iss_last <= send_last;
        iss_addr <= {do_car, do_send_index};
      end else begin
        iss_op   <= DET_OP_END;
        iss_kind <= DBD_KIND_END;
        iss_last <= 1'b1;
        iss_tag  <= do_end;
      end
    end
  end

  // TIMING STEP
  // The loop output of each carrier's next step is read ahead from the ring, by the slot after
  // the carrier's current symbol, so the step adds registers only. The step 2^17 + v lies in
  // 2^17 +- 2^15, so the low bits are added and the carry picks the upper bits or their increment.
  // The increment is registered a clock ahead. It is current for every step, because a carrier's
  // steps are at least two clocks apart and its first step comes two clocks after the burst start.
  localparam STEP_W = DET_FRAC_W + 2;
  localparam HIGH_W = DET_POS_W - STEP_W;

  reg  [ DBD_NCAR-1:0] step_hot;
  wire [DET_POS_W-1:0] step_pos [0:DBD_NCAR-1];
  reg  [   HIGH_W-1:0] high_inc [0:DBD_NCAR-1];

  genvar gs;
  generate
    for (gs = 0; gs < DBD_NCAR; gs = gs + 1) begin : g_step
      wire signed [DET_V_W-1:0] v = $signed(loop_rd_v[gs*DET_V_W+:DET_V_W]);
      wire [STEP_W-1:0] step = 18'h2_0000 + {{(STEP_W - DET_V_W) {v[DET_V_W-1]}}, v};
      wire [STEP_W:0] low = {1'b0, pos[gs][STEP_W-1:0]} + {1'b0, step};
      wire [HIGH_W-1:0] high = pos[gs][DET_POS_W-1:STEP_W];

      always @(posedge clk) begin
        high_inc[gs] <= high + 1'b1;
      end

      assign step_pos[gs] = {low[STEP_W] ? high_inc[gs] : high, low[STEP_W-1:0]};
    end
  endgenerate

  always @(*) begin
    for (read_car = 0; read_car < DBD_NCAR; read_car = read_car + 1) begin
      loop_rd_slot[read_car*3+:3] = sym[read_car][2:0] + 3'd1;
    end
  end

  genvar g;
  generate
    for (g = 0; g < DBD_NCAR; g = g + 1) begin : g_pos
      assign pos_int[g*DBD_CNT_W+:DBD_CNT_W] = pos[g][DET_POS_W-1:DET_FRAC_W];
    end
  endgenerate

  // DROP EVENTS
  reg [DBD_CAR_W-1:0] drop_car;
  always @(*) begin
    evt_req  = 1'b0;
    drop_car = {DBD_CAR_W{1'b0}};
    for (cd = DBD_NCAR - 1; cd >= 0; cd = cd - 1) begin
      if (phase[cd] == DET_PH_DROP) begin
        evt_req  = 1'b1;
        drop_car = cd[DBD_CAR_W-1:0];
      end
    end
    evt_vno  = drop_vno[drop_car];
    evt_code = drop_code[drop_car];
  end

  // BURST START
  reg                 start_any;
  reg [DBD_CAR_W-1:0] start_car;
  always @(*) begin
    start_any = 1'b0;
    start_car = {DBD_CAR_W{1'b0}};
    for (cb = DBD_NCAR - 1; cb >= 0; cb = cb - 1) begin
      if (phase[cb] == DET_PH_IDLE && slot_full[cb] && inflight[cb] == {DET_INFL_W{1'b0}}) begin
        start_any = 1'b1;
        start_car = cb[DBD_CAR_W-1:0];
      end
    end
  end

  // CONTEXT UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_issued      <= {DBD_NCAR{1'b0}};
      sched_last       <= {DBD_CAR_W{1'b0}};
      run_active       <= 1'b0;
      run_car          <= {DBD_CAR_W{1'b0}};
      run_k            <= {DBD_L0_W{1'b0}};
      step_hot         <= {DBD_NCAR{1'b0}};
      pre_cred         <= DET_PRE_CRED[1:0];
      slot_full        <= {DBD_NCAR{1'b0}};
      est_seen         <= {DBD_NCAR{1'b0}};
      res_seen         <= {DBD_NCAR{1'b0}};
      res_pass         <= {DBD_NCAR{1'b0}};
      adm_seen         <= {DBD_NCAR{1'b0}};
      adm_grant        <= {DBD_NCAR{1'b0}};
      slot_gone        <= {DBD_NCAR{1'b0}};
      burst_gone       <= {DBD_NCAR{1'b0}};
      loop_clear_valid <= 1'b0;
      loop_clear_car   <= {DBD_CAR_W{1'b0}};
      det_bst_valid    <= 1'b0;
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        phase[c]      <= DET_PH_IDLE;
        sym[c]        <= {DET_SYM_W{1'b0}};
        send[c]       <= {DBD_L0_W{1'b0}};
        pay_left[c]   <= {DET_PAY_W{1'b0}};
        pos[c]        <= {DET_POS_W{1'b0}};
        trk_cred[c]   <= DET_TRK_CRED[DET_CRED_W-1:0];
        inflight[c]   <= {DET_INFL_W{1'b0}};
        end_code[c]   <= DBD_END_DONE;
        drop_code[c]  <= DBD_EVT_OVERRUN;
        drop_vno[c]   <= {DBD_VNO_W{1'b0}};
        bst_entry[c]  <= {DET_WENTRY_W{1'b0}};
        bst_timing[c] <= {DBD_TIMING_W{1'b0}};
        bst_l0[c]     <= {DBD_L0_W{1'b0}};
        bst_uwsel[c]  <= {DBD_UWSEL_W{1'b0}};
        res_mc[c]     <= {DBD_MC_W{1'b0}};
      end
    end else begin
      last_issued      <= issue_hot;
      step_hot         <= run_active ? {DBD_NCAR{1'b0}} : pick_compute;
      loop_clear_valid <= start_any;
      loop_clear_car   <= start_car;
      det_bst_valid    <= run_start;
      if (sched_any && !run_active) begin
        sched_last <= sched_pick;
      end

      // preamble credits and runs
      case ({
        lre_pre_cred, run_start
      })
        2'b10:   pre_cred <= pre_cred + 1'b1;
        2'b01:   pre_cred <= pre_cred - 1'b1;
        default: pre_cred <= pre_cred;
      endcase
      if (run_start) begin
        run_active <= 1'b1;
        run_car    <= run_pick;
        run_k      <= {DBD_L0_W{1'b0}};
      end else if (run_active) begin
        run_k <= run_k + 1'b1;
        if (run_last) begin
          run_active <= 1'b0;
        end
      end

      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        if (step_hot[c]) begin
          pos[c] <= step_pos[c];
        end

        // answers from lre, hdr and sch
        if (lre_est_valid && lre_est_car == c[DBD_CAR_W-1:0]) begin
          est_seen[c] <= 1'b1;
        end
        if (hdr_res_valid && hdr_res_car == c[DBD_CAR_W-1:0]) begin
          res_seen[c] <= 1'b1;
          res_pass[c] <= hdr_res_pass;
          res_mc[c]   <= hdr_res_mc;
        end
        if (sch_adm_valid && sch_adm_car == c[DBD_CAR_W-1:0]) begin
          adm_seen[c]  <= 1'b1;
          adm_grant[c] <= sch_adm_grant;
        end
        if (slot_write && slot_car == c[DBD_CAR_W-1:0]) begin
          slot_full[c] <= 1'b1;
        end

        // A disable as short as one clock starts a new epoch in the sample buffer, so a burst
        // detected or started before it must not read samples once the carrier is enabled again.
        if (!en_cfg[c] && (slot_full[c] || (slot_write && slot_car == c[DBD_CAR_W-1:0]))) begin
          slot_gone[c] <= 1'b1;
        end
        if (!en_cfg[c]) begin
          burst_gone[c] <= 1'b1;
        end

        // credits and operations in flight
        case ({
          trk_cred_valid && trk_cred_car == c[DBD_CAR_W-1:0],
          !run_active && (pick_send[c] || pick_end[c] || (sched_hot[c] && phase[c] == DET_PH_PAY))
        })
          2'b10:   trk_cred[c] <= trk_cred[c] + 1'b1;
          2'b01:   trk_cred[c] <= trk_cred[c] - 1'b1;
          default: trk_cred[c] <= trk_cred[c];
        endcase
        case ({
          issue_hot[c], retire_valid && retire_car == c[DBD_CAR_W-1:0]
        })
          2'b10:   inflight[c] <= inflight[c] + 1'b1;
          2'b01:   inflight[c] <= inflight[c] - 1'b1;
          default: inflight[c] <= inflight[c];
        endcase

        // issued operation
        if (run_active) begin
          if (run_car == c[DBD_CAR_W-1:0] && run_last) begin
            phase[c] <= DET_PH_EST;
          end
        end else if (pick_compute[c]) begin
          sym[c] <= sym[c] + 1'b1;
          if (phase[c] == DET_PH_PAY) begin
            pay_left[c] <= pay_left[c] - 1'b1;
          end else if (collect_done[c]) begin
            phase[c] <= DET_PH_READY;
          end
        end else if (pick_send[c]) begin
          send[c] <= send[c] + 1'b1;
          if (send_done[c]) begin
            phase[c] <= DET_PH_RES;
          end
        end else if (pick_end[c]) begin
          phase[c] <= DET_PH_IDLE;
        end

        // phase changes without an operation
        case (phase[c])
          DET_PH_IDLE: begin
            if (start_any && start_car == c[DBD_CAR_W-1:0]) begin
              slot_full[c]  <= 1'b0;
              slot_gone[c]  <= 1'b0;
              burst_gone[c] <= 1'b0;
              bst_entry[c]  <= slot_e[c];
              bst_timing[c] <= slot_t[c];
              bst_l0[c]     <= cfg_car_l0[c*DBD_L0_W+:DBD_L0_W];
              bst_uwsel[c]  <= cfg_car_uwsel[c*DBD_UWSEL_W+:DBD_UWSEL_W];
              pos[c]        <= slot_p[c];
              sym[c]        <= {DET_SYM_W{1'b0}};
              est_seen[c]   <= 1'b0;
              res_seen[c]   <= 1'b0;
              adm_seen[c]   <= 1'b0;
              drop_vno[c]   <= slot_e[c][DET_WE_VNO+:DBD_VNO_W];
              drop_code[c]  <= DBD_EVT_CAR_DISABLED;
              phase[c]      <= (en_cfg[c] && !slot_gone[c]) ? DET_PH_COLLECT : DET_PH_DROP;
            end
          end
          DET_PH_COLLECT, DET_PH_READY: begin
            if (!en_cfg[c]) begin
              drop_code[c] <= DBD_EVT_CAR_DISABLED;
              phase[c]     <= DET_PH_DROP;
            end else if (samp_ovr_valid && samp_ovr_car == c[DBD_CAR_W-1:0]) begin
              drop_code[c] <= DBD_EVT_OVERRUN;
              phase[c]     <= DET_PH_DROP;
            end else if (run_start && run_pick == c[DBD_CAR_W-1:0]) begin
              phase[c] <= DET_PH_PRE;
            end
          end
          DET_PH_EST: begin
            if (est_seen[c]) begin
              est_seen[c] <= 1'b0;
              send[c]     <= bst_l0[c];
              phase[c]    <= DET_PH_HDR;
            end
          end
          DET_PH_RES: begin
            if (res_seen[c]) begin
              res_seen[c] <= 1'b0;
              pay_left[c] <= pay_symbols(res_mc[c]);
              end_code[c] <= DBD_END_REJECT;
              phase[c]    <= res_pass[c] ? DET_PH_ADM : DET_PH_END;
            end
          end
          DET_PH_ADM: begin
            if (adm_seen[c]) begin
              adm_seen[c] <= 1'b0;
              end_code[c] <= adm_grant[c] ? DBD_END_DONE : DBD_END_DENY;
              phase[c]    <= adm_grant[c] ? DET_PH_PAY : DET_PH_END;
            end
          end
          DET_PH_PAY: begin
            if ((samp_ovr_valid && samp_ovr_car == c[DBD_CAR_W-1:0]) || !en_cfg[c] || burst_gone[c]) begin
              end_code[c] <= DBD_END_ABORT;
              phase[c]    <= DET_PH_END;
            end else if (pay_left[c] == {DET_PAY_W{1'b0}}) begin
              end_code[c] <= DBD_END_DONE;
              phase[c]    <= DET_PH_END;
            end
          end
          DET_PH_DROP: begin
            if (evt_ack && drop_car == c[DBD_CAR_W-1:0]) begin
              phase[c] <= DET_PH_IDLE;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // BURST CONTEXT TO HDR
  wire [DBD_SFN_W-1:0] run_sfn = bst_entry[run_pick][DET_WE_SFN+:DBD_SFN_W];

  always @(posedge clk) begin
    det_bst_car    <= run_pick;
    det_bst_vno    <= bst_entry[run_pick][DET_WE_VNO+:DBD_VNO_W];
    det_bst_slot   <= bst_entry[run_pick][DET_WE_SLOT+:DBD_SLOT_W];
    det_bst_len    <= bst_entry[run_pick][DET_WE_LEN+:DBD_LEN_W];
    det_bst_mcmask <= bst_entry[run_pick][DET_WE_MCMASK+:DBD_MCMASK_W];
    det_bst_l0     <= l0_of[run_pick];
    det_bst_timing <= bst_timing[run_pick];
    det_bst_sfn    <= run_sfn;
    det_bst_sftime <= sf_time_of[run_sfn];
  end

endmodule
