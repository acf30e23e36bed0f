module dbd_out_release_sva #(
    parameter int NV = 8,
    parameter int ND = 128
) (
    input logic clk,
    input logic rst_n,
    input logic [NV*26-1:0] ring_base,
    input logic [NV*4-1:0] ring_log2,
    input logic [NV*8-1:0] ring_stride,
    input logic [NV*16-1:0] ring_prod,
    input logic [NV-1:0] ring_halted,
    input logic sch_rec_valid,
    input logic out_rec_ready,
    input logic [6:0] sch_rec_desc,
    input logic [2:0] sch_rec_vno,
    input logic out_rel_valid,
    input logic [6:0] out_rel_desc,
    input logic out_rel_err,
    input logic [2:0] m_axi_awid,
    input logic [31:0] m_axi_awaddr,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [2:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready
);

  // RECORDS HELD
  // Per descriptor: held from its record request to its release, its VNO and its place in
  // the acceptance order of that VNO.
  logic [ND-1:0] held;
  logic [2:0] desc_vno[ND];
  longint desc_order[ND];
  longint accepted[NV];
  logic [2:0] rel_vno;
  logic good_release;
  logic rel_oldest;

  assign rel_vno = desc_vno[out_rel_desc];
  assign good_release = out_rel_valid && !out_rel_err;

  always_comb begin
    rel_oldest = 1'b1;
    for (int d = 0; d < ND; d++) begin
      if (held[d] && desc_vno[d] == rel_vno && desc_order[d] < desc_order[out_rel_desc]) begin
        rel_oldest = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      for (int v = 0; v < NV; v++) accepted[v] <= 0;
    end else begin
      if (out_rel_valid) held[out_rel_desc] <= 1'b0;
      if (sch_rec_valid && out_rec_ready) begin
        held[sch_rec_desc] <= 1'b1;
        desc_vno[sch_rec_desc] <= sch_rec_vno;
        desc_order[sch_rec_desc] <= accepted[sch_rec_vno];
        accepted[sch_rec_vno] <= accepted[sch_rec_vno] + 1;
      end
    end
  end

  // WRITES AND RESPONSES
  // Per ID, the addresses of bursts not yet answered in issue order. Per ring entry, the
  // bursts of its latest record not yet answered, whether one was answered with an error and
  // whether any was written since the entry was last released.
  logic [31:0] open_addr[NV][$];
  int entry_open[NV][int];
  logic entry_bad[NV][int];
  logic entry_written[NV][int];
  logic [NV-1:0] bad_seen;

  logic [15:0] rel_prod;
  int rel_entry;
  assign rel_prod  = ring_prod[rel_vno*16+:16];
  assign rel_entry = int'(rel_prod & ((16'd1 << ring_log2[rel_vno*4+:4]) - 16'd1));

  function automatic int entry_of(input int vno, input logic [31:0] addr);
    longint base;
    longint stride;
    base   = longint'({ring_base[vno*26+:26], 6'd0});
    stride = longint'(ring_stride[vno*8+:8]) * 64;
    return (stride == 0) ? -1 : int'((longint'(addr) - base) / stride);
  endfunction

  function automatic logic entry_start(input int vno, input logic [31:0] addr);
    longint base;
    longint stride;
    base   = longint'({ring_base[vno*26+:26], 6'd0});
    stride = longint'(ring_stride[vno*8+:8]) * 64;
    return (stride != 0) && ((longint'(addr) - base) % stride == 0);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_seen <= '0;
      for (int v = 0; v < NV; v++) begin
        open_addr[v].delete();
        entry_open[v].delete();
        entry_bad[v].delete();
        entry_written[v].delete();
      end
    end else begin
      // A good release uses up the writes of its entry, so a later record released from the same
      // entry without writing it again is caught.
      if (good_release && entry_written[rel_vno].exists(rel_entry))
        entry_written[rel_vno][rel_entry] = 1'b0;
      if (m_axi_bvalid && m_axi_bready && m_axi_bid < NV && open_addr[m_axi_bid].size() != 0) begin
        automatic int v = int'(m_axi_bid);
        automatic int k = entry_of(v, open_addr[v].pop_front());
        entry_open[v][k] = entry_open[v][k] - 1;
        entry_written[v][k] = 1'b1;
        if (m_axi_bresp[1]) entry_bad[v][k] = 1'b1;
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awid < NV) begin
        automatic int v = int'(m_axi_awid);
        automatic int k = entry_of(v, m_axi_awaddr);
        if (entry_start(v, m_axi_awaddr)) begin
          entry_open[v][k] = 0;
          entry_bad[v][k] = 1'b0;
          entry_written[v][k] = 1'b0;
        end
        entry_open[v][k] = entry_open[v][k] + 1;
        open_addr[v].push_back(m_axi_awaddr);
      end
      for (int v = 0; v < NV; v++) begin
        if (!ring_halted[v]) bad_seen[v] <= 1'b0;
        else if (out_rel_valid && out_rel_err && rel_vno == 3'(v)) bad_seen[v] <= 1'b1;
      end
    end
  end

  // RELEASES
  // A release names a held record. A good release names the oldest held record of its VNO,
  // whose ring entry has every burst answered OKAY, comes while no record of the VNO was
  // released bad since the ring last ran, and advances the producer index by exactly one.
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_rel_valid |-> held[out_rel_desc]);
  a_good_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) good_release |-> rel_oldest);
  a_good_after_bad :
  assert property (@(posedge clk) disable iff (!rst_n) good_release |-> !bad_seen[rel_vno]);
  a_good_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    good_release |-> entry_written[rel_vno].exists(rel_entry) && entry_written[rel_vno][rel_entry] &&
    entry_open[rel_vno][rel_entry] == 0 && !entry_bad[rel_vno][rel_entry]);

  genvar gv;
  generate
    for (gv = 0; gv < NV; gv++) begin : g_prod
      a_prod_step :
      assert property (@(posedge clk) disable iff (!rst_n)
        ring_prod[gv*16+:16] == $past(ring_prod[gv*16+:16]) +
        16'($past(good_release && rel_vno == 3'(gv))));
    end
  endgenerate

endmodule

bind dbd_out dbd_out_release_sva u_out_release_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ring_base    (ring_base),
    .ring_log2    (ring_log2),
    .ring_stride  (ring_stride),
    .ring_prod    (ring_prod),
    .ring_halted  (ring_halted),
    .sch_rec_valid(sch_rec_valid),
    .out_rec_ready(out_rec_ready),
    .sch_rec_desc (sch_rec_desc),
    .sch_rec_vno  (sch_rec_vno),
    .out_rel_valid(out_rel_valid),
    .out_rel_desc (out_rel_desc),
    .out_rel_err  (out_rel_err),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
