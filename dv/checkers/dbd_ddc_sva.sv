module dbd_ddc_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        adc_valid,
    input logic        tmr_sf_strobe,
    input logic [ 7:0] cfg_car_en,
    input logic [23:0] cfg_car_decim,
    input logic [ 7:0] ddc_mf_valid,
    input logic [ 7:0] ddc_mf_sf,
    input logic        ddc_sf_pulse,
    input logic [ 1:0] ddc_sfn
);

  // STROBE COUNTER
  a_strobe_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (adc_valid && tmr_sf_strobe) |=> ddc_sf_pulse);

  a_strobe_only :
  assert property (@(posedge clk) disable iff (!rst_n) !(adc_valid && tmr_sf_strobe) |=> !ddc_sf_pulse);

  a_strobe_count :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_sf_pulse |-> ddc_sfn == $past(
      ddc_sfn
  ) + 2'd1);

  a_strobe_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ddc_sf_pulse |-> $stable(ddc_sfn));

  // PER CARRIER OUTPUT
  genvar c;
  generate
    for (c = 0; c < 8; c++) begin : g_car
      a_disabled_silent :
      assert property (@(posedge clk) disable iff (!rst_n) !cfg_car_en[c] |=> !ddc_mf_valid[c]);

      // One ADC sample per clock and at least one halving stage.
      a_output_spacing :
      assert property (@(posedge clk) disable iff (!rst_n) ddc_mf_valid[c] |=> !ddc_mf_valid[c]);

      a_mark_valid :
      assert property (@(posedge clk) disable iff (!rst_n) ddc_mf_sf[c] |-> ddc_mf_valid[c]);

      c_output :
      cover property (@(posedge clk) disable iff (!rst_n) ddc_mf_valid[c] && ddc_mf_sf[c]);
    end
  endgenerate

endmodule

module dbd_ddc_hb_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       car_en,
    input logic [2:0] stages,
    input logic [6:0] pending,
    input logic [6:0] odd_next,
    input logic       select_valid,
    input logic [2:0] select_stage,
    input logic       in_valid,
    input logic       result_next,
    input logic [2:0] x5_stage
);

  wire [6:0] stage_input = {7{result_next}} & (7'b1 << (x5_stage + 3'd1)) | {6'b0, in_valid};
  wire [6:0] used_stages = (7'b1 << stages) - 7'b1;

  // The engine must read a pending stage before its next odd input shifts the odd line.
  genvar s;
  generate
    for (s = 0; s < 7; s++) begin : g_stage
      a_no_overrun :
      assert property (@(posedge clk) disable iff (!rst_n || !car_en)
          (stage_input[s] && odd_next[s] && pending[s]) |-> (select_valid && select_stage == s));

      c_busy :
      cover property (@(posedge clk) disable iff (!rst_n) pending[s] && select_stage != s);
    end
  endgenerate

  a_pending_in_chain :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & ~used_stages) == 7'b0);

  a_select_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_valid |-> ((pending & ((7'b1 << select_stage) - 7'b1)) == 7'b0));

  // The stage state is cleared from the registered enable, one clock after EN falls.
  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) !car_en |=> ##1 pending == 7'b0);

endmodule

bind dbd_ddc dbd_ddc_sva u_dbd_ddc_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .adc_valid    (adc_valid),
    .tmr_sf_strobe(tmr_sf_strobe),
    .cfg_car_en   (cfg_car_en),
    .cfg_car_decim(cfg_car_decim),
    .ddc_mf_valid (ddc_mf_valid),
    .ddc_mf_sf    (ddc_mf_sf),
    .ddc_sf_pulse (ddc_sf_pulse),
    .ddc_sfn      (ddc_sfn)
);

bind dbd_ddc_hb dbd_ddc_hb_sva u_dbd_ddc_hb_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .car_en      (car_en),
    .stages      (stages),
    .pending     (pending),
    .odd_next    (odd_next),
    .select_valid(select_valid),
    .select_stage(select_stage),
    .in_valid    (in_valid),
    .result_next (result_next),
    .x5_stage    (x5_stage)
);
