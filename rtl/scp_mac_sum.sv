module scp_mac_sum
  import scp_pkg::*;
  import scp_mac_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_valid,
    input  wide_data_t                    i_sum,
    input  wide_data_t                    i_carry,
    input  eg_data_t                      i_addend,
    input  addend_e                       i_addend_kind,
    input  logic                          i_first,
    input  sew_e                          i_eew,
    input  vxrm_e                         i_vxrm,
    input  result_e                       i_result_kind,
    output eg_data_t                      o_result,
    output logic       [MAX_EG_ELEMS-1:0] o_sat,
    output logic       [MAX_EG_ELEMS-1:0] o_overflow
);

  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned NCHUNK = WIDE_W / CHUNK_W;
  localparam int unsigned PIECE_W = 16;
  localparam int unsigned NPIECE = CHUNK_W / PIECE_W;
  localparam int unsigned GAP_W = CHUNK_W + NPIECE;

  wide_data_t partial_r;
  wide_data_t partial;
  wide_data_t total;
  wide_data_t start;
  wide_data_t addend;
  wide_data_t first_sum;
  wide_data_t first_carry;
  wide_data_t total_sum;
  wide_data_t total_carry;
  logic       round_up;

  function automatic wide_data_t save_sum(wide_data_t x, wide_data_t y, wide_data_t z);
    return x ^ y ^ z;
  endfunction

  function automatic wide_data_t save_carry(wide_data_t x, wide_data_t y, wide_data_t z,
                                            wide_data_t lsb);
    return (((x & y) | (x & z) | (y & z)) << 1) & ~lsb;
  endfunction

  always_comb begin
    for (int i = 0; i < WIDE_W; i++) begin
      case (i_eew)
        SEW8: start[i] = (i % 16) == 0;
        SEW16: start[i] = (i % 32) == 0;
        default: start[i] = (i % 64) == 0;
      endcase
    end
  end

  // accumulator, its complement or the rounding increment, entered with the first pass only
  assign round_up = (i_vxrm == VXRM_RNU) || (i_vxrm == VXRM_RNE);

  always_comb begin
    addend = '0;
    case (i_eew)
      SEW8: begin
        for (int e = 0; e < DLEN / 8; e++) begin
          case (i_addend_kind)
            ADDEND_PLUS: addend[16*e+:16] = 16'($signed(i_addend[8*e+:8]));
            ADDEND_MINUS: addend[16*e+:16] = ~16'($signed(i_addend[8*e+:8]));
            ADDEND_ROUND: addend[16*e+:16] = round_up ? 16'h0040 : 16'h0000;
            default: ;
          endcase
        end
      end
      SEW16: begin
        for (int e = 0; e < DLEN / 16; e++) begin
          case (i_addend_kind)
            ADDEND_PLUS: addend[32*e+:32] = 32'($signed(i_addend[16*e+:16]));
            ADDEND_MINUS: addend[32*e+:32] = ~32'($signed(i_addend[16*e+:16]));
            ADDEND_ROUND: addend[32*e+:32] = round_up ? 32'h0000_4000 : 32'h0000_0000;
            default: ;
          endcase
        end
      end
      default: begin
        for (int e = 0; e < DLEN / 32; e++) begin
          case (i_addend_kind)
            ADDEND_PLUS: addend[64*e+:64] = 64'($signed(i_addend[32*e+:32]));
            ADDEND_MINUS: addend[64*e+:64] = ~64'($signed(i_addend[32*e+:32]));
            ADDEND_ROUND: addend[64*e+:64] = round_up ? 64'h4000_0000 : 64'h0;
            default: ;
          endcase
        end
      end
    endcase
    if (!i_first) addend = '0;
  end

  // running total of the passes, the register after the sum stage of scp_mac
  always_ff @(posedge i_clk) begin
    if (i_valid) partial_r <= total;
  end

  assign partial = i_first ? '0 : partial_r;

  // 4:2 reduction
  assign first_sum = save_sum(i_sum, i_carry, partial);
  assign first_carry = save_carry(i_sum, i_carry, partial, start);
  assign total_sum = save_sum(first_sum, first_carry, addend);
  assign total_carry = save_carry(first_sum, first_carry, addend, start);

  // split carry-propagate add: a gap bit below each 16-bit piece passes the carry or stops it
  for (genvar c = 0; c < NCHUNK; c++) begin : g_chunk
    logic [GAP_W-1:0] gap_a;
    logic [GAP_W-1:0] gap_b;
    logic [GAP_W-1:0] gap_total;

    always_comb begin
      for (int p = 0; p < NPIECE; p++) begin
        gap_a[(PIECE_W+1)*p] = !start[CHUNK_W*c+PIECE_W*p];
        gap_b[(PIECE_W+1)*p] = 1'b0;
        gap_a[(PIECE_W+1)*p+1+:PIECE_W] = total_sum[CHUNK_W*c+PIECE_W*p+:PIECE_W];
        gap_b[(PIECE_W+1)*p+1+:PIECE_W] = total_carry[CHUNK_W*c+PIECE_W*p+:PIECE_W];
      end
    end

    assign gap_total = gap_a + gap_b;

    always_comb begin
      for (int p = 0; p < NPIECE; p++) begin
        total[CHUNK_W*c+PIECE_W*p+:PIECE_W] = gap_total[(PIECE_W+1)*p+1+:PIECE_W];
      end
    end
  end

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

      assign full = total[2*ELEM_W*e+:2*ELEM_W];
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
