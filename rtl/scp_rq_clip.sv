module scp_rq_clip
  import scp_pkg::*;
  import scp_rq_pkg::*;
  import scp_unit_pkg::*;
(
    input  logic  [   XLEN-1:0] i_product,
    input  logic                i_mul_sat,
    input  logic  [SHIFT_W-1:0] i_shift,
    input  logic  [   XLEN-1:0] i_zero_point,
    input  vxrm_e               i_vxrm,
    output logic  [        7:0] o_result,
    output logic                o_sat
);

  localparam int unsigned SUM_W = XLEN + 2;

  logic [XLEN-1:0] shifted;
  logic [XLEN-1:0] below;
  logic [XLEN-1:0] half_bit;
  logic [XLEN-1:0] lsb_bit;
  logic half;
  logic sticky;
  logic lsb;
  logic round;
  logic [SUM_W-1:0] sum;
  logic fits;

  // arithmetic shift and the bits it drops
  assign shifted = $signed(i_product) >>> i_shift;
  assign below = ~({XLEN{1'b1}} << i_shift);
  assign half_bit = (XLEN'(1) << i_shift) >> 1;
  assign lsb_bit = XLEN'(1) << i_shift;
  assign half = |(i_product & half_bit);
  assign sticky = |(i_product & (below >> 1));
  assign lsb = |(i_product & lsb_bit);

  assign round = round_increment(i_vxrm, lsb, half, sticky);

  // zero point, with the rounding bit as carry-in
  assign sum = SUM_W'($signed(shifted)) + SUM_W'($signed(i_zero_point)) + SUM_W'(round);

  // the sum saturated to 32 and then 16 bits fits int8 exactly when the sum itself does
  assign fits = (sum[SUM_W-1:7] == '0) || (sum[SUM_W-1:7] == '1);
  assign o_result = fits ? sum[7:0] : (sum[SUM_W-1] ? 8'h80 : 8'h7F);
  assign o_sat = i_mul_sat || !fits;

endmodule
