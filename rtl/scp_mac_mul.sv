module scp_mac_mul
  import scp_pkg::*;
  import scp_mac_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_enable,
    input  eg_data_t         i_a,
    input  eg_data_t         i_b,
    input  eg_data_t         i_addend,
    input  addend_e          i_addend_kind,
    input  sew_e             i_sew,
    input  sew_e             i_eew,
    input  vxrm_e            i_vxrm,
    input  logic             i_wide,
    input  logic             i_half,
    input  logic             i_dot,
    input  logic             i_a_signed,
    input  logic             i_b_signed,
    input  logic       [1:0] i_pass,
    output wide_data_t       o_total
);

  localparam int unsigned NROW = 4;
  localparam int unsigned CHUNK_W = 64;
  localparam int unsigned NCHUNK = WIDE_W / CHUNK_W;
  localparam int unsigned PIECE_W = 16;
  localparam int unsigned NPIECE = CHUNK_W / PIECE_W;
  localparam int unsigned GAP_W = CHUNK_W + NPIECE;

  eg_data_t                   a_op;
  eg_data_t                   b_op;
  logic       [     1:0]      top_byte;
  logic       [NMUL-1:0][8:0] a_ext;
  logic       [NMUL-1:0][8:0] b_ext;
  product_t   [NMUL-1:0]      product;
  wide_data_t [NROW-1:0]      row;
  wide_data_t [NROW-1:0]      row_byte;
  wide_data_t [NROW-1:0]      row_half;
  wide_data_t [NROW-1:0]      row_word;
  wide_data_t                 start;
  logic                       first;
  logic                       round_up;
  wide_data_t                 addend;
  wide_data_t                 extra_sum;
  wide_data_t                 extra_carry;
  wide_data_t                 upper_sum;
  wide_data_t                 upper_carry;
  wide_data_t                 lower_sum;
  wide_data_t                 lower_carry;
  wide_data_t                 merged_sum;
  wide_data_t                 merged_carry;
  wide_data_t                 sum_nxt;
  wide_data_t                 carry_nxt;
  wide_data_t                 sum_r;
  wide_data_t                 carry_r;
  sew_e                       eew_r;
  wide_data_t                 start_r;
  wide_data_t                 total;

  // narrow elements of one half of the source eg, each placed in the low half of a wide slot
  function automatic eg_data_t spread(eg_data_t data, logic half, sew_e sew);
    eg_data_t out;
    out = '0;
    if (sew == SEW8) begin
      for (int j = 0; j < DLEN / 16; j++) begin
        out[16*j+:8] = data[8*(DLEN/16*half+j)+:8];
      end
    end else begin
      for (int j = 0; j < DLEN / 32; j++) begin
        out[32*j+:16] = data[16*(DLEN/32*half+j)+:16];
      end
    end
    return out;
  endfunction

  // carry-save add with the carries into each element's lsb dropped
  function automatic wide_data_t save_sum(wide_data_t x, wide_data_t y, wide_data_t z);
    return x ^ y ^ z;
  endfunction

  function automatic wide_data_t save_carry(wide_data_t x, wide_data_t y, wide_data_t z,
                                            wide_data_t lsb);
    return (((x & y) | (x & z) | (y & z)) << 1) & ~lsb;
  endfunction

  assign a_op = i_wide ? spread(i_a, i_half, i_sew) : i_a;
  assign b_op = i_wide ? spread(i_b, i_half, i_sew) : i_b;

  // the top byte of a source element carries its sign
  always_comb begin
    case (i_sew)
      SEW8: top_byte = 2'd0;
      SEW16: top_byte = 2'd1;
      default: top_byte = 2'd3;
    endcase
  end

  // byte operands, widened to 9 bits by signedness
  always_comb begin
    for (int m = 0; m < NMUL; m++) begin
      logic [ 1:0] a_place;
      logic        a_top;
      logic        b_top;
      logic [ 7:0] b_byte;
      logic [15:0] b_half;
      logic [31:0] b_word;

      b_half = b_op[16*(m/2)+:16];
      b_word = b_op[32*(m/4)+:32];
      case (i_eew)
        SEW8: begin
          a_place = 2'd0;
          b_byte  = b_op[8*m+:8];
        end
        SEW16: begin
          a_place = 2'(m % 2);
          b_byte  = b_half[8*i_pass[0]+:8];
        end
        default: begin
          a_place = 2'(m % 4);
          b_byte  = i_dot ? b_op[8*m+:8] : b_word[8*i_pass+:8];
        end
      endcase
      a_top = i_dot || (a_place == top_byte);
      b_top = i_dot || (i_pass == top_byte);
      a_ext[m] = {i_a_signed && a_top && a_op[8*m+7], a_op[8*m+:8]};
      b_ext[m] = {i_b_signed && b_top && b_byte[7], b_byte};
    end
  end

  // multiplier array
  always_comb begin
    for (int m = 0; m < NMUL; m++) begin
      product[m] = product_t'($signed(a_ext[m]) * $signed(b_ext[m]));
    end
  end

  // place each product at its byte weight in its wide element, four rows
  for (genvar m = 0; m < NMUL; m++) begin : g_place
    logic [31:0] half_slot;
    logic [63:0] word_slot;

    assign half_slot = (32'($signed(product[m])) << (8 * (m % 2))) << (8 * i_pass[0]);
    assign word_slot = i_dot ? 64'($signed(
        product[m]
    )) : (64'($signed(
        product[m]
    )) << (8 * (m % 4))) << (8 * i_pass);
    assign row_byte[m%NROW][16*m+:16] = product[m][15:0];
    assign row_half[m%NROW][32*(m/2)+:32] = half_slot;
    assign row_word[m%NROW][64*(m/4)+:64] = word_slot;
    for (genvar r = 0; r < NROW; r++) begin : g_other_row
      if (r != m % NROW) begin : g_empty
        assign row_byte[r][16*m+:16] = '0;
      end
      if (m % 2 == 0 && r / 2 != (m / 2) % 2) begin : g_empty_half
        assign row_half[r][32*(m/2)+:32] = '0;
      end
    end
  end

  always_comb begin
    case (i_eew)
      SEW8: row = row_byte;
      SEW16: row = row_half;
      default: row = row_word;
    endcase
  end

  // element boundaries of the wide layout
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
  assign first = i_pass == '0;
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
  end

  // a later pass adds the registered rows of the passes before it in place of the addend
  assign extra_sum = first ? addend : sum_r;
  assign extra_carry = first ? '0 : carry_r;

  // 6:2 reduction, with the early extra rows entering at the first level
  assign upper_sum = save_sum(row[0], row[1], row[2]);
  assign upper_carry = save_carry(row[0], row[1], row[2], start);
  assign lower_sum = save_sum(row[3], extra_sum, extra_carry);
  assign lower_carry = save_carry(row[3], extra_sum, extra_carry, start);
  assign merged_sum = save_sum(upper_sum, upper_carry, lower_sum);
  assign merged_carry = save_carry(upper_sum, upper_carry, lower_sum, start);
  assign sum_nxt = save_sum(merged_sum, merged_carry, lower_carry);
  assign carry_nxt = save_carry(merged_sum, merged_carry, lower_carry, start);

  // multiply stage register of scp_mac
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      sum_r   <= sum_nxt;
      carry_r <= carry_nxt;
      eew_r   <= i_eew;
    end
  end

  always_comb begin
    for (int i = 0; i < WIDE_W; i++) begin
      case (eew_r)
        SEW8: start_r[i] = (i % 16) == 0;
        SEW16: start_r[i] = (i % 32) == 0;
        default: start_r[i] = (i % 64) == 0;
      endcase
    end
  end

  // split carry-propagate add: a gap bit below each 16-bit piece passes the carry or stops it
  for (genvar c = 0; c < NCHUNK; c++) begin : g_chunk
    logic [GAP_W-1:0] gap_a;
    logic [GAP_W-1:0] gap_b;
    logic [GAP_W-1:0] gap_total;

    always_comb begin
      for (int p = 0; p < NPIECE; p++) begin
        gap_a[(PIECE_W+1)*p] = !start_r[CHUNK_W*c+PIECE_W*p];
        gap_b[(PIECE_W+1)*p] = 1'b0;
        gap_a[(PIECE_W+1)*p+1+:PIECE_W] = sum_r[CHUNK_W*c+PIECE_W*p+:PIECE_W];
        gap_b[(PIECE_W+1)*p+1+:PIECE_W] = carry_r[CHUNK_W*c+PIECE_W*p+:PIECE_W];
      end
    end

    assign gap_total = gap_a + gap_b;

    always_comb begin
      for (int p = 0; p < NPIECE; p++) begin
        total[CHUNK_W*c+PIECE_W*p+:PIECE_W] = gap_total[(PIECE_W+1)*p+1+:PIECE_W];
      end
    end
  end

  assign o_total = total;

endmodule
