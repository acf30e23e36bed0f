// MODCOD table and its configuration bus port.
module dbd_hdr_table (
    clk,
    rst_n,
    cfg_addr,
    cfg_wdata,
    cfg_write,
    cfg_hdr_valid,
    hdr_cfg_ready,
    hdr_cfg_rdata,
    hdr_cfg_err,
    table_flat
);

  `include "dbd_defs.vh"
  `include "dbd_hdr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [DBD_CFG_AW-1:0] cfg_addr;
  input wire [31:0] cfg_wdata;
  input wire cfg_write;
  input wire cfg_hdr_valid;
  output reg hdr_cfg_ready;
  output reg [31:0] hdr_cfg_rdata;
  output reg hdr_cfg_err;
  output wire [HDR_MC_ENTRIES*DBD_MC_W-1:0] table_flat;

  localparam ENTRY_AW = 3;
  localparam [DBD_CFG_AW-1:0] ENTRY_COUNT = HDR_MC_ENTRIES;

  reg [DBD_MC_W-1:0] entry[0:HDR_MC_ENTRIES-1];
  integer e;

  wire in_range = (cfg_addr < ENTRY_COUNT);
  wire [ENTRY_AW-1:0] entry_sel = cfg_addr[ENTRY_AW-1:0];
  wire access = cfg_hdr_valid && !hdr_cfg_ready;

  // Bit 15 of an entry is reserved and always stored as zero.
  wire [DBD_MC_W-1:0] write_entry = {
    cfg_wdata[DBD_MC_VALID_BIT], 1'b0, cfg_wdata[HDR_MC_RSVD_BIT-1:0]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < HDR_MC_ENTRIES; e = e + 1) begin
        entry[e] <= {DBD_MC_W{1'b0}};
      end
      hdr_cfg_ready <= 1'b0;
      hdr_cfg_rdata <= 32'd0;
      hdr_cfg_err   <= 1'b0;
    end else begin
      hdr_cfg_ready <= access;
      if (access) begin
        hdr_cfg_err <= !in_range;
        hdr_cfg_rdata <= (in_range && !cfg_write) ? {{(32 - DBD_MC_W) {1'b0}}, entry[entry_sel]} : 32'd0;
        if (in_range && cfg_write) begin
          entry[entry_sel] <= write_entry;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < HDR_MC_ENTRIES; g = g + 1) begin : g_flat
      assign table_flat[g*DBD_MC_W+:DBD_MC_W] = entry[g];
    end
  endgenerate

endmodule
