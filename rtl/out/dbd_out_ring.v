// Ring accounting: producer index, reservations, accepted records and ring room.
module dbd_out_ring (
    clk,
    rst_n,
    cfg_vno_en,
    ring_log2,
    ring_cons,
    ring_halted,
    sch_resv_valid,
    sch_resv_vno,
    sch_unresv_valid,
    sch_unresv_vno,
    accept_valid,
    accept_vno,
    rel_evt_valid,
    rel_evt_vno,
    rel_evt_ok,
    slot_valid,
    out_ring_avail,
    ring_prod,
    ring_prod_next,
    ring_room
);

  `include "dbd_defs.vh"
  `include "dbd_out_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [DBD_NVNO-1:0] cfg_vno_en;
  input wire [DBD_NVNO*OUT_LOG2_W-1:0] ring_log2;
  input wire [DBD_NVNO*OUT_IDX_W-1:0] ring_cons;
  input wire [DBD_NVNO-1:0] ring_halted;
  // reservations from sch
  input wire sch_resv_valid;
  input wire [DBD_VNO_W-1:0] sch_resv_vno;
  input wire sch_unresv_valid;
  input wire [DBD_VNO_W-1:0] sch_unresv_vno;
  // record accepted and released
  input wire accept_valid;
  input wire [DBD_VNO_W-1:0] accept_vno;
  input wire rel_evt_valid;
  input wire [DBD_VNO_W-1:0] rel_evt_vno;
  input wire rel_evt_ok;
  // records started and not released
  input wire [DBD_NVNO*OUT_SLOTS-1:0] slot_valid;
  // results
  output reg [DBD_NVNO-1:0] out_ring_avail;
  output wire [DBD_NVNO*OUT_IDX_W-1:0] ring_prod;
  output wire [DBD_NVNO*OUT_IDX_W-1:0] ring_prod_next;
  output reg [DBD_NVNO-1:0] ring_room;

  integer                    i;
  integer                    vno;
  integer                    ring;

  reg     [   OUT_IDX_W-1:0] prod    [0:DBD_NVNO-1];
  reg     [OUT_RCOUNT_W-1:0] reserved[0:DBD_NVNO-1];
  reg     [OUT_RCOUNT_W-1:0] accepted[0:DBD_NVNO-1];

  genvar gv;
  generate
    for (gv = 0; gv < DBD_NVNO; gv = gv + 1) begin : g_prod
      assign ring_prod[gv*OUT_IDX_W+:OUT_IDX_W] = prod[gv];
    end
  endgenerate

  // PRODUCER INDEX AFTER THIS CLOCK
  // A good release empties its slot one clock before prod counts it. Record numbers and ring
  // room add slots to this index, so a record started in that clock does not reuse the entry
  // of the record just released.
  reg [OUT_IDX_W-1:0] prod_next[0:DBD_NVNO-1];

  always @(*) begin
    for (vno = 0; vno < DBD_NVNO; vno = vno + 1) begin
      prod_next[vno] = prod[vno] + {{(OUT_IDX_W - 1) {1'b0}},
                                rel_evt_valid && rel_evt_ok && (rel_evt_vno == vno[DBD_VNO_W-1:0])};
    end
  end

  generate
    for (gv = 0; gv < DBD_NVNO; gv = gv + 1) begin : g_prod_next
      assign ring_prod_next[gv*OUT_IDX_W+:OUT_IDX_W] = prod_next[gv];
    end
  endgenerate

  // OCCUPANCY
  reg [OUT_IDX_W-1:0] filled;  // P - CONS
  reg [OUT_IDX_W-1:0] started_filled;  // next P + started - CONS
  reg [OUT_IDX_W+1:0] claimed;
  reg [OUT_IDX_W+1:0] entries;
  reg [ DBD_NVNO-1:0] avail_next;
  reg [ DBD_NVNO-1:0] room_next;

  always @(*) begin
    for (ring = 0; ring < DBD_NVNO; ring = ring + 1) begin
      entries = {{(OUT_IDX_W + 1) {1'b0}}, 1'b1} << ring_log2[ring*OUT_LOG2_W+:OUT_LOG2_W];
      filled = prod[ring] - ring_cons[ring*OUT_IDX_W+:OUT_IDX_W];
      started_filled = prod_next[ring] - ring_cons[ring*OUT_IDX_W+:OUT_IDX_W] +
                       {{(OUT_IDX_W - 2) {1'b0}},
                        {1'b0, slot_valid[ring*OUT_SLOTS]} + {1'b0, slot_valid[ring*OUT_SLOTS+1]}};
      claimed = {2'b00, filled} + {{(OUT_IDX_W + 2 - OUT_RCOUNT_W) {1'b0}}, reserved[ring]} +
                {{(OUT_IDX_W + 2 - OUT_RCOUNT_W) {1'b0}}, accepted[ring]};
      avail_next[ring] = cfg_vno_en[ring] && !ring_halted[ring] && (claimed < entries);
      room_next[ring] = ({2'b00, started_filled} < entries);
    end
  end

  // COUNTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_ring_avail <= {DBD_NVNO{1'b0}};
      ring_room      <= {DBD_NVNO{1'b0}};
      for (i = 0; i < DBD_NVNO; i = i + 1) begin
        prod[i]     <= {OUT_IDX_W{1'b0}};
        reserved[i] <= {OUT_RCOUNT_W{1'b0}};
        accepted[i] <= {OUT_RCOUNT_W{1'b0}};
      end
    end else begin
      out_ring_avail <= avail_next;
      ring_room      <= room_next;
      for (i = 0; i < DBD_NVNO; i = i + 1) begin
        reserved[i] <= reserved[i] +
                       {{(OUT_RCOUNT_W - 1) {1'b0}}, sch_resv_valid && (sch_resv_vno == i[DBD_VNO_W-1:0])} -
                       {{(OUT_RCOUNT_W - 1) {1'b0}}, sch_unresv_valid && (sch_unresv_vno == i[DBD_VNO_W-1:0])} -
                       {{(OUT_RCOUNT_W - 1) {1'b0}}, accept_valid && (accept_vno == i[DBD_VNO_W-1:0])};
        accepted[i] <= accepted[i] +
                       {{(OUT_RCOUNT_W - 1) {1'b0}}, accept_valid && (accept_vno == i[DBD_VNO_W-1:0])} -
                       {{(OUT_RCOUNT_W - 1) {1'b0}}, rel_evt_valid && (rel_evt_vno == i[DBD_VNO_W-1:0])};
        prod[i] <= prod_next[i];
      end
    end
  end

endmodule
