// Demapper input, segment staging, LLR word writes and burst ends.
module dbd_dmp_stage (
    clk,
    rst_n,
    trk_seg_valid,
    trk_seg_car,
    trk_seg_first,
    trk_seg_last,
    trk_seg_i,
    trk_seg_q,
    trk_seg_mc,
    trk_seg_scale,
    dmp_seg_ready,
    trk_bend_valid,
    trk_bend_car,
    trk_bend_code,
    trk_bend_esno,
    sch_adm_valid,
    sch_adm_car,
    sch_adm_grant,
    sch_adm_desc,
    dmp_wr_req,
    sch_dmp_gnt,
    dmp_wr_desc,
    dmp_wr_word,
    dmp_wr_data,
    dmp_end_valid,
    dmp_end_desc,
    dmp_end_code,
    dmp_end_esno,
    in_valid,
    in_i,
    in_q,
    in_mod,
    in_ring,
    in_scale,
    in_tag,
    demap_valid,
    demap_llr,
    demap_tag
);

  `include "dbd_defs.vh"
  `include "dbd_dmp_defs.vh"

  localparam TAG_W = 1 + DMP_LANE_W + 1;
  localparam QUEUE_DEPTH = DMP_QDEPTH;
  localparam QUEUE_PTR_W = 3;
  localparam QUEUE_FILL_W = 3;
  localparam [QUEUE_PTR_W-1:0] QUEUE_LAST = QUEUE_DEPTH - 1;
  localparam [QUEUE_FILL_W-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam LANE_BIT_W = DMP_LANE_W + 3;
  localparam [LANE_BIT_W-1:0] LANE_BITS = DBD_LLR_W;

  input wire clk;
  input wire rst_n;
  input wire trk_seg_valid;
  input wire [DBD_CAR_W-1:0] trk_seg_car;
  input wire trk_seg_first;
  input wire trk_seg_last;
  input wire [DBD_SAMP_W-1:0] trk_seg_i;
  input wire [DBD_SAMP_W-1:0] trk_seg_q;
  input wire [DBD_MC_W-1:0] trk_seg_mc;
  input wire [DBD_SCALE_W-1:0] trk_seg_scale;
  output reg dmp_seg_ready;
  input wire trk_bend_valid;
  input wire [DBD_CAR_W-1:0] trk_bend_car;
  input wire [DBD_END_W-1:0] trk_bend_code;
  input wire [DBD_ESNO_W-1:0] trk_bend_esno;
  input wire sch_adm_valid;
  input wire [DBD_CAR_W-1:0] sch_adm_car;
  input wire sch_adm_grant;
  input wire [DBD_DESC_W-1:0] sch_adm_desc;
  output wire dmp_wr_req;
  input wire sch_dmp_gnt;
  output wire [DBD_DESC_W-1:0] dmp_wr_desc;
  output wire [DBD_CW_WORD_W-1:0] dmp_wr_word;
  output wire [DBD_WORD_W-1:0] dmp_wr_data;
  output reg dmp_end_valid;
  output reg [DBD_DESC_W-1:0] dmp_end_desc;
  output reg [DBD_END_W-1:0] dmp_end_code;
  output reg [DBD_ESNO_W-1:0] dmp_end_esno;
  output reg in_valid;
  output reg [DBD_SAMP_W-1:0] in_i;
  output reg [DBD_SAMP_W-1:0] in_q;
  output reg [1:0] in_mod;
  output reg [7:0] in_ring;
  output reg [DBD_SCALE_W-1:0] in_scale;
  output reg [TAG_W-1:0] in_tag;
  input wire demap_valid;
  input wire [DMP_MAXBITS*DBD_LLR_W-1:0] demap_llr;
  input wire [TAG_W-1:0] demap_tag;

  integer c;
  integer b;

  // DESCRIPTOR QUEUES
  reg [DBD_DESC_W-1:0] queue_desc[0:DBD_NCAR-1][0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] queue_head[0:DBD_NCAR-1];
  reg [QUEUE_PTR_W-1:0] queue_tail[0:DBD_NCAR-1];
  reg [QUEUE_FILL_W-1:0] queue_fill[0:DBD_NCAR-1];

  wire bend_pop = trk_bend_valid && ((trk_bend_code == DBD_END_DONE) || (trk_bend_code == DBD_END_ABORT));
  wire adm_push = sch_adm_valid && sch_adm_grant;

  function [QUEUE_PTR_W-1:0] queue_next;
    input [QUEUE_PTR_W-1:0] slot;
    begin
      queue_next = (slot == QUEUE_LAST) ? {QUEUE_PTR_W{1'b0}} : slot + 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    if (adm_push) begin
      queue_desc[sch_adm_car][queue_tail[sch_adm_car]] <= sch_adm_desc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        queue_head[c] <= {QUEUE_PTR_W{1'b0}};
        queue_tail[c] <= {QUEUE_PTR_W{1'b0}};
        queue_fill[c] <= {QUEUE_FILL_W{1'b0}};
      end
    end else begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        if (bend_pop && (trk_bend_car == c[DBD_CAR_W-1:0])) begin
          queue_head[c] <= queue_next(queue_head[c]);
        end
        if (adm_push && (sch_adm_car == c[DBD_CAR_W-1:0])) begin
          queue_tail[c] <= queue_next(queue_tail[c]);
        end
        case ({
          adm_push && (sch_adm_car == c[DBD_CAR_W-1:0]),
          bend_pop && (trk_bend_car == c[DBD_CAR_W-1:0])
        })
          2'b10:   queue_fill[c] <= queue_fill[c] + 1'b1;
          2'b01:   queue_fill[c] <= queue_fill[c] - 1'b1;
          default: queue_fill[c] <= queue_fill[c];
        endcase
      end
    end
  end

  // STAGING BUFFERS
  reg [1:0] buf_state[0:DMP_NBUF-1];
  reg buf_drop[0:DMP_NBUF-1];
  reg [DBD_CAR_W-1:0] buf_car[0:DMP_NBUF-1];
  reg [DBD_DESC_W-1:0] buf_desc[0:DMP_NBUF-1];
  reg [DBD_CW_WORD_W-1:0] buf_word[0:DMP_NBUF-1];  // next word, segment number first
  reg [DBD_CW_WORD_W-1:0] buf_stride[0:DMP_NBUF-1];  // N / (64 m)
  reg [2:0] buf_words[0:DMP_NBUF-1];
  reg [DBD_WORD_W-1:0] stage[0:DMP_NBUF*DMP_MAXBITS-1];

  reg fill_turn;
  reg write_turn;
  reg [DMP_LANE_W-1:0] lane;
  reg [DMP_SEG_W-1:0] seg_count[0:DBD_NCAR-1];

  wire [1:0] seg_mod = trk_seg_mc[DBD_MC_MOD_LSB+:2];
  wire seg_long = trk_seg_mc[DBD_MC_LONG_BIT];
  reg [DBD_CW_WORD_W-1:0] stride;
  reg [2:0] words;

  always @(*) begin
    case (seg_mod)
      DBD_MOD_QPSK: begin
        stride = seg_long ? 7'd48 : 7'd12;
        words  = 3'd2;
      end
      DBD_MOD_8PSK: begin
        stride = seg_long ? 7'd32 : 7'd8;
        words  = 3'd3;
      end
      default: begin
        stride = seg_long ? 7'd24 : 7'd6;
        words  = 3'd4;
      end
    endcase
  end

  wire claim = trk_seg_valid && trk_seg_first;
  wire [DBD_CAR_W-1:0] bend_car = trk_bend_car;
  wire bend_abort = trk_bend_valid && (trk_bend_code == DBD_END_ABORT);

  // DEMAPPER INPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= trk_seg_valid;
    end
  end

  always @(posedge clk) begin
    in_i <= trk_seg_i;
    in_q <= trk_seg_q;
    in_mod <= (seg_mod == 2'd3) ? DBD_MOD_16APSK : seg_mod;
    in_ring <= trk_seg_mc[DBD_MC_RING_LSB+:8];
    in_scale <= trk_seg_scale;
    in_tag <= {claim ? fill_turn : !fill_turn, claim ? {DMP_LANE_W{1'b0}} : lane, trk_seg_last};
  end

  wire demap_buf = demap_tag[TAG_W-1];
  wire [DMP_LANE_W-1:0] demap_lane = demap_tag[1+:DMP_LANE_W];
  wire demap_last = demap_tag[0];
  wire [LANE_BIT_W-1:0] demap_bit = {3'd0, demap_lane} * LANE_BITS;

  always @(posedge clk) begin
    if (demap_valid) begin
      for (b = 0; b < DMP_MAXBITS; b = b + 1) begin
        stage[{demap_buf, b[1:0]}][demap_bit+:DBD_LLR_W] <= demap_llr[b*DBD_LLR_W+:DBD_LLR_W];
      end
    end
  end

  // WRITER
  reg [2:0] word_index;
  reg [DMP_MAXBITS-1:0] word_select;  // one-hot copy of word_index for the data mux
  reg [DBD_WORD_W-1:0] write_data;
  reg request_held;
  wire writer_full = (buf_state[write_turn] == DMP_BUF_FULL);
  wire writer_drop = buf_drop[write_turn];

  assign dmp_wr_req  = writer_full && (!writer_drop || request_held);
  assign dmp_wr_desc = buf_desc[write_turn];
  assign dmp_wr_word = buf_word[write_turn];
  assign dmp_wr_data = write_data;

  always @(*) begin
    write_data = {DBD_WORD_W{1'b0}};
    for (b = 0; b < DMP_MAXBITS; b = b + 1) begin
      write_data = write_data | ({DBD_WORD_W{word_select[b]}} & stage[{write_turn, b[1:0]}]);
    end
  end

  wire word_done = dmp_wr_req && sch_dmp_gnt;
  wire buffer_done = writer_full && ((writer_drop && !request_held) ||
      (word_done && (writer_drop || (word_index == buf_words[write_turn] - 1'b1))));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_index   <= 3'd0;
      word_select  <= {{(DMP_MAXBITS - 1) {1'b0}}, 1'b1};
      request_held <= 1'b0;
      write_turn   <= 1'b0;
    end else begin
      request_held <= dmp_wr_req && !sch_dmp_gnt;
      if (buffer_done) begin
        word_index  <= 3'd0;
        word_select <= {{(DMP_MAXBITS - 1) {1'b0}}, 1'b1};
        write_turn  <= !write_turn;
      end else if (word_done) begin
        word_index  <= word_index + 1'b1;
        word_select <= {word_select[DMP_MAXBITS-2:0], word_select[DMP_MAXBITS-1]};
      end
    end
  end

  // BUFFER STATE
  integer u;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_turn <= 1'b0;
      lane <= {DMP_LANE_W{1'b0}};
      dmp_seg_ready <= 1'b0;
      for (u = 0; u < DMP_NBUF; u = u + 1) begin
        buf_state[u] <= DMP_BUF_FREE;
        buf_drop[u]  <= 1'b0;
      end
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        seg_count[c] <= {DMP_SEG_W{1'b0}};
      end
    end else begin
      dmp_seg_ready <= (buf_state[fill_turn] == DMP_BUF_FREE) && !claim;
      if (trk_seg_valid) begin
        lane <= claim ? 6'd1 : lane + 1'b1;
      end
      if (claim) begin
        fill_turn <= !fill_turn;
        seg_count[trk_seg_car] <= seg_count[trk_seg_car] + 1'b1;
      end
      if (trk_bend_valid) begin
        seg_count[bend_car] <= {DMP_SEG_W{1'b0}};
      end
      for (u = 0; u < DMP_NBUF; u = u + 1) begin
        if (claim && (fill_turn == u[0])) begin
          buf_state[u] <= DMP_BUF_FILL;
          buf_drop[u]  <= 1'b0;
        end else if (demap_valid && demap_last && (demap_buf == u[0])) begin
          buf_state[u] <= DMP_BUF_FULL;
        end else if (buffer_done && (write_turn == u[0])) begin
          buf_state[u] <= DMP_BUF_FREE;
        end
        if (bend_abort && (buf_state[u] != DMP_BUF_FREE) && (buf_car[u] == bend_car) &&
            (buf_desc[u] == queue_desc[bend_car][queue_head[bend_car]])) begin
          buf_drop[u] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (claim) begin
      buf_car[fill_turn] <= trk_seg_car;
      buf_desc[fill_turn] <= queue_desc[trk_seg_car][queue_head[trk_seg_car]];
      buf_stride[fill_turn] <= stride;
      buf_words[fill_turn] <= words;
    end
  end

  // Each granted word moves its buffer's address on by the stride, so no product is formed.
  always @(posedge clk) begin
    for (u = 0; u < DMP_NBUF; u = u + 1) begin
      if (claim && (fill_turn == u[0])) begin
        buf_word[u] <= {{(DBD_CW_WORD_W - DMP_SEG_W) {1'b0}}, seg_count[trk_seg_car]};
      end else if (word_done && (write_turn == u[0])) begin
        buf_word[u] <= buf_word[u] + buf_stride[u];
      end
    end
  end

  // BURST ENDS
  // Each carrier holds its ends in order, because a burst can end (ABORT before any segment, for
  // example) while the previous burst's last words still wait for the port.
  reg [DBD_DESC_W-1:0] end_desc[0:DBD_NCAR-1][0:QUEUE_DEPTH-1];
  reg [DBD_END_W-1:0] end_code[0:DBD_NCAR-1][0:QUEUE_DEPTH-1];
  reg [DBD_ESNO_W-1:0] end_esno[0:DBD_NCAR-1][0:QUEUE_DEPTH-1];
  reg [DMP_NBUF-1:0] end_wait[0:DBD_NCAR-1][0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] end_head[0:DBD_NCAR-1];
  reg [QUEUE_PTR_W-1:0] end_tail[0:DBD_NCAR-1];
  reg [QUEUE_FILL_W-1:0] end_fill[0:DBD_NCAR-1];
  reg [DMP_NBUF-1:0] busy_for_bend;
  reg [DMP_NBUF-1:0] freed;
  reg end_any;
  reg [DBD_CAR_W-1:0] end_pick;
  reg [DBD_NCAR-1:0] end_pending;
  integer e;

  always @(*) begin
    for (u = 0; u < DMP_NBUF; u = u + 1) begin
      busy_for_bend[u] = (buf_state[u] != DMP_BUF_FREE) && (buf_car[u] == bend_car);
      freed[u] = buffer_done && (write_turn == u[0]);
    end
    end_any  = 1'b0;
    end_pick = {DBD_CAR_W{1'b0}};
    for (c = DBD_NCAR - 1; c >= 0; c = c - 1) begin
      end_pending[c] = (end_fill[c] == QUEUE_FULL);
      if ((end_fill[c] != {QUEUE_FILL_W{1'b0}}) && (end_wait[c][end_head[c]] == {DMP_NBUF{1'b0}})) begin
        end_any  = 1'b1;
        end_pick = c[DBD_CAR_W-1:0];
      end
    end
  end

  wire [QUEUE_PTR_W-1:0] end_slot = end_tail[bend_car];

  always @(posedge clk) begin
    if (bend_pop) begin
      end_desc[bend_car][end_slot] <= queue_desc[bend_car][queue_head[bend_car]];
      end_code[bend_car][end_slot] <= trk_bend_code;
      end_esno[bend_car][end_slot] <= trk_bend_esno;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        end_head[c] <= {QUEUE_PTR_W{1'b0}};
        end_tail[c] <= {QUEUE_PTR_W{1'b0}};
        end_fill[c] <= {QUEUE_FILL_W{1'b0}};
        for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin
          end_wait[c][e] <= {DMP_NBUF{1'b0}};
        end
      end
      dmp_end_valid <= 1'b0;
      dmp_end_desc  <= {DBD_DESC_W{1'b0}};
      dmp_end_code  <= DBD_END_DONE;
      dmp_end_esno  <= {DBD_ESNO_W{1'b0}};
    end else begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        for (e = 0; e < QUEUE_DEPTH; e = e + 1) begin
          if (bend_pop && (bend_car == c[DBD_CAR_W-1:0]) && (end_slot == e[QUEUE_PTR_W-1:0])) begin
            end_wait[c][e] <= busy_for_bend & ~freed;
          end else begin
            end_wait[c][e] <= end_wait[c][e] & ~freed;
          end
        end
        case ({
          bend_pop && (bend_car == c[DBD_CAR_W-1:0]), end_any && (end_pick == c[DBD_CAR_W-1:0])
        })
          2'b10:   end_fill[c] <= end_fill[c] + 1'b1;
          2'b01:   end_fill[c] <= end_fill[c] - 1'b1;
          default: end_fill[c] <= end_fill[c];
        endcase
        if (end_any && (end_pick == c[DBD_CAR_W-1:0])) begin
          end_head[c] <= queue_next(end_head[c]);
        end
        if (bend_pop && (bend_car == c[DBD_CAR_W-1:0])) begin
          end_tail[c] <= queue_next(end_tail[c]);
        end
      end
      dmp_end_valid <= end_any;
      dmp_end_desc  <= end_desc[end_pick][end_head[end_pick]];
      dmp_end_code  <= end_code[end_pick][end_head[end_pick]];
      dmp_end_esno  <= end_esno[end_pick][end_head[end_pick]];
    end
  end

endmodule
