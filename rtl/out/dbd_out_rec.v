// Record store, per-VNO record queues and the burst builder.
module dbd_out_rec (
    clk,
    rst_n,
    sch_rec_valid,
    out_rec_ready,
    sch_rec_desc,
    sch_rec_page,
    sch_rec_vno,
    sch_rec_car,
    sch_rec_sfn,
    sch_rec_slot,
    sch_rec_modcod,
    sch_rec_mod,
    sch_rec_code,
    sch_rec_long,
    sch_rec_sftime,
    sch_rec_esno,
    sch_rec_timing,
    sch_rec_freq,
    sch_rec_iters,
    sch_rec_synd_ok,
    sch_rec_crc_ok,
    sch_rec_clocks,
    sch_rec_bytes,
    accept_valid,
    accept_vno,
    out_rd_req,
    out_rd_page,
    out_rd_word,
    sch_out_gnt,
    sch_out_rvalid,
    sch_out_rdata,
    axi_stop,
    ring_base,
    ring_log2,
    ring_stride,
    ring_prod_next,
    ring_room,
    ring_halted,
    slot_valid,
    queue_nonempty,
    start_pend,
    start_valid,
    start_vno,
    start_desc,
    start_crc_ok,
    burst_valid,
    burst_vno,
    burst_sent,
    burst_last,
    drop_valid,
    drop_vno,
    drop_desc,
    drop_ready,
    wfifo_room,
    awq_room,
    wfifo_push,
    wfifo_data,
    wfifo_last,
    awq_push,
    awq_id,
    awq_addr,
    awq_len,
    builder_idle
);

  `include "dbd_defs.vh"
  `include "dbd_out_defs.vh"

  input wire clk;
  input wire rst_n;
  // record requests
  input wire sch_rec_valid;
  output reg out_rec_ready;
  input wire [DBD_DESC_W-1:0] sch_rec_desc;
  input wire [DBD_PAGE_W-1:0] sch_rec_page;
  input wire [DBD_VNO_W-1:0] sch_rec_vno;
  input wire [DBD_CAR_W-1:0] sch_rec_car;
  input wire [DBD_SFN_W-1:0] sch_rec_sfn;
  input wire [DBD_SLOT_W-1:0] sch_rec_slot;
  input wire [DBD_MODCOD_W-1:0] sch_rec_modcod;
  input wire [1:0] sch_rec_mod;
  input wire [DBD_CODE_W-1:0] sch_rec_code;
  input wire sch_rec_long;
  input wire [DBD_TIME_W-1:0] sch_rec_sftime;
  input wire [DBD_ESNO_W-1:0] sch_rec_esno;
  input wire [DBD_TIMING_W-1:0] sch_rec_timing;
  input wire [DBD_FREQ_W-1:0] sch_rec_freq;
  input wire [DBD_ITER_W-1:0] sch_rec_iters;
  input wire sch_rec_synd_ok;
  input wire sch_rec_crc_ok;
  input wire [DBD_DCLK_W-1:0] sch_rec_clocks;
  input wire [15:0] sch_rec_bytes;
  output wire accept_valid;
  output wire [DBD_VNO_W-1:0] accept_vno;
  // payload reads
  output wire out_rd_req;
  output reg [DBD_PAGE_W-1:0] out_rd_page;
  output wire [DBD_CW_WORD_W-1:0] out_rd_word;
  input wire sch_out_gnt;
  input wire sch_out_rvalid;
  input wire [DBD_WORD_W-1:0] sch_out_rdata;
  // ring state
  input wire axi_stop;
  input wire [DBD_NVNO*(DBD_AXI_AW-6)-1:0] ring_base;
  input wire [DBD_NVNO*OUT_LOG2_W-1:0] ring_log2;
  input wire [DBD_NVNO*OUT_STRIDE_W-1:0] ring_stride;
  input wire [DBD_NVNO*OUT_IDX_W-1:0] ring_prod_next;
  input wire [DBD_NVNO-1:0] ring_room;
  input wire [DBD_NVNO-1:0] ring_halted;
  input wire [DBD_NVNO*OUT_SLOTS-1:0] slot_valid;
  output wire [DBD_NVNO-1:0] queue_nonempty;
  // tracking
  output reg [DBD_NVNO-1:0] start_pend;  // popped, start not yet at the tracker
  output reg start_valid;
  output reg [DBD_VNO_W-1:0] start_vno;
  output reg [DBD_DESC_W-1:0] start_desc;
  output reg start_crc_ok;
  output reg burst_valid;
  output reg [DBD_VNO_W-1:0] burst_vno;
  output reg burst_sent;
  output reg burst_last;
  output reg drop_valid;
  output reg [DBD_VNO_W-1:0] drop_vno;
  output reg [DBD_DESC_W-1:0] drop_desc;
  input wire drop_ready;
  // write channels
  input wire wfifo_room;
  input wire awq_room;
  output reg wfifo_push;
  output reg [DBD_AXI_DW-1:0] wfifo_data;
  output reg wfifo_last;
  output reg awq_push;
  output reg [DBD_AXI_IDW-1:0] awq_id;
  output reg [DBD_AXI_AW-1:0] awq_addr;
  output reg [3:0] awq_len;
  output wire builder_idle;

  integer                  i;
  integer                  queue;
  integer                  vno;
  integer                  bit_index;

  // RECORD STORE
  wire    [  OUT_RM_W-1:0] store_wdata;
  wire                     store_re;
  wire    [DBD_DESC_W-1:0] store_raddr;
  wire    [  OUT_RM_W-1:0] store_rdata;

  assign accept_valid = sch_rec_valid && out_rec_ready;
  assign accept_vno = sch_rec_vno;

  assign store_wdata[OUT_RM_VNO_LSB+:DBD_VNO_W] = sch_rec_vno;
  assign store_wdata[OUT_RM_CAR_LSB+:DBD_CAR_W] = sch_rec_car;
  assign store_wdata[OUT_RM_SFN_LSB+:DBD_SFN_W] = sch_rec_sfn;
  assign store_wdata[OUT_RM_SLOT_LSB+:DBD_SLOT_W] = sch_rec_slot;
  assign store_wdata[OUT_RM_MODCOD_LSB+:DBD_MODCOD_W] = sch_rec_modcod;
  assign store_wdata[OUT_RM_MOD_LSB+:2] = sch_rec_mod;
  assign store_wdata[OUT_RM_CODE_LSB+:DBD_CODE_W] = sch_rec_code;
  assign store_wdata[OUT_RM_LONG_BIT] = sch_rec_long;
  assign store_wdata[OUT_RM_SFTIME_LSB+:DBD_TIME_W] = sch_rec_sftime;
  assign store_wdata[OUT_RM_ESNO_LSB+:DBD_ESNO_W] = sch_rec_esno;
  assign store_wdata[OUT_RM_TIMING_LSB+:DBD_TIMING_W] = sch_rec_timing;
  assign store_wdata[OUT_RM_FREQ_LSB+:DBD_FREQ_W] = sch_rec_freq;
  assign store_wdata[OUT_RM_ITERS_LSB+:DBD_ITER_W] = sch_rec_iters;
  assign store_wdata[OUT_RM_SYND_BIT] = sch_rec_synd_ok;
  assign store_wdata[OUT_RM_CRC_BIT] = sch_rec_crc_ok;
  assign store_wdata[OUT_RM_CLOCKS_LSB+:DBD_DCLK_W] = sch_rec_clocks;
  assign store_wdata[OUT_RM_BYTES_LSB+:16] = sch_rec_bytes;
  assign store_wdata[OUT_RM_PAGE_LSB+:DBD_PAGE_W] = sch_rec_page;

  dbd_ram_1r1w #(
      .DEPTH(DBD_NDESC),
      .WIDTH(OUT_RM_W),
      .AW   (DBD_DESC_W)
  ) u_store (
      .clk      (clk),
      .ram_re   (store_re),
      .ram_raddr(store_raddr),
      .ram_rdata(store_rdata),
      .ram_we   (accept_valid),
      .ram_waddr(sch_rec_desc),
      .ram_wdata(store_wdata)
  );

  // QUEUES
  reg  [DBD_DESC_W-1:0] next_desc [0:DBD_NDESC-1];
  reg  [DBD_DESC_W-1:0] q_head    [ 0:DBD_NVNO-1];
  reg  [DBD_DESC_W-1:0] q_tail    [ 0:DBD_NVNO-1];
  reg  [  DBD_DESC_W:0] q_count   [ 0:DBD_NVNO-1];
  wire                  pop_valid;
  wire [ DBD_VNO_W-1:0] pop_vno;

  genvar gv;
  generate
    for (gv = 0; gv < DBD_NVNO; gv = gv + 1) begin : g_queue
      assign queue_nonempty[gv] = (q_count[gv] != {(DBD_DESC_W + 1) {1'b0}});
    end
  endgenerate

  // A record of a VNO past a reduced count joins no queue.
  wire rec_exists = !OUT_VNO_FEW || ({1'b0, sch_rec_vno} < OUT_VNO_COUNT);
  wire [OUT_VNO_IW-1:0] rec_entry = rec_exists ? sch_rec_vno[OUT_VNO_IW-1:0] : {OUT_VNO_IW{1'b0}};

  always @(posedge clk) begin
    if (accept_valid && rec_exists && queue_nonempty[rec_entry])
      next_desc[q_tail[rec_entry]] <= sch_rec_desc;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_rec_ready <= 1'b0;
      for (queue = 0; queue < DBD_NVNO; queue = queue + 1) begin
        q_head[queue]  <= {DBD_DESC_W{1'b0}};
        q_tail[queue]  <= {DBD_DESC_W{1'b0}};
        q_count[queue] <= {(DBD_DESC_W + 1) {1'b0}};
      end
    end else begin
      out_rec_ready <= 1'b1;
      for (queue = 0; queue < DBD_NVNO; queue = queue + 1) begin
        if (accept_valid && (sch_rec_vno == queue[DBD_VNO_W-1:0])) q_tail[queue] <= sch_rec_desc;
        if (pop_valid && (pop_vno == queue[DBD_VNO_W-1:0])) begin
          q_head[queue] <= (q_count[queue] == 1) ? sch_rec_desc : next_desc[q_head[queue]];
          if (!(accept_valid && (sch_rec_vno == queue[DBD_VNO_W-1:0]))) begin
            q_count[queue] <= q_count[queue] - 1'b1;
          end
        end else if (accept_valid && (sch_rec_vno == queue[DBD_VNO_W-1:0])) begin
          if (!queue_nonempty[queue]) q_head[queue] <= sch_rec_desc;
          q_count[queue] <= q_count[queue] + 1'b1;
        end
      end
    end
  end

  // BUILDER PICK, ROUND ROBIN
  reg  [OUT_BLD_W-1:0] bld_state;
  reg  [ DBD_NVNO-1:0] writing;
  reg  [DBD_VNO_W-1:0] pick_next;
  reg  [ DBD_NVNO-1:0] cand;
  reg  [ DBD_NVNO-1:0] cand_start;
  reg                  pick_any;
  reg  [DBD_VNO_W-1:0] pick_vno;
  reg  [DBD_VNO_W-1:0] rr_index;
  wire                 bld_free = (bld_state == OUT_BLD_IDLE) && wfifo_room && awq_room;

  always @(*) begin
    for (vno = 0; vno < DBD_NVNO; vno = vno + 1) begin
      cand_start[vno] = !writing[vno] && !ring_halted[vno] && !axi_stop && queue_nonempty[vno] &&
                      !slot_valid[vno*OUT_SLOTS+1] && ring_room[vno];
      cand[vno] = (writing[vno] && (ring_halted[vno] || !axi_stop)) || cand_start[vno];
    end
    pick_any = 1'b0;
    pick_vno = {DBD_VNO_W{1'b0}};
    for (vno = DBD_NVNO - 1; vno >= 0; vno = vno - 1) begin
      rr_index = pick_next + vno[DBD_VNO_W-1:0];
      if (OUT_VNO_FEW && (({1'b0, pick_next} + vno[DBD_VNO_W:0]) >= OUT_VNO_COUNT)) begin
        rr_index = rr_index - OUT_VNO_COUNT[DBD_VNO_W-1:0];
      end
      if (cand[rr_index[OUT_VNO_IW-1:0]]) begin
        pick_any = 1'b1;
        pick_vno = rr_index;
      end
    end
  end

  wire                 pick_take = bld_free && pick_any;
  wire                 pick_start = pick_take && cand_start[pick_vno[OUT_VNO_IW-1:0]];

  // DROPS OF A HALTED RING
  reg                  drop_any;
  reg  [DBD_VNO_W-1:0] drop_pick;

  always @(*) begin
    drop_any  = 1'b0;
    drop_pick = {DBD_VNO_W{1'b0}};
    for (i = DBD_NVNO - 1; i >= 0; i = i - 1) begin
      if (ring_halted[i] && queue_nonempty[i] && !(pick_start && (pick_vno == i[DBD_VNO_W-1:0]))) begin
        drop_any  = 1'b1;
        drop_pick = i[DBD_VNO_W-1:0];
      end
    end
  end

  wire drop_take = drop_any && (!drop_valid || drop_ready);

  assign pop_valid   = pick_start || drop_take;
  assign pop_vno     = pick_start ? pick_vno : drop_pick;
  assign store_re    = pick_start;
  assign store_raddr = q_head[pick_vno[OUT_VNO_IW-1:0]];

  // Only one pop per clock: a start wins and the drop waits a clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid <= 1'b0;
      drop_vno   <= {DBD_VNO_W{1'b0}};
      drop_desc  <= {DBD_DESC_W{1'b0}};
    end else begin
      if (drop_valid && drop_ready) drop_valid <= 1'b0;
      if (drop_take && !pick_start) begin
        drop_valid <= 1'b1;
        drop_vno   <= drop_pick;
        drop_desc  <= q_head[drop_pick[OUT_VNO_IW-1:0]];
      end
    end
  end

  // SAVED WRITER STATE PER VNO
  reg [DBD_PAGE_W-1:0] w_page[0:DBD_NVNO-1];
  reg [DBD_AXI_AW-1:0] w_addr[0:DBD_NVNO-1];
  reg [OUT_BEAT_W-1:0] w_beat[0:DBD_NVNO-1];
  reg [OUT_BEAT_W-1:0] w_total[0:DBD_NVNO-1];
  reg [OUT_BWORD_W-1:0] w_word[0:DBD_NVNO-1];
  reg [OUT_SUB_W-1:0] w_sub[0:DBD_NVNO-1];

  // BUILDER
  reg [DBD_VNO_W-1:0] bld_vno;
  reg [DBD_PAGE_W-1:0] bld_page;
  reg [OUT_RM_W-1:0] bld_meta;
  reg [OUT_IDX_W-1:0] bld_seq;
  reg [DBD_AXI_AW-1:0] bld_addr;
  reg [OUT_BEAT_W-1:0] bld_beat;
  reg [OUT_BEAT_W-1:0] bld_total;
  reg [OUT_BWORD_W-1:0] bld_word;
  reg [OUT_SUB_W-1:0] bld_sub;
  reg [OUT_LEN_W-1:0] bld_len;
  reg [OUT_LEN_W-1:0] bld_count;
  reg [OUT_IDX_W-2:0] mul_index;
  reg [OUT_STRIDE_W-1:0] mul_stride;
  reg [OUT_IDX_W+2:0] mul_low;  // index times stride[3:0]
  reg [OUT_IDX_W+2:0] mul_high;  // index times stride[7:4]
  wire [OUT_IDX_W+6:0] record_offset = {4'd0, mul_low} + {mul_high, 4'd0};  // in 64-byte units

  assign builder_idle = (bld_state == OUT_BLD_IDLE);

  wire [DBD_VNO_W-1:0] pick_after = (OUT_VNO_FEW && (pick_vno == OUT_VNO_LAST)) ?
                                    {DBD_VNO_W{1'b0}} : pick_vno + 1'b1;

  wire [DBD_VNO_W-1:0] meta_vno = bld_meta[OUT_RM_VNO_LSB+:DBD_VNO_W];
  wire [31:0] bld_index = {{(32 - OUT_VNO_IW) {1'b0}}, bld_vno[OUT_VNO_IW-1:0]};
  wire [31:0] sub_index = {{(32 - OUT_SUB_W) {1'b0}}, bld_sub};

  // field strides of the per-VNO vectors, unsigned for the index products
  localparam [31:0] LOG2_STEP = OUT_LOG2_W;
  localparam [31:0] IDX_STEP = OUT_IDX_W;
  localparam [31:0] SLOT_STEP = OUT_SLOTS;
  localparam [31:0] STRIDE_STEP = OUT_STRIDE_W;
  localparam [31:0] BASE_STEP = DBD_AXI_AW - 6;
  localparam [31:0] BEAT_STEP = DBD_AXI_DW;
  wire [OUT_LOG2_W-1:0] bld_log2 = ring_log2[bld_index*LOG2_STEP+:OUT_LOG2_W];
  wire [OUT_IDX_W-1:0] index_mask = ({{(OUT_IDX_W - 1) {1'b0}}, 1'b1} << bld_log2) - 1'b1;
  wire [OUT_IDX_W-1:0] start_seq = ring_prod_next[bld_index*IDX_STEP+:OUT_IDX_W] +
                                   {{(OUT_IDX_W - 1) {1'b0}}, slot_valid[bld_index*SLOT_STEP]};
  wire [OUT_IDX_W-1:0] record_index = start_seq & index_mask;
  wire unused_index_top = record_index[OUT_IDX_W-1];  // at most 2^15 entries

  // burst length: 16 beats, the rest of the record or the 4 KB boundary
  wire [OUT_BEAT_W-1:0] beats_left = bld_total - bld_beat;
  wire [9:0] beats_to_4k = 10'd512 - {1'b0, bld_addr[11:3]};
  reg [OUT_LEN_W-1:0] setup_len;

  always @(*) begin
    setup_len = OUT_BURST_MAX[OUT_LEN_W-1:0];
    if ({3'd0, beats_left} < {5'd0, setup_len}) setup_len = beats_left[OUT_LEN_W-1:0];
    if (beats_to_4k < {5'd0, setup_len}) setup_len = beats_to_4k[OUT_LEN_W-1:0];
  end

  // PAYLOAD WORD FETCH
  // Reads run ahead of the beats into a word queue. A read is issued only while the queue has
  // room for it and for every read in flight, so returning data always has a place. Each burst
  // fetches exactly the words it needs, and the queue is empty again when the burst closes.
  reg [DBD_WORD_W-1:0] wordq_mem[0:OUT_WORDQ_DEPTH-1];
  reg [OUT_WORDQ_AW-1:0] wordq_wr;
  reg [OUT_WORDQ_AW-1:0] wordq_rd;
  reg [OUT_WORDQ_AW:0] wordq_count;
  reg [OUT_WORDQ_AW:0] fetch_inflight;  // granted, data not returned
  reg [OUT_NEED_W-1:0] fetch_need;  // beats of the burst not covered by a granted read
  reg [OUT_BWORD_W-1:0] fetch_word;

  wire [OUT_WORDQ_AW+1:0] fetch_credit = {1'b0, wordq_count} + {1'b0, fetch_inflight};
  wire fetch_room = (fetch_credit < OUT_WORDQ_DEPTH[OUT_WORDQ_AW+1:0]);
  wire fetch_grant = out_rd_req && sch_out_gnt;
  wire wordq_push = sch_out_rvalid;
  wire wordq_have = (wordq_count != {(OUT_WORDQ_AW + 1) {1'b0}});
  wire [OUT_LEN_W-1:0] setup_payload = (bld_beat == {OUT_BEAT_W{1'b0}}) ?
                                       setup_len - OUT_META_BEATS[OUT_LEN_W-1:0] : setup_len;

  assign out_rd_req  = (fetch_need != {OUT_NEED_W{1'b0}}) && fetch_room;
  assign out_rd_word = {{(DBD_CW_WORD_W - OUT_BWORD_W) {1'b0}}, fetch_word};

  // beat data
  reg [DBD_AXI_DW-1:0] meta_beat;
  reg [DBD_AXI_DW-1:0] payload_slice;
  reg [DBD_AXI_DW-1:0] payload_beat;

  always @(*) begin
    case (bld_beat[2:0])
      3'd0: begin
        meta_beat = {
          19'd0,
          bld_meta[OUT_RM_LONG_BIT],
          bld_meta[OUT_RM_CODE_LSB+:DBD_CODE_W],
          bld_meta[OUT_RM_MOD_LSB+:2],
          bld_meta[OUT_RM_MODCOD_LSB+:DBD_MODCOD_W],
          bld_meta[OUT_RM_SLOT_LSB+:DBD_SLOT_W],
          bld_meta[OUT_RM_SFN_LSB+:DBD_SFN_W],
          bld_meta[OUT_RM_CAR_LSB+:DBD_CAR_W],
          meta_vno,
          bld_seq
        };
      end
      3'd1:
      meta_beat = {bld_meta[OUT_RM_ESNO_LSB+:DBD_ESNO_W], bld_meta[OUT_RM_SFTIME_LSB+:DBD_TIME_W]};
      3'd2:
      meta_beat = {
        8'd0, bld_meta[OUT_RM_FREQ_LSB+:DBD_FREQ_W], bld_meta[OUT_RM_TIMING_LSB+:DBD_TIMING_W]
      };
      3'd3: begin
        meta_beat = {
          16'd0,
          bld_meta[OUT_RM_BYTES_LSB+:16],
          4'd0,
          bld_meta[OUT_RM_CLOCKS_LSB+:DBD_DCLK_W],
          bld_meta[OUT_RM_CRC_BIT],
          bld_meta[OUT_RM_SYND_BIT],
          bld_meta[OUT_RM_ITERS_LSB+:DBD_ITER_W]
        };
      end
      default: meta_beat = {DBD_AXI_DW{1'b0}};
    endcase
    payload_slice = wordq_mem[wordq_rd][sub_index*BEAT_STEP+:DBD_AXI_DW];
    for (bit_index = 0; bit_index < DBD_AXI_DW; bit_index = bit_index + 1) begin
      payload_beat[bit_index] = payload_slice[(bit_index&~7)+7-(bit_index&7)];
    end
  end

  wire in_meta = (bld_beat < OUT_META_BEATS[OUT_BEAT_W-1:0]);
  wire beat_ready = (bld_state == OUT_BLD_BEATS) && (in_meta || wordq_have);
  wire beat_closes = beat_ready && (bld_count + 1'b1 == bld_len);
  wire sub_wraps = (bld_sub == OUT_SUB_BEATS[OUT_SUB_W-1:0] - 1'b1);
  wire wordq_pop = beat_ready && !in_meta && (sub_wraps || beat_closes);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wordq_wr       <= {OUT_WORDQ_AW{1'b0}};
      wordq_rd       <= {OUT_WORDQ_AW{1'b0}};
      wordq_count    <= {(OUT_WORDQ_AW + 1) {1'b0}};
      fetch_inflight <= {(OUT_WORDQ_AW + 1) {1'b0}};
      fetch_need     <= {OUT_NEED_W{1'b0}};
      fetch_word     <= {OUT_BWORD_W{1'b0}};
    end else begin
      if (wordq_push) wordq_wr <= wordq_wr + 1'b1;
      if (wordq_pop) wordq_rd <= wordq_rd + 1'b1;
      wordq_count <= wordq_count + {{OUT_WORDQ_AW{1'b0}}, wordq_push} -
                     {{OUT_WORDQ_AW{1'b0}}, wordq_pop};
      fetch_inflight <= fetch_inflight + {{OUT_WORDQ_AW{1'b0}}, fetch_grant} -
                        {{OUT_WORDQ_AW{1'b0}}, wordq_push};
      if ((bld_state == OUT_BLD_SETUP) && !ring_halted[bld_vno[OUT_VNO_IW-1:0]]) begin
        fetch_need <= {{(OUT_NEED_W - OUT_SUB_W) {1'b0}}, bld_sub} +
                      {{(OUT_NEED_W - OUT_LEN_W) {1'b0}}, setup_payload};
        fetch_word <= bld_word;
      end else if (fetch_grant) begin
        fetch_need <= (fetch_need > OUT_SUB_BEATS[OUT_NEED_W-1:0]) ?
                      fetch_need - OUT_SUB_BEATS[OUT_NEED_W-1:0] : {OUT_NEED_W{1'b0}};
        fetch_word <= fetch_word + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wordq_push) wordq_mem[wordq_wr] <= sch_out_rdata;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bld_state   <= OUT_BLD_IDLE;
      writing     <= {DBD_NVNO{1'b0}};
      start_pend  <= {DBD_NVNO{1'b0}};
      pick_next   <= {DBD_VNO_W{1'b0}};
      start_valid <= 1'b0;
      burst_valid <= 1'b0;
      wfifo_push  <= 1'b0;
      awq_push    <= 1'b0;
    end else begin
      start_valid <= 1'b0;
      burst_valid <= 1'b0;
      wfifo_push  <= 1'b0;
      awq_push    <= 1'b0;
      case (bld_state)
        OUT_BLD_IDLE: begin
          if (pick_take) begin
            pick_next <= pick_after;
            bld_state <= pick_start ? OUT_BLD_START1 : OUT_BLD_SETUP;
            if (pick_start) start_pend[pick_vno[OUT_VNO_IW-1:0]] <= 1'b1;
          end
        end
        OUT_BLD_START1: bld_state <= OUT_BLD_START2;
        OUT_BLD_START2: bld_state <= OUT_BLD_START3;
        OUT_BLD_START3: begin
          start_valid                         <= 1'b1;
          start_pend[bld_vno[OUT_VNO_IW-1:0]] <= 1'b0;
          writing[bld_vno[OUT_VNO_IW-1:0]]    <= 1'b1;
          bld_state                           <= OUT_BLD_SETUP;
        end
        OUT_BLD_SETUP: begin
          if (ring_halted[bld_vno[OUT_VNO_IW-1:0]]) begin
            burst_valid                      <= 1'b1;
            writing[bld_vno[OUT_VNO_IW-1:0]] <= 1'b0;
            bld_state                        <= OUT_BLD_IDLE;
          end else begin
            bld_state <= OUT_BLD_BEATS;
          end
        end
        OUT_BLD_BEATS: begin
          if (beat_ready) begin
            wfifo_push <= 1'b1;
            if (beat_closes) bld_state <= OUT_BLD_ADDR;
          end
        end
        OUT_BLD_ADDR: begin
          awq_push    <= 1'b1;
          burst_valid <= 1'b1;
          if (bld_beat == bld_total) writing[bld_vno[OUT_VNO_IW-1:0]] <= 1'b0;
          bld_state <= OUT_BLD_IDLE;
        end
        default:        bld_state <= OUT_BLD_IDLE;
      endcase
    end
  end

  // BUILDER DATA
  always @(posedge clk) begin
    case (bld_state)
      OUT_BLD_IDLE: begin
        if (pick_take) begin
          bld_vno   <= pick_vno;
          bld_page  <= w_page[pick_vno[OUT_VNO_IW-1:0]];
          bld_addr  <= w_addr[pick_vno[OUT_VNO_IW-1:0]];
          bld_beat  <= w_beat[pick_vno[OUT_VNO_IW-1:0]];
          bld_total <= w_total[pick_vno[OUT_VNO_IW-1:0]];
          bld_word  <= w_word[pick_vno[OUT_VNO_IW-1:0]];
          bld_sub   <= w_sub[pick_vno[OUT_VNO_IW-1:0]];
          if (pick_start) start_desc <= q_head[pick_vno[OUT_VNO_IW-1:0]];
        end
      end
      OUT_BLD_START1: begin
        bld_meta   <= store_rdata;
        bld_seq    <= start_seq;
        mul_index  <= record_index[OUT_IDX_W-2:0];
        mul_stride <= ring_stride[bld_index*STRIDE_STEP+:OUT_STRIDE_W];
      end
      OUT_BLD_START3: begin
        bld_addr     <= {ring_base[bld_index*BASE_STEP+:(DBD_AXI_AW-6)], 6'd0} +
                        {{(DBD_AXI_AW - OUT_IDX_W - 13) {1'b0}}, record_offset, 6'd0};
        bld_beat <= {OUT_BEAT_W{1'b0}};
        bld_total <= OUT_META_BEATS[OUT_BEAT_W-1:0] + bld_meta[OUT_RM_BYTES_LSB+3+:OUT_BEAT_W];
        bld_word <= {OUT_BWORD_W{1'b0}};
        bld_sub <= {OUT_SUB_W{1'b0}};
        bld_page <= bld_meta[OUT_RM_PAGE_LSB+:DBD_PAGE_W];
        start_vno <= bld_vno;
        start_crc_ok <= bld_meta[OUT_RM_CRC_BIT];
      end
      OUT_BLD_SETUP: begin
        bld_len <= setup_len;
        bld_count <= {OUT_LEN_W{1'b0}};
        burst_vno <= bld_vno;
        burst_sent <= 1'b0;
        burst_last <= 1'b1;
      end
      OUT_BLD_BEATS: begin
        if (beat_ready) begin
          wfifo_data <= in_meta ? meta_beat : payload_beat;
          wfifo_last <= beat_closes;
          bld_count  <= bld_count + 1'b1;
          bld_beat   <= bld_beat + 1'b1;
          if (!in_meta) begin
            bld_sub <= sub_wraps ? {OUT_SUB_W{1'b0}} : bld_sub + 1'b1;
            if (sub_wraps) bld_word <= bld_word + 1'b1;
          end
        end
        if (beat_closes) begin
          awq_id   <= bld_vno;
          awq_addr <= bld_addr;
          awq_len  <= bld_len[3:0] - 1'b1;
        end
      end
      OUT_BLD_ADDR: begin
        burst_sent <= 1'b1;
        burst_last <= (bld_beat == bld_total);
        w_page[bld_vno[OUT_VNO_IW-1:0]] <= bld_page;
        w_addr[bld_vno[OUT_VNO_IW-1:0]] <= bld_addr + {{(DBD_AXI_AW - OUT_LEN_W - 3) {1'b0}}, bld_len, 3'd0};
        w_beat[bld_vno[OUT_VNO_IW-1:0]] <= bld_beat;
        w_total[bld_vno[OUT_VNO_IW-1:0]] <= bld_total;
        w_word[bld_vno[OUT_VNO_IW-1:0]] <= bld_word;
        w_sub[bld_vno[OUT_VNO_IW-1:0]] <= bld_sub;
      end
      default: ;
    endcase
  end

  // pipelined ring index times stride
  always @(posedge clk) begin
    mul_low  <= {4'd0, mul_index} * {{(OUT_IDX_W - 1) {1'b0}}, mul_stride[3:0]};
    mul_high <= {4'd0, mul_index} * {{(OUT_IDX_W - 1) {1'b0}}, mul_stride[7:4]};
  end

  always @(posedge clk) begin
    out_rd_page <= bld_page;
  end

endmodule
