// Write side of the tracker: symbol store writes, block statistics and unit events.
module dbd_trk_wr (
    clk,
    rst_n,
    lre_sym_valid,
    lre_sym_car,
    lre_sym_kind,
    lre_sym_last,
    lre_sym_i,
    lre_sym_q,
    lre_sym_tag,
    store_we,
    store_waddr,
    store_wdata,
    ev_valid,
    ev_type,
    ev_car,
    ev_x,
    ev_y,
    ev_energy,
    ev_count,
    ev_code,
    ev_partial
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam [TRK_HCNT_W-1:0] HDR_COUNT_FULL = DBD_HDR_SYMS;
  localparam [TRK_HCNT_W-1:0] HDR_COUNT_LAST = DBD_HDR_SYMS - 1;
  localparam [TRK_PTR_W-1:0] PTR_LAST = TRK_REGION - 1;

  input wire clk;
  input wire rst_n;
  input wire lre_sym_valid;
  input wire [DBD_CAR_W-1:0] lre_sym_car;
  input wire [DBD_KIND_W-1:0] lre_sym_kind;
  input wire lre_sym_last;
  input wire [DBD_SAMP_W-1:0] lre_sym_i;
  input wire [DBD_SAMP_W-1:0] lre_sym_q;
  input wire [1:0] lre_sym_tag;
  output reg store_we;
  output reg [TRK_STORE_AW-1:0] store_waddr;
  output reg [TRK_STORE_W-1:0] store_wdata;
  output reg ev_valid;
  output reg [1:0] ev_type;
  output reg [DBD_CAR_W-1:0] ev_car;
  output reg signed [TRK_C_W-1:0] ev_x;
  output reg signed [TRK_C_W-1:0] ev_y;
  output reg [TRK_PRE_E_W-1:0] ev_energy;
  output reg [TRK_PRE_N_W-1:0] ev_count;
  output reg [DBD_END_W-1:0] ev_code;
  output reg [TRK_PART_W-1:0] ev_partial;

  // INPUT REGISTER
  reg in_valid;
  reg [DBD_CAR_W-1:0] in_car;
  reg [DBD_KIND_W-1:0] in_kind;
  reg in_last;
  reg signed [DBD_SAMP_W-1:0] in_i;
  reg signed [DBD_SAMP_W-1:0] in_q;
  reg [1:0] in_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= lre_sym_valid;
    end
  end

  always @(posedge clk) begin
    in_car  <= lre_sym_car;
    in_kind <= lre_sym_kind;
    in_last <= lre_sym_last;
    in_i    <= $signed(lre_sym_i);
    in_q    <= $signed(lre_sym_q);
    in_tag  <= lre_sym_tag;
  end

  // PER-CARRIER POSITIONS
  reg [TRK_PTR_W-1:0] wptr[0:DBD_NCAR-1];
  reg [TRK_HCNT_W-1:0] hdr_count[0:DBD_NCAR-1];
  reg [TRK_POS_W-1:0] pay_pos[0:DBD_NCAR-1];

  wire is_pre = in_valid && (in_kind == DBD_KIND_PRE);
  wire is_hdr = in_valid && (in_kind == DBD_KIND_HDR);
  wire is_pay = in_valid && (in_kind == DBD_KIND_PAY);
  wire is_end = in_valid && (in_kind == DBD_KIND_END);
  wire stored = is_hdr || is_pay || is_end;

  wire [TRK_PTR_W-1:0] cur_wptr = wptr[in_car];
  wire [TRK_HCNT_W-1:0] cur_hdr = hdr_count[in_car];
  wire [TRK_POS_W-1:0] cur_pos = pay_pos[in_car];
  wire header_full = (cur_hdr == HDR_COUNT_FULL);
  wire [TRK_STORE_AW-1:0] region_base = {1'b0, in_car, 7'd0} + {5'd0, in_car, 3'd0};

  integer c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        wptr[c] <= {TRK_PTR_W{1'b0}};
        hdr_count[c] <= {TRK_HCNT_W{1'b0}};
        pay_pos[c] <= {TRK_POS_W{1'b0}};
      end
    end else begin
      if (stored) begin
        wptr[in_car] <= (cur_wptr == PTR_LAST) ? {TRK_PTR_W{1'b0}} : cur_wptr + 1'b1;
      end
      if (is_hdr && !header_full) begin
        hdr_count[in_car] <= cur_hdr + 1'b1;
      end
      if (is_pay) begin
        pay_pos[in_car] <= (cur_pos == TRK_POS_LAST) ? {TRK_POS_W{1'b0}} : cur_pos + 1'b1;
      end
      if (is_end) begin
        hdr_count[in_car] <= {TRK_HCNT_W{1'b0}};
        pay_pos[in_car]   <= {TRK_POS_W{1'b0}};
      end
    end
  end

  // STORE WRITE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_we <= 1'b0;
    end else begin
      store_we <= stored;
    end
  end

  always @(posedge clk) begin
    store_waddr <= region_base + {3'd0, cur_wptr};
    store_wdata <= {in_q, in_i};
  end

  // KNOWN POINT AND CORRELATION
  wire pilot = is_pay && (cur_pos >= TRK_POS_PILOT);
  wire neg_a = is_pre ? in_tag[0] : 1'b0;
  wire neg_b = is_pre ? in_tag[1] : 1'b0;
  wire signed [TRK_Z_W-1:0] wide_i = $signed({{(TRK_Z_W - DBD_SAMP_W) {in_i[DBD_SAMP_W-1]}}, in_i});
  wire signed [TRK_Z_W-1:0] wide_q = $signed({{(TRK_Z_W - DBD_SAMP_W) {in_q[DBD_SAMP_W-1]}}, in_q});
  wire signed [TRK_Z_W-1:0] a_i = neg_a ? -wide_i : wide_i;
  wire signed [TRK_Z_W-1:0] a_q = neg_a ? -wide_q : wide_q;
  wire signed [TRK_Z_W-1:0] b_i = neg_b ? -wide_i : wide_i;
  wire signed [TRK_Z_W-1:0] b_q = neg_b ? -wide_q : wide_q;

  reg s1_pre;
  reg s1_pre_last;
  reg s1_pilot;
  reg s1_pilot_first;
  reg s1_pilot_last;
  reg s1_hdr_last;
  reg s1_end;
  reg [DBD_CAR_W-1:0] s1_car;
  reg [DBD_END_W-1:0] s1_code;
  reg [TRK_PART_W-1:0] s1_partial;
  reg signed [TRK_Z_W-1:0] s1_zi;
  reg signed [TRK_Z_W-1:0] s1_zq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_pre <= 1'b0;
      s1_pilot <= 1'b0;
      s1_hdr_last <= 1'b0;
      s1_end <= 1'b0;
    end else begin
      s1_pre <= is_pre;
      s1_pilot <= pilot;
      s1_hdr_last <= is_hdr && (cur_hdr == HDR_COUNT_LAST);
      s1_end <= is_end;
    end
  end

  always @(posedge clk) begin
    s1_pre_last <= in_last;
    s1_pilot_first <= (cur_pos == TRK_POS_PILOT);
    s1_pilot_last <= (cur_pos == TRK_POS_LAST);
    s1_car <= in_car;
    s1_code <= in_tag;
    s1_partial <= header_full ? cur_pos : {1'b0, cur_hdr};
    s1_zi <= a_i + b_q;
    s1_zq <= a_q - b_i;
  end

  // ENERGY
  wire signed [2*DBD_SAMP_W-1:0] square_i;
  wire signed [2*DBD_SAMP_W-1:0] square_q;

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DBD_SAMP_W)
  ) u_square_i (
      .clk(clk),
      .a(in_i),
      .b(in_i),
      .product(square_i)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DBD_SAMP_W)
  ) u_square_q (
      .clk(clk),
      .a(in_q),
      .b(in_q),
      .product(square_q)
  );

  reg s2_pre;
  reg s2_pre_last;
  reg s2_pilot;
  reg s2_pilot_first;
  reg s2_pilot_last;
  reg s2_hdr_last;
  reg s2_end;
  reg [DBD_CAR_W-1:0] s2_car;
  reg [DBD_END_W-1:0] s2_code;
  reg [TRK_PART_W-1:0] s2_partial;
  reg signed [TRK_Z_W-1:0] s2_zi;
  reg signed [TRK_Z_W-1:0] s2_zq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_pre <= 1'b0;
      s2_pilot <= 1'b0;
      s2_hdr_last <= 1'b0;
      s2_end <= 1'b0;
    end else begin
      s2_pre <= s1_pre;
      s2_pilot <= s1_pilot;
      s2_hdr_last <= s1_hdr_last;
      s2_end <= s1_end;
    end
  end

  always @(posedge clk) begin
    s2_pre_last <= s1_pre_last;
    s2_pilot_first <= s1_pilot_first;
    s2_pilot_last <= s1_pilot_last;
    s2_car <= s1_car;
    s2_code <= s1_code;
    s2_partial <= s1_partial;
    s2_zi <= s1_zi;
    s2_zq <= s1_zq;
  end

  reg s3_pre;
  reg s3_pre_last;
  reg s3_pilot;
  reg s3_pilot_first;
  reg s3_pilot_last;
  reg s3_hdr_last;
  reg s3_end;
  reg [DBD_CAR_W-1:0] s3_car;
  reg [DBD_END_W-1:0] s3_code;
  reg [TRK_PART_W-1:0] s3_partial;
  reg signed [TRK_Z_W-1:0] s3_zi;
  reg signed [TRK_Z_W-1:0] s3_zq;
  reg [TRK_E1_W-1:0] s3_energy;

  wire [2*DBD_SAMP_W:0] square_sum = {1'b0, square_i} + {1'b0, square_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_pre <= 1'b0;
      s3_pilot <= 1'b0;
      s3_hdr_last <= 1'b0;
      s3_end <= 1'b0;
    end else begin
      s3_pre <= s2_pre;
      s3_pilot <= s2_pilot;
      s3_hdr_last <= s2_hdr_last;
      s3_end <= s2_end;
    end
  end

  always @(posedge clk) begin
    s3_pre_last <= s2_pre_last;
    s3_pilot_first <= s2_pilot_first;
    s3_pilot_last <= s2_pilot_last;
    s3_car <= s2_car;
    s3_code <= s2_code;
    s3_partial <= s2_partial;
    s3_zi <= s2_zi;
    s3_zq <= s2_zq;
    s3_energy <= square_sum[TRK_E1_W+7:8];
  end

  // BLOCK SUMS
  // Each sum adds its low half in stage 3 and its high half, with the registered carry, in
  // stage 4, so no adder spans a whole sum in one clock. Sums are kept as bit patterns.
  localparam C_LO_W = (TRK_C_W + 1) / 2;
  localparam C_HI_W = TRK_C_W - C_LO_W;
  localparam E_LO_W = TRK_PIL_E_W / 2;
  localparam PRE_E_HI_W = TRK_PRE_E_W - E_LO_W;
  localparam PIL_E_HI_W = TRK_PIL_E_W - E_LO_W;

  wire [TRK_C_W-1:0] term_x = {{(TRK_C_W - TRK_Z_W) {s3_zi[TRK_Z_W-1]}}, s3_zi};
  wire [TRK_C_W-1:0] term_y = {{(TRK_C_W - TRK_Z_W) {s3_zq[TRK_Z_W-1]}}, s3_zq};
  wire [TRK_PRE_E_W-1:0] term_e = {{(TRK_PRE_E_W - TRK_E1_W) {1'b0}}, s3_energy};

  // preamble, low halves
  reg pre_open;
  reg [C_LO_W-1:0] pre_x_lo;
  reg [C_LO_W-1:0] pre_y_lo;
  reg [E_LO_W-1:0] pre_e_lo;
  reg [TRK_PRE_N_W-1:0] pre_count;

  wire [C_LO_W:0] pre_x_lo_next = {1'b0, pre_open ? pre_x_lo : {C_LO_W{1'b0}}} +
      {1'b0, term_x[C_LO_W-1:0]};
  wire [C_LO_W:0] pre_y_lo_next = {1'b0, pre_open ? pre_y_lo : {C_LO_W{1'b0}}} +
      {1'b0, term_y[C_LO_W-1:0]};
  wire [E_LO_W:0] pre_e_lo_next = {1'b0, pre_open ? pre_e_lo : {E_LO_W{1'b0}}} +
      {1'b0, term_e[E_LO_W-1:0]};
  wire [TRK_PRE_N_W-1:0] pre_count_next = (pre_open ? pre_count : {TRK_PRE_N_W{1'b0}}) + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_open <= 1'b0;
    end else if (s3_pre) begin
      pre_open <= !s3_pre_last;
    end
  end

  always @(posedge clk) begin
    if (s3_pre) begin
      pre_x_lo  <= pre_x_lo_next[C_LO_W-1:0];
      pre_y_lo  <= pre_y_lo_next[C_LO_W-1:0];
      pre_e_lo  <= pre_e_lo_next[E_LO_W-1:0];
      pre_count <= pre_count_next;
    end
  end

  // pilot blocks, low halves
  reg [C_LO_W-1:0] pilot_x_lo[0:DBD_NCAR-1];
  reg [C_LO_W-1:0] pilot_y_lo[0:DBD_NCAR-1];
  reg [E_LO_W-1:0] pilot_e_lo[0:DBD_NCAR-1];

  reg [C_LO_W-1:0] s3_pilot_x_lo;
  reg [C_LO_W-1:0] s3_pilot_y_lo;
  reg [E_LO_W-1:0] s3_pilot_e_lo;

  wire [C_LO_W:0] pilot_x_lo_next = {1'b0, s3_pilot_first ? {C_LO_W{1'b0}} : s3_pilot_x_lo} +
      {1'b0, term_x[C_LO_W-1:0]};
  wire [C_LO_W:0] pilot_y_lo_next = {1'b0, s3_pilot_first ? {C_LO_W{1'b0}} : s3_pilot_y_lo} +
      {1'b0, term_y[C_LO_W-1:0]};
  wire [E_LO_W:0] pilot_e_lo_next = {1'b0, s3_pilot_first ? {E_LO_W{1'b0}} : s3_pilot_e_lo} +
      {1'b0, term_e[E_LO_W-1:0]};

  // The carrier's sums are read one stage early. A sum still being written by the symbol
  // ahead is taken from the adder instead.
  wire pilot_forward = s3_pilot && (s3_car == s2_car);

  always @(posedge clk) begin
    s3_pilot_x_lo <= pilot_forward ? pilot_x_lo_next[C_LO_W-1:0] : pilot_x_lo[s2_car];
    s3_pilot_y_lo <= pilot_forward ? pilot_y_lo_next[C_LO_W-1:0] : pilot_y_lo[s2_car];
    s3_pilot_e_lo <= pilot_forward ? pilot_e_lo_next[E_LO_W-1:0] : pilot_e_lo[s2_car];
  end

  // Write enables are decoded a stage early to keep the carrier select off the adder path.
  reg [DBD_NCAR-1:0] s3_pilot_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_pilot_write <= {DBD_NCAR{1'b0}};
    end else begin
      for (c = 0; c < DBD_NCAR; c = c + 1) begin
        s3_pilot_write[c] <= s2_pilot && (s2_car == c[DBD_CAR_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < DBD_NCAR; c = c + 1) begin
      if (s3_pilot_write[c]) begin
        pilot_x_lo[c] <= pilot_x_lo_next[C_LO_W-1:0];
        pilot_y_lo[c] <= pilot_y_lo_next[C_LO_W-1:0];
        pilot_e_lo[c] <= pilot_e_lo_next[E_LO_W-1:0];
      end
    end
  end

  // STAGE 4
  reg s4_pre;
  reg s4_pre_last;
  reg s4_pre_open;
  reg s4_pilot;
  reg s4_pilot_first;
  reg s4_pilot_last;
  reg s4_hdr_last;
  reg s4_end;
  reg [DBD_CAR_W-1:0] s4_car;
  reg [DBD_END_W-1:0] s4_code;
  reg [TRK_PART_W-1:0] s4_partial;
  reg [TRK_PRE_N_W-1:0] s4_count;
  reg [C_LO_W-1:0] s4_x_lo;
  reg [C_LO_W-1:0] s4_y_lo;
  reg [E_LO_W-1:0] s4_e_lo;
  reg s4_x_carry;
  reg s4_y_carry;
  reg s4_e_carry;
  reg [C_HI_W-1:0] s4_x_term;
  reg [C_HI_W-1:0] s4_y_term;
  reg [PRE_E_HI_W-1:0] s4_e_term;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_pre <= 1'b0;
      s4_pilot <= 1'b0;
      s4_hdr_last <= 1'b0;
      s4_end <= 1'b0;
    end else begin
      s4_pre <= s3_pre;
      s4_pilot <= s3_pilot;
      s4_hdr_last <= s3_hdr_last;
      s4_end <= s3_end;
    end
  end

  always @(posedge clk) begin
    s4_pre_last <= s3_pre_last;
    s4_pre_open <= pre_open;
    s4_pilot_first <= s3_pilot_first;
    s4_pilot_last <= s3_pilot_last;
    s4_car <= s3_car;
    s4_code <= s3_code;
    s4_partial <= s3_partial;
    s4_count <= pre_count_next;
    if (s3_pre) begin
      {s4_x_carry, s4_x_lo} <= pre_x_lo_next;
      {s4_y_carry, s4_y_lo} <= pre_y_lo_next;
      {s4_e_carry, s4_e_lo} <= pre_e_lo_next;
    end else begin
      {s4_x_carry, s4_x_lo} <= pilot_x_lo_next;
      {s4_y_carry, s4_y_lo} <= pilot_y_lo_next;
      {s4_e_carry, s4_e_lo} <= pilot_e_lo_next;
    end
    s4_x_term <= term_x[TRK_C_W-1:C_LO_W];
    s4_y_term <= term_y[TRK_C_W-1:C_LO_W];
    s4_e_term <= term_e[TRK_PRE_E_W-1:E_LO_W];
  end

  // preamble, high halves
  reg [C_HI_W-1:0] pre_x_hi;
  reg [C_HI_W-1:0] pre_y_hi;
  reg [PRE_E_HI_W-1:0] pre_e_hi;

  wire [C_HI_W-1:0] pre_x_hi_next = (s4_pre_open ? pre_x_hi : {C_HI_W{1'b0}}) + s4_x_term +
      {{(C_HI_W - 1) {1'b0}}, s4_x_carry};
  wire [C_HI_W-1:0] pre_y_hi_next = (s4_pre_open ? pre_y_hi : {C_HI_W{1'b0}}) + s4_y_term +
      {{(C_HI_W - 1) {1'b0}}, s4_y_carry};
  wire [PRE_E_HI_W-1:0] pre_e_hi_next = (s4_pre_open ? pre_e_hi : {PRE_E_HI_W{1'b0}}) +
      s4_e_term + {{(PRE_E_HI_W - 1) {1'b0}}, s4_e_carry};

  always @(posedge clk) begin
    if (s4_pre) begin
      pre_x_hi <= pre_x_hi_next;
      pre_y_hi <= pre_y_hi_next;
      pre_e_hi <= pre_e_hi_next;
    end
  end

  // pilot blocks, high halves
  reg [C_HI_W-1:0] pilot_x_hi[0:DBD_NCAR-1];
  reg [C_HI_W-1:0] pilot_y_hi[0:DBD_NCAR-1];
  reg [PIL_E_HI_W-1:0] pilot_e_hi[0:DBD_NCAR-1];

  reg [C_HI_W-1:0] s4_pilot_x_hi;
  reg [C_HI_W-1:0] s4_pilot_y_hi;
  reg [PIL_E_HI_W-1:0] s4_pilot_e_hi;

  wire [C_HI_W-1:0] pilot_x_hi_next = (s4_pilot_first ? {C_HI_W{1'b0}} : s4_pilot_x_hi) +
      s4_x_term + {{(C_HI_W - 1) {1'b0}}, s4_x_carry};
  wire [C_HI_W-1:0] pilot_y_hi_next = (s4_pilot_first ? {C_HI_W{1'b0}} : s4_pilot_y_hi) +
      s4_y_term + {{(C_HI_W - 1) {1'b0}}, s4_y_carry};
  wire [PIL_E_HI_W-1:0] pilot_e_hi_next = (s4_pilot_first ? {PIL_E_HI_W{1'b0}} : s4_pilot_e_hi) +
      s4_e_term[PIL_E_HI_W-1:0] + {{(PIL_E_HI_W - 1) {1'b0}}, s4_e_carry};

  wire pilot_hi_forward = s4_pilot && (s4_car == s3_car);

  always @(posedge clk) begin
    s4_pilot_x_hi <= pilot_hi_forward ? pilot_x_hi_next : pilot_x_hi[s3_car];
    s4_pilot_y_hi <= pilot_hi_forward ? pilot_y_hi_next : pilot_y_hi[s3_car];
    s4_pilot_e_hi <= pilot_hi_forward ? pilot_e_hi_next : pilot_e_hi[s3_car];
  end

  reg [DBD_NCAR-1:0] s4_pilot_write;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_pilot_write <= {DBD_NCAR{1'b0}};
    end else begin
      s4_pilot_write <= s3_pilot_write;
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < DBD_NCAR; c = c + 1) begin
      if (s4_pilot_write[c]) begin
        pilot_x_hi[c] <= pilot_x_hi_next;
        pilot_y_hi[c] <= pilot_y_hi_next;
        pilot_e_hi[c] <= pilot_e_hi_next;
      end
    end
  end

  // EVENTS
  wire pre_event = s4_pre && s4_pre_last;
  wire pilot_event = s4_pilot && s4_pilot_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid <= 1'b0;
    end else begin
      ev_valid <= pre_event || pilot_event || s4_hdr_last || s4_end;
    end
  end

  always @(posedge clk) begin
    ev_car <= s4_car;
    ev_code <= s4_code;
    ev_partial <= s4_partial;
    ev_count <= s4_count;
    if (pre_event) begin
      ev_type <= TRK_EV_PRE;
      ev_x <= $signed({pre_x_hi_next, s4_x_lo});
      ev_y <= $signed({pre_y_hi_next, s4_y_lo});
      ev_energy <= {pre_e_hi_next, s4_e_lo};
    end else if (pilot_event) begin
      ev_type <= TRK_EV_PIL;
      ev_x <= $signed({pilot_x_hi_next, s4_x_lo});
      ev_y <= $signed({pilot_y_hi_next, s4_y_lo});
      ev_energy <= {{(TRK_PRE_E_W - TRK_PIL_E_W) {1'b0}}, pilot_e_hi_next, s4_e_lo};
    end else begin
      ev_type <= s4_end ? TRK_EV_END : TRK_EV_HDR;
      ev_x <= {TRK_C_W{1'b0}};
      ev_y <= {TRK_C_W{1'b0}};
      ev_energy <= {TRK_PRE_E_W{1'b0}};
    end
  end

endmodule
