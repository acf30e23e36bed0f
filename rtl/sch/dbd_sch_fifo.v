// Per-VNO FIFOs of decodable codewords as linked lists, with the flush of disabled VNOs.
module dbd_sch_fifo (
    clk,
    rst_n,
    cfg_vno_en,
    push_valid,
    push_vno,
    push_desc,
    pop_valid,
    pop_vno,
    fifo_head,
    fifo_nonempty,
    queue_flush_valid,
    queue_flush_desc
);

  `include "dbd_defs.vh"
  `include "dbd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [DBD_NVNO-1:0] cfg_vno_en;
  // push at the end of demapping
  input wire push_valid;
  input wire [DBD_VNO_W-1:0] push_vno;
  input wire [DBD_DESC_W-1:0] push_desc;
  // pop for dispatch
  input wire pop_valid;
  input wire [DBD_VNO_W-1:0] pop_vno;
  // heads
  output wire [DBD_NVNO*DBD_DESC_W-1:0] fifo_head;
  output wire [DBD_NVNO-1:0] fifo_nonempty;
  // flush of disabled VNOs
  output reg queue_flush_valid;
  output reg [DBD_DESC_W-1:0] queue_flush_desc;

  integer                  i;

  // LISTS
  reg     [DBD_DESC_W-1:0] next_desc[0:SCH_NDESC-1];
  reg     [DBD_DESC_W-1:0] head     [ 0:DBD_NVNO-1];
  reg     [DBD_DESC_W-1:0] tail     [ 0:DBD_NVNO-1];
  reg     [  DBD_DESC_W:0] count    [ 0:DBD_NVNO-1];

  genvar gv;
  generate
    for (gv = 0; gv < DBD_NVNO; gv = gv + 1) begin : g_head
      assign fifo_head[gv*DBD_DESC_W+:DBD_DESC_W] = head[gv];
      assign fifo_nonempty[gv] = (count[gv] != {(DBD_DESC_W + 1) {1'b0}});
    end
  endgenerate

  // FLUSH PICK
  reg                 flush_any;
  reg [DBD_VNO_W-1:0] flush_vno;

  always @(*) begin
    flush_any = 1'b0;
    flush_vno = {DBD_VNO_W{1'b0}};
    for (i = DBD_NVNO - 1; i >= 0; i = i - 1) begin
      if (!cfg_vno_en[i] && fifo_nonempty[i]) begin
        flush_any = 1'b1;
        flush_vno = i[DBD_VNO_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_flush_valid <= 1'b0;
    end else begin
      queue_flush_valid <= flush_any;
    end
  end

  always @(posedge clk) begin
    if (flush_any) queue_flush_desc <= head[flush_vno];
  end

  // DESCRIPTOR ENTRY
  function automatic [SCH_DESC_IW-1:0] desc_entry;
    input [DBD_DESC_W-1:0] desc;
    begin
      desc_entry = desc[SCH_DESC_IW-1:0];
      if (SCH_DESC_GUARD && ({1'b0, desc} >= SCH_DESC_COUNT)) desc_entry = {SCH_DESC_IW{1'b0}};
    end
  endfunction

  // UPDATES
  always @(posedge clk) begin
    if (push_valid && (count[push_vno] != {(DBD_DESC_W + 1) {1'b0}})) begin
      next_desc[desc_entry(tail[push_vno])] <= push_desc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < DBD_NVNO; i = i + 1) begin
        head[i]  <= {DBD_DESC_W{1'b0}};
        tail[i]  <= {DBD_DESC_W{1'b0}};
        count[i] <= {(DBD_DESC_W + 1) {1'b0}};
      end
    end else begin
      for (i = 0; i < DBD_NVNO; i = i + 1) begin
        if (push_valid && (push_vno == i[DBD_VNO_W-1:0])) begin
          tail[i] <= push_desc;
        end
        if ((pop_valid && (pop_vno == i[DBD_VNO_W-1:0])) ||
            (flush_any && (flush_vno == i[DBD_VNO_W-1:0]))) begin
          if (count[i] == 1) begin
            head[i] <= push_desc;
          end else begin
            head[i] <= next_desc[desc_entry(head[i])];
          end
          if (!(push_valid && (push_vno == i[DBD_VNO_W-1:0]))) begin
            count[i] <= count[i] - 1'b1;
          end
        end else if (push_valid && (push_vno == i[DBD_VNO_W-1:0])) begin
          if (count[i] == {(DBD_DESC_W + 1) {1'b0}}) head[i] <= push_desc;
          count[i] <= count[i] + 1'b1;
        end
      end
    end
  end

endmodule
