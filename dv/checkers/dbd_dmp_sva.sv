module dbd_dmp_sva (
    input logic clk,
    input logic rst_n,
    input logic trk_seg_valid,
    input logic trk_seg_first,
    input logic seg_buffer_free,
    input logic trk_bend_valid,
    input logic [2:0] trk_bend_car,
    input logic [1:0] trk_bend_code,
    input logic sch_adm_valid,
    input logic [2:0] sch_adm_car,
    input logic sch_adm_grant,
    input logic [6:0] sch_adm_desc,
    input logic dmp_wr_req,
    input logic sch_dmp_gnt,
    input logic [6:0] dmp_wr_desc,
    input logic [6:0] dmp_wr_word,
    input logic [383:0] dmp_wr_data,
    input logic dmp_end_valid,
    input logic [6:0] dmp_end_desc,
    input logic [1:0] dmp_end_code,
    input logic [23:0] queue_fill,
    input logic [7:0] end_pending
);

  // WRITE HANDSHAKE
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmp_wr_req && !sch_dmp_gnt |=> dmp_wr_req && $stable(
      dmp_wr_desc
  ) && $stable(
      dmp_wr_word
  ) && $stable(
      dmp_wr_data
  ))
  else $error("write request dropped or changed before its grant");

  a_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_wr_req |-> dmp_wr_word < 7'd96)
  else $error("word index beyond the codeword");

  // SEGMENT STAGING
  a_seg_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) trk_seg_valid && trk_seg_first |-> seg_buffer_free)
  else $error("segment arrived without a free staging buffer");

  // DESCRIPTOR QUEUES AND OPEN BURSTS
  // Violations are registered from the values before the clock edge and asserted one clock later, so the
  // checks do not depend on the order in which the simulator samples state written at the same edge.
  logic [127:0] open_desc;
  logic queue_over;
  logic push_full;
  logic pop_empty;
  logic end_overwrite;
  logic grant_clash;
  logic end_orphan;
  logic write_orphan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_desc <= '0;
      queue_over <= 1'b0;
      push_full <= 1'b0;
      pop_empty <= 1'b0;
      end_overwrite <= 1'b0;
      grant_clash <= 1'b0;
      end_orphan <= 1'b0;
      write_orphan <= 1'b0;
    end else begin
      queue_over <= 1'b0;
      push_full <= 1'b0;
      pop_empty <= 1'b0;
      end_overwrite <= 1'b0;
      for (int c = 0; c < 8; c++) begin
        if (queue_fill[c*3+:3] > 3'd5) queue_over <= 1'b1;
        if (sch_adm_valid && sch_adm_grant && (sch_adm_car == c) && (queue_fill[c*3+:3] == 3'd5))
          push_full <= 1'b1;
        if (trk_bend_valid && (trk_bend_car == c) && (trk_bend_code inside {2'd0, 2'd1})) begin
          if (queue_fill[c*3+:3] == 3'd0) pop_empty <= 1'b1;
          if (end_pending[c]) end_overwrite <= 1'b1;
        end
      end
      grant_clash  <= sch_adm_valid && sch_adm_grant && open_desc[sch_adm_desc];
      end_orphan   <= dmp_end_valid && !open_desc[dmp_end_desc];
      write_orphan <= dmp_wr_req && sch_dmp_gnt && !open_desc[dmp_wr_desc];
      if (dmp_end_valid) open_desc[dmp_end_desc] <= 1'b0;
      if (sch_adm_valid && sch_adm_grant) open_desc[sch_adm_desc] <= 1'b1;
    end
  end

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_over)
  else $error("more than five granted descriptors queued for a carrier");

  a_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) !push_full)
  else $error("grant pushed into a full descriptor queue");

  a_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_empty)
  else $error("burst end without a granted descriptor");

  a_end_single :
  assert property (@(posedge clk) disable iff (!rst_n) !end_overwrite)
  else $error("burst end pushed into a full end queue");

  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_clash)
  else $error("descriptor granted again before its end");

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) !end_orphan)
  else $error("end for a descriptor that is not open");

  a_write_open :
  assert property (@(posedge clk) disable iff (!rst_n) !write_orphan)
  else $error("write for a descriptor that has ended or was never granted");

  a_end_code :
  assert property (@(posedge clk) disable iff (!rst_n) dmp_end_valid |-> dmp_end_code inside {2'd0, 2'd1})
  else $error("end code other than DONE or ABORT");

  c_queue_deep :
  cover property (@(posedge clk) disable iff (!rst_n)
    sch_adm_valid && sch_adm_grant && (queue_fill[sch_adm_car*3+:3] >= 3'd2));

  c_abort_end :
  cover property (@(posedge clk) disable iff (!rst_n) dmp_end_valid && dmp_end_code == 2'd1);

endmodule

bind dbd_dmp_stage dbd_dmp_sva u_dmp_sva (
    .clk(clk),
    .rst_n(rst_n),
    .trk_seg_valid(trk_seg_valid),
    .trk_seg_first(trk_seg_first),
    .seg_buffer_free(buf_state[fill_turn] == 2'd0),
    .trk_bend_valid(trk_bend_valid),
    .trk_bend_car(trk_bend_car),
    .trk_bend_code(trk_bend_code),
    .sch_adm_valid(sch_adm_valid),
    .sch_adm_car(sch_adm_car),
    .sch_adm_grant(sch_adm_grant),
    .sch_adm_desc(sch_adm_desc),
    .dmp_wr_req(dmp_wr_req),
    .sch_dmp_gnt(sch_dmp_gnt),
    .dmp_wr_desc(dmp_wr_desc),
    .dmp_wr_word(dmp_wr_word),
    .dmp_wr_data(dmp_wr_data),
    .dmp_end_valid(dmp_end_valid),
    .dmp_end_desc(dmp_end_desc),
    .dmp_end_code(dmp_end_code),
    .queue_fill({
      queue_fill[7],
      queue_fill[6],
      queue_fill[5],
      queue_fill[4],
      queue_fill[3],
      queue_fill[2],
      queue_fill[1],
      queue_fill[0]
    }),
    .end_pending({
      end_pending[7],
      end_pending[6],
      end_pending[5],
      end_pending[4],
      end_pending[3],
      end_pending[2],
      end_pending[1],
      end_pending[0]
    })
);
