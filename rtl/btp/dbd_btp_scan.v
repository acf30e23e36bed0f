// Per-VNO plan scan, bank selection at the strobe and round-robin window issue.
module dbd_btp_scan (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   ddc_sf_pulse,
    input  wire        [     1:0] ddc_sfn,
    input  wire        [     7:0] cfg_vno_en,
    input  wire        [8*11-1:0] plan_base,
    input  wire        [8*11-1:0] plan_cap,
    input  wire        [8*11-1:0] plan_count0,
    input  wire        [8*11-1:0] plan_count1,
    input  wire        [     7:0] swap_we,
    input  wire                   swap_value,
    output reg         [     7:0] swap_req,
    output reg         [     7:0] bank_active,
    output reg         [     7:0] scan_on,
    output reg         [     7:0] scan_bank,
    output wire                   load_req,
    output wire        [    10:0] load_addr,
    input  wire                   load_gnt,
    output wire        [     2:0] load_vno,
    output wire        [    10:0] load_slot,
    input  wire                   due_valid,
    input  wire        [     2:0] due_vno,
    input  wire        [    10:0] due_slot,
    input  wire        [    63:0] due_entry,
    input  wire signed [    35:0] due_time,
    output reg                    btp_win_valid,
    output reg         [     2:0] btp_win_car,
    output reg         [     2:0] btp_win_vno,
    output reg         [    10:0] btp_win_slot,
    output reg         [    23:0] btp_win_start,
    output reg         [    15:0] btp_win_len,
    output reg         [     7:0] btp_win_mcmask,
    output reg         [     1:0] btp_win_sfn,
    output reg                    btp_ooo_valid,
    output reg         [     2:0] btp_ooo_vno
);

  `include "dbd_defs.vh"
  `include "dbd_btp_defs.vh"

  integer v;
  integer v_want;
  integer v_load;
  integer v_due;
  integer v_issue;

  // SUPERFRAME CLOCK COUNT
  reg [BTP_SFCLK_W-1:0] sf_clock;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_clock <= {BTP_SFCLK_W{1'b0}};
    end else if (ddc_sf_pulse) begin
      sf_clock <= {{(BTP_SFCLK_W - 1) {1'b0}}, 1'b1};
    end else if (sf_clock != {BTP_SFCLK_W{1'b1}}) begin
      sf_clock <= sf_clock + 1'b1;
    end
  end

  // PER-VNO STATE
  reg [DBD_SFN_W-1:0]  scan_sfn   [0:DBD_NVNO-1];
  reg [BTP_CAP_W-1:0]  scan_count [0:DBD_NVNO-1];
  reg [BTP_CAP_W-1:0]  scan_index [0:DBD_NVNO-1];
  reg [DBD_NVNO-1:0]   load_busy;
  reg [DBD_NVNO-1:0]   next_valid;
  reg [DBD_SFN_W-1:0]  next_sfn   [0:DBD_NVNO-1];
  reg [DBD_NVNO-1:0]   next_bank;
  reg [DBD_NVNO-1:0]   head_valid;
  reg [BTP_ENTRY_W-1:0] head_entry [0:DBD_NVNO-1];
  reg [DBD_SLOT_W-1:0] head_slot  [0:DBD_NVNO-1];
  reg signed [BTP_DUE_W-1:0] head_due [0:DBD_NVNO-1];
  reg signed [BTP_DUE_W-1:0] prev_due [0:DBD_NVNO-1];

  // LOAD REQUEST
  reg [DBD_NVNO-1:0] load_want;
  always @(*) begin
    for (v_want = 0; v_want < DBD_NVNO; v_want = v_want + 1) begin
      load_want[v_want] = cfg_vno_en[v_want] && scan_on[v_want] && !head_valid[v_want] && !load_busy[v_want]
                  && (scan_index[v_want] < scan_count[v_want]);
    end
  end

  reg [DBD_VNO_W-1:0] load_last;
  reg [DBD_VNO_W-1:0] load_pick;
  reg                 load_any;
  reg [DBD_VNO_W-1:0] load_try;

  always @(*) begin
    load_pick = {DBD_VNO_W{1'b0}};
    load_any  = 1'b0;
    for (v_load = 1; v_load <= DBD_NVNO; v_load = v_load + 1) begin
      load_try = load_last + v_load[DBD_VNO_W-1:0];
      if (!load_any && load_want[load_try]) begin
        load_pick = load_try;
        load_any  = 1'b1;
      end
    end
  end

  wire [BTP_AW-1:0] vno_base[0:DBD_NVNO-1];
  wire [BTP_AW-1:0] vno_cap [0:DBD_NVNO-1];

  genvar g;
  generate
    for (g = 0; g < DBD_NVNO; g = g + 1) begin : g_vno
      assign vno_base[g] = plan_base[g*BTP_AW+:BTP_AW];
      assign vno_cap[g]  = plan_cap[g*BTP_AW+:BTP_AW];
    end
  endgenerate

  wire [BTP_AW-1:0] pick_base = vno_base[load_pick];
  wire [BTP_AW-1:0] pick_cap = vno_cap[load_pick];

  assign load_req = load_any;
  assign load_vno = load_pick;
  assign load_slot = scan_index[load_pick];
  assign load_addr = pick_base + (scan_bank[load_pick] ? pick_cap : {BTP_AW{1'b0}})
                   + scan_index[load_pick];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_last <= {DBD_VNO_W{1'b0}};
    end else if (load_req && load_gnt) begin
      load_last <= load_pick;
    end
  end

  // ISSUE CHOICE
  reg [DBD_NVNO-1:0] head_due_now;
  always @(*) begin
    for (v_due = 0; v_due < DBD_NVNO; v_due = v_due + 1) begin
      head_due_now[v_due] = cfg_vno_en[v_due] && head_valid[v_due]
                     && (next_valid[v_due] || ($signed({4'b0000, sf_clock}) >= head_due[v_due]));
    end
  end

  reg [DBD_VNO_W-1:0] issue_last;
  reg [DBD_VNO_W-1:0] issue_pick;
  reg                 issue_any;
  reg [DBD_VNO_W-1:0] issue_try;

  always @(*) begin
    issue_pick = {DBD_VNO_W{1'b0}};
    issue_any  = 1'b0;
    for (v_issue = 1; v_issue <= DBD_NVNO; v_issue = v_issue + 1) begin
      issue_try = issue_last + v_issue[DBD_VNO_W-1:0];
      if (!issue_any && head_due_now[issue_try]) begin
        issue_pick = issue_try;
        issue_any  = 1'b1;
      end
    end
  end

  wire [BTP_CAR_LSB+DBD_CAR_W-1:0] issue_entry = head_entry[issue_pick][BTP_CAR_LSB+DBD_CAR_W-1:0];
  wire issue_ooo = (head_slot[issue_pick] != {DBD_SLOT_W{1'b0}})
                && (head_due[issue_pick] < prev_due[issue_pick]);

  // WINDOW OUTPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_last     <= {DBD_VNO_W{1'b0}};
      btp_win_valid  <= 1'b0;
      btp_ooo_valid  <= 1'b0;
      btp_win_car    <= {DBD_CAR_W{1'b0}};
      btp_win_vno    <= {DBD_VNO_W{1'b0}};
      btp_win_slot   <= {DBD_SLOT_W{1'b0}};
      btp_win_start  <= {DBD_START_W{1'b0}};
      btp_win_len    <= {DBD_LEN_W{1'b0}};
      btp_win_mcmask <= {DBD_MCMASK_W{1'b0}};
      btp_win_sfn    <= {DBD_SFN_W{1'b0}};
      btp_ooo_vno    <= {DBD_VNO_W{1'b0}};
    end else begin
      btp_win_valid <= issue_any;
      btp_ooo_valid <= issue_any && issue_ooo;
      if (issue_any) begin
        issue_last     <= issue_pick;
        btp_win_car    <= issue_entry[BTP_CAR_LSB+:DBD_CAR_W];
        btp_win_vno    <= issue_pick;
        btp_win_slot   <= head_slot[issue_pick];
        btp_win_start  <= issue_entry[BTP_START_LSB+:DBD_START_W];
        btp_win_len    <= issue_entry[BTP_LEN_LSB+:DBD_LEN_W];
        btp_win_mcmask <= issue_entry[BTP_MCMASK_LSB+:DBD_MCMASK_W];
        btp_win_sfn    <= scan_sfn[issue_pick];
        btp_ooo_vno    <= issue_pick;
      end
    end
  end

  // SCAN STATE
  // A strobe replaces a next superframe that the scan has not started yet, so a scan that
  // falls two superframes behind skips one rather than stalling.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_req    <= {DBD_NVNO{1'b0}};
      bank_active <= {DBD_NVNO{1'b0}};
      scan_on     <= {DBD_NVNO{1'b0}};
      scan_bank   <= {DBD_NVNO{1'b0}};
      load_busy   <= {DBD_NVNO{1'b0}};
      next_valid  <= {DBD_NVNO{1'b0}};
      next_bank   <= {DBD_NVNO{1'b0}};
      head_valid  <= {DBD_NVNO{1'b0}};
      for (v = 0; v < DBD_NVNO; v = v + 1) begin
        scan_sfn[v]   <= {DBD_SFN_W{1'b0}};
        scan_count[v] <= {BTP_CAP_W{1'b0}};
        scan_index[v] <= {BTP_CAP_W{1'b0}};
        next_sfn[v]   <= {DBD_SFN_W{1'b0}};
        head_entry[v] <= {BTP_ENTRY_W{1'b0}};
        head_slot[v]  <= {DBD_SLOT_W{1'b0}};
        head_due[v]   <= {BTP_DUE_W{1'b0}};
        prev_due[v]   <= {BTP_DUE_W{1'b0}};
      end
    end else begin
      for (v = 0; v < DBD_NVNO; v = v + 1) begin
        // swap request
        if (ddc_sf_pulse) begin
          swap_req[v] <= 1'b0;
        end else if (swap_we[v]) begin
          swap_req[v] <= swap_value;
        end

        // load issue and return
        if (load_req && load_gnt && load_pick == v[DBD_VNO_W-1:0]) begin
          load_busy[v]  <= 1'b1;
          scan_index[v] <= scan_index[v] + 1'b1;
        end
        if (due_valid && due_vno == v[DBD_VNO_W-1:0]) begin
          load_busy[v] <= 1'b0;
          if (cfg_vno_en[v] && scan_on[v]) begin
            head_valid[v] <= 1'b1;
            head_entry[v] <= due_entry;
            head_slot[v]  <= due_slot;
            head_due[v]   <= due_time;
          end
        end

        // issue
        if (issue_any && issue_pick == v[DBD_VNO_W-1:0]) begin
          head_valid[v] <= 1'b0;
          prev_due[v]   <= head_due[v];
        end

        // end of the superframe and start of the next
        if (!cfg_vno_en[v]) begin
          scan_on[v]    <= 1'b0;
          head_valid[v] <= 1'b0;
        end else if (scan_on[v]) begin
          if (!head_valid[v] && !load_busy[v] && scan_index[v] >= scan_count[v]) begin
            scan_on[v] <= 1'b0;
          end
        end else if (next_valid[v] && !load_busy[v]) begin
          scan_on[v] <= 1'b1;
          scan_sfn[v] <= next_sfn[v];
          scan_bank[v] <= next_bank[v];
          scan_count[v] <= next_bank[v] ? plan_count1[v*BTP_CAP_W+:BTP_CAP_W]
                                        : plan_count0[v*BTP_CAP_W+:BTP_CAP_W];
          scan_index[v] <= {BTP_CAP_W{1'b0}};
        end

        // strobe
        if (ddc_sf_pulse) begin
          bank_active[v] <= bank_active[v] ^ (swap_we[v] ? swap_value : swap_req[v]);
          next_valid[v]  <= cfg_vno_en[v];
          next_sfn[v]    <= ddc_sfn;
          next_bank[v]   <= bank_active[v] ^ (swap_we[v] ? swap_value : swap_req[v]);
        end else if (!cfg_vno_en[v]) begin
          next_valid[v] <= 1'b0;
        end else if (!scan_on[v] && next_valid[v] && !load_busy[v]) begin
          next_valid[v] <= 1'b0;
        end
      end
    end
  end

endmodule
