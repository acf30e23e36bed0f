// Burst time plan: plan RAM, per-VNO plan registers and the scan that opens detection windows.
module dbd_btp (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            ddc_sf_pulse,
    input  wire [     1:0] ddc_sfn,
    input  wire [     7:0] cfg_car_en,
    input  wire [8*24-1:0] cfg_car_cps,
    input  wire [8*24-1:0] cfg_car_dueofs,
    input  wire [     7:0] cfg_vno_en,
    input  wire [    13:0] cfg_addr,
    input  wire [    31:0] cfg_wdata,
    input  wire            cfg_write,
    input  wire            cfg_btp_valid,
    output reg             btp_cfg_ready,
    output reg  [    31:0] btp_cfg_rdata,
    output reg             btp_cfg_err,
    output wire            btp_win_valid,
    output wire [     2:0] btp_win_car,
    output wire [     2:0] btp_win_vno,
    output wire [    10:0] btp_win_slot,
    output wire [    23:0] btp_win_start,
    output wire [    15:0] btp_win_len,
    output wire [     7:0] btp_win_mcmask,
    output wire [     1:0] btp_win_sfn,
    output wire            btp_ooo_valid,
    output wire [     2:0] btp_ooo_vno
);

  `include "dbd_defs.vh"
  `include "dbd_btp_defs.vh"

  localparam CFG_IDLE = 1'b0;
  localparam CFG_READ = 1'b1;
  localparam [BTP_CAP_W-1:0] CAP_LIMIT = BTP_CAP_MAX;

  integer                          v;
  integer                          v_hit;

  // PLAN REGISTERS
  reg     [         BTP_CAP_W-1:0] plan_base   [0:DBD_NVNO-1];
  reg     [         BTP_CAP_W-1:0] plan_cap    [0:DBD_NVNO-1];
  reg     [         BTP_CAP_W-1:0] plan_count0 [0:DBD_NVNO-1];
  reg     [         BTP_CAP_W-1:0] plan_count1 [0:DBD_NVNO-1];
  reg     [                  31:0] stage_low;

  wire    [DBD_NVNO*BTP_CAP_W-1:0] base_flat;
  wire    [DBD_NVNO*BTP_CAP_W-1:0] cap_flat;
  wire    [DBD_NVNO*BTP_CAP_W-1:0] count0_flat;
  wire    [DBD_NVNO*BTP_CAP_W-1:0] count1_flat;

  genvar g;
  generate
    for (g = 0; g < DBD_NVNO; g = g + 1) begin : g_flat
      assign base_flat[g*BTP_CAP_W+:BTP_CAP_W]   = plan_base[g];
      assign cap_flat[g*BTP_CAP_W+:BTP_CAP_W]    = plan_cap[g];
      assign count0_flat[g*BTP_CAP_W+:BTP_CAP_W] = plan_count0[g];
      assign count1_flat[g*BTP_CAP_W+:BTP_CAP_W] = plan_count1[g];
    end
  endgenerate

  wire [DBD_NVNO-1:0] swap_req;
  wire [DBD_NVNO-1:0] bank_active;
  wire [DBD_NVNO-1:0] scan_on;
  wire [DBD_NVNO-1:0] scan_bank;

  // ADDRESS DECODE
  reg cfg_state;
  wire cfg_start = cfg_btp_valid && (cfg_state == CFG_IDLE) && !btp_cfg_ready;
  wire is_plan = (cfg_addr[13:12] == 2'b00);
  wire is_reg = (cfg_addr[13:6] == BTP_REG_PAGE) && (cfg_addr[2:0] <= BTP_REG_COUNT1);
  wire [BTP_AW-1:0] entry_index = cfg_addr[BTP_AW:1];
  wire entry_high = cfg_addr[0];
  wire [DBD_VNO_W-1:0] reg_vno = cfg_addr[5:3];
  wire [2:0] reg_sel = cfg_addr[2:0];

  // PROTECTED BANKS
  reg [DBD_NVNO-1:0] hit_active;
  reg [DBD_NVNO-1:0] hit_scan;
  reg [BTP_AW-1:0] bank_start;
  reg [BTP_AW-1:0] bank_offset;

  always @(*) begin
    for (v_hit = 0; v_hit < DBD_NVNO; v_hit = v_hit + 1) begin
      bank_start = plan_base[v_hit] + (bank_active[v_hit] ? plan_cap[v_hit] : {BTP_AW{1'b0}});
      bank_offset = entry_index - bank_start;
      hit_active[v_hit] = bank_offset < plan_cap[v_hit];
      bank_start = plan_base[v_hit] + (scan_bank[v_hit] ? plan_cap[v_hit] : {BTP_AW{1'b0}});
      bank_offset = entry_index - bank_start;
      hit_scan[v_hit] = scan_on[v_hit] && (bank_offset < plan_cap[v_hit]);
    end
  end

  wire entry_locked = |(hit_active | hit_scan);
  wire count_bank = (reg_sel == BTP_REG_COUNT1);
  wire count_locked = (bank_active[reg_vno] == count_bank)
                   || (scan_on[reg_vno] && scan_bank[reg_vno] == count_bank);

  // A count above the cap would send the scan into the shadow bank or another region.
  wire [BTP_CAP_W-1:0] wdata_size = cfg_wdata[BTP_CAP_W-1:0];
  wire count_over = wdata_size > plan_cap[reg_vno];
  wire cap_under = (wdata_size < plan_count0[reg_vno]) || (wdata_size < plan_count1[reg_vno]);

  reg cfg_refuse;
  always @(*) begin
    cfg_refuse = 1'b0;
    if (!is_plan && !is_reg) begin
      cfg_refuse = 1'b1;
    end else if (cfg_write && is_plan) begin
      cfg_refuse = entry_locked;
    end else if (cfg_write) begin
      case (reg_sel)
        BTP_REG_BASE: cfg_refuse = cfg_vno_en[reg_vno];
        BTP_REG_CAP: cfg_refuse = cfg_vno_en[reg_vno] || (wdata_size > CAP_LIMIT) || cap_under;
        BTP_REG_STATUS: cfg_refuse = 1'b1;
        BTP_REG_COUNT0: cfg_refuse = count_locked || count_over;
        BTP_REG_COUNT1: cfg_refuse = count_locked || count_over;
        default: cfg_refuse = 1'b0;
      endcase
    end
  end

  // REGISTER READ
  reg [31:0] reg_rdata;
  always @(*) begin
    reg_rdata = 32'd0;
    case (reg_sel)
      BTP_REG_BASE: reg_rdata[BTP_CAP_W-1:0] = plan_base[reg_vno];
      BTP_REG_CAP: reg_rdata[BTP_CAP_W-1:0] = plan_cap[reg_vno];
      BTP_REG_CTRL: reg_rdata[0] = swap_req[reg_vno];
      BTP_REG_STATUS: reg_rdata[2:0] = {scan_on[reg_vno], scan_bank[reg_vno], bank_active[reg_vno]};
      BTP_REG_COUNT0: reg_rdata[BTP_CAP_W-1:0] = plan_count0[reg_vno];
      BTP_REG_COUNT1: reg_rdata[BTP_CAP_W-1:0] = plan_count1[reg_vno];
      default: reg_rdata = 32'd0;
    endcase
  end

  // PLAN RAM PORT
  wire cfg_ram_read = cfg_start && is_plan && !cfg_write;
  wire cfg_ram_write = cfg_start && is_plan && cfg_write && entry_high && !cfg_refuse;
  wire load_req;
  wire [BTP_AW-1:0] load_addr;
  wire [DBD_VNO_W-1:0] load_vno;
  wire [DBD_SLOT_W-1:0] load_slot;
  // A plan access holds the scan off whether or not it is refused, so the refusal check,
  // which starts at the configuration port, stays off the path into the scan.
  wire cfg_ram_claim = cfg_start && is_plan && (!cfg_write || entry_high);
  wire load_gnt = !cfg_ram_claim;
  wire ram_en = cfg_ram_read || cfg_ram_write || load_req;
  wire [BTP_AW-1:0] ram_addr = (cfg_ram_read || cfg_ram_write) ? entry_index : load_addr;
  wire [BTP_ENTRY_W-1:0] ram_rdata;

  dbd_ram_sp #(
      .DEPTH(BTP_DEPTH),
      .WIDTH(BTP_ENTRY_W),
      .AW   (BTP_AW)
  ) u_plan_ram (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (cfg_ram_write),
      .ram_addr (ram_addr),
      .ram_wdata({cfg_wdata, stage_low}),
      .ram_rdata(ram_rdata)
  );

  // CONFIGURATION ANSWER
  reg cfg_read_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_state     <= CFG_IDLE;
      cfg_read_high <= 1'b0;
      btp_cfg_ready <= 1'b0;
      btp_cfg_rdata <= 32'd0;
      btp_cfg_err   <= 1'b0;
    end else begin
      btp_cfg_ready <= 1'b0;
      if (cfg_state == CFG_IDLE) begin
        if (cfg_start) begin
          if (cfg_ram_read) begin
            cfg_state     <= CFG_READ;
            cfg_read_high <= entry_high;
          end else begin
            btp_cfg_ready <= 1'b1;
            btp_cfg_err   <= cfg_refuse;
            btp_cfg_rdata <= (cfg_write || cfg_refuse || is_plan) ? 32'd0 : reg_rdata;
          end
        end
      end else begin
        cfg_state     <= CFG_IDLE;
        btp_cfg_ready <= 1'b1;
        btp_cfg_err   <= 1'b0;
        btp_cfg_rdata <= cfg_read_high ? ram_rdata[63:32] : ram_rdata[31:0];
      end
    end
  end

  // REGISTER WRITE
  wire                cfg_reg_write = cfg_start && cfg_write && is_reg && !cfg_refuse;
  reg  [DBD_NVNO-1:0] swap_we;

  always @(*) begin
    swap_we = {DBD_NVNO{1'b0}};
    if (cfg_reg_write && reg_sel == BTP_REG_CTRL) begin
      swap_we[reg_vno] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_low <= 32'd0;
      for (v = 0; v < DBD_NVNO; v = v + 1) begin
        plan_base[v]   <= {BTP_CAP_W{1'b0}};
        plan_cap[v]    <= {BTP_CAP_W{1'b0}};
        plan_count0[v] <= {BTP_CAP_W{1'b0}};
        plan_count1[v] <= {BTP_CAP_W{1'b0}};
      end
    end else begin
      if (cfg_start && cfg_write && is_plan && !entry_high && !cfg_refuse) begin
        stage_low <= cfg_wdata;
      end
      if (cfg_reg_write) begin
        case (reg_sel)
          BTP_REG_BASE:   plan_base[reg_vno] <= cfg_wdata[BTP_CAP_W-1:0];
          BTP_REG_CAP:    plan_cap[reg_vno] <= cfg_wdata[BTP_CAP_W-1:0];
          BTP_REG_COUNT0: plan_count0[reg_vno] <= cfg_wdata[BTP_CAP_W-1:0];
          BTP_REG_COUNT1: plan_count1[reg_vno] <= cfg_wdata[BTP_CAP_W-1:0];
          default:        ;
        endcase
      end
    end
  end

  // LOAD RETURN AND DUE TIME
  reg                  ld_valid;
  reg [ DBD_VNO_W-1:0] ld_vno;
  reg [DBD_SLOT_W-1:0] ld_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_valid <= 1'b0;
      ld_vno   <= {DBD_VNO_W{1'b0}};
      ld_slot  <= {DBD_SLOT_W{1'b0}};
    end else begin
      ld_valid <= load_req && load_gnt;
      ld_vno   <= load_vno;
      ld_slot  <= load_slot;
    end
  end

  wire                          due_valid;
  wire        [  DBD_VNO_W-1:0] due_vno;
  wire        [ DBD_SLOT_W-1:0] due_slot;
  wire        [BTP_ENTRY_W-1:0] due_entry;
  wire signed [  BTP_DUE_W-1:0] due_time;

  dbd_btp_due u_due (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld_valid      (ld_valid),
      .ld_vno        (ld_vno),
      .ld_slot       (ld_slot),
      .ld_entry      (ram_rdata),
      .cfg_car_cps   (cfg_car_cps),
      .cfg_car_dueofs(cfg_car_dueofs),
      .due_valid     (due_valid),
      .due_vno       (due_vno),
      .due_slot      (due_slot),
      .due_entry     (due_entry),
      .due_time      (due_time)
  );

  // SCAN
  dbd_btp_scan u_scan (
      .clk           (clk),
      .rst_n         (rst_n),
      .ddc_sf_pulse  (ddc_sf_pulse),
      .ddc_sfn       (ddc_sfn),
      .cfg_vno_en    (cfg_vno_en),
      .plan_base     (base_flat),
      .plan_cap      (cap_flat),
      .plan_count0   (count0_flat),
      .plan_count1   (count1_flat),
      .swap_we       (swap_we),
      .swap_value    (cfg_wdata[0]),
      .swap_req      (swap_req),
      .bank_active   (bank_active),
      .scan_on       (scan_on),
      .scan_bank     (scan_bank),
      .load_req      (load_req),
      .load_addr     (load_addr),
      .load_gnt      (load_gnt),
      .load_vno      (load_vno),
      .load_slot     (load_slot),
      .due_valid     (due_valid),
      .due_vno       (due_vno),
      .due_slot      (due_slot),
      .due_entry     (due_entry),
      .due_time      (due_time),
      .btp_win_valid (btp_win_valid),
      .btp_win_car   (btp_win_car),
      .btp_win_vno   (btp_win_vno),
      .btp_win_slot  (btp_win_slot),
      .btp_win_start (btp_win_start),
      .btp_win_len   (btp_win_len),
      .btp_win_mcmask(btp_win_mcmask),
      .btp_win_sfn   (btp_win_sfn),
      .btp_ooo_valid (btp_ooo_valid),
      .btp_ooo_vno   (btp_ooo_vno)
  );

endmodule
