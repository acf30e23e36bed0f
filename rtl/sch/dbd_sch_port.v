// LLR buffer port arbiter, page translation and page table.
module dbd_sch_port (
    clk,
    rst_n,
    dmp_wr_req,
    dmp_wr_desc,
    dmp_wr_word,
    dmp_wr_data,
    sch_dmp_gnt,
    dec_desc,
    ldpc_rd_req,
    ldpc_rd_word,
    sch_ldpc_rgnt,
    sch_ldpc_rvalid,
    sch_ldpc_rdata,
    ldpc_wr_req,
    ldpc_wr_word,
    ldpc_wr_data,
    sch_ldpc_wgnt,
    out_rd_req,
    out_rd_page,
    out_rd_word,
    sch_out_gnt,
    sch_out_rvalid,
    sch_out_rdata,
    pt_wr_en,
    pt_wr_addr,
    pt_wr_page,
    rec_pt_req,
    rec_pt_addr,
    rec_pt_gnt,
    free_pt_req,
    free_pt_addr,
    free_pt_gnt,
    pt_rd_page
);

  `include "dbd_defs.vh"
  `include "dbd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  // dmp writes
  input wire dmp_wr_req;
  input wire [DBD_DESC_W-1:0] dmp_wr_desc;
  input wire [DBD_CW_WORD_W-1:0] dmp_wr_word;
  input wire [DBD_WORD_W-1:0] dmp_wr_data;
  output wire sch_dmp_gnt;
  // ldpc reads and writes of the codeword in decode
  input wire [DBD_DESC_W-1:0] dec_desc;
  input wire ldpc_rd_req;
  input wire [DBD_CW_WORD_W-1:0] ldpc_rd_word;
  output wire sch_ldpc_rgnt;
  output reg sch_ldpc_rvalid;
  output wire [DBD_WORD_W-1:0] sch_ldpc_rdata;
  input wire ldpc_wr_req;
  input wire [DBD_CW_WORD_W-1:0] ldpc_wr_word;
  input wire [DBD_WORD_W-1:0] ldpc_wr_data;
  output wire sch_ldpc_wgnt;
  // out reads
  input wire out_rd_req;
  input wire [DBD_PAGE_W-1:0] out_rd_page;
  input wire [DBD_CW_WORD_W-1:0] out_rd_word;
  output wire sch_out_gnt;
  output reg sch_out_rvalid;
  output wire [DBD_WORD_W-1:0] sch_out_rdata;
  // page table write from admission
  input wire pt_wr_en;
  input wire [SCH_PT_AW-1:0] pt_wr_addr;
  input wire [DBD_PAGE_W-1:0] pt_wr_page;
  // page table reads when the buffer port leaves it free
  input wire rec_pt_req;
  input wire [SCH_PT_AW-1:0] rec_pt_addr;
  output wire rec_pt_gnt;
  input wire free_pt_req;
  input wire [SCH_PT_AW-1:0] free_pt_addr;
  output wire free_pt_gnt;
  output wire [DBD_PAGE_W-1:0] pt_rd_page;

  // DESCRIPTOR ENTRY
  function automatic [SCH_DESC_IW-1:0] desc_entry;
    input [DBD_DESC_W-1:0] desc;
    begin
      desc_entry = desc[SCH_DESC_IW-1:0];
      if (SCH_DESC_GUARD && ({1'b0, desc} >= SCH_DESC_COUNT)) desc_entry = {SCH_DESC_IW{1'b0}};
    end
  endfunction

  // GRANTS
  wire grant_ldpc_wr = ldpc_wr_req && !dmp_wr_req;
  wire grant_ldpc_rd = ldpc_rd_req && !dmp_wr_req && !ldpc_wr_req;
  wire grant_out = out_rd_req && !dmp_wr_req && !ldpc_wr_req && !ldpc_rd_req;
  wire grant_listed = dmp_wr_req || grant_ldpc_wr || grant_ldpc_rd;
  wire grant_any = grant_listed || grant_out;

  assign sch_dmp_gnt   = dmp_wr_req;
  assign sch_ldpc_wgnt = grant_ldpc_wr;
  assign sch_ldpc_rgnt = grant_ldpc_rd;
  assign sch_out_gnt   = grant_out;
  assign rec_pt_gnt    = rec_pt_req && !grant_listed;
  assign free_pt_gnt   = free_pt_req && !grant_listed && !rec_pt_req;

  // WORD TO PAGE LIST POSITION
  wire [DBD_CW_WORD_W-1:0] grant_word = dmp_wr_req ? dmp_wr_word :
                                        grant_ldpc_wr ? ldpc_wr_word : ldpc_rd_word;
  wire [DBD_DESC_W-1:0] grant_desc = dmp_wr_req ? dmp_wr_desc : dec_desc;
  reg [SCH_PIDX_W-1:0] grant_pidx;
  reg [DBD_CW_WORD_W-1:0] grant_base;

  always @(*) begin
    if (grant_word >= 7'd72) begin
      grant_pidx = 2'd3;
      grant_base = 7'd72;
    end else if (grant_word >= 7'd48) begin
      grant_pidx = 2'd2;
      grant_base = 7'd48;
    end else if (grant_word >= 7'd24) begin
      grant_pidx = 2'd1;
      grant_base = 7'd24;
    end else begin
      grant_pidx = 2'd0;
      grant_base = 7'd0;
    end
  end

  wire [DBD_CW_WORD_W-1:0] grant_offset_full = grant_out ? out_rd_word : grant_word - grant_base;
  wire [SCH_PWORD_W-1:0] grant_offset = grant_offset_full[SCH_PWORD_W-1:0];

  // PAGE TABLE
  wire [SCH_DESC_IW-1:0] grant_entry = desc_entry(grant_desc);
  wire pt_re = grant_listed || rec_pt_req || free_pt_req;
  wire [SCH_PT_AW-1:0] pt_raddr = grant_listed ? {grant_entry, grant_pidx} :
                                  rec_pt_req ? rec_pt_addr : free_pt_addr;

  dbd_ram_1r1w #(
      .DEPTH(SCH_PT_DEPTH),
      .WIDTH(DBD_PAGE_W),
      .AW   (SCH_PT_AW)
  ) u_page_table (
      .clk      (clk),
      .ram_re   (pt_re),
      .ram_raddr(pt_raddr),
      .ram_rdata(pt_rd_page),
      .ram_we   (pt_wr_en),
      .ram_waddr(pt_wr_addr),
      .ram_wdata(pt_wr_page)
  );

  // ACCESS STAGE
  reg                   acc_valid;
  reg                   acc_write;
  reg                   acc_direct;  // out gives the page itself
  reg                   acc_to_ldpc;
  reg                   acc_to_out;
  reg [SCH_PWORD_W-1:0] acc_offset;
  reg [ DBD_PAGE_W-1:0] acc_page;
  reg [ DBD_WORD_W-1:0] acc_wdata;
  reg                   ram_to_ldpc;  // buffer read data out of the macros
  reg                   ram_to_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid       <= 1'b0;
      acc_write       <= 1'b0;
      acc_direct      <= 1'b0;
      acc_to_ldpc     <= 1'b0;
      acc_to_out      <= 1'b0;
      ram_to_ldpc     <= 1'b0;
      ram_to_out      <= 1'b0;
      sch_ldpc_rvalid <= 1'b0;
      sch_out_rvalid  <= 1'b0;
    end else begin
      acc_valid       <= grant_any;
      acc_write       <= dmp_wr_req || grant_ldpc_wr;
      acc_direct      <= grant_out;
      acc_to_ldpc     <= grant_ldpc_rd;
      acc_to_out      <= grant_out;
      ram_to_ldpc     <= acc_to_ldpc;
      ram_to_out      <= acc_to_out;
      sch_ldpc_rvalid <= ram_to_ldpc;
      sch_out_rvalid  <= ram_to_out;
    end
  end

  always @(posedge clk) begin
    if (grant_any) begin
      acc_offset <= grant_offset;
      acc_page   <= out_rd_page;
      acc_wdata  <= dmp_wr_req ? dmp_wr_data : ldpc_wr_data;
    end
  end

  // BUFFER RAM
  wire [DBD_PAGE_W-1:0] acc_page_sel = acc_direct ? acc_page : pt_rd_page;
  wire [DBD_LLR_AW-1:0] acc_addr = {acc_page_sel, 4'b0000} + {1'b0, acc_page_sel, 3'b000} +
                                   {{(DBD_LLR_AW - SCH_PWORD_W) {1'b0}}, acc_offset};
  wire [DBD_WORD_W-1:0] buffer_rdata;

  dbd_ram_sp #(
      .DEPTH(DBD_LLR_DEPTH),
      .WIDTH(DBD_WORD_W),
      .AW   (DBD_LLR_AW)
  ) u_buffer (
      .clk      (clk),
      .ram_en   (acc_valid),
      .ram_we   (acc_write),
      .ram_addr (acc_addr),
      .ram_wdata(acc_wdata),
      .ram_rdata(buffer_rdata)
  );

  // READ DATA STAGE
  // The macros take most of the period from clock to data, so the word is registered here
  // before it leaves the unit. This adds the third clock of read latency.
  reg [DBD_WORD_W-1:0] read_data;

  always @(posedge clk) begin
    if (ram_to_ldpc || ram_to_out) begin
      read_data <= buffer_rdata;
    end
  end

  assign sch_ldpc_rdata = read_data;
  assign sch_out_rdata  = read_data;

endmodule
