module scp_alu_div
  import scp_pkg::*;
  import scp_unit_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_start,
    input  alu_op_e  i_op,
    input  sew_e     i_sew,
    input  eg_data_t i_dividend,
    input  eg_data_t i_divisor,
    input  logic     i_flush,
    input  logic     i_take,
    output logic     o_busy,
    output logic     o_done,
    output eg_data_t o_result
);

  localparam int unsigned MAX_ELEMS = DLEN / 8;
  localparam int unsigned COUNT_W = 6;

  typedef enum logic [1:0] {
    DIV_IDLE,
    DIV_ITER,
    DIV_FINISH
  } div_state_e;

  div_state_e state_r, state_nxt;
  logic [COUNT_W-1:0] count_r, count_nxt;
  alu_op_e op_r;
  sew_e sew_r;
  eg_data_t quotient_r, quotient_nxt;
  eg_data_t remainder_r, remainder_nxt;
  eg_data_t divisor_r, divisor_nxt;
  logic [MAX_ELEMS-1:0] quotient_neg_r, quotient_neg_nxt;
  logic [MAX_ELEMS-1:0] remainder_neg_r, remainder_neg_nxt;

  logic is_signed;
  logic want_remainder;
  logic start_signed;
  sew_e add_sew;
  logic [MAX_ELEMS-1:0] start_dividend_neg;
  logic [MAX_ELEMS-1:0] start_divisor_neg;
  logic [MAX_ELEMS-1:0] start_divisor_zero;
  eg_data_t start_neg_bits;
  eg_data_t start_bits;
  eg_data_t quotient_msb;
  eg_data_t remainder_shift;
  eg_data_t divisor_neg_bits;
  eg_data_t result_neg_bits;
  eg_data_t result_value;
  logic [MAX_ELEMS-1:0] divisor_neg;
  logic [MAX_ELEMS-1:0] trial_ok;

  eg_data_t add_x;
  eg_data_t add_y;
  logic [DLEN_B-1:0] add_cin;
  eg_data_t add_sum;
  logic [DLEN_B-1:0] add_cout;
  eg_data_t negated;
  // a negation has no carry out
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DLEN_B-1:0] negate_cout;
  /* verilator lint_on UNUSEDSIGNAL */

  assign is_signed = (op_r == ALU_DIV) || (op_r == ALU_REM);
  assign want_remainder = (op_r == ALU_REMU) || (op_r == ALU_REM);
  assign start_signed = (i_op == ALU_DIV) || (i_op == ALU_REM);
  assign add_sew = (state_r == DIV_IDLE) ? i_sew : sew_r;

  // top bit of every element
  function automatic logic [MAX_ELEMS-1:0] element_msb(eg_data_t data, sew_e sew);
    logic [MAX_ELEMS-1:0] out;
    out = '0;
    for (int j = 0; j < MAX_ELEMS; j++) begin
      case (sew)
        SEW8: out[j] = data[8*j+7];
        SEW16: out[j] = j < MAX_ELEMS / 2 && data[16*(j%16)+15];
        default: out[j] = j < MAX_ELEMS / 4 && data[32*(j%8)+31];
      endcase
    end
    return out;
  endfunction

  function automatic logic [MAX_ELEMS-1:0] element_zero(eg_data_t data, sew_e sew);
    logic [MAX_ELEMS-1:0] out;
    out = '0;
    for (int j = 0; j < MAX_ELEMS; j++) begin
      case (sew)
        SEW8: out[j] = data[8*j+:8] == '0;
        SEW16: out[j] = j < MAX_ELEMS / 2 && data[16*(j%16)+:16] == '0;
        default: out[j] = j < MAX_ELEMS / 4 && data[32*(j%8)+:32] == '0;
      endcase
    end
    return out;
  endfunction

  // element index of a bit at the current width
  function automatic logic [4:0] element_of(int bit_index);
    case (sew_r)
      SEW8: return 5'(bit_index >> 3);
      SEW16: return 5'(bit_index >> 4);
      default: return 5'(bit_index >> 5);
    endcase
  endfunction

  // element boundaries
  always_comb begin
    for (int i = 0; i < DLEN; i++) begin
      case (sew_r)
        SEW8: start_bits[i] = (i % 8) == 0;
        SEW16: start_bits[i] = (i % 16) == 0;
        default: start_bits[i] = (i % 32) == 0;
      endcase
    end
  end

  // signs of a new eg, taken as it starts
  always_comb begin
    start_dividend_neg = start_signed ? element_msb(i_dividend, i_sew) : '0;
    start_divisor_neg = start_signed ? element_msb(i_divisor, i_sew) : '0;
    start_divisor_zero = element_zero(i_divisor, i_sew);
    start_neg_bits = spread_flags(start_dividend_neg, i_sew);
  end

  // per element views
  always_comb begin
    divisor_neg = '0;
    trial_ok = '0;
    quotient_msb = '0;
    case (sew_r)
      SEW8: begin
        for (int j = 0; j < 32; j++) begin
          divisor_neg[j] = is_signed && divisor_r[8*j+7];
          trial_ok[j] = remainder_r[8*j+7] || add_cout[j];
          quotient_msb[8*j] = quotient_r[8*j+7];
        end
      end
      SEW16: begin
        for (int j = 0; j < 16; j++) begin
          divisor_neg[j] = is_signed && divisor_r[16*j+15];
          trial_ok[j] = remainder_r[16*j+15] || add_cout[2*j+1];
          quotient_msb[16*j] = quotient_r[16*j+15];
        end
      end
      default: begin
        for (int j = 0; j < 8; j++) begin
          divisor_neg[j] = is_signed && divisor_r[32*j+31];
          trial_ok[j] = remainder_r[32*j+31] || add_cout[4*j+3];
          quotient_msb[32*j] = quotient_r[32*j+31];
        end
      end
    endcase
    for (int i = 0; i < DLEN; i++) begin
      divisor_neg_bits[i] = divisor_neg[element_of(i)];
      result_neg_bits[i] = want_remainder ? remainder_neg_r[element_of(i)] :
          quotient_neg_r[element_of(i)];
    end
  end

  assign remainder_shift = ((remainder_r << 1) & ~start_bits) | quotient_msb;
  assign result_value = want_remainder ? remainder_r : quotient_r;

  // one split adder negates the dividend as it starts and subtracts the divisor magnitude while
  // iterating. a negative divisor is added instead of negated. the result has a negator of its own,
  // so that the start path does not run on into the result.
  always_comb begin
    add_x   = '0;
    add_y   = ~i_dividend;
    add_cin = '1;
    if (state_r == DIV_ITER) begin
      add_x = remainder_shift;
      add_y = divisor_r ^ ~divisor_neg_bits;
      for (int b = 0; b < DLEN_B; b++) add_cin[b] = !divisor_neg_bits[8*b];
    end
  end

  for (genvar l = 0; l < NLANE; l++) begin : g_lane
    scp_alu_adder u_add (
        .i_sew (add_sew),
        .i_x   (add_x[l*LANE_W+:LANE_W]),
        .i_y   (add_y[l*LANE_W+:LANE_W]),
        .i_z   ('0),
        .i_cin (add_cin[l*LANE_W/8+:LANE_W/8]),
        .o_sum (add_sum[l*LANE_W+:LANE_W]),
        .o_cout(add_cout[l*LANE_W/8+:LANE_W/8])
    );

    scp_alu_adder u_negate (
        .i_sew (sew_r),
        .i_x   ('0),
        .i_y   (~result_value[l*LANE_W+:LANE_W]),
        .i_z   ('0),
        .i_cin ('1),
        .o_sum (negated[l*LANE_W+:LANE_W]),
        .o_cout(negate_cout[l*LANE_W/8+:LANE_W/8])
    );
  end

  // sequence
  always_comb begin
    state_nxt = state_r;
    count_nxt = count_r;
    quotient_nxt = quotient_r;
    remainder_nxt = remainder_r;
    divisor_nxt = divisor_r;
    quotient_neg_nxt = quotient_neg_r;
    remainder_neg_nxt = remainder_neg_r;
    case (state_r)
      DIV_ITER: begin
        remainder_nxt = remainder_shift;
        quotient_nxt  = (quotient_r << 1) & ~start_bits;
        for (int i = 0; i < DLEN; i++) begin
          if (trial_ok[element_of(i)]) begin
            remainder_nxt[i] = add_sum[i];
            if (start_bits[i]) quotient_nxt[i] = 1'b1;
          end
        end
        count_nxt = count_r - 1'b1;
        if (count_r == '0) state_nxt = DIV_FINISH;
      end
      DIV_FINISH: begin
        if (i_take) state_nxt = DIV_IDLE;
      end
      default: ;
    endcase

    if (i_flush) state_nxt = DIV_IDLE;
    // a zero divisor keeps the quotient positive so that it reads all ones
    if (i_start) begin
      state_nxt = DIV_ITER;
      quotient_nxt = (add_sum & start_neg_bits) | (i_dividend & ~start_neg_bits);
      remainder_nxt = '0;
      divisor_nxt = i_divisor;
      quotient_neg_nxt = (start_dividend_neg ^ start_divisor_neg) & ~start_divisor_zero;
      remainder_neg_nxt = start_dividend_neg;
      count_nxt = COUNT_W'(8 << i_sew) - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= DIV_IDLE;
      count_r <= '0;
      op_r <= ALU_DIVU;
      sew_r <= SEW8;
      quotient_neg_r <= '0;
      remainder_neg_r <= '0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
      quotient_neg_r <= quotient_neg_nxt;
      remainder_neg_r <= remainder_neg_nxt;
      if (i_start) begin
        op_r  <= i_op;
        sew_r <= i_sew;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    quotient_r  <= quotient_nxt;
    remainder_r <= remainder_nxt;
    divisor_r   <= divisor_nxt;
  end

  assign o_busy   = state_r != DIV_IDLE;
  assign o_done   = state_r == DIV_FINISH;
  assign o_result = (negated & result_neg_bits) | (result_value & ~result_neg_bits);

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
  a_take_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_done);
  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && !i_take && !i_flush |=>
      o_done && $stable(
      o_result
  ));
`endif

endmodule
