// Per-carrier two-word sample windows of the symbol stream and their refill from the sample buffer.
module dbd_det_samp (
    input  wire            clk,
    input  wire            rst_n,
    input  wire [8*32-1:0] pos_int,
    input  wire [     7:0] active,
    input  wire [     7:0] win_flush,
    input  wire [8*30-1:0] buf_nw,
    output reg             fill_req,
    output reg  [     2:0] fill_car,
    output reg  [    29:0] fill_word,
    output reg  [ 4*8-1:0] fill_hot,
    input  wire            fill_gnt,
    input  wire            fill_ovr,
    input  wire            wr_busy,
    input  wire [   127:0] buf_rdata,
    output reg  [     7:0] ready,
    output reg             ovr_valid,
    output reg  [     2:0] ovr_car,
    input  wire [16*3-1:0] pick_car,
    output reg  [   159:0] pick_samples
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  integer                  c;
  integer                  k;
  integer                  cr;
  integer                  cf;

  reg     [DET_WIDX_W-1:0] win_word    [0:DBD_NCAR-1];
  reg     [DET_WORD_W-1:0] win_lo      [0:DBD_NCAR-1];
  reg     [DET_WORD_W-1:0] win_hi      [0:DBD_NCAR-1];
  reg     [  DBD_NCAR-1:0] lo_valid;
  reg     [  DBD_NCAR-1:0] hi_valid;
  reg     [  DBD_NCAR-1:0] pending;
  reg     [  DBD_NCAR-1:0] pend_hi;
  reg     [  DBD_NCAR-1:0] ovr_hold;

  // WORD NEEDED BY EACH CARRIER
  reg     [ DBD_CNT_W-1:0] first_sample[0:DBD_NCAR-1];
  reg     [DET_WIDX_W-1:0] need_word   [0:DBD_NCAR-1];
  reg     [  DBD_NCAR-1:0] at_word;
  reg     [  DBD_NCAR-1:0] fetchable;
  reg     [DET_WIDX_W-1:0] target      [0:DBD_NCAR-1];
  reg     [DET_WIDX_W-1:0] target_dist;

  always @(*) begin
    for (cr = 0; cr < DBD_NCAR; cr = cr + 1) begin
      first_sample[cr] = pos_int[cr*DBD_CNT_W+:DBD_CNT_W] - 32'd2;
      need_word[cr] = first_sample[cr][DBD_CNT_W-1:2];
      at_word[cr] = (need_word[cr] == win_word[cr]);
      ready[cr] = at_word[cr] && lo_valid[cr] && hi_valid[cr];
      target[cr] = lo_valid[cr] ? win_word[cr] + 1'b1 : win_word[cr];
      target_dist = buf_nw[cr*DET_WIDX_W+:DET_WIDX_W] - target[cr];
      fetchable[cr]    = active[cr] && at_word[cr] && !pending[cr] && !ovr_hold[cr]
                      && !(lo_valid[cr] && hi_valid[cr])
                      && !target_dist[DET_WIDX_W-1] && target_dist != {DET_WIDX_W{1'b0}};
    end
  end

  // REFILL CHOICE
  // The choice is registered as the request to the buffer, which checks it in the next clock.
  // A new request is taken when none is held or the held one leaves, which it does in every
  // clock without a buffer write. The buffer registers its answer, so the answer and the read
  // word come in the clock after the request leaves, and rd_car, the request carrier a clock
  // before, names their carrier. The chosen carrier is pending from the choice on, so its
  // window cannot move before the answer.
  reg [DBD_CAR_W-1:0] fill_last;
  reg [DBD_CAR_W-1:0] fill_pick;
  reg                 fill_any;
  reg [DBD_CAR_W-1:0] fill_try;
  reg [DBD_CAR_W-1:0] rd_car;

  always @(*) begin
    fill_pick = {DBD_CAR_W{1'b0}};
    fill_any  = 1'b0;
    for (cf = 1; cf <= DBD_NCAR; cf = cf + 1) begin
      fill_try = fill_last + cf[DBD_CAR_W-1:0];
      if (!fill_any && fetchable[fill_try]) begin
        fill_pick = fill_try;
        fill_any  = 1'b1;
      end
    end
  end

  wire fill_take = !fill_req || !wr_busy;
  wire fill_new = fill_take && fill_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_req  <= 1'b0;
      fill_car  <= {DBD_CAR_W{1'b0}};
      fill_word <= {DET_WIDX_W{1'b0}};
    end else if (fill_take) begin
      fill_req  <= fill_any;
      fill_car  <= fill_pick;
      fill_word <= target[fill_pick];
    end
  end

  // one-hot copies of the request carrier, one per buffer field group
  genvar copy;
  generate
    for (copy = 0; copy < 4; copy = copy + 1) begin : g_hot
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fill_hot[copy*DBD_NCAR+:DBD_NCAR] <= {DBD_NCAR{1'b0}};
        end else if (fill_take) begin
          fill_hot[copy*DBD_NCAR+:DBD_NCAR] <= {{(DBD_NCAR - 1) {1'b0}}, fill_any} << fill_pick;
        end
      end
    end
  endgenerate

  // WINDOW STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_last <= {DBD_CAR_W{1'b0}};
      rd_car    <= {DBD_CAR_W{1'b0}};
      ovr_valid <= 1'b0;
      ovr_car   <= {DBD_CAR_W{1'b0}};
      lo_valid  <= {DBD_NCAR{1'b0}};
      hi_valid  <= {DBD_NCAR{1'b0}};
      pending   <= {DBD_NCAR{1'b0}};
      pend_hi   <= {DBD_NCAR{1'b0}};
      ovr_hold  <= {DBD_NCAR{1'b0}};
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        win_word[c] <= {DET_WIDX_W{1'b0}};
      end
    end else begin
      rd_car    <= fill_car;
      ovr_valid <= fill_ovr && active[rd_car];
      ovr_car   <= rd_car;
      if (fill_new) begin
        fill_last <= fill_pick;
      end
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        if (!active[c]) begin
          ovr_hold[c] <= 1'b0;
        end else if (fill_ovr && rd_car == c[DBD_CAR_W-1:0]) begin
          ovr_hold[c] <= 1'b1;
        end
        // A payload re-reads its first words after the admission wait, so the overrun check
        // covers them.
        if (win_flush[c]) begin
          lo_valid[c] <= 1'b0;
          hi_valid[c] <= 1'b0;
        end else if (fill_new && fill_pick == c[DBD_CAR_W-1:0]) begin
          pending[c] <= 1'b1;
          pend_hi[c] <= lo_valid[c];
        end else if (fill_ovr && rd_car == c[DBD_CAR_W-1:0]) begin
          pending[c] <= 1'b0;
        end else if (fill_gnt && rd_car == c[DBD_CAR_W-1:0]) begin
          pending[c] <= 1'b0;
          if (pend_hi[c]) begin
            hi_valid[c] <= 1'b1;
          end else begin
            lo_valid[c] <= 1'b1;
          end
        end else if (!active[c] && !pending[c]) begin
          // A word kept over to the next burst could be from an epoch before a disable, whose
          // word indices repeat, so every burst starts with an empty window.
          lo_valid[c] <= 1'b0;
          hi_valid[c] <= 1'b0;
        end else if (!pending[c] && !at_word[c]) begin
          // advance by one word, or restart the window at a new burst
          if (need_word[c] == win_word[c] + 1'b1 && hi_valid[c]) begin
            lo_valid[c] <= 1'b1;
            hi_valid[c] <= 1'b0;
          end else begin
            lo_valid[c] <= 1'b0;
            hi_valid[c] <= 1'b0;
          end
          win_word[c] <= need_word[c];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < DBD_NCAR; k = k + 1) begin
      if (fill_gnt && rd_car == k[DBD_CAR_W-1:0]) begin
        if (pend_hi[k]) begin
          win_hi[k] <= buf_rdata;
        end else begin
          win_lo[k] <= buf_rdata;
        end
      end else if (!pending[k] && !at_word[k] && need_word[k] == win_word[k] + 1'b1) begin
        win_lo[k] <= win_hi[k];
      end
    end
  end

  // SAMPLES OF THE ISSUED CARRIER
  // The samples are picked in the clock after the issue, from registered copies of the issued
  // carrier, so no single net selects the whole window, and registered for the interpolator.
  // The window of a carrier issued for a symbol cannot move in that clock, because it was full
  // at the issue and the timing step only writes the position at the end of the next clock.
  wire    [2*DET_WORD_W-1:0] win_pair   [0:DBD_NCAR-1];
  reg     [2*DET_WORD_W-1:0] pick_pair;
  reg     [   DBD_CAR_W-1:0] pick_sel;
  reg     [             2:0] pick_word;
  reg     [DET_SAMPLE_W-1:0] pick_sample[         0:4];
  integer                    p;
  integer                    s;

  genvar g;
  generate
    for (g = 0; g < DBD_NCAR; g = g + 1) begin : g_pair
      assign win_pair[g] = {win_hi[g], win_lo[g]};
    end
  endgenerate

  always @(*) begin
    for (p = 0; p < DET_PICK_COPIES; p = p + 1) begin
      pick_sel = pick_car[p*DBD_CAR_W+:DBD_CAR_W];
      pick_pair[p*DET_PICK_SLICE_W+:DET_PICK_SLICE_W] =
          win_pair[pick_sel][p*DET_PICK_SLICE_W+:DET_PICK_SLICE_W];
    end
    for (s = 0; s < 5; s = s + 1) begin
      pick_sel = pick_car[s*DBD_CAR_W+:DBD_CAR_W];
      pick_word = {1'b0, first_sample[pick_sel][1:0]} + s[2:0];
      pick_sample[s] = pick_pair[{5'd0, pick_word}*DET_SAMPLE_W[7:0]+:DET_SAMPLE_W];
    end
  end

  generate
    for (g = 0; g < 5; g = g + 1) begin : g_pick
      always @(posedge clk) begin
        pick_samples[g*DET_SAMPLE_W+:DET_SAMPLE_W] <= pick_sample[g];
      end
    end
  endgenerate

endmodule
