// Per-VNO statistics counters, every event of a clock added in full.
module dbd_out_stats (
    clk,
    rst_n,
    det_evt0_valid,
    det_evt0_vno,
    det_evt0_code,
    det_evt1_valid,
    det_evt1_vno,
    det_evt1_code,
    hdr_evt_valid,
    hdr_evt_vno,
    hdr_evt_code,
    sch_evt_valid,
    sch_evt_vno,
    sch_evt_code,
    btp_ooo_valid,
    btp_ooo_vno,
    sch_dstat_valid,
    sch_dstat_vno,
    sch_dstat_clocks,
    sch_dstat_iters,
    rel_evt_valid,
    rel_evt_vno,
    rel_evt_ok,
    rel_evt_crc_ok,
    stat_rd_vno,
    stat_rd_index,
    stat_rd_data,
    set_drop
);

  `include "dbd_defs.vh"
  `include "dbd_out_defs.vh"

  input wire clk;
  input wire rst_n;
  // events with a code
  input wire det_evt0_valid;
  input wire [DBD_VNO_W-1:0] det_evt0_vno;
  input wire [DBD_EVT_W-1:0] det_evt0_code;
  input wire det_evt1_valid;
  input wire [DBD_VNO_W-1:0] det_evt1_vno;
  input wire [DBD_EVT_W-1:0] det_evt1_code;
  input wire hdr_evt_valid;
  input wire [DBD_VNO_W-1:0] hdr_evt_vno;
  input wire [DBD_EVT_W-1:0] hdr_evt_code;
  input wire sch_evt_valid;
  input wire [DBD_VNO_W-1:0] sch_evt_vno;
  input wire [DBD_EVT_W-1:0] sch_evt_code;
  // plan entries out of order
  input wire btp_ooo_valid;
  input wire [DBD_VNO_W-1:0] btp_ooo_vno;
  // decoder use
  input wire sch_dstat_valid;
  input wire [DBD_VNO_W-1:0] sch_dstat_vno;
  input wire [DBD_DCLK_W-1:0] sch_dstat_clocks;
  input wire [DBD_ITER_W-1:0] sch_dstat_iters;
  // record releases
  input wire rel_evt_valid;
  input wire [DBD_VNO_W-1:0] rel_evt_vno;
  input wire rel_evt_ok;
  input wire rel_evt_crc_ok;
  // read port
  input wire [DBD_VNO_W-1:0] stat_rd_vno;
  input wire [OUT_CNT_IDX_W-1:0] stat_rd_index;
  output wire [OUT_CNT_W-1:0] stat_rd_data;
  // drops counted, per VNO
  output reg [DBD_NVNO-1:0] set_drop;

  integer v;
  integer k;
  integer event_vno;
  integer bin;
  integer owner;
  integer kind;

  reg [OUT_CNT_W-1:0] counter[0:DBD_NVNO*OUT_NCNT-1];

  wire stat_rd_exists = !OUT_VNO_FEW || ({1'b0, stat_rd_vno} < OUT_VNO_COUNT);
  wire [OUT_VNO_IW-1:0] stat_rd_entry = stat_rd_exists ? stat_rd_vno[OUT_VNO_IW-1:0] :
                                        {OUT_VNO_IW{1'b0}};

  // A single VNO leaves no VNO bits in the counter number.
  generate
    if (DBD_NVNO > 1) begin : g_read_vno
      assign stat_rd_data = counter[{stat_rd_entry, stat_rd_index}];
    end else begin : g_read_one
      assign stat_rd_data = counter[stat_rd_index];
      wire unused_entry = stat_rd_entry[0];
    end
  endgenerate

  // EVENT REGISTERS
  // Every event is registered before it is decoded and counted. The ports have only part of
  // the clock left, and the decode with the 32-bit add does not fit behind them.
  reg                  evt0_valid;
  reg [ DBD_VNO_W-1:0] evt0_vno;
  reg [ DBD_EVT_W-1:0] evt0_code;
  reg                  evt1_valid;
  reg [ DBD_VNO_W-1:0] evt1_vno;
  reg [ DBD_EVT_W-1:0] evt1_code;
  reg                  evt2_valid;
  reg [ DBD_VNO_W-1:0] evt2_vno;
  reg [ DBD_EVT_W-1:0] evt2_code;
  reg                  evt3_valid;
  reg [ DBD_VNO_W-1:0] evt3_vno;
  reg [ DBD_EVT_W-1:0] evt3_code;
  reg                  ooo_valid;
  reg [ DBD_VNO_W-1:0] ooo_vno;
  reg                  dstat_valid;
  reg [ DBD_VNO_W-1:0] dstat_vno;
  reg [DBD_DCLK_W-1:0] dstat_clocks;
  reg [DBD_ITER_W-1:0] dstat_iters;
  reg                  rel_valid;
  reg [ DBD_VNO_W-1:0] rel_vno;
  reg                  rel_ok;
  reg                  rel_crc_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt0_valid  <= 1'b0;
      evt1_valid  <= 1'b0;
      evt2_valid  <= 1'b0;
      evt3_valid  <= 1'b0;
      ooo_valid   <= 1'b0;
      dstat_valid <= 1'b0;
      rel_valid   <= 1'b0;
    end else begin
      evt0_valid  <= det_evt0_valid;
      evt1_valid  <= det_evt1_valid;
      evt2_valid  <= hdr_evt_valid;
      evt3_valid  <= sch_evt_valid;
      ooo_valid   <= btp_ooo_valid;
      dstat_valid <= sch_dstat_valid;
      rel_valid   <= rel_evt_valid;
    end
  end

  always @(posedge clk) begin
    evt0_vno     <= det_evt0_vno;
    evt0_code    <= det_evt0_code;
    evt1_vno     <= det_evt1_vno;
    evt1_code    <= det_evt1_code;
    evt2_vno     <= hdr_evt_vno;
    evt2_code    <= hdr_evt_code;
    evt3_vno     <= sch_evt_vno;
    evt3_code    <= sch_evt_code;
    ooo_vno      <= btp_ooo_vno;
    dstat_vno    <= sch_dstat_vno;
    dstat_clocks <= sch_dstat_clocks;
    dstat_iters  <= sch_dstat_iters;
    rel_vno      <= rel_evt_vno;
    rel_ok       <= rel_evt_ok;
    rel_crc_ok   <= rel_evt_crc_ok;
  end

  // EVENT DECODE
  function automatic hit;
    input valid;
    input [DBD_VNO_W-1:0] vno;
    input [DBD_EVT_W-1:0] code;
    input [DBD_VNO_W-1:0] want_vno;
    input [DBD_EVT_W-1:0] want_code;
    begin
      hit = valid && (vno == want_vno) && (code == want_code);
    end
  endfunction

  reg [          2:0] add_count;
  reg [DBD_VNO_W-1:0] vsel;
  reg [DBD_EVT_W-1:0] ksel;
  reg [          2:0] count_next[0:DBD_NVNO*OUT_NCNT-1];
  reg [ DBD_NVNO-1:0] drop_now;

  always @(*) begin
    drop_now = {DBD_NVNO{1'b0}};
    for (event_vno = 0; event_vno < DBD_NVNO; event_vno = event_vno + 1) begin
      for (k = 0; k < OUT_NCNT; k = k + 1) begin
        add_count = 3'd0;
        vsel = event_vno[DBD_VNO_W-1:0];
        ksel = k[DBD_EVT_W-1:0];
        if (k < DBD_NEVT) begin
          add_count = {2'd0, hit(evt0_valid, evt0_vno, evt0_code, vsel, ksel)};
          add_count = add_count + {2'd0, hit(evt1_valid, evt1_vno, evt1_code, vsel, ksel)};
          add_count = add_count + {2'd0, hit(evt2_valid, evt2_vno, evt2_code, vsel, ksel)};
          add_count = add_count + {2'd0, hit(evt3_valid, evt3_vno, evt3_code, vsel, ksel)};
        end
        if (rel_valid && (rel_vno == event_vno[DBD_VNO_W-1:0])) begin
          if ((k[DBD_EVT_W-1:0] == DBD_EVT_BUS_ERROR) && !rel_ok) add_count = add_count + 3'd1;
          if ((k[DBD_EVT_W-1:0] == DBD_EVT_RECORD) && rel_ok) add_count = add_count + 3'd1;
          if ((k[DBD_EVT_W-1:0] == DBD_EVT_CRC_FAIL) && rel_ok && !rel_crc_ok) begin
            add_count = add_count + 3'd1;
          end
        end
        if ((k == OUT_CNT_OOO) && ooo_valid && (ooo_vno == event_vno[DBD_VNO_W-1:0])) begin
          add_count = 3'd1;
        end
        if ((k[3:0] >= DBD_EVT_NO_DETECT) && (k[3:0] <= DBD_EVT_BUS_ERROR) && (add_count != 3'd0)) begin
          drop_now[event_vno] = 1'b1;
        end
        count_next[event_vno*OUT_NCNT+k] = add_count;
      end
    end
  end

  // INCREMENT STAGE
  // The events of one clock are summed into a small count per counter and registered, so each
  // counter adds one operand per clock.
  reg [           2:0] inc_count        [0:DBD_NVNO*OUT_NCNT-1];
  reg                  inc_dstat_valid;
  reg [ DBD_VNO_W-1:0] inc_dstat_vno;
  reg [DBD_DCLK_W-1:0] inc_dstat_clocks;
  reg [DBD_ITER_W-1:0] inc_dstat_iters;
  reg [  DBD_NVNO-1:0] inc_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_dstat_valid <= 1'b0;
      inc_drop        <= {DBD_NVNO{1'b0}};
      for (bin = 0; bin < DBD_NVNO * OUT_NCNT; bin = bin + 1) inc_count[bin] <= 3'd0;
    end else begin
      inc_dstat_valid <= dstat_valid;
      inc_drop        <= drop_now;
      for (bin = 0; bin < DBD_NVNO * OUT_NCNT; bin = bin + 1) inc_count[bin] <= count_next[bin];
    end
  end

  always @(posedge clk) begin
    inc_dstat_vno    <= dstat_vno;
    inc_dstat_clocks <= dstat_clocks;
    inc_dstat_iters  <= dstat_iters;
  end

  reg [OUT_CNT_W-1:0] add_value[0:DBD_NVNO*OUT_NCNT-1];

  always @(*) begin
    for (owner = 0; owner < DBD_NVNO; owner = owner + 1) begin
      for (kind = 0; kind < OUT_NCNT; kind = kind + 1) begin
        add_value[owner*OUT_NCNT+kind] = {{(OUT_CNT_W - 3) {1'b0}}, inc_count[owner*OUT_NCNT+kind]};
        if (inc_dstat_valid && (inc_dstat_vno == owner[DBD_VNO_W-1:0])) begin
          if (kind == OUT_CNT_CLOCKS) begin
            add_value[owner*OUT_NCNT+kind] = {{(OUT_CNT_W - DBD_DCLK_W) {1'b0}}, inc_dstat_clocks};
          end
          if (kind == OUT_CNT_ITERS) begin
            add_value[owner*OUT_NCNT+kind] = {{(OUT_CNT_W - DBD_ITER_W) {1'b0}}, inc_dstat_iters};
          end
        end
      end
    end
  end

  // COUNTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_drop <= {DBD_NVNO{1'b0}};
      for (v = 0; v < DBD_NVNO * OUT_NCNT; v = v + 1) counter[v] <= {OUT_CNT_W{1'b0}};
    end else begin
      set_drop <= inc_drop;
      for (v = 0; v < DBD_NVNO * OUT_NCNT; v = v + 1) counter[v] <= counter[v] + add_value[v];
    end
  end

endmodule
