module scp_rq_sum
  import scp_pkg::*;
  import scp_rq_pkg::*;
  import scp_unit_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_enable,
    input  logic  [     3:0][PARTIAL_W-1:0] i_partial,
    input  logic                            i_both_min,
    input  vxrm_e                           i_vxrm,
    output logic  [XLEN-1:0]                o_product
);

  localparam int unsigned HALF_W = XLEN / 2;
  localparam int unsigned POINT = XLEN - 1;
  // bit 63 only differs from bit 62 for -2^31 x -2^31, which is handled apart
  localparam int unsigned WIDTH = PRODUCT_W - 1;

  logic [3:0][WIDTH-1:0] term;
  logic [WIDTH-1:0] sum_first;
  logic [WIDTH-1:0] carry_first;
  logic [WIDTH-1:0] sum_second;
  logic [WIDTH-1:0] carry_second;
  logic [POINT:0] low;
  logic low_carry;
  logic [XLEN-1:0] high_sum;
  logic [XLEN-1:0] high_carry;
  logic lsb;
  logic half;
  logic sticky;
  logic round;
  logic [1:0] increment;
  logic [XLEN-1:0] high_plain;
  logic [XLEN-1:0] high_one;
  logic [XLEN-1:0] high_two;
  logic [XLEN-1:0] rounded;
  logic [XLEN-1:0] product_nxt;
  logic [XLEN-1:0] product_r;

  // partial products at their weights
  assign term[0] = WIDTH'($signed(i_partial[0]));
  assign term[1] = WIDTH'($signed(i_partial[1])) << HALF_W;
  assign term[2] = WIDTH'($signed(i_partial[2])) << HALF_W;
  assign term[3] = WIDTH'($signed(i_partial[3])) << XLEN;

  // 4:2 compression
  assign sum_first = term[0] ^ term[1] ^ term[2];
  assign carry_first = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
  assign sum_second = sum_first ^ carry_first ^ term[3];
  assign carry_second = ((sum_first & carry_first) | (sum_first & term[3]) |
      (carry_first & term[3])) << 1;

  // bits below the binary point
  assign low = {1'b0, sum_second[POINT-1:0]} + {1'b0, carry_second[POINT-1:0]};
  assign low_carry = low[POINT];
  assign half = low[POINT-1];
  assign sticky = |low[POINT-2:0];

  // result bits 62 to 31
  assign high_sum = sum_second[WIDTH-1:POINT];
  assign high_carry = carry_second[WIDTH-1:POINT];
  assign lsb = high_sum[0] ^ high_carry[0] ^ low_carry;

  assign round = round_increment(i_vxrm, lsb, half, sticky);

  // compound adder: the carry from the low bits and the rounding bit pick one of three sums
  assign increment = {1'b0, low_carry} + {1'b0, round};
  assign high_plain = high_sum + high_carry;
  assign high_one = high_sum + high_carry + XLEN'(1);
  assign high_two = high_sum + high_carry + XLEN'(2);

  always_comb begin
    case (increment)
      2'd0: rounded = high_plain;
      2'd1: rounded = high_one;
      default: rounded = high_two;
    endcase
  end

  assign product_nxt = i_both_min ? {1'b0, {(XLEN - 1) {1'b1}}} : rounded;

  // stage b register of scp_rq
  always_ff @(posedge i_clk) begin
    if (i_enable) product_r <= product_nxt;
  end

  assign o_product = product_r;

endmodule
