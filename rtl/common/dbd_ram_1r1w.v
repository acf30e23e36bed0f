// Two-port RAM wrapper, one read and one write port, one clock of read latency.
module dbd_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter AW    = 8,
`ifdef DBD_SRAM_MACROS
    parameter SRAM_MACROS = 1
`else
    parameter SRAM_MACROS = 0
`endif
) (
    input  wire             clk,
    input  wire             ram_re,
    input  wire [   AW-1:0] ram_raddr,
    output wire [WIDTH-1:0] ram_rdata,
    input  wire             ram_we,
    input  wire [   AW-1:0] ram_waddr,
    input  wire [WIDTH-1:0] ram_wdata
);

  // MACRO GEOMETRY
  // A read of the address written in the same clock returns the old word. Arrays over
  // FLOP_MAX_BITS are tiled from two-port macros in width slices and depth banks when
  // SRAM_MACROS is set, which the layout build does by defining DBD_SRAM_MACROS.
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (SRAM_MACROS != 0) && (DEPTH * WIDTH > FLOP_MAX_BITS);
  localparam MACRO_DEPTH = (DEPTH > 256) ? 1024 : (DEPTH > 64) ? 256 : 64;
  localparam MACRO_WIDTH = 32;
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam PAD_W = SLICES * MACRO_WIDTH;
  localparam FULL_AW = MACRO_AW + BANK_W;
  localparam SELECT_BITS = 8;  // read mux bits per select copy
  localparam SELECT_COPIES = PAD_W / SELECT_BITS;

  generate
    if (USE_MACRO) begin : g_macro
      wire [             FULL_AW-1:0] raddr_full;
      wire [             FULL_AW-1:0] waddr_full;
      wire [            MACRO_AW-1:0] raddr_local;
      wire [              BANK_W-1:0] raddr_bank;
      wire [            MACRO_AW-1:0] pending_addr_local;
      wire [              BANK_W-1:0] pending_bank;
      wire [               PAD_W-1:0] pending_wdata_pad;
      wire [               PAD_W-1:0] macro_rdata_pad;
      wire [         BANKS*PAD_W-1:0] bank_rdata;  // banks side by side
      wire                            read_hits_pending;

      reg                             pending_we;  // write held for the next clock
      reg  [             FULL_AW-1:0] pending_addr;
      reg  [               WIDTH-1:0] pending_wdata;
      reg  [SELECT_COPIES*BANK_W-1:0] read_bank;  // bank of the last read
      reg  [       SELECT_COPIES-1:0] read_bypass;  // last read came from the pending write
      reg  [               PAD_W-1:0] bypass_word;
      wire [               PAD_W-1:0] read_word_pad;

      // ADDRESS PADDING
      if (AW >= FULL_AW) begin : g_addr_cut
        assign raddr_full = ram_raddr[FULL_AW-1:0];
        assign waddr_full = ram_waddr[FULL_AW-1:0];
      end else begin : g_addr_pad
        assign raddr_full = {{(FULL_AW - AW) {1'b0}}, ram_raddr};
        assign waddr_full = {{(FULL_AW - AW) {1'b0}}, ram_waddr};
      end
      assign raddr_local        = raddr_full[MACRO_AW-1:0];
      assign raddr_bank         = (BANKS > 1) ? raddr_full[FULL_AW-1:MACRO_AW] : {BANK_W{1'b0}};
      assign pending_addr_local = pending_addr[MACRO_AW-1:0];
      assign pending_bank       = (BANKS > 1) ? pending_addr[FULL_AW-1:MACRO_AW] : {BANK_W{1'b0}};

      // WRITE BUFFER
      // The macro gives undefined read data when both ports hit one address. Every write is
      // therefore held for one clock and the macro written from this register, and a read of
      // the held address takes the held word instead, which keeps the old-word rule.
      // pending_we has no reset because the wrapper has none, and a stray write in the first
      // clock only lands on contents that are undefined until written.
      always @(posedge clk) begin
        pending_we <= ram_we;
        if (ram_we) begin
          pending_addr  <= waddr_full;
          pending_wdata <= ram_wdata;
        end
      end

      if (PAD_W > WIDTH) begin : g_data_pad
        assign pending_wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, pending_wdata};
      end else begin : g_data_full
        assign pending_wdata_pad = pending_wdata;
      end

      assign read_hits_pending = pending_we && (pending_addr == raddr_full);

      // MACRO ARRAY
      genvar bank;
      genvar slice;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_re = ram_re & (raddr_bank == bank);
        wire bank_we = pending_we & (pending_bank == bank);

        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          wire [MACRO_WIDTH-1:0] slice_wdata = pending_wdata_pad[slice*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] slice_rdata;
          wire [MACRO_WIDTH-1:0] slice_unused;

          if (MACRO_DEPTH == 64) begin : g_64x32
            RM_IHPSG13_2P_64x32_c2 u_sram (
                .A_CLK (clk),
                .A_MEN (bank_re),
                .A_WEN (1'b0),
                .A_REN (1'b1),
                .A_ADDR(raddr_local),
                .A_DIN ({MACRO_WIDTH{1'b0}}),
                .A_DLY (1'b1),
                .A_DOUT(slice_rdata),
                .B_CLK (clk),
                .B_MEN (bank_we),
                .B_WEN (1'b1),
                .B_REN (1'b0),
                .B_ADDR(pending_addr_local),
                .B_DIN (slice_wdata),
                .B_DLY (1'b1),
                .B_DOUT(slice_unused)
            );
          end else if (MACRO_DEPTH == 256) begin : g_256x32
            RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (bank_re),
                .A_WEN      (1'b0),
                .A_REN      (1'b1),
                .A_ADDR     (raddr_local),
                .A_DIN      ({MACRO_WIDTH{1'b0}}),
                .A_DLY      (1'b1),
                .A_DOUT     (slice_rdata),
                .A_BM       ({MACRO_WIDTH{1'b0}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_AW{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (bank_we),
                .B_WEN      (1'b1),
                .B_REN      (1'b0),
                .B_ADDR     (pending_addr_local),
                .B_DIN      (slice_wdata),
                .B_DLY      (1'b1),
                .B_DOUT     (slice_unused),
                .B_BM       ({MACRO_WIDTH{1'b1}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_AW{1'b0}}),
                .B_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .B_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end else begin : g_1024x32
            RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (bank_re),
                .A_WEN      (1'b0),
                .A_REN      (1'b1),
                .A_ADDR     (raddr_local),
                .A_DIN      ({MACRO_WIDTH{1'b0}}),
                .A_DLY      (1'b1),
                .A_DOUT     (slice_rdata),
                .A_BM       ({MACRO_WIDTH{1'b0}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_AW{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (bank_we),
                .B_WEN      (1'b1),
                .B_REN      (1'b0),
                .B_ADDR     (pending_addr_local),
                .B_DIN      (slice_wdata),
                .B_DLY      (1'b1),
                .B_DOUT     (slice_unused),
                .B_BM       ({MACRO_WIDTH{1'b1}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_AW{1'b0}}),
                .B_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .B_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end

          assign bank_rdata[bank*PAD_W+slice*MACRO_WIDTH+:MACRO_WIDTH] = slice_rdata;
        end
      end

      // READ MUX AND BYPASS
      always @(posedge clk) begin
        if (ram_re && read_hits_pending) begin
          bypass_word <= {{(PAD_W - WIDTH) {1'b0}}, pending_wdata};
        end
      end

      // The bank and bypass selects are kept once per byte of the read word, each copy in its own
      // always block, because Yosys merges copies written from one block even under keep and a
      // single flop would drive every bit of the read mux.
      genvar copy;
      for (copy = 0; copy < SELECT_COPIES; copy = copy + 1) begin : g_select
        localparam LSB = copy * SELECT_BITS;
        wire [BANK_W-1:0] group_bank = read_bank[copy*BANK_W+:BANK_W];

        (* keep *)
        always @(posedge clk) begin
          if (ram_re) begin
            read_bank[copy*BANK_W+:BANK_W] <= raddr_bank;
            read_bypass[copy] <= read_hits_pending;
          end
        end

        assign macro_rdata_pad[LSB+:SELECT_BITS] = bank_rdata[group_bank*PAD_W+LSB+:SELECT_BITS];
        assign read_word_pad[LSB+:SELECT_BITS] = read_bypass[copy]
            ? bypass_word[LSB+:SELECT_BITS]
            : macro_rdata_pad[LSB+:SELECT_BITS];
      end

      assign ram_rdata = read_word_pad[WIDTH-1:0];

    end else begin : g_flop
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] read_word;

      always @(posedge clk) begin
        if (ram_we) begin
          ram_mem[ram_waddr] <= ram_wdata;
        end
      end

      always @(posedge clk) begin
        if (ram_re) begin
          read_word <= ram_mem[ram_raddr];
        end
      end

      assign ram_rdata = read_word;
    end
  endgenerate

endmodule
