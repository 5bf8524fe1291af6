module scp_alu_exec
  import scp_pkg::*;
  import scp_alu_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_load,
    input  lane_ctrl_t                              i_ctrl,
    input  eg_data_t                                i_a,
    input  eg_data_t                                i_b,
    input  logic       [ NLANE-1:0][LANE_ELEMS-1:0] i_v0,
    output eg_data_t                                o_result,
    output logic       [DLEN/2-1:0]                 o_narrow,
    output logic       [DLEN_B-1:0]                 o_flag,
    output logic       [DLEN_B-1:0]                 o_sat
);

  // execute register
  lane_ctrl_t                             ctrl_r;
  eg_data_t                               a_r;
  eg_data_t                               b_r;
  logic       [NLANE-1:0][LANE_ELEMS-1:0] v0_r;

  logic       [NLANE-1:0][LANE_ELEMS-1:0] lane_flag;
  logic       [NLANE-1:0][LANE_ELEMS-1:0] lane_sat;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      ctrl_r <= i_ctrl;
      a_r <= i_a;
      b_r <= i_b;
      v0_r <= i_v0;
    end
  end

  for (genvar l = 0; l < NLANE; l++) begin : g_lane
    scp_alu_lane u_lane (
        .i_ctrl  (ctrl_r),
        .i_a     (a_r[l*LANE_W+:LANE_W]),
        .i_b     (b_r[l*LANE_W+:LANE_W]),
        .i_v0    (v0_r[l]),
        .o_result(o_result[l*LANE_W+:LANE_W]),
        .o_narrow(o_narrow[l*LANE_W/2+:LANE_W/2]),
        .o_flag  (lane_flag[l]),
        .o_sat   (lane_sat[l])
    );
  end

  // element order across the lanes
  always_comb begin
    o_flag = '0;
    o_sat  = '0;
    for (int l = 0; l < NLANE; l++) begin
      case (ctrl_r.width)
        SEW8: begin
          o_flag[8*l+:8] = lane_flag[l];
          o_sat[8*l+:8]  = lane_sat[l];
        end
        SEW16: begin
          o_flag[4*l+:4] = lane_flag[l][3:0];
          o_sat[4*l+:4]  = lane_sat[l][3:0];
        end
        default: begin
          o_flag[2*l+:2] = lane_flag[l][1:0];
          o_sat[2*l+:2]  = lane_sat[l][1:0];
        end
      endcase
    end
  end

endmodule
