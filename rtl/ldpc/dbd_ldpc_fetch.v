// Matrix RAM prefetch of the edges of the code being decoded, pass after pass.
module dbd_ldpc_fetch (
    clk,
    rst_n,
    dec_start,
    dec_stop,
    dec_base,
    dec_layers,
    fe_re,
    fe_addr,
    fe_gnt,
    fe_rdata,
    hd_valid,
    hd_col,
    hd_shift,
    hd_off,
    hd_eol,
    hd_last,
    hd_pop
);

  `include "dbd_defs.vh"
  `include "dbd_ldpc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire dec_start;
  input wire dec_stop;
  input wire [DBD_MTX_AW-1:0] dec_base;
  input wire [DBD_LAYERS_W-1:0] dec_layers;
  // matrix RAM port
  output wire fe_re;
  output wire [DBD_MTX_AW-1:0] fe_addr;
  input wire fe_gnt;
  input wire [DBD_MTX_W-1:0] fe_rdata;
  // head entry
  output wire hd_valid;
  output wire [LDPC_COL_W-1:0] hd_col;
  output wire [LDPC_SHIFT_W-1:0] hd_shift;
  output wire [LDPC_OFF_W-1:0] hd_off;
  output wire hd_eol;
  output wire hd_last;
  input wire hd_pop;

  localparam ENTRY_W = LDPC_COL_W + LDPC_SHIFT_W + LDPC_OFF_W + 2;
  localparam CNT_W = LDPC_FETCH_AW + 1;

  // QUEUE
  reg [ENTRY_W-1:0] queue[0:LDPC_FETCH_DEPTH-1];
  reg [LDPC_FETCH_AW-1:0] q_rd;
  reg [LDPC_FETCH_AW-1:0] q_wr;
  reg [CNT_W-1:0] q_count;

  // FETCH STATE
  reg active;
  reg [DBD_MTX_AW-1:0] addr;
  reg inflight;
  reg squash;
  reg [LDPC_POS_W-1:0] f_pos;
  reg [DBD_LAYERS_W-1:0] f_layer;
  reg pos_full;  // f_pos is the last edge position
  reg layer_final;  // f_layer is the last layer
  reg end_known;
  reg [DBD_MTX_AW-1:0] end_addr;
  reg [DBD_MTX_AW-1:0] inflight_addr;

  wire [CNT_W-1:0] room_used = q_count + {{(CNT_W - 1) {1'b0}}, inflight} - {{(CNT_W - 1) {1'b0}}, hd_pop};

  assign fe_re   = active & (room_used < LDPC_FETCH_DEPTH[CNT_W-1:0]);
  assign fe_addr = addr;

  // RETURNED ENTRY
  // A layer also ends after LDPC_MAX_DEG edges, so a matrix without end marks cannot stall
  // the decoder. The matrix macro's read data arrives late in the clock, so every fetch
  // register has its next value built for both values of the end mark from registers alone,
  // and the end mark only selects between them ahead of the flop.
  wire ret_valid = inflight & ~squash;
  wire [LDPC_COL_W-1:0] ret_col = fe_rdata[DBD_MTX_COL_LSB+:LDPC_COL_W];
  wire [LDPC_SHIFT_W-1:0] ret_shift = fe_rdata[DBD_MTX_SHIFT_LSB+:LDPC_SHIFT_W];
  wire [LDPC_OFF_W-1:0] ret_off = fe_rdata[LDPC_MTX_OFF_LSB+:LDPC_OFF_W];
  wire ret_mark = fe_rdata[DBD_MTX_EOL_BIT];
  wire ret_eol = ret_mark | pos_full;
  wire ret_last = ret_mark ? layer_final : pos_full & layer_final;
  wire granted = fe_re & fe_gnt;

  // The end of the code is learned at the first wrap, which costs one squashed read. Later
  // passes wrap without a bubble.
  wire run = ~dec_start & ~dec_stop;
  wire wrap_mark = run & ret_valid & layer_final & ~end_known;  // wrap if the entry ends a layer
  wire wrap_full = wrap_mark & pos_full;  // wrap without the end mark

  // LOOK-AHEAD COMPARES
  // dec_layers is loaded in the dispatch clock, so the layer compare is refreshed in every clock
  // without a returned entry. The first entry returns two clocks after dec_start.
  wire [DBD_LAYERS_W-1:0] layers_minus1 = dec_layers - 1'b1;
  wire [DBD_LAYERS_W-1:0] layers_minus2 = dec_layers - {{(DBD_LAYERS_W - 2) {1'b0}}, 2'd2};
  wire [  LDPC_POS_W-1:0] pos_minus2 = LDPC_MAX_DEG[LDPC_POS_W-1:0] - {{(LDPC_POS_W - 2) {1'b0}}, 2'd2};
  wire single_layer = (layers_minus1 == {DBD_LAYERS_W{1'b0}});
  wire layer_at_minus1 = (f_layer == layers_minus1);
  wire layer_at_minus2 = (f_layer == layers_minus2);
  wire pos_at_minus2 = (f_pos == pos_minus2);

  // NEXT ADDRESS
  wire [DBD_MTX_AW-1:0] addr_step = (end_known && addr == end_addr) ? dec_base : addr + 1'b1;
  reg [DBD_MTX_AW-1:0] addr_hold;
  reg [DBD_MTX_AW-1:0] addr_mark;
  reg [DBD_MTX_AW-1:0] addr_plain;

  always @(*) begin
    if (dec_start) begin
      addr_hold = dec_base;
    end else if (run && granted) begin
      addr_hold = addr_step;
    end else begin
      addr_hold = addr;
    end
    addr_mark  = wrap_mark ? dec_base : addr_hold;
    addr_plain = wrap_full ? dec_base : addr_hold;
  end

  // NEXT POSITION AND LAYER
  wire entry = run & ret_valid;
  wire [LDPC_POS_W-1:0] pos_inc = f_pos + 1'b1;
  wire [DBD_LAYERS_W-1:0] layer_next = layer_final ? {DBD_LAYERS_W{1'b0}} : f_layer + 1'b1;
  reg [LDPC_POS_W-1:0] pos_mark;
  reg [LDPC_POS_W-1:0] pos_plain;
  reg [DBD_LAYERS_W-1:0] layer_mark;
  reg [DBD_LAYERS_W-1:0] layer_plain;
  reg pos_full_mark;
  reg pos_full_plain;
  reg layer_final_mark;
  reg layer_final_plain;

  always @(*) begin
    pos_mark          = f_pos;
    pos_plain         = f_pos;
    layer_mark        = f_layer;
    layer_plain       = f_layer;
    pos_full_mark     = pos_full;
    pos_full_plain    = pos_full;
    layer_final_mark  = layer_at_minus1;
    layer_final_plain = layer_at_minus1;
    if (dec_start) begin
      pos_mark          = {LDPC_POS_W{1'b0}};
      pos_plain         = {LDPC_POS_W{1'b0}};
      layer_mark        = {DBD_LAYERS_W{1'b0}};
      layer_plain       = {DBD_LAYERS_W{1'b0}};
      pos_full_mark     = 1'b0;
      pos_full_plain    = 1'b0;
      layer_final_mark  = 1'b0;
      layer_final_plain = 1'b0;
    end else if (entry) begin
      pos_mark         = {LDPC_POS_W{1'b0}};
      layer_mark       = layer_next;
      pos_full_mark    = 1'b0;
      layer_final_mark = layer_final ? single_layer : layer_at_minus2;
      if (pos_full) begin
        pos_plain         = {LDPC_POS_W{1'b0}};
        layer_plain       = layer_next;
        pos_full_plain    = 1'b0;
        layer_final_plain = layer_final ? single_layer : layer_at_minus2;
      end else begin
        pos_plain      = pos_inc;
        pos_full_plain = pos_at_minus2;
      end
    end
  end

  // FETCH STATE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active        <= 1'b0;
      inflight      <= 1'b0;
      inflight_addr <= {DBD_MTX_AW{1'b0}};
    end else if (dec_start) begin
      active   <= 1'b1;
      inflight <= 1'b0;
    end else if (dec_stop) begin
      active   <= 1'b0;
      inflight <= 1'b0;
    end else begin
      inflight      <= granted;
      inflight_addr <= addr;
    end
  end

  // The end address follows the address in flight until the end is known, and then holds.
  // Only the first wrap loads it, so it no longer waits for the end mark.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_addr <= {DBD_MTX_AW{1'b0}};
    end else if (run && !end_known) begin
      end_addr <= inflight_addr;
    end
  end

  // END MARK SELECT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr        <= {DBD_MTX_AW{1'b0}};
      squash      <= 1'b0;
      end_known   <= 1'b0;
      f_pos       <= {LDPC_POS_W{1'b0}};
      f_layer     <= {DBD_LAYERS_W{1'b0}};
      pos_full    <= 1'b0;
      layer_final <= 1'b0;
    end else if (ret_mark) begin
      addr        <= addr_mark;
      squash      <= wrap_mark & granted;
      end_known   <= ~dec_start & (end_known | wrap_mark);
      f_pos       <= pos_mark;
      f_layer     <= layer_mark;
      pos_full    <= pos_full_mark;
      layer_final <= layer_final_mark;
    end else begin
      addr        <= addr_plain;
      squash      <= wrap_full & granted;
      end_known   <= ~dec_start & (end_known | wrap_full);
      f_pos       <= pos_plain;
      f_layer     <= layer_plain;
      pos_full    <= pos_full_plain;
      layer_final <= layer_final_plain;
    end
  end

  // QUEUE UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_rd    <= {LDPC_FETCH_AW{1'b0}};
      q_wr    <= {LDPC_FETCH_AW{1'b0}};
      q_count <= {CNT_W{1'b0}};
    end else if (dec_start || dec_stop) begin
      q_rd    <= {LDPC_FETCH_AW{1'b0}};
      q_wr    <= {LDPC_FETCH_AW{1'b0}};
      q_count <= {CNT_W{1'b0}};
    end else begin
      if (ret_valid) begin
        q_wr <= q_wr + 1'b1;
      end
      if (hd_pop) begin
        q_rd <= q_rd + 1'b1;
      end
      q_count <= q_count + {{(CNT_W - 1) {1'b0}}, ret_valid} - {{(CNT_W - 1) {1'b0}}, hd_pop};
    end
  end

  always @(posedge clk) begin
    if (ret_valid) begin
      queue[q_wr] <= {ret_last, ret_eol, ret_off, ret_shift, ret_col};
    end
  end

  wire [ENTRY_W-1:0] head = queue[q_rd];

  assign hd_valid = (q_count != {CNT_W{1'b0}});
  assign hd_col   = head[0+:LDPC_COL_W];
  assign hd_shift = head[LDPC_COL_W+:LDPC_SHIFT_W];
  assign hd_off   = head[LDPC_COL_W+LDPC_SHIFT_W+:LDPC_OFF_W];
  assign hd_eol   = head[LDPC_COL_W+LDPC_SHIFT_W+LDPC_OFF_W];
  assign hd_last  = head[LDPC_COL_W+LDPC_SHIFT_W+LDPC_OFF_W+1];

endmodule
