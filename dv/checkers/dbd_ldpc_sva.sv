// Assertions on the handshakes, queues and invariants of dbd_ldpc.
module dbd_ldpc_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [ 13:0] cfg_addr,
    input logic [ 31:0] cfg_wdata,
    input logic         cfg_write,
    input logic         cfg_ldpc_valid,
    input logic         ldpc_cfg_ready,
    input logic         ldpc_cfg_err,
    input logic         sch_dec_valid,
    input logic         ldpc_dec_ready,
    input logic [ 32:0] sch_dec_dir,
    input logic         ldpc_rd_req,
    input logic         sch_ldpc_rgnt,
    input logic [  6:0] ldpc_rd_word,
    input logic         sch_ldpc_rvalid,
    input logic         ldpc_wr_req,
    input logic         sch_ldpc_wgnt,
    input logic [  6:0] ldpc_wr_word,
    input logic [383:0] ldpc_wr_data,
    input logic         ldpc_done_valid,
    input logic         wb_word_done,
    input logic         wb_act,
    input logic         is_fire,
    input logic [  6:0] is_col,
    input logic         post_re,
    input logic [  6:0] post_raddr,
    input logic         post_we,
    input logic [  6:0] post_waddr,
    input logic         chk_re,
    input logic [  5:0] chk_raddr,
    input logic         chk_we,
    input logic [  5:0] chk_waddr,
    input logic         rp_chk_re,
    input logic         rp_re,
    input logic         wr_valid,
    input logic [  6:0] wr_col,
    input logic [127:0] pending,
    input logic [  6:0] fifo_used,
    input logic [  6:0] layers_ready,
    input logic         dec_run,
    input logic [  2:0] fetch_count,
    input logic         ret_valid,
    input logic         pos_full,
    input logic         layer_final,
    input logic [  4:0] f_pos,
    input logic [  6:0] f_layer,
    input logic [  6:0] dec_layers,
    input logic         load_state,
    input logic         ld_we,
    input logic         sch_code_rel_valid,
    input logic [  3:0] sch_code_rel_id,
    input logic [127:0] use_count_flat,
    input logic [ 15:0] use_inc,
    input logic         s3_chk_we,
    input logic [ 47:0] s3_beta_lane
);

  // CONFIGURATION BUS
  // one-clock answer, only to a pending access, within 60 clocks
  a_cfg_ready_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ldpc_cfg_ready |-> cfg_ldpc_valid);
  a_cfg_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ldpc_cfg_ready |=> !ldpc_cfg_ready);
  a_cfg_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cfg_ldpc_valid
  ) |-> ##[1:60] ldpc_cfg_ready);

  // LLR BUFFER REQUESTS
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_rd_req && !sch_ldpc_rgnt |=> ldpc_rd_req && $stable(
      ldpc_rd_word
  ));
  a_rd_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) ldpc_rd_req |-> ldpc_rd_word < 7'd96);
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_wr_req && !sch_ldpc_wgnt |=> ldpc_wr_req && $stable(
      ldpc_wr_word
  ) && $stable(
      ldpc_wr_data
  ));
  // a completed write-back word loads the write registers only when they are free
  a_wr_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) wb_word_done |-> !ldpc_wr_req || sch_ldpc_wgnt);
  // the hard-decision banks are read at the write-back column for the whole write-back phase
  a_issue_not_in_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) wb_act |-> !is_fire);
  a_wr_word_range :
  assert property (@(posedge clk) disable iff (!rst_n) ldpc_wr_req |-> ldpc_wr_word < 7'd24);
  a_rvalid_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) sch_ldpc_rvalid |-> load_state);
  // the port registers its read data, so the load writes a word in the clock it arrives
  a_load_on_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) sch_ldpc_rvalid |-> ld_we);

  // DISPATCH AND REPORT
  // exactly one report per dispatch, and no dispatch while one is open
  logic open_dispatch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_dispatch <= 1'b0;
    else if (sch_dec_valid && ldpc_dec_ready) open_dispatch <= 1'b1;
    else if (ldpc_done_valid) open_dispatch <= 1'b0;
  end

  a_dispatch_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ldpc_dec_ready |-> !open_dispatch || ldpc_done_valid);
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) ldpc_done_valid |-> open_dispatch);
  a_dispatch_cols :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_dec_valid && ldpc_dec_ready |-> sch_dec_dir[25:19] != 7'd0 && sch_dec_dir[25:19] <= 7'd96);

  // POSTERIOR SCOREBOARD
  // From the posterior RAM ports: writes after a dispatch and before its first read are the
  // channel load. Every later write must belong to the oldest read not yet written back, and
  // no read of that column may fall between the two, the clock of the write included. Reads
  // that are never written back (the read-only pass, a stopped pass) are dropped at the next
  // dispatch.
  typedef struct {
    int col;
    longint clock;
  } post_read_t;
  post_read_t post_reads[$];
  longint now;
  longint last_read[128];
  logic loading;
  logic order_bad;
  logic pending_bad;
  wire dispatch = sch_dec_valid && ldpc_dec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_reads.delete();
      now <= 0;
      loading <= 1'b0;
      order_bad <= 1'b0;
      pending_bad <= 1'b0;
    end else begin
      now <= now + 1;
      order_bad <= 1'b0;
      pending_bad <= 1'b0;
      if (dispatch) begin
        post_reads.delete();
        loading <= 1'b1;
      end else begin
        if (post_we && !loading) begin
          if (post_reads.size() == 0 || post_reads[0].col != int'(post_waddr)) begin
            order_bad <= 1'b1;
          end else begin
            automatic post_read_t rd = post_reads.pop_front();
            pending_bad <= last_read[post_waddr] > rd.clock || (post_re && post_raddr == post_waddr);
          end
        end
        if (post_re) begin
          loading <= 1'b0;
          post_reads.push_back('{int'(post_raddr), now});
          last_read[post_raddr] <= now;
        end
      end
    end
  end

  a_write_of_read :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad);
  a_no_read_of_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_bad);
  a_no_read_of_written :
  assert property (@(posedge clk) disable iff (!rst_n) is_fire && wr_valid |-> is_col != wr_col);
  a_write_was_pending :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && dec_run |-> pending[wr_col]);

  // EDGE ORDER
  // Every pass reads the columns of the code's edges in matrix RAM order from BASE. A layer ends
  // at EOL or after 32 edges, and the pass after LAYERS layers. The matrix is kept from the
  // writes that the configuration port accepts, and across reset, as the RAM is.
  logic [15:0] matrix[4096];
  logic [4095:0] matrix_known;
  logic [11:0] edge_base;
  logic [6:0] edge_layers;
  logic [11:0] edge_addr;
  logic [6:0] edge_layer;
  logic [4:0] edge_pos;
  logic edge_bad;
  logic [15:0] edge_entry;
  assign edge_entry = matrix[edge_addr];

  initial matrix_known = '0;

  always @(posedge clk) begin
    if (rst_n && cfg_ldpc_valid && ldpc_cfg_ready && cfg_write && !ldpc_cfg_err && cfg_addr < 14'h1000) begin
      matrix[cfg_addr[11:0]] <= cfg_wdata[15:0];
      matrix_known[cfg_addr[11:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_bad <= 1'b0;
    end else begin
      edge_bad <= 1'b0;
      if (dispatch) begin
        edge_base <= sch_dec_dir[11:0];
        edge_layers <= sch_dec_dir[18:12];
        edge_addr <= sch_dec_dir[11:0];
        edge_layer <= '0;
        edge_pos <= '0;
      end else if (post_re) begin
        edge_bad <= !matrix_known[edge_addr] || post_raddr != edge_entry[14:8];
        if (edge_entry[15] || edge_pos == 5'd31) begin
          edge_pos <= '0;
          if (edge_layer == edge_layers - 7'd1) begin
            edge_layer <= '0;
            edge_addr <= edge_base;
          end else begin
            edge_layer <= edge_layer + 7'd1;
            edge_addr <= edge_addr + 12'd1;
          end
        end else begin
          edge_pos <= edge_pos + 5'd1;
          edge_addr <= edge_addr + 12'd1;
        end
      end
    end
  end

  a_edge_order :
  assert property (@(posedge clk) disable iff (!rst_n) !edge_bad);

  // CHECK RAM READS
  // Per layer and pass the check RAM is read at the layer's first edge, written with the new
  // message and read again by the replay, so a write finds exactly two reads of its layer since
  // the last write (the replay read before the first pass counts as done at the dispatch).
  int chk_reads[64];
  logic chk_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_bad <= 1'b0;
      for (int l = 0; l < 64; l++) chk_reads[l] <= 1;
    end else begin
      chk_bad <= 1'b0;
      if (dispatch) begin
        for (int l = 0; l < 64; l++) chk_reads[l] <= 1;
      end else begin
        for (int l = 0; l < 64; l++) begin
          automatic int reads = chk_reads[l] + int'(chk_re && chk_raddr == 6'(l));
          if (chk_we && chk_waddr == 6'(l)) begin
            if (reads != 2) chk_bad <= 1'b1;
            chk_reads[l] <= 0;
          end else begin
            chk_reads[l] <= reads;
          end
        end
      end
    end
  end

  a_check_reads :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_bad);

  // LAYER FIFO AND REPLAY
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_used <= 7'd64);
  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rp_re |-> fifo_used != 7'd0);
  a_replay_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rp_chk_re |-> layers_ready != 7'd0);

  // MATRIX PREFETCH
  a_fetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_count <= 3'd4);
  // the look-ahead compares hold the compares of the current position and layer
  a_fetch_pos_full :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid |-> pos_full == (f_pos == 5'd31));
  a_fetch_layer_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid |-> layer_final == (f_layer == dec_layers - 7'd1));

  // LAYER OFFSET
  // every lane group forms the new message of a layer with the same offset, 1 to 4
  a_beta_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3_chk_we |-> s3_beta_lane == {16{s3_beta_lane[2:0]}} && s3_beta_lane[2:0] >= 3'd1
      && s3_beta_lane[2:0] <= 3'd4);
  c_beta_max :
  cover property (@(posedge clk) disable iff (!rst_n) s3_chk_we && s3_beta_lane[2:0] == 3'd4);

  // IN-USE COUNTS
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_code_rel_valid |-> use_count_flat[sch_code_rel_id*8+:8] != 8'd0 || use_inc[sch_code_rel_id]);

endmodule

bind dbd_ldpc dbd_ldpc_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_addr(cfg_addr),
    .cfg_wdata(cfg_wdata),
    .cfg_write(cfg_write),
    .cfg_ldpc_valid(cfg_ldpc_valid),
    .ldpc_cfg_ready(ldpc_cfg_ready),
    .ldpc_cfg_err(ldpc_cfg_err),
    .sch_dec_valid(sch_dec_valid),
    .ldpc_dec_ready(ldpc_dec_ready),
    .sch_dec_dir(sch_dec_dir),
    .ldpc_rd_req(ldpc_rd_req),
    .sch_ldpc_rgnt(sch_ldpc_rgnt),
    .ldpc_rd_word(ldpc_rd_word),
    .sch_ldpc_rvalid(sch_ldpc_rvalid),
    .ldpc_wr_req(ldpc_wr_req),
    .sch_ldpc_wgnt(sch_ldpc_wgnt),
    .ldpc_wr_word(ldpc_wr_word),
    .ldpc_wr_data(ldpc_wr_data),
    .ldpc_done_valid(ldpc_done_valid),
    .wb_word_done(u_ctrl.rd_valid && u_ctrl.rd_done),
    .wb_act(u_ctrl.wb_act),
    .is_fire(is_fire),
    .is_col(is_col),
    .post_re(u_core.u_post.ram_re),
    .post_raddr(u_core.u_post.ram_raddr),
    .post_we(u_core.u_post.ram_we),
    .post_waddr(u_core.u_post.ram_waddr),
    .chk_re(u_core.u_chk.ram_re),
    .chk_raddr(u_core.u_chk.ram_raddr),
    .chk_we(u_core.u_chk.ram_we),
    .chk_waddr(u_core.u_chk.ram_waddr),
    .rp_chk_re(rp_chk_re),
    .rp_re(rp_re),
    .wr_valid(wr_valid),
    .wr_col(wr_col),
    .pending(u_issue.pending),
    .fifo_used(u_issue.fifo_used),
    .layers_ready(u_issue.layers_ready),
    .dec_run(dec_run),
    .fetch_count(u_fetch.q_count),
    .ret_valid(u_fetch.ret_valid),
    .pos_full(u_fetch.pos_full),
    .layer_final(u_fetch.layer_final),
    .f_pos(u_fetch.f_pos),
    .f_layer(u_fetch.f_layer),
    .dec_layers(u_fetch.dec_layers),
    .load_state(u_ctrl.state == 2'd1),
    .ld_we(ld_we),
    .sch_code_rel_valid(sch_code_rel_valid),
    .sch_code_rel_id(sch_code_rel_id),
    .use_count_flat({
      u_cfg.use_count[15],
      u_cfg.use_count[14],
      u_cfg.use_count[13],
      u_cfg.use_count[12],
      u_cfg.use_count[11],
      u_cfg.use_count[10],
      u_cfg.use_count[9],
      u_cfg.use_count[8],
      u_cfg.use_count[7],
      u_cfg.use_count[6],
      u_cfg.use_count[5],
      u_cfg.use_count[4],
      u_cfg.use_count[3],
      u_cfg.use_count[2],
      u_cfg.use_count[1],
      u_cfg.use_count[0]
    }),
    .use_inc(u_cfg.use_inc),
    .s3_chk_we(s3_chk_we),
    .s3_beta_lane(s3_beta_lane)
);
