// Preamble buffers, forward queue and replay of the estimator.
module dbd_lre_buf (
    clk,
    rst_n,
    det_sym_valid,
    det_sym_car,
    det_sym_kind,
    det_sym_last,
    det_sym_i,
    det_sym_q,
    det_sym_tag,
    lre_pre_cred,
    lre_est_valid,
    lre_est_car,
    lre_est_freq,
    lre_est_phase,
    engine_start,
    engine_l0,
    engine_exp,
    engine_busy,
    engine_re_a,
    engine_addr_a,
    engine_rdata_a,
    engine_re_b,
    engine_addr_b,
    engine_rdata_b,
    engine_done,
    engine_freq,
    engine_phase,
    merge_valid,
    merge_load,
    merge_car,
    merge_kind,
    merge_last,
    merge_i,
    merge_q,
    merge_tag,
    merge_phase,
    merge_step
);

  `include "dbd_defs.vh"
  `include "dbd_lre_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire det_sym_valid;
  input wire [DBD_CAR_W-1:0] det_sym_car;
  input wire [DBD_KIND_W-1:0] det_sym_kind;
  input wire det_sym_last;
  input wire [DBD_SAMP_W-1:0] det_sym_i;
  input wire [DBD_SAMP_W-1:0] det_sym_q;
  input wire [1:0] det_sym_tag;
  output reg lre_pre_cred;
  output reg lre_est_valid;
  output reg [DBD_CAR_W-1:0] lre_est_car;
  output reg [DBD_FREQ_W-1:0] lre_est_freq;
  output reg [DBD_PHASE_W-1:0] lre_est_phase;
  output wire engine_start;
  output wire [DBD_L0_W-1:0] engine_l0;
  output wire [LRE_EXP_W-1:0] engine_exp;
  input wire engine_busy;
  input wire engine_re_a;
  input wire [LRE_BUF_AW-1:0] engine_addr_a;
  output wire [LRE_BUF_W-1:0] engine_rdata_a;
  input wire engine_re_b;
  input wire [LRE_BUF_AW-1:0] engine_addr_b;
  output wire [LRE_BUF_W-1:0] engine_rdata_b;
  input wire engine_done;
  input wire [DBD_FREQ_W-1:0] engine_freq;
  input wire [DBD_PHASE_W-1:0] engine_phase;
  output reg merge_valid;
  output reg merge_load;
  output wire [DBD_CAR_W-1:0] merge_car;
  output wire [DBD_KIND_W-1:0] merge_kind;
  output wire merge_last;
  output wire [DBD_SAMP_W-1:0] merge_i;
  output wire [DBD_SAMP_W-1:0] merge_q;
  output wire [1:0] merge_tag;
  output reg [DBD_PHASE_W-1:0] merge_phase;
  output reg [DBD_FREQ_W-1:0] merge_step;

  localparam BUF_FREE = 3'd0;
  localparam BUF_FILL = 3'd1;
  localparam BUF_READY = 3'd2;
  localparam BUF_EST = 3'd3;
  localparam BUF_SENDQ = 3'd4;
  localparam BUF_SEND = 3'd5;

  localparam FWD_W = 40;

  // BUFFER STATE
  reg [2:0] buf_state[0:LRE_NBUF-1];
  reg [DBD_CAR_W-1:0] buf_car[0:LRE_NBUF-1];
  reg [DBD_L0_W-1:0] buf_l0[0:LRE_NBUF-1];
  reg [LRE_EXP_W-1:0] buf_exp[0:LRE_NBUF-1];
  reg [DBD_FREQ_W-1:0] buf_freq[0:LRE_NBUF-1];
  reg [DBD_PHASE_W-1:0] buf_phase[0:LRE_NBUF-1];
  reg [LRE_FWD_AW:0] buf_ahead[0:LRE_NBUF-1];  // queued symbols that arrived before the run
  reg fill_sel;
  reg est_sel;
  reg send_sel;
  reg [DBD_L0_W-1:0] fill_count;
  reg [LRE_MAG_W-1:0] fill_max;
  integer b;

  // PREAMBLE FILL
  wire pre_in = det_sym_valid && (det_sym_kind == DBD_KIND_PRE);
  wire [LRE_BUF_W-1:0] fill_word = {det_sym_tag, det_sym_q, det_sym_i};

  // BLOCK EXPONENT PIPELINE
  // The largest component and e = 15 - bitlen(M) are formed over three clocks behind the
  // RAM write, and the buffer is marked ready only once its exponent is in place.
  reg scan_valid;
  reg scan_first;
  reg scan_last;
  reg scan_sel;
  reg signed [DBD_SAMP_W-1:0] scan_i;
  reg signed [DBD_SAMP_W-1:0] scan_q;
  reg peak_valid;
  reg peak_first;
  reg peak_last;
  reg peak_sel;
  reg [LRE_MAG_W-1:0] peak_mag;
  reg exp_valid;
  reg exp_sel;

  wire [LRE_MAG_W-1:0] mag_i = $unsigned(scan_i[DBD_SAMP_W-1] ? -scan_i : scan_i);
  wire [LRE_MAG_W-1:0] mag_q = $unsigned(scan_q[DBD_SAMP_W-1] ? -scan_q : scan_q);
  wire [LRE_MAG_W-1:0] mag_sym = (mag_i > mag_q) ? mag_i : mag_q;

  reg [LRE_EXP_W-1:0] fill_exp;
  integer bit_index;

  always @(*) begin
    fill_exp = 4'd15;
    for (bit_index = 0; bit_index < LRE_MAG_W; bit_index = bit_index + 1) begin
      if (fill_max[bit_index]) begin
        fill_exp = (bit_index >= 14) ? 4'd0 : 4'd14 - bit_index[LRE_EXP_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
      scan_first <= 1'b0;
      scan_last  <= 1'b0;
      scan_sel   <= 1'b0;
      scan_i     <= {DBD_SAMP_W{1'b0}};
      scan_q     <= {DBD_SAMP_W{1'b0}};
      peak_valid <= 1'b0;
      peak_first <= 1'b0;
      peak_last  <= 1'b0;
      peak_sel   <= 1'b0;
      peak_mag   <= {LRE_MAG_W{1'b0}};
      exp_valid  <= 1'b0;
      exp_sel    <= 1'b0;
    end else begin
      scan_valid <= pre_in;
      scan_first <= (fill_count == 0);
      scan_last  <= det_sym_last;
      scan_sel   <= fill_sel;
      if (pre_in) begin
        scan_i <= $signed(det_sym_i);
        scan_q <= $signed(det_sym_q);
      end
      peak_valid <= scan_valid;
      peak_first <= scan_first;
      peak_last  <= scan_last;
      peak_sel   <= scan_sel;
      if (scan_valid) begin
        peak_mag <= mag_sym;
      end
      exp_valid <= peak_valid && peak_last;
      exp_sel   <= peak_sel;
    end
  end

  // ENGINE PORT
  wire [LRE_BUF_W-1:0] buf_rdata_a[0:LRE_NBUF-1];
  wire [LRE_BUF_W-1:0] buf_rdata_b[0:LRE_NBUF-1];

  assign engine_start = !engine_busy && (buf_state[est_sel] == BUF_READY);
  assign engine_l0 = buf_l0[est_sel];
  assign engine_exp = buf_exp[est_sel];
  assign engine_rdata_a = buf_rdata_a[est_sel];
  assign engine_rdata_b = buf_rdata_b[est_sel];

  // FORWARD QUEUE
  wire fwd_push = det_sym_valid && (det_sym_kind != DBD_KIND_PRE);
  wire fwd_pop;
  wire fwd_valid;
  wire [FWD_W-1:0] fwd_data;
  wire [LRE_FWD_AW:0] fwd_level;

  dbd_lre_queue u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fwd_push),
      .push_data({det_sym_car, det_sym_kind, det_sym_last, det_sym_tag, det_sym_q, det_sym_i}),
      .pop      (fwd_pop),
      .pop_valid(fwd_valid),
      .pop_data (fwd_data),
      .level    (fwd_level)
  );

  // PREAMBLE REPLAY
  // A replay waits only for the symbols queued before its run ended, so the carrier's earlier
  // symbols leave ahead of it, and takes priority over every later one. det can keep the
  // stream full, so waiting for an empty queue would have no bound.
  reg replay_active;
  reg [DBD_L0_W-1:0] replay_index;
  wire replay_start = !replay_active && (buf_state[send_sel] == BUF_SENDQ)
      && (buf_ahead[send_sel] == 0);
  wire replay_re = replay_active;
  wire replay_end = replay_active && (replay_index == buf_l0[send_sel] - 1'b1);
  reg replay_valid;
  reg replay_first;
  reg replay_last;
  reg replay_buf;

  assign fwd_pop = !replay_active && (fwd_level != 0);

  // BUFFER ENTRIES
  function automatic [LRE_BUF_IW-1:0] buf_entry;
    input [LRE_BUF_IW-1:0] low;
    begin
      buf_entry = low;
      if (LRE_BUF_WRAP && ({1'b0, low} >= LRE_BUF_COUNT))
        buf_entry = low - LRE_BUF_COUNT[LRE_BUF_IW-1:0];
    end
  endfunction

  wire [LRE_BUF_IW-1:0] fill_entry = buf_entry(fill_count[LRE_BUF_IW-1:0]);
  wire [LRE_BUF_IW-1:0] replay_entry = buf_entry(replay_index[LRE_BUF_IW-1:0]);
  wire [LRE_BUF_IW-1:0] engine_entry_a = buf_entry(engine_addr_a[LRE_BUF_IW-1:0]);
  wire [LRE_BUF_IW-1:0] engine_entry_b = buf_entry(engine_addr_b[LRE_BUF_IW-1:0]);

  // reduced depth only
  generate
    if (LRE_BUF_IW < LRE_BUF_AW) begin : g_narrow_addr
      wire unused_addr_a = ^engine_addr_a[LRE_BUF_AW-1:LRE_BUF_IW];
      wire unused_addr_b = ^engine_addr_b[LRE_BUF_AW-1:LRE_BUF_IW];
    end
  endgenerate

  // BUFFER RAMS
  genvar g;
  generate
    for (g = 0; g < LRE_NBUF; g = g + 1) begin : g_buf
      wire fill_we = pre_in && (fill_sel == g);
      wire engine_owns = engine_busy && (est_sel == g);
      wire replay_owns = replay_active && (send_sel == g);

      dbd_ram_1r1w #(
          .DEPTH(LRE_BUF_DEPTH),
          .WIDTH(LRE_BUF_W),
          .AW   (LRE_BUF_IW)
      ) u_copy_a (
          .clk      (clk),
          .ram_re   ((engine_owns && engine_re_a) || (replay_owns && replay_re)),
          .ram_raddr(engine_owns ? engine_entry_a : replay_entry),
          .ram_rdata(buf_rdata_a[g]),
          .ram_we   (fill_we),
          .ram_waddr(fill_entry),
          .ram_wdata(fill_word)
      );

      dbd_ram_1r1w #(
          .DEPTH(LRE_BUF_DEPTH),
          .WIDTH(LRE_BUF_W),
          .AW   (LRE_BUF_IW)
      ) u_copy_b (
          .clk      (clk),
          .ram_re   (engine_owns && engine_re_b),
          .ram_raddr(engine_entry_b),
          .ram_rdata(buf_rdata_b[g]),
          .ram_we   (fill_we),
          .ram_waddr(fill_entry),
          .ram_wdata(fill_word)
      );
    end
  endgenerate

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < LRE_NBUF; b = b + 1) begin
        buf_state[b] <= BUF_FREE;
        buf_car[b]   <= {DBD_CAR_W{1'b0}};
        buf_l0[b]    <= {DBD_L0_W{1'b0}};
        buf_exp[b]   <= {LRE_EXP_W{1'b0}};
        buf_freq[b]  <= {DBD_FREQ_W{1'b0}};
        buf_phase[b] <= {DBD_PHASE_W{1'b0}};
        buf_ahead[b] <= {(LRE_FWD_AW + 1) {1'b0}};
      end
      fill_sel      <= 1'b0;
      est_sel       <= 1'b0;
      send_sel      <= 1'b0;
      fill_count    <= {DBD_L0_W{1'b0}};
      fill_max      <= {LRE_MAG_W{1'b0}};
      replay_active <= 1'b0;
      replay_index  <= {DBD_L0_W{1'b0}};
      replay_valid  <= 1'b0;
      replay_first  <= 1'b0;
      replay_last   <= 1'b0;
      replay_buf    <= 1'b0;
      lre_pre_cred  <= 1'b0;
      lre_est_valid <= 1'b0;
      lre_est_car   <= {DBD_CAR_W{1'b0}};
      lre_est_freq  <= {DBD_FREQ_W{1'b0}};
      lre_est_phase <= {DBD_PHASE_W{1'b0}};
    end else begin
      lre_pre_cred  <= 1'b0;
      lre_est_valid <= 1'b0;

      // queued symbols ahead of each run
      for (b = 0; b < LRE_NBUF; b = b + 1) begin
        if (fwd_pop && buf_ahead[b] != 0) begin
          buf_ahead[b] <= buf_ahead[b] - 1'b1;
        end
      end

      // fill
      if (pre_in) begin
        if (det_sym_last) begin
          buf_ahead[fill_sel] <= fwd_level - {{LRE_FWD_AW{1'b0}}, fwd_pop};
          buf_car[fill_sel]   <= det_sym_car;
          buf_l0[fill_sel]    <= fill_count + 1'b1;
          fill_sel            <= ~fill_sel;
          fill_count          <= {DBD_L0_W{1'b0}};
        end else begin
          buf_state[fill_sel] <= BUF_FILL;
          fill_count          <= fill_count + 1'b1;
        end
      end

      // running maximum and exponent
      if (peak_valid) begin
        fill_max <= (peak_first || peak_mag > fill_max) ? peak_mag : fill_max;
      end
      if (exp_valid) begin
        buf_state[exp_sel] <= BUF_READY;
        buf_exp[exp_sel]   <= fill_exp;
      end

      // estimate
      if (engine_start) begin
        buf_state[est_sel] <= BUF_EST;
      end
      if (engine_done) begin
        buf_state[est_sel] <= BUF_SENDQ;
        buf_freq[est_sel]  <= engine_freq;
        buf_phase[est_sel] <= engine_phase;
        est_sel            <= ~est_sel;
      end

      // replay
      replay_valid <= replay_active;
      replay_first <= replay_active && (replay_index == 0);
      replay_last  <= replay_end;
      replay_buf   <= send_sel;
      if (replay_start) begin
        replay_active       <= 1'b1;
        replay_index        <= {DBD_L0_W{1'b0}};
        buf_state[send_sel] <= BUF_SEND;
        lre_est_valid       <= 1'b1;
        lre_est_car         <= buf_car[send_sel];
        lre_est_freq        <= buf_freq[send_sel];
        lre_est_phase       <= buf_phase[send_sel];
      end else if (replay_active) begin
        replay_index <= replay_index + 1'b1;
        if (replay_end) begin
          replay_active       <= 1'b0;
          buf_state[send_sel] <= BUF_FREE;
          send_sel            <= ~send_sel;
          lre_pre_cred        <= 1'b1;
        end
      end
    end
  end

  // DEROTATOR INPUT
  // The merged word is registered because queue RAM data arrives late in the clock.
  wire [LRE_BUF_W-1:0] replay_word = buf_rdata_a[replay_buf];
  wire [FWD_W-1:0] merge_word = replay_valid
      ? {buf_car[replay_buf], DBD_KIND_PRE, replay_last, replay_word[33:32], replay_word[31:0]}
      : fwd_data;
  reg [FWD_W-1:0] merge_reg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid <= 1'b0;
      merge_load  <= 1'b0;
    end else begin
      merge_valid <= replay_valid || fwd_valid;
      merge_load  <= replay_valid && replay_first;
    end
  end

  always @(posedge clk) begin
    merge_reg   <= merge_word;
    merge_phase <= buf_phase[replay_buf];
    merge_step  <= buf_freq[replay_buf];
  end

  assign merge_car = merge_reg[39:37];
  assign merge_kind = merge_reg[36:35];
  assign merge_last = merge_reg[34];
  assign merge_tag = merge_reg[33:32];
  assign merge_q = merge_reg[31:16];
  assign merge_i = merge_reg[15:0];

endmodule
