// Reed-Muller (32,6) decoder by fast Hadamard transform for one buffered header.
module dbd_hdr_fht (
    clk,
    rst_n,
    start,
    start_car,
    busy,
    rd_en,
    rd_addr,
    rd_data,
    done,
    done_car,
    done_bits,
    done_code,
    done_dist
);

  `include "dbd_defs.vh"
  `include "dbd_hdr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [DBD_CAR_W-1:0] start_car;
  output wire busy;
  output wire rd_en;
  output wire [HDR_BUF_AW-1:0] rd_addr;
  input wire [HDR_SOFT_W-1:0] rd_data;
  output reg done;
  output reg [DBD_CAR_W-1:0] done_car;
  output reg [HDR_BITS_W-1:0] done_bits;
  output reg [DBD_HDR_SYMS-1:0] done_code;
  output reg [HDR_DIST_W-1:0] done_dist;

  localparam ST_IDLE = 3'd0;
  localparam ST_LOAD = 3'd1;
  localparam ST_FHT = 3'd2;
  localparam ST_SEARCH = 3'd3;
  localparam ST_ENCODE = 3'd4;
  localparam ST_COUNT = 3'd5;
  localparam ST_SUM = 3'd6;

  localparam HALF = DBD_HDR_SYMS / 2;
  localparam STAGES = 5;
  localparam [HDR_K_W-1:0] LAST_INDEX = {HDR_K_W{1'b1}};
  localparam [2:0] LAST_STAGE = STAGES - 1;

  reg [2:0] state;
  reg [HDR_K_W-1:0] index;
  reg [2:0] stage;
  reg load_valid;
  reg [DBD_CAR_W-1:0] car;

  assign busy = (state != ST_IDLE);
  assign rd_en = (state == ST_LOAD);
  assign rd_addr = {car, index};

  // COEFFICIENT ARRAY
  reg signed [HDR_W_W-1:0] coef[0:DBD_HDR_SYMS-1];
  reg [DBD_HDR_SYMS-1:0] hard;
  integer n;

  wire signed [HDR_W_W-1:0] load_value = $signed(
      {{(HDR_W_W - HDR_SOFT_W) {rd_data[HDR_SOFT_W-1]}}, rd_data}
  );

  // The same butterfly wiring is used for all five stages and leaves W(u) in natural order.
  always @(posedge clk) begin
    if (load_valid) begin
      for (n = 0; n < DBD_HDR_SYMS - 1; n = n + 1) begin
        coef[n] <= coef[n+1];
      end
      coef[DBD_HDR_SYMS-1] <= load_value;
      hard <= {rd_data[HDR_SOFT_W-1], hard[DBD_HDR_SYMS-1:1]};
    end else if (state == ST_FHT) begin
      for (n = 0; n < HALF; n = n + 1) begin
        coef[2*n]   <= coef[n] + coef[n+HALF];
        coef[2*n+1] <= coef[n] - coef[n+HALF];
      end
    end else if (state == ST_SEARCH) begin
      for (n = 0; n < DBD_HDR_SYMS - 1; n = n + 1) begin
        coef[n] <= coef[n+1];
      end
    end
  end

  // LARGEST MAGNITUDE
  wire signed [HDR_W_W-1:0] head = coef[0];
  wire [HDR_W_W-1:0] head_mag = $unsigned(head[HDR_W_W-1] ? -head : head);
  reg [HDR_W_W-1:0] best_mag;
  reg [HDR_K_W-1:0] best_index;
  reg best_negative;

  // RE-ENCODE
  reg [DBD_HDR_SYMS-1:0] code;
  integer k;
  integer pair;

  always @(*) begin
    for (k = 0; k < DBD_HDR_SYMS; k = k + 1) begin
      code[k] = best_negative ^ (^(best_index & k[HDR_K_W-1:0]));
    end
  end

  // DISTANCE
  // The disagreements are counted in two halves, and the halves are added one clock later.
  reg [DBD_HDR_SYMS-1:0] disagree;
  reg [  HDR_DIST_W-2:0] count_low;
  reg [  HDR_DIST_W-2:0] count_high;
  reg [  HDR_DIST_W-2:0] count_low_q;
  reg [  HDR_DIST_W-2:0] count_high_q;

  always @(*) begin
    count_low  = {(HDR_DIST_W - 1) {1'b0}};
    count_high = {(HDR_DIST_W - 1) {1'b0}};
    for (pair = 0; pair < HALF; pair = pair + 1) begin
      count_low  = count_low + {{(HDR_DIST_W - 2) {1'b0}}, disagree[pair]};
      count_high = count_high + {{(HDR_DIST_W - 2) {1'b0}}, disagree[pair+HALF]};
    end
  end

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      index      <= {HDR_K_W{1'b0}};
      stage      <= 3'd0;
      load_valid <= 1'b0;
      car        <= {DBD_CAR_W{1'b0}};
      done       <= 1'b0;
    end else begin
      done       <= 1'b0;
      load_valid <= (state == ST_LOAD);
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_LOAD;
            car   <= start_car;
            index <= {HDR_K_W{1'b0}};
          end
        end
        ST_LOAD: begin
          index <= index + 1'b1;
          if (index == LAST_INDEX) begin
            state <= ST_FHT;
            stage <= 3'd0;
          end
        end
        ST_FHT: begin
          // the last load word lands in the first stage clock, so the stages start one clock later
          if (!load_valid) begin
            stage <= stage + 1'b1;
            if (stage == LAST_STAGE) begin
              state <= ST_SEARCH;
              index <= {HDR_K_W{1'b0}};
            end
          end
        end
        ST_SEARCH: begin
          index <= index + 1'b1;
          if (index == LAST_INDEX) begin
            state <= ST_ENCODE;
          end
        end
        ST_ENCODE: begin
          state <= ST_COUNT;
        end
        ST_COUNT: begin
          state <= ST_SUM;
        end
        ST_SUM: begin
          state <= ST_IDLE;
          done  <= 1'b1;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (state == ST_SEARCH) begin
      if (index == {HDR_K_W{1'b0}} || head_mag > best_mag) begin
        best_mag      <= head_mag;
        best_index    <= index;
        best_negative <= head[HDR_W_W-1];
      end
    end
    if (state == ST_ENCODE) begin
      disagree <= code ^ hard;
    end
    if (state == ST_COUNT) begin
      count_low_q  <= count_low;
      count_high_q <= count_high;
    end
    if (state == ST_SUM) begin
      done_car  <= car;
      done_bits <= {best_negative, best_index};
      done_code <= code;
      done_dist <= {1'b0, count_low_q} + {1'b0, count_high_q};
    end
  end

endmodule
