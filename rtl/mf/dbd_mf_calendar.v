// Matched filter calendar, its slot counter and its configuration bus port.
module dbd_mf_calendar (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [13:0] cfg_addr,
    input  wire [31:0] cfg_wdata,
    input  wire        cfg_write,
    input  wire        cfg_mf_valid,
    output reg         mf_cfg_ready,
    output reg  [31:0] mf_cfg_rdata,
    output reg         mf_cfg_err,
    output reg         slot_en,
    output reg  [20:0] slot_car
);

  `include "dbd_defs.vh"
  `include "dbd_mf_defs.vh"

  reg [ MF_CAL_W-1:0] entry  [0:MF_CAL_DEPTH-1];
  reg [MF_CAL_AW-1:0] slot_q;

  // SLOT COUNTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= {MF_CAL_AW{1'b0}};
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  // MISSING CARRIERS
  // A layout build with fewer carriers takes an entry that names a missing carrier as idle,
  // so no carrier array is indexed out of range.
  wire [MF_CAL_W-1:0] slot_entry;

  generate
    if (DBD_NCAR < (1 << DBD_CAR_W)) begin : g_missing
      wire present = (entry[slot_q][DBD_CAR_W-1:0] < DBD_NCAR[DBD_CAR_W-1:0]);
      assign slot_entry = present ? entry[slot_q] : {MF_CAL_W{1'b0}};
    end else begin : g_all
      assign slot_entry = entry[slot_q];
    end
  endgenerate

  // SLOT REGISTERS
  // The entry is registered and governs the following clock. The carrier is held in
  // several copies because each copy selects a wide bank of per-carrier state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_en <= 1'b0;
    end else begin
      slot_en <= slot_entry[MF_CAL_EN_BIT];
    end
  end

  // Each copy has its own always block with keep, because Yosys merges copies written from
  // one block even under keep.
  genvar copy;
  generate
    for (copy = 0; copy < MF_SLOT_COPIES; copy = copy + 1) begin : g_copy
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_car[copy*DBD_CAR_W+:DBD_CAR_W] <= {DBD_CAR_W{1'b0}};
        end else begin
          slot_car[copy*DBD_CAR_W+:DBD_CAR_W] <= slot_entry[DBD_CAR_W-1:0];
        end
      end
    end
  endgenerate

  // CONFIGURATION ACCESS
  // The request stays valid in the clock of the answer, so that clock must not start a second access.
  wire access = cfg_mf_valid && !mf_cfg_ready;
  wire in_range = (cfg_addr[DBD_CFG_AW-1:MF_CAL_AW] == {(DBD_CFG_AW - MF_CAL_AW) {1'b0}});
  wire [MF_CAL_AW-1:0] index = cfg_addr[MF_CAL_AW-1:0];

  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < MF_CAL_DEPTH; e = e + 1) begin
        entry[e] <= {MF_CAL_W{1'b0}};
      end
      mf_cfg_ready <= 1'b0;
      mf_cfg_rdata <= 32'd0;
      mf_cfg_err   <= 1'b0;
    end else begin
      mf_cfg_ready <= access;
      if (access) begin
        mf_cfg_err   <= !in_range;
        mf_cfg_rdata <= in_range ? {{(32 - MF_CAL_W) {1'b0}}, entry[index]} : 32'd0;
        if (cfg_write && in_range) begin
          entry[index] <= cfg_wdata[MF_CAL_W-1:0];
        end
      end
    end
  end

endmodule
