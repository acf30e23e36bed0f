// Handshake and scan invariants of dbd_btp.
module dbd_btp_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_btp_valid,
    input logic        btp_cfg_ready,
    input logic [ 7:0] cfg_vno_en,
    input logic [87:0] plan_cap,
    input logic [87:0] plan_count0,
    input logic [87:0] plan_count1,
    input logic        btp_win_valid,
    input logic [ 2:0] btp_win_vno,
    input logic        btp_ooo_valid,
    input logic [ 2:0] btp_ooo_vno,
    input logic [ 7:0] head_valid,
    input logic [ 7:0] load_busy,
    input logic        load_req,
    input logic        load_gnt,
    input logic [ 2:0] load_vno,
    input logic        due_valid,
    // read by meet_btp only
    input logic        cfg_ram_write,
    input logic        cfg_reg_write,
    input logic        issue_any,
    input logic [ 2:0] issue_pick,
    input logic [87:0] scan_index,
    input logic [ 7:0] swap_req
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // CONFIGURATION BUS
  a_cfg_answer :
  assert property ($rose(cfg_btp_valid) |-> ##[1:3] btp_cfg_ready);
  a_cfg_ready_with_valid :
  assert property (btp_cfg_ready |-> cfg_btp_valid);
  a_cfg_ready_pulse :
  assert property (btp_cfg_ready |=> !btp_cfg_ready);

  // PLAN REGISTERS
  logic count_over;
  always_comb begin
    count_over = 1'b0;
    for (int v = 0; v < 8; v++) begin
      if (plan_count0[v*11+:11] > plan_cap[v*11+:11] || plan_count1[v*11+:11] > plan_cap[v*11+:11]) begin
        count_over = 1'b1;
      end
    end
  end

  a_count_within_cap :
  assert property (!count_over);

  // WINDOWS
  a_ooo_with_window :
  assert property (btp_ooo_valid |-> btp_win_valid && btp_ooo_vno == btp_win_vno);
  a_window_enabled_vno :
  assert property (btp_win_valid |-> (($past(cfg_vno_en) >> btp_win_vno) & 8'd1) != 8'd0);

  // A head is reloaded through the RAM and the multiplier, so one VNO never issues in two
  // consecutive clocks.
  a_vno_spacing :
  assert property (btp_win_valid |=> !(btp_win_valid && btp_win_vno == $past(btp_win_vno)));

  // SCAN
  a_head_or_load :
  assert property ((head_valid & load_busy) == 8'd0);
  a_one_load_per_vno :
  assert property (load_req && load_gnt |-> !load_busy[load_vno]);
  a_load_returns :
  assert property (load_req && load_gnt |-> ##4 due_valid);

  // COVERAGE
  c_out_of_order :
  cover property (btp_ooo_valid);
  c_back_to_back :
  cover property (btp_win_valid ##1 btp_win_valid);

endmodule

bind dbd_btp dbd_btp_sva u_btp_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfg_btp_valid(cfg_btp_valid),
    .btp_cfg_ready(btp_cfg_ready),
    .cfg_vno_en   (cfg_vno_en),
    .plan_cap     (cap_flat),
    .plan_count0  (count0_flat),
    .plan_count1  (count1_flat),
    .btp_win_valid(btp_win_valid),
    .btp_win_vno  (btp_win_vno),
    .btp_ooo_valid(btp_ooo_valid),
    .btp_ooo_vno  (btp_ooo_vno),
    .head_valid   (u_scan.head_valid),
    .load_busy    (u_scan.load_busy),
    .load_req     (load_req),
    .load_gnt     (load_gnt),
    .load_vno     (load_vno),
    .due_valid    (due_valid),
    .cfg_ram_write(cfg_ram_write),
    .cfg_reg_write(cfg_reg_write),
    .issue_any    (u_scan.issue_any),
    .issue_pick   (u_scan.issue_pick),
    .scan_index   ({
      u_scan.scan_index[7],
      u_scan.scan_index[6],
      u_scan.scan_index[5],
      u_scan.scan_index[4],
      u_scan.scan_index[3],
      u_scan.scan_index[2],
      u_scan.scan_index[1],
      u_scan.scan_index[0]
    }),
    .swap_req     (u_scan.swap_req)
);
