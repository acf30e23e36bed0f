// Window queues, four deep per carrier, with the arrival events.
module dbd_det_winq (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            btp_win_valid,
    input  wire [     2:0] btp_win_car,
    input  wire [     2:0] btp_win_vno,
    input  wire [    10:0] btp_win_slot,
    input  wire [    23:0] btp_win_start,
    input  wire [    15:0] btp_win_len,
    input  wire [     7:0] btp_win_mcmask,
    input  wire [     1:0] btp_win_sfn,
    input  wire [     7:0] cfg_car_en,
    input  wire            pop_valid,
    input  wire [     2:0] pop_car,
    output wire [     7:0] head_valid,
    output wire [8*64-1:0] head_entry,
    output wire [ 8*3-1:0] queue_count,
    output reg             det_evt0_valid,
    output reg  [     2:0] det_evt0_vno,
    output reg  [     3:0] det_evt0_code
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  integer c;

  reg [DET_WENTRY_W-1:0] entries[0:DBD_NCAR*DET_QDEPTH-1];
  reg [DET_QPTR_W-1:0] rd_ptr[0:DBD_NCAR-1];
  reg [DET_QPTR_W-1:0] wr_ptr[0:DBD_NCAR-1];
  reg [DET_QCNT_W-1:0] count[0:DBD_NCAR-1];

  // ARRIVAL
  wire arr_en = cfg_car_en[btp_win_car];
  wire arr_full = (count[btp_win_car] == DET_QDEPTH[DET_QCNT_W-1:0]);
  wire push = btp_win_valid && arr_en && !arr_full;
  wire [DET_WENTRY_W-1:0] arr_entry = {
    btp_win_sfn, btp_win_mcmask, btp_win_len, btp_win_start, btp_win_slot, btp_win_vno
  };

  always @(posedge clk) begin
    if (push) begin
      entries[{btp_win_car, wr_ptr[btp_win_car]}] <= arr_entry;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        rd_ptr[c] <= {DET_QPTR_W{1'b0}};
        wr_ptr[c] <= {DET_QPTR_W{1'b0}};
        count[c]  <= {DET_QCNT_W{1'b0}};
      end
    end else begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        if (push && btp_win_car == c[DBD_CAR_W-1:0]) begin
          wr_ptr[c] <= wr_ptr[c] + 1'b1;
        end
        if (pop_valid && pop_car == c[DBD_CAR_W-1:0]) begin
          rd_ptr[c] <= rd_ptr[c] + 1'b1;
        end
        case ({
          push && btp_win_car == c[DBD_CAR_W-1:0], pop_valid && pop_car == c[DBD_CAR_W-1:0]
        })
          2'b10:   count[c] <= count[c] + 1'b1;
          2'b01:   count[c] <= count[c] - 1'b1;
          default: count[c] <= count[c];
        endcase
      end
    end
  end

  // ARRIVAL EVENT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_evt0_valid <= 1'b0;
      det_evt0_vno   <= {DBD_VNO_W{1'b0}};
      det_evt0_code  <= DBD_EVT_WINDOW;
    end else begin
      det_evt0_valid <= btp_win_valid;
      det_evt0_vno <= btp_win_vno;
      det_evt0_code  <= !arr_en ? DBD_EVT_CAR_DISABLED : arr_full ? DBD_EVT_PLAN_CONFLICT : DBD_EVT_WINDOW;
    end
  end

  // HEADS
  genvar g;
  generate
    for (g = 0; g < DBD_NCAR; g = g + 1) begin : g_head
      localparam [DBD_CAR_W-1:0] CAR = g;

      assign head_valid[g]                            = (count[g] != {DET_QCNT_W{1'b0}});
      assign head_entry[g*DET_WENTRY_W+:DET_WENTRY_W] = entries[{CAR, rd_ptr[g]}];
      assign queue_count[g*DET_QCNT_W+:DET_QCNT_W]    = count[g];
    end
  endgenerate

endmodule
