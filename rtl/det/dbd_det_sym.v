// Burst buffer and symbol output stage, aligned with the interpolator latency.
module dbd_det_sym (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        iss_valid,
    input  wire [ 2:0] iss_car,
    input  wire [ 1:0] iss_op,
    input  wire [ 1:0] iss_kind,
    input  wire        iss_last,
    input  wire [ 1:0] iss_tag,
    input  wire [ 9:0] iss_addr,
    input  wire        iss_loop,
    input  wire [ 2:0] iss_slot,
    input  wire [15:0] y_i,
    input  wire [15:0] y_q,
    output wire        retire_valid,
    output wire [ 2:0] retire_car,
    output wire        loop_valid,
    output wire [ 2:0] loop_car,
    output wire        loop_on,
    output wire [ 2:0] loop_slot,
    output reg         det_sym_valid,
    output reg  [ 2:0] det_sym_car,
    output reg  [ 1:0] det_sym_kind,
    output reg         det_sym_last,
    output reg  [15:0] det_sym_i,
    output reg  [15:0] det_sym_q,
    output reg  [ 1:0] det_sym_tag
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  localparam DEPTH = 5;
  localparam SIDE_W = DBD_CAR_W + DET_OP_W + DBD_KIND_W + 1 + 2 + DET_BB_AW + 1 + 3;

  integer k;

  // SIDE BAND DELAY
  reg [DEPTH-1:0] side_valid;
  reg [SIDE_W-1:0] side[0:DEPTH-1];
  wire [SIDE_W-1:0] iss_side = {
    iss_car, iss_op, iss_kind, iss_last, iss_tag, iss_addr, iss_loop, iss_slot
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid <= {DEPTH{1'b0}};
    end else begin
      side_valid <= {side_valid[DEPTH-2:0], iss_valid};
    end
  end

  always @(posedge clk) begin
    side[0] <= iss_side;
    for (k = 1; k < DEPTH; k = k + 1) begin
      side[k] <= side[k-1];
    end
  end

  wire                  p4_valid = side_valid[DEPTH-1];
  wire [ DBD_CAR_W-1:0] p4_car;
  wire [  DET_OP_W-1:0] p4_op;
  wire [DBD_KIND_W-1:0] p4_kind;
  wire                  p4_last;
  wire [           1:0] p4_tag;
  wire [ DET_BB_AW-1:0] p4_addr;
  wire                  p4_loop;
  wire [           2:0] p4_slot;

  assign {p4_car, p4_op, p4_kind, p4_last, p4_tag, p4_addr, p4_loop, p4_slot} = side[DEPTH-1];

  // BURST BUFFER
  wire [DET_SAMPLE_W-1:0] bb_rdata;
  reg  [DET_SAMPLE_W-1:0] bb_delay                                   [0:DEPTH-2];
  wire                    p4_keep = p4_valid && p4_op == DET_OP_KEEP;

  dbd_ram_1r1w #(
      .DEPTH(DET_BB_DEPTH),
      .WIDTH(DET_SAMPLE_W),
      .AW   (DET_BB_AW)
  ) u_bb (
      .clk      (clk),
      .ram_re   (iss_valid && iss_op == DET_OP_SEND),
      .ram_raddr(iss_addr),
      .ram_rdata(bb_rdata),
      .ram_we   (p4_keep),
      .ram_waddr(p4_addr),
      .ram_wdata({y_q, y_i})
  );

  always @(posedge clk) begin
    bb_delay[0] <= bb_rdata;
    for (k = 1; k < DEPTH - 1; k = k + 1) begin
      bb_delay[k] <= bb_delay[k-1];
    end
  end

  // OUTPUT
  assign retire_valid = p4_valid;
  assign retire_car   = p4_car;
  assign loop_valid   = p4_valid && (p4_op == DET_OP_KEEP || p4_op == DET_OP_COMPUTE);
  assign loop_car     = p4_car;
  assign loop_on      = p4_loop;
  assign loop_slot    = p4_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_sym_valid <= 1'b0;
      det_sym_car   <= {DBD_CAR_W{1'b0}};
      det_sym_kind  <= DBD_KIND_PRE;
      det_sym_last  <= 1'b0;
      det_sym_i     <= {DBD_SAMP_W{1'b0}};
      det_sym_q     <= {DBD_SAMP_W{1'b0}};
      det_sym_tag   <= 2'd0;
    end else begin
      det_sym_valid <= p4_valid && p4_op != DET_OP_KEEP;
      det_sym_car   <= p4_car;
      det_sym_kind  <= p4_kind;
      det_sym_last  <= p4_last;
      det_sym_tag   <= p4_tag;
      case (p4_op)
        DET_OP_SEND: begin
          det_sym_i <= bb_delay[DEPTH-2][DBD_SAMP_W-1:0];
          det_sym_q <= bb_delay[DEPTH-2][DET_SAMPLE_W-1:DBD_SAMP_W];
        end
        DET_OP_COMPUTE: begin
          det_sym_i <= y_i;
          det_sym_q <= y_q;
        end
        default: begin
          det_sym_i <= {DBD_SAMP_W{1'b0}};
          det_sym_q <= {DBD_SAMP_W{1'b0}};
        end
      endcase
    end
  end

endmodule
