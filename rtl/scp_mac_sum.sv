module scp_mac_sum
  import scp_pkg::*;
  import scp_mac_pkg::*;
(
    input  wide_data_t                    i_total,
    input  sew_e                          i_eew,
    input  vxrm_e                         i_vxrm,
    input  result_e                       i_result_kind,
    output eg_data_t                      o_result,
    output logic       [MAX_EG_ELEMS-1:0] o_sat,
    output logic       [MAX_EG_ELEMS-1:0] o_overflow
);

  // result bits of each element, at each width
  for (genvar w = 0; w < 3; w++) begin : g_width
    localparam int unsigned ELEM_W = 8 << w;
    localparam int unsigned NELEM = DLEN / ELEM_W;

    eg_data_t                    width_result;
    logic     [MAX_EG_ELEMS-1:0] width_sat;
    logic     [MAX_EG_ELEMS-1:0] width_overflow;

    for (genvar e = 0; e < NELEM; e++) begin : g_elem
      logic [2*ELEM_W-1:0] full;
      logic                saturate;
      logic                tie;
      logic                sticky;
      logic [  ELEM_W-1:0] rounded;

      assign full = i_total[2*ELEM_W*e+:2*ELEM_W];
      assign saturate = full[2*ELEM_W-1] != full[2*ELEM_W-2];
      assign tie = (i_vxrm == VXRM_RNE) && full[ELEM_W-2:0] == '0;
      assign sticky = (i_vxrm == VXRM_ROD) && full[ELEM_W-2:0] != '0;
      assign rounded = {full[2*ELEM_W-2:ELEM_W], full[ELEM_W-1] && !tie || sticky};
      assign width_sat[e] = saturate;

      always_comb begin
        case (i_result_kind)
          RESULT_HIGH: width_result[ELEM_W*e+:ELEM_W] = full[2*ELEM_W-1:ELEM_W];
          RESULT_NEGATED: width_result[ELEM_W*e+:ELEM_W] = ~full[ELEM_W-1:0];
          RESULT_ROUNDED:
          width_result[ELEM_W*e+:ELEM_W] = saturate ? {1'b0, {(ELEM_W - 1) {1'b1}}} : rounded;
          default: width_result[ELEM_W*e+:ELEM_W] = full[ELEM_W-1:0];
        endcase
      end

      // the exact dot-product sum needs at most 35 bits, so bit 32 against bit 31 tells overflow
      if (ELEM_W == 32) begin : g_overflow
        assign width_overflow[e] = full[32] != full[31];
      end else begin : g_no_overflow
        assign width_overflow[e] = 1'b0;
      end
    end

    if (NELEM < MAX_EG_ELEMS) begin : g_unused
      assign width_sat[MAX_EG_ELEMS-1:NELEM] = '0;
      assign width_overflow[MAX_EG_ELEMS-1:NELEM] = '0;
    end
  end

  always_comb begin
    case (i_eew)
      SEW8: begin
        o_result = g_width[0].width_result;
        o_sat = g_width[0].width_sat;
        o_overflow = g_width[0].width_overflow;
      end
      SEW16: begin
        o_result = g_width[1].width_result;
        o_sat = g_width[1].width_sat;
        o_overflow = g_width[1].width_overflow;
      end
      default: begin
        o_result = g_width[2].width_result;
        o_sat = g_width[2].width_sat;
        o_overflow = g_width[2].width_overflow;
      end
    endcase
    if (i_result_kind != RESULT_ROUNDED) o_sat = '0;
    if (i_result_kind != RESULT_DOT) o_overflow = '0;
  end

endmodule
