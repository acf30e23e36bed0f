// Symbol store, preamble statistics and burst-end register of the phase tracker.
module dbd_trk_store (
    clk,
    rst_n,
    store_we,
    store_waddr,
    store_wdata,
    store_re,
    store_raddr,
    store_rdata,
    blk_valid,
    blk_phase,
    blk_mag,
    blk_tag,
    hdr_res_car,
    hdr_res_bits,
    hdr_res_mc,
    push_car,
    unit_push_valid,
    unit_push_entry,
    pilot_push_valid,
    pilot_push_data,
    result_push_data,
    est_out_valid,
    est_out_hdr,
    est_out_car,
    est_out_code,
    est_out_esno,
    trk_bend_valid,
    trk_bend_car,
    trk_bend_code,
    trk_bend_esno
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam EV_TAG_W = 2 + DBD_CAR_W + TRK_PRE_E_W + TRK_PRE_N_W + DBD_END_W + TRK_PART_W;
  localparam PILOT_W = TRK_PHASE_W + TRK_PIL_MAG_W + TRK_PIL_E_W;
  localparam RESULT_W = 32 + DBD_MC_W + TRK_MAG_W + TRK_PRE_E_W + TRK_PRE_N_W;

  input wire clk;
  input wire rst_n;
  input wire store_we;
  input wire [TRK_STORE_AW-1:0] store_waddr;
  input wire [TRK_STORE_W-1:0] store_wdata;
  input wire store_re;
  input wire [TRK_STORE_AW-1:0] store_raddr;
  output reg [TRK_STORE_W-1:0] store_rdata;
  input wire blk_valid;
  input wire [TRK_PHASE_W-1:0] blk_phase;
  input wire [TRK_MAG_W-1:0] blk_mag;
  input wire [EV_TAG_W-1:0] blk_tag;
  input wire [DBD_CAR_W-1:0] hdr_res_car;
  input wire [31:0] hdr_res_bits;
  input wire [DBD_MC_W-1:0] hdr_res_mc;
  output wire [DBD_CAR_W-1:0] push_car;
  output wire unit_push_valid;
  output wire [TRK_UNIT_W-1:0] unit_push_entry;
  output wire pilot_push_valid;
  output wire [PILOT_W-1:0] pilot_push_data;
  output wire [RESULT_W-1:0] result_push_data;
  input wire est_out_valid;
  input wire est_out_hdr;
  input wire [DBD_CAR_W-1:0] est_out_car;
  input wire [DBD_END_W-1:0] est_out_code;
  input wire [DBD_ESNO_W-1:0] est_out_esno;
  output reg trk_bend_valid;
  output reg [DBD_CAR_W-1:0] trk_bend_car;
  output reg [DBD_END_W-1:0] trk_bend_code;
  output reg [DBD_ESNO_W-1:0] trk_bend_esno;

  // SYMBOL STORE
  // The macro read data arrives late in the clock, so the read word is registered here and
  // store_rdata follows store_re by two clocks. This register replaces the input registers of
  // the header correlation and the derotator.
  wire [TRK_STORE_W-1:0] ram_rdata;

  dbd_ram_1r1w #(
      .DEPTH(TRK_STORE_DEPTH),
      .WIDTH(TRK_STORE_W),
      .AW(TRK_STORE_AW)
  ) u_store (
      .clk(clk),
      .ram_re(store_re),
      .ram_raddr(store_raddr),
      .ram_rdata(ram_rdata),
      .ram_we(store_we),
      .ram_waddr(store_waddr),
      .ram_wdata(store_wdata)
  );

  always @(posedge clk) begin
    store_rdata <= ram_rdata;
  end

  // BLOCK FIELDS
  wire [1:0] blk_type;
  wire [DBD_CAR_W-1:0] blk_car;
  wire [TRK_PRE_E_W-1:0] blk_energy;
  wire [TRK_PRE_N_W-1:0] blk_count;
  wire [DBD_END_W-1:0] blk_code;
  wire [TRK_PART_W-1:0] blk_partial;

  assign {blk_type, blk_car, blk_energy, blk_count, blk_code, blk_partial} = blk_tag;
  assign push_car = blk_car;

  // PREAMBLE STATISTICS
  reg [TRK_MAG_W-1:0] pre_mag[0:DBD_NCAR-1];
  reg [TRK_PRE_E_W-1:0] pre_energy[0:DBD_NCAR-1];
  reg [TRK_PRE_N_W-1:0] pre_count[0:DBD_NCAR-1];

  always @(posedge clk) begin
    if (blk_valid && (blk_type == TRK_EV_PRE)) begin
      pre_mag[blk_car] <= blk_mag;
      pre_energy[blk_car] <= blk_energy;
      pre_count[blk_car] <= blk_count;
    end
  end

  // UNIT, PILOT AND HEADER RESULT PUSHES
  reg [1:0] unit_type;

  always @(*) begin
    case (blk_type)
      TRK_EV_PIL: unit_type = TRK_UNIT_SEG;
      TRK_EV_HDR: unit_type = TRK_UNIT_HDR;
      default: unit_type = TRK_UNIT_END;
    endcase
  end

  assign unit_push_valid = blk_valid && (blk_type != TRK_EV_PRE);
  assign unit_push_entry = {blk_partial, blk_code, unit_type};
  assign pilot_push_valid = blk_valid && (blk_type == TRK_EV_PIL);
  assign pilot_push_data = {blk_phase, blk_mag[TRK_PIL_MAG_W-1:0], blk_energy[TRK_PIL_E_W-1:0]};
  assign result_push_data = {
    hdr_res_bits, hdr_res_mc, pre_mag[hdr_res_car], pre_energy[hdr_res_car], pre_count[hdr_res_car]
  };

  // BURST ENDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_bend_valid <= 1'b0;
      trk_bend_car   <= {DBD_CAR_W{1'b0}};
      trk_bend_code  <= DBD_END_DONE;
      trk_bend_esno  <= {DBD_ESNO_W{1'b0}};
    end else begin
      trk_bend_valid <= est_out_valid && !est_out_hdr;
      trk_bend_car   <= est_out_car;
      trk_bend_code  <= est_out_code;
      trk_bend_esno  <= est_out_esno;
    end
  end

endmodule
