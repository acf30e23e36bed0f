// Records in flight per VNO: response matching, ring halt and in-order release.
module dbd_out_track (
    clk,
    rst_n,
    start_valid,
    start_vno,
    start_desc,
    start_crc_ok,
    burst_valid,
    burst_vno,
    burst_sent,
    burst_last,
    resp_valid,
    resp_vno,
    resp_err,
    drop_valid,
    drop_vno,
    drop_desc,
    drop_ready,
    vno_restart,
    queue_nonempty,
    start_pend,
    out_rel_valid,
    out_rel_desc,
    out_rel_err,
    rel_evt_valid,
    rel_evt_vno,
    rel_evt_ok,
    rel_evt_crc_ok,
    ring_halted,
    set_bus_error,
    slot_valid
);

  `include "dbd_defs.vh"
  `include "dbd_out_defs.vh"

  input wire clk;
  input wire rst_n;
  // record started by the builder
  input wire start_valid;
  input wire [DBD_VNO_W-1:0] start_vno;
  input wire [DBD_DESC_W-1:0] start_desc;
  input wire start_crc_ok;
  // burst built, or record abandoned
  input wire burst_valid;
  input wire [DBD_VNO_W-1:0] burst_vno;
  input wire burst_sent;
  input wire burst_last;
  // write response
  input wire resp_valid;
  input wire [DBD_VNO_W-1:0] resp_vno;
  input wire resp_err;
  // queued record of a halted ring
  input wire drop_valid;
  input wire [DBD_VNO_W-1:0] drop_vno;
  input wire [DBD_DESC_W-1:0] drop_desc;
  output wire drop_ready;
  // restart
  input wire [DBD_NVNO-1:0] vno_restart;
  input wire [DBD_NVNO-1:0] queue_nonempty;
  input wire [DBD_NVNO-1:0] start_pend;
  // release
  output reg out_rel_valid;
  output reg [DBD_DESC_W-1:0] out_rel_desc;
  output reg out_rel_err;
  output reg rel_evt_valid;
  output reg [DBD_VNO_W-1:0] rel_evt_vno;
  output reg rel_evt_ok;
  output reg rel_evt_crc_ok;
  // ring state
  output reg [DBD_NVNO-1:0] ring_halted;
  output reg [DBD_NVNO-1:0] set_bus_error;
  output wire [DBD_NVNO*OUT_SLOTS-1:0] slot_valid;

  integer i;
  integer vno;
  integer ring;
  integer desc_vno;

  // SLOTS, 0 OLDER
  reg [OUT_SLOTS-1:0] s_valid[0:DBD_NVNO-1];
  reg [OUT_SLOTS-1:0] s_bad[0:DBD_NVNO-1];
  reg [OUT_SLOTS-1:0] s_all[0:DBD_NVNO-1];  // every burst built
  reg [OUT_SLOTS-1:0] s_crc[0:DBD_NVNO-1];
  reg [DBD_DESC_W-1:0] s0_desc[0:DBD_NVNO-1];
  reg [DBD_DESC_W-1:0] s1_desc[0:DBD_NVNO-1];
  reg [OUT_NBURST_W-1:0] s0_wait[0:DBD_NVNO-1];  // bursts awaiting a response
  reg [OUT_NBURST_W-1:0] s1_wait[0:DBD_NVNO-1];
  reg [DBD_NVNO-1:0] restart_pend;
  reg [DBD_NVNO-1:0] halted_before;  // ring_halted of the clock before

  genvar gv;
  generate
    for (gv = 0; gv < DBD_NVNO; gv = gv + 1) begin : g_slot
      assign slot_valid[gv*OUT_SLOTS+:OUT_SLOTS] = s_valid[gv];
    end
  endgenerate

  // RELEASE PICK, ROUND ROBIN
  reg [DBD_VNO_W-1:0] rel_next;
  reg [DBD_NVNO-1:0] rel_cand;
  reg rel_any;
  reg [DBD_VNO_W-1:0] rel_vno;
  reg [DBD_VNO_W-1:0] rr_index;

  always @(*) begin
    for (vno = 0; vno < DBD_NVNO; vno = vno + 1) begin
      rel_cand[vno] = s_valid[vno][0] && s_all[vno][0] && (s0_wait[vno] == {OUT_NBURST_W{1'b0}});
    end
    rel_any = 1'b0;
    rel_vno = {DBD_VNO_W{1'b0}};
    for (vno = DBD_NVNO - 1; vno >= 0; vno = vno - 1) begin
      rr_index = rel_next + vno[DBD_VNO_W-1:0];
      if (OUT_VNO_FEW && (({1'b0, rel_next} + vno[DBD_VNO_W:0]) >= OUT_VNO_COUNT)) begin
        rr_index = rr_index - OUT_VNO_COUNT[DBD_VNO_W-1:0];
      end
      if (rel_cand[rr_index[OUT_VNO_IW-1:0]]) begin
        rel_any = 1'b1;
        rel_vno = rr_index;
      end
    end
  end

  assign drop_ready = !rel_any;

  wire [DBD_VNO_W-1:0] rel_after = (OUT_VNO_FEW && (rel_vno == OUT_VNO_LAST)) ?
                                   {DBD_VNO_W{1'b0}} : rel_vno + 1'b1;

  // NEXT SLOT STATE
  reg [OUT_SLOTS-1:0] n_valid[0:DBD_NVNO-1];
  reg [OUT_SLOTS-1:0] n_bad[0:DBD_NVNO-1];
  reg [OUT_SLOTS-1:0] n_all[0:DBD_NVNO-1];
  reg [OUT_SLOTS-1:0] n_crc[0:DBD_NVNO-1];
  reg [DBD_DESC_W-1:0] n0_desc[0:DBD_NVNO-1];
  reg [DBD_DESC_W-1:0] n1_desc[0:DBD_NVNO-1];
  reg [OUT_NBURST_W-1:0] n0_wait[0:DBD_NVNO-1];
  reg [OUT_NBURST_W-1:0] n1_wait[0:DBD_NVNO-1];
  reg writing_one;
  reg error_now;

  always @(*) begin
    for (ring = 0; ring < DBD_NVNO; ring = ring + 1) begin
      n_valid[ring] = s_valid[ring];
      n_bad[ring]   = s_bad[ring];
      n_all[ring]   = s_all[ring];
      n_crc[ring]   = s_crc[ring];
      n0_desc[ring] = s0_desc[ring];
      n1_desc[ring] = s1_desc[ring];
      n0_wait[ring] = s0_wait[ring];
      n1_wait[ring] = s1_wait[ring];

      // A response belongs to the older record while it still waits for one.
      error_now     = resp_valid && resp_err && (resp_vno == ring[DBD_VNO_W-1:0]);
      if (resp_valid && (resp_vno == ring[DBD_VNO_W-1:0])) begin
        if (s_valid[ring][0] && (s0_wait[ring] != {OUT_NBURST_W{1'b0}})) begin
          n0_wait[ring] = s0_wait[ring] - 1'b1;
          if (resp_err) n_bad[ring] = s_valid[ring];
        end else begin
          n1_wait[ring] = s1_wait[ring] - 1'b1;
          if (resp_err) n_bad[ring][1] = 1'b1;
        end
      end

      // the record being written is the newest one
      writing_one = s_valid[ring][1];
      if (burst_valid && (burst_vno == ring[DBD_VNO_W-1:0])) begin
        if (writing_one) begin
          n1_wait[ring]  = n1_wait[ring] + {{(OUT_NBURST_W - 1) {1'b0}}, burst_sent};
          n_all[ring][1] = burst_last;
        end else begin
          n0_wait[ring]  = n0_wait[ring] + {{(OUT_NBURST_W - 1) {1'b0}}, burst_sent};
          n_all[ring][0] = burst_last;
        end
      end

      if (rel_any && (rel_vno == ring[DBD_VNO_W-1:0])) begin
        n_valid[ring] = {1'b0, n_valid[ring][1]};
        n_bad[ring]   = {1'b0, n_bad[ring][1]};
        n_all[ring]   = {1'b0, n_all[ring][1]};
        n_crc[ring]   = {1'b0, n_crc[ring][1]};
        n0_desc[ring] = n1_desc[ring];
        n0_wait[ring] = n1_wait[ring];
        n1_wait[ring] = {OUT_NBURST_W{1'b0}};
      end

      // A record that starts in the clock of an error response is already behind the halt.
      if (start_valid && (start_vno == ring[DBD_VNO_W-1:0])) begin
        if (n_valid[ring][0]) begin
          n_valid[ring][1] = 1'b1;
          n_bad[ring][1]   = ring_halted[ring] || error_now;
          n_all[ring][1]   = 1'b0;
          n_crc[ring][1]   = start_crc_ok;
          n1_desc[ring]    = start_desc;
          n1_wait[ring]    = {OUT_NBURST_W{1'b0}};
        end else begin
          n_valid[ring][0] = 1'b1;
          n_bad[ring][0]   = ring_halted[ring] || error_now;
          n_all[ring][0]   = 1'b0;
          n_crc[ring][0]   = start_crc_ok;
          n0_desc[ring]    = start_desc;
          n0_wait[ring]    = {OUT_NBURST_W{1'b0}};
        end
      end
    end
  end

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_next       <= {DBD_VNO_W{1'b0}};
      ring_halted    <= {DBD_NVNO{1'b0}};
      set_bus_error  <= {DBD_NVNO{1'b0}};
      restart_pend   <= {DBD_NVNO{1'b0}};
      halted_before  <= {DBD_NVNO{1'b0}};
      out_rel_valid  <= 1'b0;
      out_rel_err    <= 1'b0;
      out_rel_desc   <= {DBD_DESC_W{1'b0}};
      rel_evt_valid  <= 1'b0;
      rel_evt_vno    <= {DBD_VNO_W{1'b0}};
      rel_evt_ok     <= 1'b0;
      rel_evt_crc_ok <= 1'b0;
      for (i = 0; i < DBD_NVNO; i = i + 1) begin
        s_valid[i] <= {OUT_SLOTS{1'b0}};
        s_bad[i]   <= {OUT_SLOTS{1'b0}};
        s_all[i]   <= {OUT_SLOTS{1'b0}};
        s_crc[i]   <= {OUT_SLOTS{1'b0}};
        s0_wait[i] <= {OUT_NBURST_W{1'b0}};
        s1_wait[i] <= {OUT_NBURST_W{1'b0}};
      end
    end else begin
      for (i = 0; i < DBD_NVNO; i = i + 1) begin
        s_valid[i] <= n_valid[i];
        s_bad[i]   <= n_bad[i];
        s_all[i]   <= n_all[i];
        s_crc[i]   <= n_crc[i];
        s0_wait[i] <= n0_wait[i];
        s1_wait[i] <= n1_wait[i];
      end

      // halt and restart
      // The RESTART pulse comes one clock after its register write, so it is taken only if the
      // ring was halted in the write clock as well. A pending restart survives later error
      // responses, and the error that halts a ring never finds one.
      set_bus_error <= {DBD_NVNO{1'b0}};
      halted_before <= ring_halted;
      for (i = 0; i < DBD_NVNO; i = i + 1) begin
        if (vno_restart[i] && halted_before[i] && ring_halted[i]) restart_pend[i] <= 1'b1;
        // A record popped from the queue is in the builder until its start reaches the slots.
        if (ring_halted[i] && restart_pend[i] && (s_valid[i] == {OUT_SLOTS{1'b0}}) &&
            !queue_nonempty[i] && !start_pend[i] &&
            !(start_valid && (start_vno == i[DBD_VNO_W-1:0])) &&
            !(drop_valid && (drop_vno == i[DBD_VNO_W-1:0]))) begin
          ring_halted[i]  <= 1'b0;
          restart_pend[i] <= 1'b0;
        end
        if (resp_valid && resp_err && (resp_vno == i[DBD_VNO_W-1:0])) begin
          ring_halted[i]   <= 1'b1;
          set_bus_error[i] <= 1'b1;
        end
      end

      // release
      out_rel_valid <= rel_any || drop_valid;
      rel_evt_valid <= rel_any || drop_valid;
      if (rel_any) begin
        rel_next       <= rel_after;
        out_rel_desc   <= s0_desc[rel_vno[OUT_VNO_IW-1:0]];
        out_rel_err    <= s_bad[rel_vno[OUT_VNO_IW-1:0]][0];
        rel_evt_vno    <= rel_vno;
        rel_evt_ok     <= !s_bad[rel_vno[OUT_VNO_IW-1:0]][0];
        rel_evt_crc_ok <= s_crc[rel_vno[OUT_VNO_IW-1:0]][0];
      end else if (drop_valid) begin
        out_rel_desc   <= drop_desc;
        out_rel_err    <= 1'b1;
        rel_evt_vno    <= drop_vno;
        rel_evt_ok     <= 1'b0;
        rel_evt_crc_ok <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (desc_vno = 0; desc_vno < DBD_NVNO; desc_vno = desc_vno + 1) begin
      s0_desc[desc_vno] <= n0_desc[desc_vno];
      s1_desc[desc_vno] <= n1_desc[desc_vno];
    end
  end

endmodule
