// Acquisition engine: picks a ready head window, streams its span through the correlator and finds the peak.
module dbd_det_acq (
    input  wire              clk,
    input  wire              rst_n,
    input  wire [       7:0] cfg_car_en,
    input  wire [   8*2-1:0] cfg_car_uwsel,
    input  wire [   8*7-1:0] cfg_car_l0,
    input  wire [   8*5-1:0] cfg_car_win,
    input  wire [   8*8-1:0] cfg_car_fdelay,
    input  wire [  8*12-1:0] cfg_car_rsize,
    input  wire [ 4*192-1:0] uw_table,
    input  wire [       7:0] head_valid,
    input  wire [  8*64-1:0] head_entry,
    output reg               pop_valid,
    output reg  [       2:0] pop_car,
    input  wire [   8*4-1:0] mark_valid,
    input  wire [8*4*32-1:0] mark_count,
    input  wire [   8*4-1:0] mark_missed,
    input  wire [  8*30-1:0] buf_nw,
    input  wire [       7:0] buf_filled,
    output wire              acq_req,
    output wire [       2:0] acq_car,
    output wire [      29:0] acq_word,
    output reg  [   4*8-1:0] acq_hot,
    input  wire              acq_gnt,
    input  wire              acq_ovr,
    input  wire              wr_busy,
    input  wire              fill_req,
    input  wire [     127:0] buf_rdata,
    input  wire [       7:0] slot_full,
    output reg               slot_write,
    output reg  [       2:0] slot_car,
    output reg  [      63:0] slot_entry,
    output reg  [      31:0] slot_timing,
    output reg  [      47:0] slot_pos,
    output reg               evt_req,
    output reg  [       2:0] evt_vno,
    output wire [       3:0] evt_code,
    input  wire              evt_ack,
    output wire              corr_clear,
    output wire              corr_valid,
    output wire [      15:0] corr_i,
    output wire [      15:0] corr_q,
    output wire [       9:0] corr_tau,
    output wire              corr_last,
    output reg  [  2*95-1:0] coef_m,
    output reg  [    95-1:0] coef_en,
    output reg  [       6:0] corr_l0,
    input  wire              hyp_valid,
    input  wire [       9:0] hyp_tau,
    input  wire [      49:0] hyp_g,
    input  wire              hyp_pass,
    input  wire              hyp_last
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  localparam ST_IDLE = 3'd0;
  localparam ST_RUN = 3'd1;
  localparam ST_WAIT = 3'd2;
  localparam ST_FRAC = 3'd3;
  localparam ST_DIV = 3'd4;
  localparam ST_DRAIN = 3'd5;
  localparam ST_RESULT = 3'd6;
  localparam DRAIN_CLOCKS = 4'd13;  // correlator latency after the last sample fed
  localparam UW_TAPS = DBD_UW_MAX - 1;  // coefficients of the longest UW
  localparam PORT_CARS = 1 << DBD_CAR_W;
  localparam CAR_IDX_W = (DBD_NCAR > 4) ? 3 : (DBD_NCAR > 2) ? 2 : 1;  // index of the carrier arrays

  integer c;
  integer k;
  integer kt;
  integer c2;

  // PER-CARRIER VIEWS OF THE FLAT INPUTS
  wire [DET_UW_BITS-1:0] uw_of[0:3];
  wire [DBD_CNT_W-1:0] mark_of[0:DBD_NCAR*4-1];
  wire [DBD_UWSEL_W-1:0] uwsel_of[0:DBD_NCAR-1];
  wire [DBD_L0_W-1:0] l0_of[0:DBD_NCAR-1];
  wire [DBD_WIN_W-1:0] win_of[0:DBD_NCAR-1];
  wire [DET_WENTRY_W-1:0] entry_of[0:DBD_NCAR-1];
  wire [DET_WIDX_W-1:0] nw_of[0:DBD_NCAR-1];
  wire [DET_RSIZE_W-1:0] rsize_of[0:DBD_NCAR-1];

  genvar gv;
  generate
    for (gv = 0; gv < DBD_NCAR * 4; gv = gv + 1) begin : g_mark_view
      assign mark_of[gv] = mark_count[gv*DBD_CNT_W+:DBD_CNT_W];
    end
    for (gv = 0; gv < 4; gv = gv + 1) begin : g_uw_view
      assign uw_of[gv] = uw_table[gv*DET_UW_BITS+:DET_UW_BITS];
    end
    for (gv = 0; gv < DBD_NCAR; gv = gv + 1) begin : g_car_view
      assign uwsel_of[gv] = cfg_car_uwsel[gv*DBD_UWSEL_W+:DBD_UWSEL_W];
      assign l0_of[gv]    = cfg_car_l0[gv*DBD_L0_W+:DBD_L0_W];
      assign win_of[gv]   = cfg_car_win[gv*DBD_WIN_W+:DBD_WIN_W];
      assign entry_of[gv] = head_entry[gv*DET_WENTRY_W+:DET_WENTRY_W];
      assign nw_of[gv]    = buf_nw[gv*DET_WIDX_W+:DET_WIDX_W];
      assign rsize_of[gv] = cfg_car_rsize[gv*DET_RSIZE_W+:DET_RSIZE_W];
    end
  endgenerate

  // SPAN OF EACH HEAD WINDOW
  // The offsets of p0, s0 and s1 from 2 start depend on configuration only, so they are kept in
  // registers. Each carrier then prepares its own head window over two clocks: the marker count
  // and the offsets from it are registered first, then each bound takes one sum. The head cannot
  // leave in between, because it only leaves after the engine has taken it, which needs the span.
  reg [DBD_NCAR-1:0] prep_valid;
  reg [DBD_NCAR-1:0] prep_missed;
  reg [DBD_NCAR-1:0] go_missed;
  reg [DBD_NCAR-1:0] prep_go;
  reg [DET_OFS_W-1:0] span_lo[0:DBD_NCAR-1];  // fdelay - 2W - 1
  reg [DET_OFS_W-1:0] span_hi[0:DBD_NCAR-1];  // fdelay + 2W + 2 L0 - 1
  reg [DBD_CNT_W-1:0] prep_mark[0:DBD_NCAR-1];
  reg [DBD_CNT_W-1:0] prep_ofs[0:DBD_NCAR-1];  // 2 start + fdelay
  reg [DBD_CNT_W-1:0] prep_ofs0[0:DBD_NCAR-1];  // 2 start + fdelay - 2W - 1
  reg [DBD_CNT_W-1:0] prep_ofs1[0:DBD_NCAR-1];  // 2 start + fdelay + 2W + 2 L0 - 1
  reg [DBD_CNT_W-1:0] prep_p0[0:DBD_NCAR-1];
  reg [DBD_CNT_W-1:0] prep_s0[0:DBD_NCAR-1];
  reg [DBD_CNT_W-1:0] prep_s1[0:DBD_NCAR-1];

  wire [DBD_NCAR*4-1:0] marks_valid = mark_valid[DBD_NCAR*4-1:0];
  wire [DBD_NCAR*4-1:0] marks_missed = mark_missed[DBD_NCAR*4-1:0];

  genvar gp;
  generate
    for (gp = 0; gp < DBD_NCAR; gp = gp + 1) begin : g_prep
      localparam [CAR_IDX_W-1:0] CAR = gp;
      wire [DBD_SFN_W-1:0] head_sfn = head_entry[gp*DET_WENTRY_W+DET_WE_SFN+:DBD_SFN_W];
      wire [CAR_IDX_W+DBD_SFN_W-1:0] mark_index = {CAR, head_sfn};
      wire head_missed = marks_missed[mark_index];
      wire [DET_OFS_W-1:0] fdelay = {
        {(DET_OFS_W - DET_FDELAY_W) {1'b0}}, cfg_car_fdelay[gp*DET_FDELAY_W+:DET_FDELAY_W]
      };
      wire [DET_OFS_W-1:0] half_span = {
        {(DET_OFS_W - DBD_WIN_W - 1) {1'b0}}, cfg_car_win[gp*DBD_WIN_W+:DBD_WIN_W], 1'b0
      };
      wire [DET_OFS_W-1:0] reach = {
        {(DET_OFS_W - DBD_L0_W - 1) {1'b0}}, cfg_car_l0[gp*DBD_L0_W+:DBD_L0_W], 1'b0
      } + half_span;
      wire [DBD_CNT_W-1:0] start2 = {
        {(DBD_CNT_W - DBD_START_W - 1) {1'b0}},
        head_entry[gp*DET_WENTRY_W+DET_WE_START+:DBD_START_W],
        1'b0
      };
      wire [DBD_CNT_W-1:0] lo_ext = {
        {(DBD_CNT_W - DET_OFS_W) {span_lo[gp][DET_OFS_W-1]}}, span_lo[gp]
      };
      wire [DBD_CNT_W-1:0] hi_ext = {{(DBD_CNT_W - DET_OFS_W) {1'b0}}, span_hi[gp]};
      wire [DBD_CNT_W-1:0] fdelay_ext = {
        {(DBD_CNT_W - DET_FDELAY_W) {1'b0}}, cfg_car_fdelay[gp*DET_FDELAY_W+:DET_FDELAY_W]
      };

      // A disabled carrier's head leaves without its marker, because it is dropped unread, and so
      // does a head whose marker was missed. A disable in the clock before the head is taken marks
      // the entry missed a clock too late for head_missed, so go_missed takes the disable itself.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          prep_go[gp]     <= 1'b0;
          go_missed[gp]   <= 1'b0;
          prep_missed[gp] <= 1'b0;
        end else begin
          prep_go[gp] <= head_valid[gp] && !prep_valid[gp] && !prep_go[gp]
                      && (marks_valid[mark_index] || head_missed || !cfg_car_en[gp]);
          go_missed[gp] <= head_missed || !cfg_car_en[gp];
          if (prep_go[gp]) begin
            prep_missed[gp] <= go_missed[gp];
          end
          if (!cfg_car_en[gp]) begin
            prep_missed[gp] <= 1'b1;
          end
        end
      end

      // The fields change only while the carrier is disabled, and a window is queued only while it
      // is enabled, so the registered offsets are always current for a head.
      always @(posedge clk) begin
        span_lo[gp] <= fdelay + ~half_span;
        span_hi[gp] <= fdelay + reach - 1'b1;
      end

      always @(posedge clk) begin
        prep_mark[gp] <= mark_of[mark_index];
        prep_ofs[gp]  <= start2 + fdelay_ext;
        prep_ofs0[gp] <= start2 + lo_ext;
        prep_ofs1[gp] <= start2 + hi_ext;
        if (prep_go[gp]) begin
          prep_p0[gp] <= prep_mark[gp] + prep_ofs[gp];
          prep_s0[gp] <= prep_mark[gp] + prep_ofs0[gp];
          prep_s1[gp] <= prep_mark[gp] + prep_ofs1[gp];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_valid <= {DBD_NCAR{1'b0}};
    end else begin
      prep_valid <= prep_valid | prep_go;
      if (pop_valid) begin
        prep_valid[pop_car[CAR_IDX_W-1:0]] <= 1'b0;
      end
    end
  end

  // READINESS
  // A span whose oldest word is already overwritten is taken at once and ends as an overrun.
  // The test repeats the read check of the buffer, so it also catches a span that starts before
  // the carrier's first sample while the region is not yet filled.
  reg [DBD_NCAR-1:0] last_end_valid;
  reg [DBD_CNT_W-1:0] last_end[0:DBD_NCAR-1];
  reg [DBD_NCAR-1:0] conflict;
  reg [DBD_NCAR-1:0] lost;
  reg [DBD_NCAR-1:0] ready;
  reg [DBD_CNT_W-1:0] end_gap;
  reg [DET_WIDX_W-1:0] span_gap;
  reg [DET_WIDX_W-1:0] first_word;
  reg [DET_WIDX_W-1:0] first_gap;
  reg first_new;
  reg first_before;

  always @(*) begin
    for (c = 0; c < DBD_NCAR; c = c + 1) begin
      end_gap = prep_s0[c] - last_end[c];
      conflict[c] = last_end_valid[c] && end_gap[DBD_CNT_W-1];
      span_gap = buf_nw[c*DET_WIDX_W+:DET_WIDX_W] - prep_s1[c][DBD_CNT_W-1:2];
      first_word = prep_s0[c][DBD_CNT_W-1:2];
      first_gap = buf_nw[c*DET_WIDX_W+:DET_WIDX_W] - first_word;
      first_new = first_gap[DET_WIDX_W-1] || first_gap == {DET_WIDX_W{1'b0}};
      first_before = !buf_filled[c] && first_word[DET_WIDX_W-1];
      lost[c]      = first_before || (!first_new
                  && first_gap > {{(DET_WIDX_W - DET_RSIZE_W) {1'b0}}, cfg_car_rsize[c*DET_RSIZE_W+:DET_RSIZE_W]});
      ready[c]     = prep_valid[c] && !slot_full[c]
                  && (!cfg_car_en[c] || prep_missed[c] || conflict[c] || lost[c]
                  || (!span_gap[DET_WIDX_W-1] && span_gap != 0));
    end
  end

  reg [ DBD_NCAR-1:0] ready_r;
  reg [ DBD_NCAR-1:0] conflict_r;
  reg [ DBD_NCAR-1:0] lost_r;
  reg                 pop_d;
  reg [          2:0] state;
  reg [CAR_IDX_W-1:0] rr_last;
  reg [DBD_CAR_W-1:0] pick;
  reg                 pick_any;
  reg [CAR_IDX_W-1:0] pick_try;

  // The search counts modulo the carrier count, so a build with fewer carriers never picks a
  // carrier that does not exist.
  always @(*) begin
    pick     = {DBD_CAR_W{1'b0}};
    pick_any = 1'b0;
    for (k = 1; k <= DBD_NCAR; k = k + 1) begin
      pick_try = rr_last + k[CAR_IDX_W-1:0];
      if (!pick_any && ready_r[pick_try]) begin
        pick[CAR_IDX_W-1:0] = pick_try;
        pick_any            = 1'b1;
      end
    end
  end

  wire [CAR_IDX_W-1:0] pick_index = pick[CAR_IDX_W-1:0];

  // The readiness is registered, so it lags the carrier state by a clock. A start therefore
  // waits two clocks after a pop, until the popped head no longer counts as ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_r    <= {DBD_NCAR{1'b0}};
      conflict_r <= {DBD_NCAR{1'b0}};
      lost_r     <= {DBD_NCAR{1'b0}};
      pop_d      <= 1'b0;
    end else begin
      ready_r    <= ready;
      conflict_r <= conflict;
      lost_r     <= lost;
      pop_d      <= pop_valid;
    end
  end

  wire start_window = (state == ST_IDLE) && pick_any && !pop_valid && !pop_d;

  // one-hot copies of the window carrier, one per buffer field group
  genvar copy;
  generate
    for (copy = 0; copy < 4; copy = copy + 1) begin : g_hot
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acq_hot[copy*DBD_NCAR+:DBD_NCAR] <= {DBD_NCAR{1'b0}};
        end else if (start_window) begin
          acq_hot[copy*DBD_NCAR+:DBD_NCAR] <= {{(DBD_NCAR - 1) {1'b0}}, 1'b1} << pick;
        end
      end
    end
  endgenerate

  // WINDOW REGISTERS
  reg [DBD_CAR_W-1:0] w_car;
  wire [CAR_IDX_W-1:0] w_index = w_car[CAR_IDX_W-1:0];
  reg [DET_WENTRY_W-1:0] w_entry;
  reg [DBD_CNT_W-1:0] w_p0;
  reg [DBD_CNT_W-1:0] w_s0;
  reg [DBD_CNT_W-1:0] w_s1;
  reg [DBD_WIN_W-1:0] w_win;
  reg w_dis;  // carrier disabled since the pick

  // DIFFERENTIAL UW
  wire [DET_UW_BITS-1:0] pick_uw = uw_of[uwsel_of[pick_index]];
  wire [DBD_L0_W-1:0] pick_l0 = l0_of[pick_index];
  reg [2*UW_TAPS-1:0] pick_m;
  reg [UW_TAPS-1:0] pick_en;
  reg [1:0] ph_now;
  reg [1:0] ph_prev;

  always @(*) begin
    for (kt = 1; kt <= UW_TAPS; kt = kt + 1) begin
      ph_now              = {pick_uw[2*kt+1], pick_uw[2*kt+1] ^ pick_uw[2*kt]};
      ph_prev             = {pick_uw[2*kt-1], pick_uw[2*kt-1] ^ pick_uw[2*kt-2]};
      pick_m[2*(kt-1)+:2] = ph_now - ph_prev;
      pick_en[kt-1]       = (kt[DBD_L0_W-1:0] < pick_l0);
    end
  end

  always @(posedge clk) begin
    if (start_window) begin
      w_car   <= pick;
      w_entry <= entry_of[pick_index];
      w_p0    <= prep_p0[pick_index];
      w_s0    <= prep_s0[pick_index];
      w_s1    <= prep_s1[pick_index];
      corr_l0    <= pick_l0;
      w_win   <= win_of[pick_index];
      coef_m  <= pick_m;
      coef_en <= pick_en;
    end
  end

  // SPAN READS, NEWEST WORD FIRST
  // The buffer answers a read in the next clock, so the engine moves to the next word when it
  // owns the port, which it sees from the same registers as the buffer. A read answered as
  // overwritten ends the window, so the word it skipped to is never used.
  reg  [DET_WIDX_W-1:0] rd_word;
  reg                   rd_more;
  reg                   rd_pending;
  reg  [DET_WORD_W-1:0] fifo_data                                            [0:1];
  reg  [DET_WIDX_W-1:0] fifo_word                                            [0:1];
  reg                   fifo_rd;
  reg                   fifo_wr;
  reg  [           1:0] fifo_count;
  reg  [           1:0] lane;
  wire                  fifo_room = (fifo_count + {1'b0, rd_pending}) < 2'd2;
  wire [DET_WIDX_W-1:0] s0_word = w_s0[DBD_CNT_W-1:2];

  assign acq_req  = (state == ST_RUN) && rd_more && fifo_room;
  assign acq_car  = w_car;
  assign acq_word = rd_word;
  wire acq_take = acq_req && !wr_busy && !fill_req;

  wire feed_ready = (state == ST_RUN) && fifo_count != 2'd0;
  wire [DBD_CNT_W-1:0] feed_n = {fifo_word[fifo_rd], lane};
  wire [DBD_CNT_W-1:0] feed_hi_gap = w_s1 - feed_n;
  wire [DBD_CNT_W-1:0] feed_lo_gap = feed_n - w_s0;
  wire feed_in = !feed_hi_gap[DBD_CNT_W-1] && !feed_lo_gap[DBD_CNT_W-1];
  wire feed_valid = feed_ready && feed_in;
  wire feed_last = feed_valid && (feed_n == w_s0);
  wire feed_pop = feed_ready && (lane == 2'd0 || feed_last);
  wire [DBD_CNT_W-1:0] feed_tau = feed_n - w_p0;
  wire [DET_WORD_W-1:0] feed_word = fifo_data[fifo_rd];
  wire [DET_SAMPLE_W-1:0] feed_lanes[0:DET_LANES-1];

  genvar gl;
  generate
    for (gl = 0; gl < DET_LANES; gl = gl + 1) begin : g_lane_view
      assign feed_lanes[gl] = feed_word[gl*DET_SAMPLE_W+:DET_SAMPLE_W];
    end
  endgenerate

  wire [DET_SAMPLE_W-1:0] feed_sample = feed_lanes[lane];

  // CORRELATOR FEED
  assign corr_clear = start_window;
  assign corr_valid = feed_valid;
  assign corr_i     = feed_sample[15:0];
  assign corr_q     = feed_sample[31:16];
  assign corr_tau   = feed_tau[DET_TAU_W-1:0];
  assign corr_last  = feed_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_more    <= 1'b0;
      rd_pending <= 1'b0;
      fifo_rd    <= 1'b0;
      fifo_wr    <= 1'b0;
      fifo_count <= 2'd0;
      lane       <= 2'd3;
      rd_word    <= {DET_WIDX_W{1'b0}};
    end else if (start_window) begin
      rd_more    <= 1'b1;
      rd_pending <= 1'b0;
      fifo_rd    <= 1'b0;
      fifo_wr    <= 1'b0;
      fifo_count <= 2'd0;
      lane       <= 2'd3;
      rd_word    <= prep_s1[pick_index][DBD_CNT_W-1:2];
    end else begin
      rd_pending <= acq_take;
      if (acq_take) begin
        rd_word <= rd_word - 1'b1;
        rd_more <= (rd_word != s0_word);
      end
      if (acq_gnt) begin
        fifo_wr <= !fifo_wr;
      end
      if (feed_ready) begin
        lane <= lane - 1'b1;
      end
      if (feed_pop) begin
        fifo_rd <= !fifo_rd;
        lane    <= 2'd3;
      end
      case ({
        acq_gnt, feed_pop
      })
        2'b10:   fifo_count <= fifo_count + 1'b1;
        2'b01:   fifo_count <= fifo_count - 1'b1;
        default: fifo_count <= fifo_count;
      endcase
    end
  end

  always @(posedge clk) begin
    if (acq_gnt) begin
      fifo_data[fifo_wr] <= buf_rdata;
      fifo_word[fifo_wr] <= rd_word + 1'b1;
    end
  end

  // PEAK AND FRACTION
  // The engine waits FRAC_CLOCKS in ST_FRAC for the fraction terms.
  localparam FRAC_CLOCKS = 4'd7;

  wire best_valid;
  wire [DET_TAU_W-1:0] best_tau;
  wire f4_neg;
  wire f4_zero;
  wire clamp;
  wire div_done;
  wire [7:0] div_q;
  reg frac_neg;
  reg div_go;

  dbd_det_peak u_peak (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (start_window),
      .in_valid  (hyp_valid),
      .in_tau    (hyp_tau),
      .in_g      (hyp_g),
      .in_pass   (hyp_pass),
      .win       (w_win),
      .div_go    (div_go),
      .best_valid(best_valid),
      .best_tau  (best_tau),
      .f4_neg    (f4_neg),
      .f4_zero   (f4_zero),
      .frac_clamp(clamp),
      .div_done  (div_done),
      .div_q     (div_q)
  );

  // RESULT
  reg [3:0] drain;
  reg [DBD_EVT_W-1:0] evt_result;
  reg [DET_DELTA_W-1:0] delta;
  wire [DBD_TIMING_W-1:0] timing = {{(DBD_TIMING_W - DET_TAU_W - 8) {best_tau[DET_TAU_W-1]}}, best_tau, 8'd0}
                                         + {{(DBD_TIMING_W - DET_DELTA_W) {delta[DET_DELTA_W-1]}}, delta};
  // The detected start is registered from the peak, which is final long before the result.
  reg [DBD_CNT_W-1:0] n_det;

  always @(posedge clk) begin
    n_det <= w_p0 + {{(DBD_CNT_W - DET_TAU_W) {best_tau[DET_TAU_W-1]}}, best_tau};
  end

  wire [DET_POS_W-1:0] pos0 = {n_det, 16'd0} + {{(DET_POS_W - DET_DELTA_W - 8) {delta[DET_DELTA_W-1]}}, delta, 8'd0};

  // AGE OF THE LAST BURST END
  // E(c) is dropped once its word is overwritten, long before s0 - E(c) can wrap. One carrier
  // per clock is checked, so each within 8 clocks.
  reg [CAR_IDX_W-1:0] age_car;
  wire [DET_WIDX_W-1:0] age_gap = nw_of[age_car] - last_end[age_car][DBD_CNT_W-1:2];
  wire age_out = !age_gap[DET_WIDX_W-1]
              && age_gap > {{(DET_WIDX_W - DET_RSIZE_W) {1'b0}}, rsize_of[age_car]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_car <= {CAR_IDX_W{1'b0}};
    end else begin
      age_car <= age_car + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      rr_last        <= {CAR_IDX_W{1'b0}};
      pop_valid      <= 1'b0;
      pop_car        <= {DBD_CAR_W{1'b0}};
      slot_write     <= 1'b0;
      evt_req        <= 1'b0;
      evt_vno        <= {DBD_VNO_W{1'b0}};
      evt_result     <= DBD_EVT_DETECT;
      drain          <= 4'd0;
      div_go         <= 1'b0;
      frac_neg       <= 1'b0;
      delta          <= {DET_DELTA_W{1'b0}};
      last_end_valid <= {DBD_NCAR{1'b0}};
      for (c2 = 0; c2 < DBD_NCAR; c2 = c2 + 1) begin
        last_end[c2] <= {DBD_CNT_W{1'b0}};
      end
    end else begin
      pop_valid  <= 1'b0;
      slot_write <= 1'b0;
      div_go     <= 1'b0;
      if (age_out) begin
        last_end_valid[age_car] <= 1'b0;
      end
      case (state)
        ST_IDLE: begin
          if (start_window) begin
            rr_last <= pick_index;
            evt_vno <= entry_of[pick_index][DET_WE_VNO+:DBD_VNO_W];
            if (!cfg_car_en[pick] || prep_missed[pick_index]) begin
              evt_result <= DBD_EVT_CAR_DISABLED;
              evt_req  <= 1'b1;
              state    <= ST_RESULT;
            end else if (conflict_r[pick_index]) begin
              evt_result <= DBD_EVT_PLAN_CONFLICT;
              evt_req  <= 1'b1;
              state    <= ST_RESULT;
            end else if (lost_r[pick_index]) begin
              evt_result <= DBD_EVT_OVERRUN;
              evt_req  <= 1'b1;
              state    <= ST_RESULT;
            end else begin
              state <= ST_RUN;
            end
          end
        end
        ST_RUN: begin
          // An overwritten read was checked in the clock before, which found the carrier
          // enabled, so it goes before a disable of this clock.
          if (acq_ovr) begin
            evt_result <= DBD_EVT_OVERRUN;
            drain    <= DRAIN_CLOCKS;
            state    <= ST_DRAIN;
          end else if (!cfg_car_en[w_car]) begin
            evt_result <= DBD_EVT_CAR_DISABLED;
            drain    <= DRAIN_CLOCKS;
            state    <= ST_DRAIN;
          end else if (feed_last) begin
            state <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (hyp_valid && hyp_last) begin
            drain <= FRAC_CLOCKS;
            state <= ST_FRAC;
          end
        end
        ST_FRAC: begin
          drain    <= drain - 1'b1;
          evt_result <= best_valid ? DBD_EVT_DETECT : DBD_EVT_NO_DETECT;
          frac_neg <= f4_neg;
          if (!best_valid) begin
            evt_req <= 1'b1;
            state   <= ST_RESULT;
          end else if (drain == 4'd1) begin
            evt_req <= clamp;
            if (clamp) begin
              state <= ST_RESULT;
            end else begin
              div_go <= 1'b1;
              state  <= ST_DIV;
            end
          end
          if (f4_zero) begin
            delta <= {DET_DELTA_W{1'b0}};
          end else if (f4_neg) begin
            delta <= -9'sd128;
          end else begin
            delta <= 9'sd128;
          end
        end
        ST_DIV: begin
          if (div_done) begin
            delta   <= frac_neg ? -{1'b0, div_q} : {1'b0, div_q};
            evt_req <= 1'b1;
            state   <= ST_RESULT;
          end
        end
        ST_DRAIN: begin
          drain <= drain - 1'b1;
          if (drain == 4'd1) begin
            evt_req <= 1'b1;
            state   <= ST_RESULT;
          end
        end
        default: begin
          if (evt_ack) begin
            evt_req   <= 1'b0;
            pop_valid <= 1'b1;
            pop_car   <= w_car;
            state     <= ST_IDLE;
            if (evt_code == DBD_EVT_DETECT) begin
              slot_write              <= 1'b1;
              last_end_valid[w_index] <= 1'b1;
              last_end[w_index]       <= n_det + {24'd0, corr_l0, 1'b0};
            end
          end
        end
      endcase
      for (c2 = 0; c2 < DBD_NCAR; c2 = c2 + 1) begin
        if (!cfg_car_en[c2]) begin
          last_end_valid[c2] <= 1'b0;
        end
      end
    end
  end

  // A disable in any clock after the pick starts a new epoch, so a detection or its absence found
  // in the old one leaves as CAR_DISABLED and writes neither the burst slot nor E(c). An overrun
  // or a drop decided at the pick stands. The pick clock itself is tested where the window starts,
  // and a disable in the clock of the result is left to the burst slot, which drops the burst.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_dis <= 1'b0;
    end else if (start_window) begin
      w_dis <= 1'b0;
    end else if (!cfg_car_en[w_car]) begin
      w_dis <= 1'b1;
    end
  end

  wire evt_read = (evt_result == DBD_EVT_DETECT) || (evt_result == DBD_EVT_NO_DETECT);
  assign evt_code = (w_dis && evt_read) ? DBD_EVT_CAR_DISABLED : evt_result;

  always @(posedge clk) begin
    slot_car    <= w_car;
    slot_entry  <= w_entry;
    slot_timing <= timing;
    slot_pos    <= pos0;
  end


  // CARRIERS LEFT OUT
  // A layout build with fewer carriers ignores the fields of the missing ones and drives their
  // one-hot bits low.
  generate
    if (DBD_NCAR < PORT_CARS) begin : g_left_out
      localparam MISSING = PORT_CARS - DBD_NCAR;

      assign acq_hot[4*PORT_CARS-1:4*DBD_NCAR] = {(4 * MISSING) {1'b0}};

      wire unused_missing = &{
        1'b0,
        cfg_car_en[PORT_CARS-1:DBD_NCAR],
        cfg_car_uwsel[PORT_CARS*DBD_UWSEL_W-1:DBD_NCAR*DBD_UWSEL_W],
        cfg_car_l0[PORT_CARS*DBD_L0_W-1:DBD_NCAR*DBD_L0_W],
        cfg_car_win[PORT_CARS*DBD_WIN_W-1:DBD_NCAR*DBD_WIN_W],
        cfg_car_fdelay[PORT_CARS*DET_FDELAY_W-1:DBD_NCAR*DET_FDELAY_W],
        cfg_car_rsize[PORT_CARS*DET_RSIZE_W-1:DBD_NCAR*DET_RSIZE_W],
        head_valid[PORT_CARS-1:DBD_NCAR],
        head_entry[PORT_CARS*DET_WENTRY_W-1:DBD_NCAR*DET_WENTRY_W],
        mark_valid[PORT_CARS*4-1:DBD_NCAR*4],
        mark_count[PORT_CARS*4*DBD_CNT_W-1:DBD_NCAR*4*DBD_CNT_W],
        mark_missed[PORT_CARS*4-1:DBD_NCAR*4],
        buf_nw[PORT_CARS*DET_WIDX_W-1:DBD_NCAR*DET_WIDX_W],
        buf_filled[PORT_CARS-1:DBD_NCAR],
        slot_full[PORT_CARS-1:DBD_NCAR]
      };
    end
  endgenerate

endmodule
