// Due time of a loaded plan entry, start times clocks per symbol plus the carrier offset.
module dbd_btp_due (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  ld_valid,
    input  wire       [     2:0] ld_vno,
    input  wire       [    10:0] ld_slot,
    input  wire       [    63:0] ld_entry,
    input  wire       [8*24-1:0] cfg_car_cps,
    input  wire       [8*24-1:0] cfg_car_dueofs,
    output reg                   due_valid,
    output reg        [     2:0] due_vno,
    output reg        [    10:0] due_slot,
    output reg        [    63:0] due_entry,
    output reg signed [    35:0] due_time
);

  `include "dbd_defs.vh"
  `include "dbd_btp_defs.vh"

  localparam THIRD_W = BTP_CPS_W / 3;
  localparam PART_W = DBD_START_W + THIRD_W;
  localparam SUM_W = BTP_PROD_W + 2;  // product, rounding and signed offset

  // ENTRY REGISTER
  // The plan RAM answers late in the clock, so its word is registered before any logic.
  reg                   ent_valid;
  reg [  DBD_VNO_W-1:0] ent_vno;
  reg [ DBD_SLOT_W-1:0] ent_slot;
  reg [BTP_ENTRY_W-1:0] ent_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= 1'b0;
    end else begin
      ent_valid <= ld_valid;
    end
  end

  always @(posedge clk) begin
    ent_vno   <= ld_vno;
    ent_slot  <= ld_slot;
    ent_entry <= ld_entry;
  end

  // PARTIAL PRODUCTS AND OFFSET
  wire [DBD_CAR_W-1:0] ent_car = ent_entry[BTP_CAR_LSB+:DBD_CAR_W];
  wire [DBD_START_W-1:0] ent_start = ent_entry[BTP_START_LSB+:DBD_START_W];
  wire [BTP_CPS_W-1:0] car_cps[0:DBD_NCAR-1];
  wire [BTP_DUEOFS_W-1:0] car_ofs[0:DBD_NCAR-1];

  // CARRIER FACTOR COPIES
  // The factors come from the register file across the block, and the carrier select and the
  // products follow them in the same clock, so they are copied here first.
  reg [DBD_NCAR*BTP_CPS_W-1:0] cps_copy;
  reg [DBD_NCAR*BTP_DUEOFS_W-1:0] ofs_copy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cps_copy <= {(DBD_NCAR * BTP_CPS_W) {1'b0}};
      ofs_copy <= {(DBD_NCAR * BTP_DUEOFS_W) {1'b0}};
    end else begin
      cps_copy <= cfg_car_cps[DBD_NCAR*BTP_CPS_W-1:0];
      ofs_copy <= cfg_car_dueofs[DBD_NCAR*BTP_DUEOFS_W-1:0];
    end
  end

  genvar g;
  generate
    for (g = 0; g < DBD_NCAR; g = g + 1) begin : g_car
      assign car_cps[g] = cps_copy[g*BTP_CPS_W+:BTP_CPS_W];
      assign car_ofs[g] = ofs_copy[g*BTP_DUEOFS_W+:BTP_DUEOFS_W];
    end
  endgenerate

  wire [BTP_CPS_W-1:0] ent_cps = car_cps[ent_car];
  wire [BTP_DUEOFS_W-1:0] ent_ofs = car_ofs[ent_car];
  // The clocks-per-symbol factor is cut in three, because the carrier select sits in front of
  // the products and a 24 by 12 product after it missed the clock in layout.
  wire [PART_W-1:0] start_wide = {{THIRD_W{1'b0}}, ent_start};
  wire [PART_W-1:0] cps_low_wide = {{DBD_START_W{1'b0}}, ent_cps[0+:THIRD_W]};
  wire [PART_W-1:0] cps_mid_wide = {{DBD_START_W{1'b0}}, ent_cps[THIRD_W+:THIRD_W]};
  wire [PART_W-1:0] cps_high_wide = {{DBD_START_W{1'b0}}, ent_cps[2*THIRD_W+:THIRD_W]};

  reg mul_valid;
  reg [DBD_VNO_W-1:0] mul_vno;
  reg [DBD_SLOT_W-1:0] mul_slot;
  reg [BTP_ENTRY_W-1:0] mul_entry;
  reg [PART_W-1:0] mul_low;
  reg [PART_W-1:0] mul_mid;
  reg [PART_W-1:0] mul_high;
  reg [BTP_DUEOFS_W-1:0] mul_ofs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= 1'b0;
    end else begin
      mul_valid <= ent_valid;
    end
  end

  always @(posedge clk) begin
    mul_vno   <= ent_vno;
    mul_slot  <= ent_slot;
    mul_entry <= ent_entry;
    mul_low   <= start_wide * cps_low_wide;
    mul_mid   <= start_wide * cps_mid_wide;
    mul_high  <= start_wide * cps_high_wide;
    mul_ofs   <= ent_ofs;
  end

  // SUM, ROUND AND OFFSET
  // The offset is added at 2^14 below the rounding shift, which gives the same result as
  // adding it after the shift and saves one stage.
  wire signed [SUM_W-1:0] sum_low = $signed({{(SUM_W - PART_W) {1'b0}}, mul_low});
  wire signed [SUM_W-1:0] sum_mid = $signed(
      {{(SUM_W - PART_W - THIRD_W) {1'b0}}, mul_mid, {THIRD_W{1'b0}}}
  );
  wire signed [SUM_W-1:0] sum_high = $signed(
      {{(SUM_W - PART_W - 2 * THIRD_W) {1'b0}}, mul_high, {(2 * THIRD_W) {1'b0}}}
  );
  wire signed [SUM_W-1:0] sum_ofs = $signed(
      {
        {(SUM_W - BTP_DUEOFS_W - BTP_CPS_FRAC) {mul_ofs[BTP_DUEOFS_W-1]}},
        mul_ofs,
        {BTP_CPS_FRAC{1'b0}}
      }
  );
  wire signed [SUM_W-1:0] sum_half = $signed({{(SUM_W - 1) {1'b0}}, 1'b1}) <<< (BTP_CPS_FRAC - 1);
  wire signed [SUM_W-1:0] sum_total = sum_low + sum_mid + sum_high + sum_ofs + sum_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_valid <= 1'b0;
    end else begin
      due_valid <= mul_valid;
    end
  end

  always @(posedge clk) begin
    due_vno   <= mul_vno;
    due_slot  <= mul_slot;
    due_entry <= mul_entry;
    due_time  <= $signed(sum_total[BTP_CPS_FRAC+:BTP_DUE_W]);
  end

endmodule
