module scp_rq_mul
  import scp_pkg::*;
  import scp_rq_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_enable,
    input  logic [XLEN-1:0]                i_acc,
    input  logic [XLEN-1:0]                i_mul,
    output logic [     3:0][PARTIAL_W-1:0] o_partial,
    output logic                           o_both_min
);

  localparam int unsigned HALF_W = XLEN / 2;

  // the low halves take a zero sign bit, so every partial product is a signed 17 x 17 multiply
  logic signed [PART_W-1:0] acc_low;
  logic signed [PART_W-1:0] acc_high;
  logic signed [PART_W-1:0] mul_low;
  logic signed [PART_W-1:0] mul_high;
  logic [3:0][PARTIAL_W-1:0] partial_nxt;
  logic [3:0][PARTIAL_W-1:0] partial_r;
  logic both_min_nxt;
  logic both_min_r;

  assign acc_low = {1'b0, i_acc[HALF_W-1:0]};
  assign acc_high = {i_acc[XLEN-1], i_acc[XLEN-1:HALF_W]};
  assign mul_low = {1'b0, i_mul[HALF_W-1:0]};
  assign mul_high = {i_mul[XLEN-1], i_mul[XLEN-1:HALF_W]};

  assign partial_nxt[0] = acc_low * mul_low;
  assign partial_nxt[1] = acc_low * mul_high;
  assign partial_nxt[2] = acc_high * mul_low;
  assign partial_nxt[3] = acc_high * mul_high;

  // only -2^31 x -2^31 leaves the q31 range
  assign both_min_nxt = (i_acc == {1'b1, {(XLEN - 1) {1'b0}}}) &&
      (i_mul == {1'b1, {(XLEN - 1) {1'b0}}});

  // stage a register of scp_rq
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      partial_r  <= partial_nxt;
      both_min_r <= both_min_nxt;
    end
  end

  assign o_partial  = partial_r;
  assign o_both_min = both_min_r;

endmodule
