// Unit registers of det: the UW table on the configuration port and the merged event output.
module dbd_det_regs (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [     13:0] cfg_addr,
    input  wire [     31:0] cfg_wdata,
    input  wire             cfg_write,
    input  wire             cfg_det_valid,
    output reg              det_cfg_ready,
    output reg  [     31:0] det_cfg_rdata,
    output reg              det_cfg_err,
    output wire [4*192-1:0] uw_table,
    input  wire             acq_evt_req,
    input  wire [      2:0] acq_evt_vno,
    input  wire [      3:0] acq_evt_code,
    output wire             acq_evt_ack,
    input  wire             ctx_evt_req,
    input  wire [      2:0] ctx_evt_vno,
    input  wire [      3:0] ctx_evt_code,
    output wire             ctx_evt_ack,
    output reg              det_evt1_valid,
    output reg  [      2:0] det_evt1_vno,
    output reg  [      3:0] det_evt1_code
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  localparam UW_NWORDS = DBD_NUW * DET_UW_WORDS;

  // UW TABLE
  reg [31:0] uw_word[0:UW_NWORDS-1];

  genvar g;
  generate
    for (g = 0; g < UW_NWORDS; g = g + 1) begin : g_uw
      assign uw_table[g*32+:32] = uw_word[g];
    end
  endgenerate

  wire       cfg_start = cfg_det_valid && !det_cfg_ready;
  wire       cfg_hit = (cfg_addr[13:5] == 9'd0) && (cfg_addr[2:0] < DET_UW_WORDS[2:0]);
  wire [4:0] cfg_index = {3'd0, cfg_addr[4:3]} * DET_UW_WORDS[4:0] + {2'd0, cfg_addr[2:0]};

  always @(posedge clk) begin
    if (cfg_start && cfg_write && cfg_hit) begin
      uw_word[cfg_index] <= cfg_wdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_cfg_ready <= 1'b0;
      det_cfg_rdata <= 32'd0;
      det_cfg_err   <= 1'b0;
    end else begin
      det_cfg_ready <= cfg_start;
      det_cfg_err   <= cfg_start && !cfg_hit;
      det_cfg_rdata <= (cfg_start && cfg_hit && !cfg_write) ? uw_word[cfg_index] : 32'd0;
    end
  end

  // ENGINE AND STREAM EVENTS
  assign ctx_evt_ack = ctx_evt_req;
  assign acq_evt_ack = acq_evt_req && !ctx_evt_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_evt1_valid <= 1'b0;
      det_evt1_vno   <= {DBD_VNO_W{1'b0}};
      det_evt1_code  <= DBD_EVT_DETECT;
    end else begin
      det_evt1_valid <= ctx_evt_req || acq_evt_req;
      det_evt1_vno   <= ctx_evt_req ? ctx_evt_vno : acq_evt_vno;
      det_evt1_code  <= ctx_evt_req ? ctx_evt_code : acq_evt_code;
    end
  end

endmodule
