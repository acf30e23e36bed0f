// Sample buffer: gathers mf samples into words, writes the carrier regions and serves two readers.
module dbd_det_buf (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              mf_valid,
    input  wire [       2:0] mf_car,
    input  wire [      15:0] mf_i,
    input  wire [      15:0] mf_q,
    input  wire [      31:0] mf_count,
    input  wire              mf_sf,
    input  wire [       1:0] mf_sfn,
    input  wire              ddc_sf_pulse,
    input  wire [       1:0] ddc_sfn,
    input  wire [      47:0] ddc_sf_time,
    input  wire [       7:0] cfg_car_en,
    input  wire [  8*11-1:0] cfg_car_rbase,
    input  wire [  8*12-1:0] cfg_car_rsize,
    input  wire              fill_req,
    input  wire [      29:0] fill_word,
    input  wire [   4*8-1:0] fill_hot,
    output wire              wr_busy,
    output reg               fill_gnt,
    output reg               fill_ovr,
    input  wire              acq_req,
    input  wire [      29:0] acq_word,
    input  wire [   4*8-1:0] acq_hot,
    output reg               acq_gnt,
    output reg               acq_ovr,
    output wire [     127:0] buf_rdata,
    output wire [  8*30-1:0] buf_nw,
    output wire [       7:0] buf_filled,
    output wire [   8*4-1:0] mark_valid,
    output wire [8*4*32-1:0] mark_count,
    output wire [   8*4-1:0] mark_missed,
    output wire [  4*48-1:0] sf_time
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  localparam NSFN = 4;

  integer                    c;
  integer                    s;
  integer                    c2;

  // GATHER
  reg     [DET_SAMPLE_W-1:0] gather                                              [0:DBD_NCAR*3-1];
  reg                        wr_pending;
  reg     [   DBD_CAR_W-1:0] wr_car;
  reg     [  DET_WORD_W-1:0] wr_data;
  reg     [  DET_WIDX_W-1:0] wr_word;
  wire    [DET_SAMPLE_W-1:0] mf_sample = {mf_q, mf_i};
  wire    [             1:0] mf_lane = mf_count[1:0];
  wire    [             4:0] gather_at = {2'd0, mf_car} * 5'd3 + {3'd0, mf_lane};

  always @(posedge clk) begin
    if (mf_valid && mf_lane != 2'd3) begin
      gather[gather_at] <= mf_sample;
    end
    wr_car  <= mf_car;
    wr_word <= mf_count[31:2];
    wr_data <= {mf_sample, gather[mf_car*3+2], gather[mf_car*3+1], gather[mf_car*3]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pending <= 1'b0;
    end else begin
      wr_pending <= mf_valid && mf_lane == 2'd3 && cfg_car_en[mf_car];
    end
  end

  // REGION POINTERS
  // The offset wraps for the first time when the carrier has written as many words as its
  // region holds, which is what sets filled. A disabled carrier restarts from reset values,
  // because mf restarts its count at the next enable.
  reg  [ DET_WIDX_W-1:0] words   [0:DBD_NCAR-1];
  reg  [DET_RSIZE_W-1:0] next_ofs[0:DBD_NCAR-1];
  reg  [DET_RSIZE_W-1:0] last_ofs[0:DBD_NCAR-1];
  reg  [   DBD_NCAR-1:0] filled;

  wire [DET_RSIZE_W-1:0] rsize_of[0:DBD_NCAR-1];
  wire [ DET_RAM_AW-1:0] rbase_of[0:DBD_NCAR-1];

  genvar gr;
  generate
    for (gr = 0; gr < DBD_NCAR; gr = gr + 1) begin : g_region
      assign rsize_of[gr] = cfg_car_rsize[gr*DET_RSIZE_W+:DET_RSIZE_W];
      assign rbase_of[gr] = cfg_car_rbase[gr*DET_RAM_AW+:DET_RAM_AW];
    end
  endgenerate

  wire [DET_RSIZE_W-1:0] wr_size = rsize_of[wr_car];
  wire [ DET_RAM_AW-1:0] wr_base = rbase_of[wr_car];
  wire [ DET_RAM_AW-1:0] wr_addr = wr_base + next_ofs[wr_car][DET_RAM_AW-1:0];
  wire [DET_RSIZE_W-1:0] wr_ofs_inc = next_ofs[wr_car] + 1'b1;
  wire                   wr_ofs_wrap = (wr_ofs_inc >= wr_size);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled <= {DBD_NCAR{1'b0}};
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        words[c]    <= {DET_WIDX_W{1'b0}};
        next_ofs[c] <= {DET_RSIZE_W{1'b0}};
        last_ofs[c] <= {DET_RSIZE_W{1'b0}};
      end
    end else begin
      if (wr_pending) begin
        words[wr_car]    <= wr_word + 1'b1;
        last_ofs[wr_car] <= next_ofs[wr_car];
        next_ofs[wr_car] <= wr_ofs_wrap ? {DET_RSIZE_W{1'b0}} : wr_ofs_inc;
        if (wr_ofs_wrap) begin
          filled[wr_car] <= 1'b1;
        end
      end
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        if (!cfg_car_en[c]) begin
          filled[c]   <= 1'b0;
          words[c]    <= {DET_WIDX_W{1'b0}};
          next_ofs[c] <= {DET_RSIZE_W{1'b0}};
          last_ofs[c] <= {DET_RSIZE_W{1'b0}};
        end
      end
    end
  end

  // READ CHECKS
  // Both requests come from registers with their own one-hot carrier copies, so the carrier
  // fields are picked by small AND-OR trees. A word is available when its distance behind the
  // write pointer lies in 1 .. rsize. Until the region is filled, a word with the top index bit
  // set lies before the carrier's first sample and is taken as overwritten.
  reg     [ DET_WIDX_W-1:0] fill_nw;
  reg     [DET_RSIZE_W-1:0] fill_size;
  reg                       fill_filled;
  reg     [DET_RSIZE_W-1:0] fill_last;
  reg     [ DET_RAM_AW-1:0] fill_base;
  reg                       fill_en;
  reg                       fill_was_en;
  reg     [   DBD_NCAR-1:0] en_last;  // cfg_car_en a clock before
  reg     [ DET_WIDX_W-1:0] acq_nw;
  reg     [DET_RSIZE_W-1:0] acq_size;
  reg                       acq_filled;
  reg     [DET_RSIZE_W-1:0] acq_last;
  reg     [ DET_RAM_AW-1:0] acq_base;
  integer                   cs;

  always @(*) begin
    fill_nw     = {DET_WIDX_W{1'b0}};
    fill_size   = {DET_RSIZE_W{1'b0}};
    fill_filled = 1'b0;
    fill_last   = {DET_RSIZE_W{1'b0}};
    fill_base   = {DET_RAM_AW{1'b0}};
    fill_en     = 1'b0;
    fill_was_en = 1'b0;
    acq_nw      = {DET_WIDX_W{1'b0}};
    acq_size    = {DET_RSIZE_W{1'b0}};
    acq_filled  = 1'b0;
    acq_last    = {DET_RSIZE_W{1'b0}};
    acq_base    = {DET_RAM_AW{1'b0}};
    for (cs = 0; cs < DBD_NCAR; cs = cs + 1) begin
      fill_nw = fill_nw | (words[cs] & {DET_WIDX_W{fill_hot[cs]}});
      fill_size = fill_size
                | (cfg_car_rsize[cs*DET_RSIZE_W+:DET_RSIZE_W] & {DET_RSIZE_W{fill_hot[DBD_NCAR+cs]}});
      fill_filled = fill_filled | (filled[cs] & fill_hot[DBD_NCAR+cs]);
      fill_en = fill_en | (cfg_car_en[cs] & fill_hot[DBD_NCAR+cs]);
      fill_was_en = fill_was_en | (en_last[cs] & fill_hot[DBD_NCAR+cs]);
      fill_last = fill_last | (last_ofs[cs] & {DET_RSIZE_W{fill_hot[2*DBD_NCAR+cs]}});
      fill_base = fill_base
                | (cfg_car_rbase[cs*DET_RAM_AW+:DET_RAM_AW] & {DET_RAM_AW{fill_hot[3*DBD_NCAR+cs]}});
      acq_nw = acq_nw | (words[cs] & {DET_WIDX_W{acq_hot[cs]}});
      acq_size = acq_size
               | (cfg_car_rsize[cs*DET_RSIZE_W+:DET_RSIZE_W] & {DET_RSIZE_W{acq_hot[DBD_NCAR+cs]}});
      acq_filled = acq_filled | (filled[cs] & acq_hot[DBD_NCAR+cs]);
      acq_last = acq_last | (last_ofs[cs] & {DET_RSIZE_W{acq_hot[2*DBD_NCAR+cs]}});
      acq_base = acq_base
               | (cfg_car_rbase[cs*DET_RAM_AW+:DET_RAM_AW] & {DET_RAM_AW{acq_hot[3*DBD_NCAR+cs]}});
    end
  end

  // REFILL OF A DISABLED CARRIER
  // A refill whose carrier was disabled in any clock since its choice is refused as overwritten,
  // because the disable restarts nw and the word would look not yet written. The choice is made a
  // clock before the buffer sees the request, and a request held by writes keeps a disable until it
  // leaves.
  reg  fill_cut;
  wire fill_lost = fill_cut || !fill_en || !fill_was_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_last  <= {DBD_NCAR{1'b0}};
      fill_cut <= 1'b0;
    end else begin
      en_last  <= cfg_car_en;
      fill_cut <= fill_req && wr_pending && fill_lost;
    end
  end

  wire [DET_WIDX_W-1:0] fill_dist = fill_nw - fill_word;
  wire fill_new = fill_dist[DET_WIDX_W-1] || fill_dist == {DET_WIDX_W{1'b0}};
  wire fill_before = !fill_filled && fill_word[DET_WIDX_W-1];
  wire fill_old = fill_before || fill_lost
               || (!fill_new && (fill_dist > {{(DET_WIDX_W - DET_RSIZE_W) {1'b0}}, fill_size}));
  wire fill_ok = fill_req && !fill_new && !fill_old;

  wire [DET_WIDX_W-1:0] acq_dist = acq_nw - acq_word;
  wire acq_new = acq_dist[DET_WIDX_W-1] || acq_dist == {DET_WIDX_W{1'b0}};
  wire acq_before = !acq_filled && acq_word[DET_WIDX_W-1];
  wire acq_old = acq_before
              || (!acq_new && (acq_dist > {{(DET_WIDX_W - DET_RSIZE_W) {1'b0}}, acq_size}));
  wire acq_ok = acq_req && !acq_new && !acq_old;

  // The engine reads only in a clock with neither a write nor a refill request, so the port
  // owner follows from registers alone. A refill is checked only in a clock without a write,
  // which is the clock in which it leaves, so every request is answered exactly once. The
  // answers are registered and reach the readers in the clock after the check, to keep every
  // path from a request to its answer inside one unit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_gnt <= 1'b0;
      fill_ovr <= 1'b0;
      acq_gnt  <= 1'b0;
      acq_ovr  <= 1'b0;
    end else begin
      fill_gnt <= fill_ok && !wr_pending;
      fill_ovr <= fill_req && fill_old && !wr_pending;
      acq_gnt  <= acq_ok && !wr_pending && !fill_req;
      acq_ovr  <= acq_req && acq_old;
    end
  end

  // READ ADDRESS
  // The address does not wait for the availability checks, and a read that is not granted is never used.
  wire [DET_RSIZE_W:0] fill_back = {1'b0, fill_last} - {1'b0, fill_dist[DET_RSIZE_W-1:0]} + 1'b1;
  wire [DET_RSIZE_W-1:0] fill_ofs = fill_back[DET_RSIZE_W] ? fill_back[DET_RSIZE_W-1:0] + fill_size
                                                           : fill_back[DET_RSIZE_W-1:0];
  wire [DET_RSIZE_W:0] acq_back = {1'b0, acq_last} - {1'b0, acq_dist[DET_RSIZE_W-1:0]} + 1'b1;
  wire [DET_RSIZE_W-1:0] acq_ofs = acq_back[DET_RSIZE_W] ? acq_back[DET_RSIZE_W-1:0] + acq_size
                                                         : acq_back[DET_RSIZE_W-1:0];
  wire [DET_RAM_AW-1:0] fill_addr = fill_base + fill_ofs[DET_RAM_AW-1:0];
  wire [DET_RAM_AW-1:0] acq_addr = acq_base + acq_ofs[DET_RAM_AW-1:0];
  wire [DET_RAM_AW-1:0] rd_addr = fill_req ? fill_addr : acq_addr;

  assign wr_busy = wr_pending;

  // RAM
  wire ram_en = wr_pending || fill_req || acq_req;

  dbd_ram_sp #(
      .DEPTH(DET_RAM_DEPTH),
      .WIDTH(DET_WORD_W),
      .AW   (DET_RAM_AW)
  ) u_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (wr_pending),
      .ram_addr (wr_pending ? wr_addr : rd_addr),
      .ram_wdata(wr_data),
      .ram_rdata(buf_rdata)
  );

  // MARKERS AND STROBE TIMES
  // A number is missed when its strobe found the carrier disabled, or the carrier has been
  // disabled since. Its marker can then only come from a later superframe. The ddc takes the
  // strobe's sample a clock before ddc_sf_pulse, so a carrier enabled in the clock of the pulse
  // gets no marker for it, and its entry is missed by the enable a clock before.
  reg [      NSFN-1:0] mk_valid [     0:DBD_NCAR-1];
  reg [      NSFN-1:0] mk_missed[     0:DBD_NCAR-1];
  reg [ DBD_CNT_W-1:0] mk_count [0:DBD_NCAR*NSFN-1];
  reg [DBD_TIME_W-1:0] st_time  [         0:NSFN-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c2 = 0; c2 < DBD_NCAR; c2 = c2 + 1) begin
        for (s = 0; s < NSFN; s = s + 1) begin
          mk_valid[c2][s]  <= 1'b0;
          mk_missed[c2][s] <= 1'b0;
        end
      end
    end else begin
      for (c2 = 0; c2 < DBD_NCAR; c2 = c2 + 1) begin
        for (s = 0; s < NSFN; s = s + 1) begin
          if (!cfg_car_en[c2]) begin
            mk_valid[c2][s]  <= 1'b0;
            mk_missed[c2][s] <= 1'b1;
          end else if (mf_valid && mf_sf && mf_car == c2[DBD_CAR_W-1:0] && mf_sfn == s[DBD_SFN_W-1:0]) begin
            mk_valid[c2][s]  <= 1'b1;
            mk_missed[c2][s] <= 1'b0;
          end else if (ddc_sf_pulse && ddc_sfn == s[DBD_SFN_W-1:0]) begin
            mk_valid[c2][s]  <= 1'b0;
            mk_missed[c2][s] <= !en_last[c2];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (mf_valid && mf_sf) begin
      mk_count[{mf_car, mf_sfn}] <= mf_count;
    end
    if (ddc_sf_pulse) begin
      st_time[ddc_sfn] <= ddc_sf_time;
    end
  end

  genvar g;
  genvar h;
  generate
    for (g = 0; g < DBD_NCAR; g = g + 1) begin : g_car
      assign buf_nw[g*DET_WIDX_W+:DET_WIDX_W] = words[g];
      assign buf_filled[g]                    = filled[g];
      assign mark_valid[g*NSFN+:NSFN]         = mk_valid[g];
      assign mark_missed[g*NSFN+:NSFN]        = mk_missed[g];
      for (h = 0; h < NSFN; h = h + 1) begin : g_sfn
        assign mark_count[(g*NSFN+h)*DBD_CNT_W+:DBD_CNT_W] = mk_count[g*NSFN+h];
      end
    end
    for (g = 0; g < NSFN; g = g + 1) begin : g_time
      assign sf_time[g*DBD_TIME_W+:DBD_TIME_W] = st_time[g];
    end
  endgenerate

endmodule
