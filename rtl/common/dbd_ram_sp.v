// Single-port RAM wrapper with one clock of read latency, on flops or SG13G2 SRAM macros.
module dbd_ram_sp #(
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
    input  wire             ram_en,
    input  wire             ram_we,
    input  wire [   AW-1:0] ram_addr,
    input  wire [WIDTH-1:0] ram_wdata,
    output wire [WIDTH-1:0] ram_rdata
);

  // MACRO GEOMETRY
  // Arrays over FLOP_MAX_BITS are tiled from single-port macros in width slices and depth
  // banks when SRAM_MACROS is set, which the layout build does by defining DBD_SRAM_MACROS.
  // A read word holds through later writes and idle clocks, as the macro output latch does.
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (SRAM_MACROS != 0) && (DEPTH * WIDTH > FLOP_MAX_BITS);
  localparam MACRO_DEPTH = (DEPTH > 4096) ? 8192 : ((DEPTH > 2048) || (WIDTH <= 16)) ? 4096 : 2048;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 8192) ? 32 : (MACRO_DEPTH == 4096) ? 16 : 64;
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam PAD_W = SLICES * MACRO_WIDTH;
  localparam FULL_AW = MACRO_AW + BANK_W;

  generate
    if (USE_MACRO) begin : g_macro
      wire [ FULL_AW-1:0] addr_full;
      wire [MACRO_AW-1:0] addr_local;
      wire [  BANK_W-1:0] addr_bank;
      wire [   PAD_W-1:0] wdata_pad;
      wire [PAD_W-1:0] rdata_pad;
      wire [BANKS*PAD_W-1:0] bank_rdata;  // banks side by side
      reg  [  BANK_W-1:0] read_bank;  // bank of the last read

      // ADDRESS AND DATA PADDING
      if (AW >= FULL_AW) begin : g_addr_cut
        assign addr_full = ram_addr[FULL_AW-1:0];
      end else begin : g_addr_pad
        assign addr_full = {{(FULL_AW - AW) {1'b0}}, ram_addr};
      end
      assign addr_local = addr_full[MACRO_AW-1:0];
      assign addr_bank  = (BANKS > 1) ? addr_full[FULL_AW-1:MACRO_AW] : {BANK_W{1'b0}};

      if (PAD_W > WIDTH) begin : g_data_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, ram_wdata};
      end else begin : g_data_full
        assign wdata_pad = ram_wdata;
      end

      // MACRO ARRAY
      genvar bank;
      genvar slice;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire bank_en = ram_en & (addr_bank == bank);

        for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
          wire [MACRO_WIDTH-1:0] slice_wdata = wdata_pad[slice*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] slice_rdata;

          if (MACRO_DEPTH == 8192) begin : g_8192x32
            RM_IHPSG13_1P_8192x32_c4 u_sram (
                .A_CLK (clk),
                .A_MEN (bank_en),
                .A_WEN (ram_we),
                .A_REN (~ram_we),
                .A_ADDR(addr_local),
                .A_DIN (slice_wdata),
                .A_DLY (1'b1),
                .A_DOUT(slice_rdata)
            );
          end else if (MACRO_DEPTH == 4096) begin : g_4096x16
            RM_IHPSG13_1P_4096x16_c3_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (bank_en),
                .A_WEN      (ram_we),
                .A_REN      (~ram_we),
                .A_ADDR     (addr_local),
                .A_DIN      (slice_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (slice_rdata),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_AW{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end else begin : g_2048x64
            RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (bank_en),
                .A_WEN      (ram_we),
                .A_REN      (~ram_we),
                .A_ADDR     (addr_local),
                .A_DIN      (slice_wdata),
                .A_DLY      (1'b1),
                .A_DOUT     (slice_rdata),
                .A_BM       ({MACRO_WIDTH{1'b1}}),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_AW{1'b0}}),
                .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
                .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
            );
          end

          assign bank_rdata[bank*PAD_W+slice*MACRO_WIDTH+:MACRO_WIDTH] = slice_rdata;
        end
      end

      // READ MUX
      always @(posedge clk) begin
        if (ram_en && !ram_we) begin
          read_bank <= addr_bank;
        end
      end

      assign rdata_pad = bank_rdata[read_bank*PAD_W+:PAD_W];
      assign ram_rdata = rdata_pad[WIDTH-1:0];

    end else begin : g_flop
      reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] read_word;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            ram_mem[ram_addr] <= ram_wdata;
          end else begin
            read_word <= ram_mem[ram_addr];
          end
        end
      end

      assign ram_rdata = read_word;
    end
  endgenerate

endmodule
