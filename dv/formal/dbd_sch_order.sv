module dbd_sch_order (
    clk,
    push_valid,
    push_vno,
    push_desc,
    ldpc_done_valid,
    done_clocks
);

  `include "dbd_defs.vh"
  `include "dbd_sch_defs.vh"

  localparam int NV = DBD_NVNO;
  localparam int ND = DBD_NDESC;
  localparam int QUEUE = 4;  // codewords of one VNO between demapping and record
  localparam int QUANTUM = 4;

  input wire clk;
  input wire push_valid;
  input wire [DBD_VNO_W-1:0] push_vno;
  input wire [DBD_DESC_W-1:0] push_desc;
  input wire ldpc_done_valid;
  input wire [1:0] done_clocks;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // DUT
  // The queues and the scheduler of dbd_sch, with the end of demapping as free pushes. Every
  // VNO is enabled, so nothing is flushed. The decoder and out take every transfer at once,
  // every ring has room and the page table port is free, to keep the depth of two records
  // for each VNO within reach.
  wire [NV-1:0] cfg_vno_en = {NV{1'b1}};
  wire [NV*DBD_DESC_W-1:0] fifo_head;
  wire [NV-1:0] fifo_nonempty;
  wire queue_flush_valid;
  wire [DBD_DESC_W-1:0] queue_flush_desc;
  wire pop_valid;
  wire [DBD_VNO_W-1:0] pop_vno;
  wire sch_dec_valid;
  wire [DBD_DESC_W-1:0] sch_dec_desc;
  wire sch_resv_valid;
  wire [DBD_VNO_W-1:0] sch_resv_vno;
  wire done_flush_valid;
  wire [DBD_DESC_W-1:0] done_flush_desc;
  wire rec_pt_req;
  wire sch_rec_valid;
  wire [DBD_DESC_W-1:0] sch_rec_desc;
  wire [DBD_VNO_W-1:0] sch_rec_vno;
  reg decoding;
  reg [DBD_DESC_W-1:0] decode_desc;

  dbd_sch_fifo u_fifo (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_vno_en       (cfg_vno_en),
      .push_valid       (push_valid),
      .push_vno         (push_vno),
      .push_desc        (push_desc),
      .pop_valid        (pop_valid),
      .pop_vno          (pop_vno),
      .fifo_head        (fifo_head),
      .fifo_nonempty    (fifo_nonempty),
      .queue_flush_valid(queue_flush_valid),
      .queue_flush_desc (queue_flush_desc)
  );

  dbd_sch_drr u_drr (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_vno_en       (cfg_vno_en),
      .cfg_vno_quantum  ({NV{QUANTUM[DBD_QUANTUM_W-1:0]}}),
      .cfg_vno_icap     ({(NV * DBD_ITER_W) {1'b0}}),
      .out_ring_avail   ({NV{1'b1}}),
      .fifo_head        (fifo_head),
      .fifo_nonempty    (fifo_nonempty),
      .pop_valid        (pop_valid),
      .pop_vno          (pop_vno),
      .meta_wr_en       (1'b0),
      .meta_wr_addr     ({DBD_DESC_W{1'b0}}),
      .meta_wr_data     ({SCH_META_W{1'b0}}),
      .dmp_end_valid    (1'b0),
      .dmp_end_desc     ({DBD_DESC_W{1'b0}}),
      .dmp_end_esno     ({DBD_ESNO_W{1'b0}}),
      .sch_dec_valid    (sch_dec_valid),
      .ldpc_dec_ready   (1'b1),
      .sch_dec_desc     (sch_dec_desc),
      .sch_dec_dir      (),
      .sch_dec_icap     (),
      .sch_resv_valid   (sch_resv_valid),
      .sch_resv_vno     (sch_resv_vno),
      .ldpc_done_valid  (ldpc_done_valid),
      .ldpc_done_desc   (decode_desc),
      .ldpc_done_iters  ({DBD_ITER_W{1'b0}}),
      .ldpc_done_clocks ({{(DBD_DCLK_W - 2) {1'b0}}, done_clocks}),
      .ldpc_done_synd_ok(1'b1),
      .ldpc_done_crc_ok (1'b1),
      .sch_dstat_valid  (),
      .sch_dstat_vno    (),
      .sch_dstat_clocks (),
      .sch_dstat_iters  (),
      .sch_unresv_valid (),
      .sch_unresv_vno   (),
      .done_flush_valid (done_flush_valid),
      .done_flush_desc  (done_flush_desc),
      .rec_pt_req       (rec_pt_req),
      .rec_pt_addr      (),
      .rec_pt_gnt       (rec_pt_req),
      .pt_rd_page       ({DBD_PAGE_W{1'b0}}),
      .sch_rec_valid    (sch_rec_valid),
      .out_rec_ready    (1'b1),
      .sch_rec_desc     (sch_rec_desc),
      .sch_rec_page     (),
      .sch_rec_vno      (sch_rec_vno),
      .sch_rec_car      (),
      .sch_rec_sfn      (),
      .sch_rec_slot     (),
      .sch_rec_modcod   (),
      .sch_rec_mod      (),
      .sch_rec_code     (),
      .sch_rec_long     (),
      .sch_rec_sftime   (),
      .sch_rec_esno     (),
      .sch_rec_timing   (),
      .sch_rec_freq     (),
      .sch_rec_iters    (),
      .sch_rec_synd_ok  (),
      .sch_rec_crc_ok   (),
      .sch_rec_clocks   (),
      .sch_rec_bytes    ()
  );

  // CODEWORDS IN DEMAPPING ORDER
  // Per VNO, the codewords pushed and not yet dispatched or flushed, oldest first, and the
  // codeword dispatched last with its VNO.
  reg [DBD_DESC_W-1:0] order[0:NV-1][0:QUEUE-1];
  reg [2:0] order_count[0:NV-1];
  reg [ND-1:0] live;  // pushed and not yet recorded or flushed
  reg [DBD_DESC_W-1:0] dispatch_desc;
  reg [DBD_VNO_W-1:0] dispatch_vno;
  reg dispatch_open;  // dispatched and not yet recorded or flushed

  integer v;
  integer q;

  always @(posedge clk) begin
    if (!rst_n) begin
      live <= {ND{1'b0}};
      decoding <= 1'b0;
      dispatch_open <= 1'b0;
      for (v = 0; v < NV; v = v + 1) order_count[v] <= 3'd0;
    end else begin
      for (v = 0; v < NV; v = v + 1) begin : l_order
        reg [2:0] count;
        count = order_count[v];
        if (pop_valid && (pop_vno == v)) begin
          for (q = 0; q < QUEUE - 1; q = q + 1) order[v][q] <= order[v][q+1];
          count = count - 3'd1;
        end
        if (push_valid && (push_vno == v)) begin
          order[v][count[1:0]] <= push_desc;
          count = count + 3'd1;
        end
        order_count[v] <= count;
      end
      if (push_valid) live[push_desc] <= 1'b1;
      if (sch_rec_valid) live[sch_rec_desc] <= 1'b0;
      if (done_flush_valid) live[done_flush_desc] <= 1'b0;
      if (sch_dec_valid) decoding <= 1'b1;
      if (ldpc_done_valid) decoding <= 1'b0;
      if (pop_valid) dispatch_open <= 1'b1;
      if (sch_rec_valid || done_flush_valid) dispatch_open <= 1'b0;
    end
    if (pop_valid) begin
      dispatch_desc <= order[pop_vno][0];
      dispatch_vno  <= pop_vno;
    end
    if (sch_dec_valid) decode_desc <= sch_dec_desc;
  end

  // ENVIRONMENT
  // dmp ends each codeword once and a VNO holds at most QUEUE codewords. The decoder
  // reports only the codeword it took.
  reg [2:0] held[0:NV-1];
  always @(*) begin
    for (v = 0; v < NV; v = v + 1) held[v] = order_count[v] + ((dispatch_open && (dispatch_vno == v)) ? 3'd1 : 3'd0);
  end

  always @(posedge clk) begin
    if (push_valid) begin
      assume (rst_n && (push_desc < ND) && !live[push_desc]);
      assume (!(dispatch_open && (dispatch_desc == push_desc)));
      assume (held[push_vno] < QUEUE);
    end
    if (ldpc_done_valid) assume (decoding && !sch_dec_valid && (done_clocks != 2'd0));
  end

  // REACH
  reg [2:0] records[0:NV-1];
  always @(posedge clk) begin
    for (v = 0; v < NV; v = v + 1) begin
      if (!rst_n) records[v] <= 3'd0;
      else if (sch_rec_valid && (sch_rec_vno == v) && (records[v] != 3'd7)) records[v] <= records[v] + 3'd1;
    end
  end

`ifdef REACH
  // The reach task expects this check to fail, which shows a trace with two records for
  // each VNO inside the depth of the order task.
  always @(posedge clk) begin
    if (rst_n) r_two_each : assert (!((records[0] >= 3'd2) && (records[1] >= 3'd2)));
  end
`else
  // CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      if (pop_valid) begin
        a_pop_head :
        assert ((order_count[pop_vno] != 3'd0) &&
                (fifo_head[pop_vno*DBD_DESC_W+:DBD_DESC_W] == order[pop_vno][0]));
      end
      if (sch_resv_valid) a_dispatch_vno : assert (sch_resv_vno == dispatch_vno);
      if (sch_dec_valid) a_dispatch_desc : assert (sch_dec_desc == dispatch_desc);
      if (sch_rec_valid) begin
        a_rec_order : assert (dispatch_open && (sch_rec_desc == dispatch_desc));
        a_rec_vno : assert (sch_rec_vno == dispatch_vno);
      end
      a_no_flush : assert (!done_flush_valid && !queue_flush_valid);
    end
  end


  // INDUCTION INVARIANTS
  // The queues hold the ghost lists, and the scheduler state agrees with the codeword in
  // dispatch, so the checks above hold from any state the invariants allow.
  wire [SCH_DRR_W-1:0] drr_state = u_drr.drr_state;
  wire [SCH_REC_W-1:0] rec_state = u_drr.rec_state;
  wire rec_page_due = u_drr.rec_page_due;
  wire [DBD_VNO_W-1:0] round_vno = u_drr.round_vno;
  wire in_dispatch = (drr_state != SCH_DRR_SCAN) || (rec_state != SCH_REC_IDLE);
  reg [ND-1:0] member;
  reg lists_apart;
  integer w;
  integer j;

  always @(*) begin
    member = {ND{1'b0}};
    lists_apart = 1'b1;
    for (v = 0; v < NV; v = v + 1) begin
      for (q = 0; q < QUEUE; q = q + 1) begin
        if (q < order_count[v]) begin
          if ((order[v][q] >= ND) || member[order[v][q]] ||
              (dispatch_open && (order[v][q] == dispatch_desc))) begin
            lists_apart = 1'b0;
          end
          member[order[v][q]] = 1'b1;
        end
      end
    end
    if (dispatch_open) member[dispatch_desc] = 1'b1;
    if (dispatch_open && (dispatch_desc >= ND)) lists_apart = 1'b0;
  end

  generate
    genvar gv;
    genvar gq;
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_list
      wire [DBD_DESC_W:0] count = u_fifo.count[gv];
      wire [2:0] ghost = order_count[gv];
      always @(posedge clk) begin
        if (rst_n) begin
          i_count : assert (count == {5'd0, ghost});
          i_room : assert (ghost + ((dispatch_open && (dispatch_vno == gv)) ? 3'd1 : 3'd0) <= QUEUE);
          if (ghost != 3'd0) begin
            i_head : assert (u_fifo.head[gv] == order[gv][0]);
            i_tail : assert (u_fifo.tail[gv] == order[gv][ghost[1:0]-2'd1]);
          end
        end
      end
      for (gq = 0; gq < QUEUE - 1; gq = gq + 1) begin : g_link
        always @(posedge clk) begin
          if (rst_n && (gq + 1 < ghost)) begin
            i_link : assert (u_fifo.next_desc[order[gv][gq]] == order[gv][gq+1]);
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      i_live : assert (live == member);
      i_apart : assert (lists_apart);
      i_state : assert ((drr_state != 2'd3) && (in_dispatch == dispatch_open));
      i_round : assert (!dispatch_open || (round_vno == dispatch_vno));
      i_record_scan : assert ((rec_state == SCH_REC_IDLE) || (drr_state == SCH_DRR_SCAN));
      i_decoding : assert (decoding == (drr_state == SCH_DRR_BUSY));
      i_dec_valid : assert (!sch_dec_valid || (drr_state == SCH_DRR_DISP));
      i_resv : assert (!sch_resv_valid || ((drr_state == SCH_DRR_DISP) && !sch_dec_valid));
      i_flush : assert (!u_drr.done_flush_valid && !queue_flush_valid);
      if (drr_state != SCH_DRR_SCAN) i_dec_desc : assert (sch_dec_desc == dispatch_desc);
      if (drr_state == SCH_DRR_BUSY) i_decode_desc : assert (decode_desc == dispatch_desc);
      if (rec_state != SCH_REC_IDLE) begin
        i_rec_desc : assert ((sch_rec_desc == dispatch_desc) && (sch_rec_vno == dispatch_vno));
      end
      i_rec_valid : assert (!sch_rec_valid || ((rec_state == SCH_REC_OFFER) && !rec_page_due));
      i_offer : assert ((rec_state != SCH_REC_OFFER) || rec_page_due || sch_rec_valid);
      i_due : assert (!rec_page_due || (rec_state == SCH_REC_OFFER));
    end
  end
`endif

endmodule
