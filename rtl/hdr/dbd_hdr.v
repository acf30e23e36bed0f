// Header decoder, slot validation and admission requests for all carriers.
module dbd_hdr (
    clk,
    rst_n,
    lre_sym_valid,
    lre_sym_car,
    lre_sym_kind,
    lre_sym_last,
    lre_sym_i,
    lre_sym_q,
    lre_est_valid,
    lre_est_car,
    lre_est_freq,
    det_bst_valid,
    det_bst_car,
    det_bst_vno,
    det_bst_slot,
    det_bst_len,
    det_bst_mcmask,
    det_bst_l0,
    det_bst_timing,
    det_bst_sfn,
    det_bst_sftime,
    hdr_free,
    hdr_res_valid,
    hdr_res_car,
    hdr_res_pass,
    hdr_res_bits,
    hdr_res_mc,
    hdr_evt_valid,
    hdr_evt_vno,
    hdr_evt_code,
    hdr_adm_valid,
    sch_adm_ready,
    hdr_adm_car,
    hdr_adm_vno,
    hdr_adm_slot,
    hdr_adm_modcod,
    hdr_adm_mc,
    hdr_adm_dir,
    hdr_adm_timing,
    hdr_adm_sfn,
    hdr_adm_sftime,
    hdr_adm_freq,
    hdr_code_pend,
    ldpc_dir,
    cfg_hdr_dmax,
    cfg_addr,
    cfg_wdata,
    cfg_write,
    cfg_hdr_valid,
    hdr_cfg_ready,
    hdr_cfg_rdata,
    hdr_cfg_err
);

  `include "dbd_defs.vh"
  `include "dbd_hdr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lre_sym_valid;
  input wire [DBD_CAR_W-1:0] lre_sym_car;
  input wire [DBD_KIND_W-1:0] lre_sym_kind;
  input wire lre_sym_last;
  input wire [DBD_SAMP_W-1:0] lre_sym_i;
  input wire [DBD_SAMP_W-1:0] lre_sym_q;
  input wire lre_est_valid;
  input wire [DBD_CAR_W-1:0] lre_est_car;
  input wire [DBD_FREQ_W-1:0] lre_est_freq;
  input wire det_bst_valid;
  input wire [DBD_CAR_W-1:0] det_bst_car;
  input wire [DBD_VNO_W-1:0] det_bst_vno;
  input wire [DBD_SLOT_W-1:0] det_bst_slot;
  input wire [DBD_LEN_W-1:0] det_bst_len;
  input wire [DBD_MCMASK_W-1:0] det_bst_mcmask;
  input wire [DBD_L0_W-1:0] det_bst_l0;
  input wire [DBD_TIMING_W-1:0] det_bst_timing;
  input wire [DBD_SFN_W-1:0] det_bst_sfn;
  input wire [DBD_TIME_W-1:0] det_bst_sftime;
  output reg [DBD_NCAR-1:0] hdr_free;
  output reg hdr_res_valid;
  output reg [DBD_CAR_W-1:0] hdr_res_car;
  output reg hdr_res_pass;
  output reg [DBD_HDR_SYMS-1:0] hdr_res_bits;
  output reg [DBD_MC_W-1:0] hdr_res_mc;
  output reg hdr_evt_valid;
  output reg [DBD_VNO_W-1:0] hdr_evt_vno;
  output reg [DBD_EVT_W-1:0] hdr_evt_code;
  output wire hdr_adm_valid;
  input wire sch_adm_ready;
  output wire [DBD_CAR_W-1:0] hdr_adm_car;
  output wire [DBD_VNO_W-1:0] hdr_adm_vno;
  output wire [DBD_SLOT_W-1:0] hdr_adm_slot;
  output wire [DBD_MODCOD_W-1:0] hdr_adm_modcod;
  output wire [DBD_MC_W-1:0] hdr_adm_mc;
  output wire [DBD_DIR_W-1:0] hdr_adm_dir;
  output wire [DBD_TIMING_W-1:0] hdr_adm_timing;
  output wire [DBD_SFN_W-1:0] hdr_adm_sfn;
  output wire [DBD_TIME_W-1:0] hdr_adm_sftime;
  output wire [DBD_FREQ_W-1:0] hdr_adm_freq;
  output wire [DBD_NCODE-1:0] hdr_code_pend;
  input wire [DBD_NCODE*DBD_DIR_W-1:0] ldpc_dir;
  input wire [HDR_DMAX_W-1:0] cfg_hdr_dmax;
  input wire [DBD_CFG_AW-1:0] cfg_addr;
  input wire [31:0] cfg_wdata;
  input wire cfg_write;
  input wire cfg_hdr_valid;
  output wire hdr_cfg_ready;
  output wire [31:0] hdr_cfg_rdata;
  output wire hdr_cfg_err;

  localparam ADM_W = 176;
  localparam SUM_W = DBD_LEN_W + 1;
  localparam [SUM_W-1:0] HDR_SYMS_SUM = DBD_HDR_SYMS;

  // BURST CONTEXT
  reg [DBD_VNO_W-1:0] ctx_vno[0:DBD_NCAR-1];
  reg [DBD_SLOT_W-1:0] ctx_slot[0:DBD_NCAR-1];
  reg [DBD_LEN_W-1:0] ctx_len[0:DBD_NCAR-1];
  reg [DBD_MCMASK_W-1:0] ctx_mcmask[0:DBD_NCAR-1];
  reg [DBD_L0_W-1:0] ctx_l0[0:DBD_NCAR-1];
  reg [DBD_TIMING_W-1:0] ctx_timing[0:DBD_NCAR-1];
  reg [DBD_SFN_W-1:0] ctx_sfn[0:DBD_NCAR-1];
  reg [DBD_TIME_W-1:0] ctx_sftime[0:DBD_NCAR-1];
  reg [DBD_FREQ_W-1:0] ctx_freq[0:DBD_NCAR-1];
  reg [HDR_K_W-1:0] sym_count[0:DBD_NCAR-1];
  integer c;

  always @(posedge clk) begin
    if (det_bst_valid) begin
      ctx_vno[det_bst_car]    <= det_bst_vno;
      ctx_slot[det_bst_car]   <= det_bst_slot;
      ctx_len[det_bst_car]    <= det_bst_len;
      ctx_mcmask[det_bst_car] <= det_bst_mcmask;
      ctx_l0[det_bst_car]     <= det_bst_l0;
      ctx_timing[det_bst_car] <= det_bst_timing;
      ctx_sfn[det_bst_car]    <= det_bst_sfn;
      ctx_sftime[det_bst_car] <= det_bst_sftime;
    end
    if (lre_est_valid) begin
      ctx_freq[lre_est_car] <= lre_est_freq;
    end
  end

  // SOFT BITS
  wire hdr_in = lre_sym_valid && (lre_sym_kind == DBD_KIND_HDR);
  wire [HDR_K_W-1:0] in_k = sym_count[lre_sym_car];
  wire signed [HDR_SOFT_W-1:0] in_i = $signed(
      {{(HDR_SOFT_W - DBD_SAMP_W) {lre_sym_i[DBD_SAMP_W-1]}}, lre_sym_i}
  );
  wire signed [HDR_SOFT_W-1:0] in_q = $signed(
      {{(HDR_SOFT_W - DBD_SAMP_W) {lre_sym_q[DBD_SAMP_W-1]}}, lre_sym_q}
  );
  reg signed [HDR_SOFT_W-1:0] soft_bit;

  always @(*) begin
    case (in_k[1:0])
      2'd0: soft_bit = in_i + in_q;
      2'd1: soft_bit = in_q - in_i;
      2'd2: soft_bit = -(in_i + in_q);
      default: soft_bit = in_i - in_q;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        sym_count[c] <= {HDR_K_W{1'b0}};
      end
    end else begin
      if (hdr_in) begin
        sym_count[lre_sym_car] <= lre_sym_last ? {HDR_K_W{1'b0}} : in_k + 1'b1;
      end
      if (det_bst_valid) begin
        sym_count[det_bst_car] <= {HDR_K_W{1'b0}};
      end
    end
  end

  // HEADER BUFFER
  wire fht_rd_en;
  wire [HDR_BUF_AW-1:0] fht_rd_addr;
  wire [HDR_SOFT_W-1:0] fht_rd_data;

  dbd_ram_1r1w #(
      .DEPTH(HDR_BUF_DEPTH),
      .WIDTH(HDR_SOFT_W),
      .AW   (HDR_BUF_AW)
  ) u_soft_ram (
      .clk      (clk),
      .ram_re   (fht_rd_en),
      .ram_raddr(fht_rd_addr),
      .ram_rdata(fht_rd_data),
      .ram_we   (hdr_in),
      .ram_waddr({lre_sym_car, in_k}),
      .ram_wdata($unsigned(soft_bit))
  );

  // READY QUEUE
  reg [DBD_CAR_W-1:0] ready_car[0:HDR_QUEUE-1];
  reg [HDR_QUEUE_W-1:0] ready_wr;
  reg [HDR_QUEUE_W-1:0] ready_rd;
  reg [HDR_QUEUE_W:0] ready_level;
  wire fht_busy;
  wire ready_push = hdr_in && lre_sym_last;
  reg fht_started;
  integer entry;
  wire fht_start = !fht_busy && (ready_level != 0) && !fht_started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < HDR_QUEUE; entry = entry + 1) begin
        ready_car[entry] <= {DBD_CAR_W{1'b0}};
      end
      ready_wr    <= {HDR_QUEUE_W{1'b0}};
      ready_rd    <= {HDR_QUEUE_W{1'b0}};
      ready_level <= {(HDR_QUEUE_W + 1) {1'b0}};
      fht_started <= 1'b0;
    end else begin
      fht_started <= fht_start;
      if (ready_push) begin
        ready_car[ready_wr] <= lre_sym_car;
        ready_wr            <= ready_wr + 1'b1;
      end
      if (fht_start) begin
        ready_rd <= ready_rd + 1'b1;
      end
      if (ready_push && !fht_start) begin
        ready_level <= ready_level + 1'b1;
      end else if (fht_start && !ready_push) begin
        ready_level <= ready_level - 1'b1;
      end
    end
  end

  // DECODER
  wire fht_done;
  wire [DBD_CAR_W-1:0] fht_car;
  wire [HDR_BITS_W-1:0] fht_bits;
  wire [DBD_HDR_SYMS-1:0] fht_code;
  wire [HDR_DIST_W-1:0] fht_dist;

  dbd_hdr_fht u_fht (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (fht_start),
      .start_car(ready_car[ready_rd]),
      .busy     (fht_busy),
      .rd_en    (fht_rd_en),
      .rd_addr  (fht_rd_addr),
      .rd_data  (fht_rd_data),
      .done     (fht_done),
      .done_car (fht_car),
      .done_bits(fht_bits),
      .done_code(fht_code),
      .done_dist(fht_dist)
  );

  // MODCOD TABLE
  wire [HDR_MC_ENTRIES*DBD_MC_W-1:0] table_flat;

  dbd_hdr_table u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_addr     (cfg_addr),
      .cfg_wdata    (cfg_wdata),
      .cfg_write    (cfg_write),
      .cfg_hdr_valid(cfg_hdr_valid),
      .hdr_cfg_ready(hdr_cfg_ready),
      .hdr_cfg_rdata(hdr_cfg_rdata),
      .hdr_cfg_err  (hdr_cfg_err),
      .table_flat   (table_flat)
  );

  // VALIDATION
  wire [DBD_MODCOD_W-1:0] modcod = fht_bits[DBD_MODCOD_W-1:0];
  wire [DBD_VNO_W-1:0] tag_vno = fht_bits[HDR_BITS_W-1:DBD_MODCOD_W];
  wire [DBD_MC_W-1:0] table_entry[0:HDR_MC_ENTRIES-1];
  wire [DBD_DIR_W-1:0] dir_entry[0:DBD_NCODE-1];
  genvar g;

  generate
    for (g = 0; g < HDR_MC_ENTRIES; g = g + 1) begin : g_table
      assign table_entry[g] = table_flat[g*DBD_MC_W+:DBD_MC_W];
    end
    for (g = 0; g < DBD_NCODE; g = g + 1) begin : g_dir
      assign dir_entry[g] = ldpc_dir[g*DBD_DIR_W+:DBD_DIR_W];
    end
  endgenerate

  wire [DBD_MC_W-1:0] mc = table_entry[modcod];
  wire [1:0] mc_mod = mc[DBD_MC_MOD_LSB+:2];
  wire mc_long = mc[DBD_MC_LONG_BIT];
  wire [DBD_CODE_W-1:0] mc_code = mc[DBD_MC_CODE_LSB+:DBD_CODE_W];
  reg [DBD_LEN_W-1:0] pay_len;

  always @(*) begin
    case ({
      mc_mod, mc_long
    })
      {DBD_MOD_QPSK, 1'b0} : pay_len = DBD_PAY_QPSK_SHORT;
      {DBD_MOD_QPSK, 1'b1} : pay_len = DBD_PAY_QPSK_LONG;
      {DBD_MOD_8PSK, 1'b0} : pay_len = DBD_PAY_8PSK_SHORT;
      {DBD_MOD_8PSK, 1'b1} : pay_len = DBD_PAY_8PSK_LONG;
      {DBD_MOD_16APSK, 1'b0} : pay_len = DBD_PAY_16APSK_SHORT;
      {DBD_MOD_16APSK, 1'b1} : pay_len = DBD_PAY_16APSK_LONG;
      default: pay_len = {DBD_LEN_W{1'b0}};
    endcase
  end

  wire [SUM_W-1:0] burst_len = {{(SUM_W - DBD_L0_W) {1'b0}}, ctx_l0[fht_car]} + HDR_SYMS_SUM + {1'b0, pay_len};
  // The threshold is copied because the register file drives it from the far side of the block,
  // and the pass decision reaches the hdr_code_pend output in the same clock.
  reg [HDR_DMAX_W-1:0] dmax_copy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmax_copy <= {HDR_DMAX_W{1'b0}};
    end else begin
      dmax_copy <= cfg_hdr_dmax;
    end
  end

  wire dist_error = (fht_dist > {{(HDR_DIST_W - HDR_DMAX_W) {1'b0}}, dmax_copy});
  wire vno_ok = (tag_vno == ctx_vno[fht_car]);
  wire code_loaded = |dir_entry[mc_code][DBD_DIR_LAYERS_LSB+:DBD_LAYERS_W];
  wire entry_ok = mc[DBD_MC_VALID_BIT] && (mc_mod != HDR_MOD_RSVD) && code_loaded;
  wire mask_ok = ctx_mcmask[fht_car][modcod];
  wire fit_ok = (burst_len <= {1'b0, ctx_len[fht_car]});
  wire pass = !dist_error && vno_ok && entry_ok && mask_ok && fit_ok;

  // RESULTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_free      <= {DBD_NCAR{1'b1}};
      hdr_res_valid <= 1'b0;
      hdr_res_car   <= {DBD_CAR_W{1'b0}};
      hdr_res_pass  <= 1'b0;
      hdr_res_bits  <= {DBD_HDR_SYMS{1'b0}};
      hdr_res_mc    <= {DBD_MC_W{1'b0}};
      hdr_evt_valid <= 1'b0;
      hdr_evt_vno   <= {DBD_VNO_W{1'b0}};
      hdr_evt_code  <= {DBD_EVT_W{1'b0}};
    end else begin
      hdr_res_valid <= fht_done;
      hdr_evt_valid <= fht_done && !pass;
      if (fht_done) begin
        hdr_res_car  <= fht_car;
        hdr_res_pass <= pass;
        hdr_res_bits <= fht_code;
        hdr_res_mc   <= mc;
        hdr_evt_vno  <= ctx_vno[fht_car];
        hdr_evt_code <= dist_error ? DBD_EVT_HDR_ERROR : DBD_EVT_HDR_MISMATCH;
      end
      if (hdr_res_valid) begin
        hdr_free[hdr_res_car] <= 1'b1;
      end
      if (det_bst_valid) begin
        hdr_free[det_bst_car] <= 1'b0;
      end
    end
  end

  // ADMISSION QUEUE
  wire [ADM_W-1:0] adm_entry = {
    fht_car,
    ctx_vno[fht_car],
    ctx_slot[fht_car],
    modcod,
    mc,
    dir_entry[mc_code],
    ctx_timing[fht_car],
    ctx_sfn[fht_car],
    ctx_sftime[fht_car],
    ctx_freq[fht_car]
  };
  wire [ADM_W-1:0] adm_head;

  dbd_hdr_admq u_admq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fht_done && pass),
      .push_entry(adm_entry),
      .ready     (sch_adm_ready),
      .head_valid(hdr_adm_valid),
      .head_entry(adm_head)
  );

  assign {hdr_adm_car, hdr_adm_vno, hdr_adm_slot, hdr_adm_modcod, hdr_adm_mc, hdr_adm_dir,
          hdr_adm_timing, hdr_adm_sfn, hdr_adm_sftime, hdr_adm_freq} = adm_head;

  // CODES WAITING FOR ADMISSION
  // A queued burst already holds its copy of the directory entry, so ldpc refuses writes to the
  // code from the copy on, as it does once the burst is admitted.
  wire [DBD_CODE_W-1:0] head_code = hdr_adm_mc[DBD_MC_CODE_LSB+:DBD_CODE_W];
  wire adm_push = fht_done && pass;
  wire adm_pop = hdr_adm_valid && sch_adm_ready;
  reg [HDR_QUEUE_W:0] pend_count[0:DBD_NCODE-1];
  genvar e;

  generate
    for (e = 0; e < DBD_NCODE; e = e + 1) begin : g_pend
      wire pend_inc = adm_push && (mc_code == e);
      wire pend_dec = adm_pop && (head_code == e);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_count[e] <= {(HDR_QUEUE_W + 1) {1'b0}};
        end else if (pend_inc && !pend_dec) begin
          pend_count[e] <= pend_count[e] + 1'b1;
        end else if (pend_dec && !pend_inc) begin
          pend_count[e] <= pend_count[e] - 1'b1;
        end
      end

      assign hdr_code_pend[e] = (pend_count[e] != {(HDR_QUEUE_W + 1) {1'b0}}) || pend_inc;
    end
  endgenerate

endmodule
