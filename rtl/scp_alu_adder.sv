module scp_alu_adder
  import scp_pkg::*;
(
    input  sew_e                i_sew,
    input  logic [  LANE_W-1:0] i_x,
    input  logic [  LANE_W-1:0] i_y,
    input  logic [LANE_W/8-1:0] i_z,
    input  logic [LANE_W/8-1:0] i_cin,
    output logic [  LANE_W-1:0] o_sum,
    output logic [LANE_W/8-1:0] o_cout
);

  localparam int unsigned NBYTE = LANE_W / 8;
  localparam int unsigned GAP_W = LANE_W + NBYTE + 1;

  logic [ NBYTE-1:0] start;
  logic [LANE_W-1:0] lsb_unit;
  logic [LANE_W-1:0] save_sum;
  logic [LANE_W-1:0] save_carry;
  logic [LANE_W-1:0] carry_in;
  logic [ GAP_W-1:0] gap_a;
  logic [ GAP_W-1:0] gap_b;
  logic [ GAP_W-1:0] gap_sum;

  // element boundaries
  always_comb begin
    for (int b = 0; b < NBYTE; b++) begin
      case (i_sew)
        SEW8: start[b] = 1'b1;
        SEW16: start[b] = (b % 2) == 0;
        default: start[b] = (b % 4) == 0;
      endcase
    end
  end

  // carry-save stage for the extra unit at each element lsb
  always_comb begin
    for (int i = 0; i < LANE_W; i++) begin
      lsb_unit[i]   = (i % 8 == 0) && start[i/8] && i_z[i/8];
      save_sum[i]   = i_x[i] ^ i_y[i] ^ lsb_unit[i];
      save_carry[i] = (i_x[i] & i_y[i]) | (i_x[i] & lsb_unit[i]) | (i_y[i] & lsb_unit[i]);
    end
    carry_in[0] = 1'b0;
    for (int i = 1; i < LANE_W; i++) begin
      carry_in[i] = (i % 8 == 0) && start[i/8] ? 1'b0 : save_carry[i-1];
    end
  end

  // split adder: a gap bit below each byte either passes the carry on or injects cin
  always_comb begin
    for (int b = 0; b < NBYTE; b++) begin
      gap_a[9*b] = start[b] ? i_cin[b] : 1'b1;
      gap_b[9*b] = start[b] ? i_cin[b] : 1'b0;
      gap_a[9*b+1+:8] = save_sum[8*b+:8];
      gap_b[9*b+1+:8] = carry_in[8*b+:8];
    end
    gap_a[GAP_W-1] = 1'b0;
    gap_b[GAP_W-1] = 1'b0;
  end

  assign gap_sum = gap_a + gap_b;

  always_comb begin
    for (int b = 0; b < NBYTE; b++) begin
      o_sum[8*b+:8] = gap_sum[9*b+1+:8];
      if (b == NBYTE - 1) begin
        o_cout[b] = gap_sum[GAP_W-1] | save_carry[8*b+7];
      end else begin
        o_cout[b] = (start[b+1] ? gap_sum[9*(b+1)] : !gap_sum[9*(b+1)]) | save_carry[8*b+7];
      end
    end
  end

endmodule
