module scp_alu_lane
  import scp_pkg::*;
  import scp_alu_pkg::*;
  import scp_unit_pkg::*;
(
    input  lane_ctrl_t                  i_ctrl,
    input  logic       [    LANE_W-1:0] i_a,
    input  logic       [    LANE_W-1:0] i_b,
    input  logic       [LANE_ELEMS-1:0] i_v0,
    output logic       [    LANE_W-1:0] o_result,
    output logic       [  LANE_W/2-1:0] o_narrow,
    output logic       [LANE_ELEMS-1:0] o_flag,
    output logic       [LANE_ELEMS-1:0] o_sat
);

  localparam int unsigned NBYTE = LANE_W / 8;
  localparam int unsigned AMOUNT_W = 5;
  localparam int unsigned STAGES = 5;

  typedef logic [NBYTE-1:0] byte_bits_t;

  sew_e                                      width;

  // element layout
  byte_bits_t                                top_byte;
  byte_bits_t                                v0_byte;
  byte_bits_t                                sign_byte;
  logic       [     NBYTE-1:0][AMOUNT_W-1:0] amount;

  // shifter
  logic       [     NBYTE-1:0][AMOUNT_W-1:0] stage_amount;
  byte_bits_t                                stage_fill;
  logic       [    LANE_W-1:0]               shifted;
  logic       [    LANE_W-1:0]               round_pick;
  logic       [    LANE_W-1:0]               sticky_pick;
  logic       [    LANE_W-1:0]               kept_pick;
  byte_bits_t                                round_bit;
  byte_bits_t                                sticky;
  byte_bits_t                                kept_lsb;
  byte_bits_t                                shift_round;

  // averaging
  logic       [    LANE_W-1:0]               a_half;
  logic       [    LANE_W-1:0]               b_half;
  byte_bits_t                                a0;
  byte_bits_t                                b0;
  byte_bits_t                                avg_round;
  byte_bits_t                                avg_sub_round;

  // adder
  logic       [    LANE_W-1:0]               add_x;
  logic       [    LANE_W-1:0]               add_y;
  byte_bits_t                                add_z;
  byte_bits_t                                add_cin;
  logic       [    LANE_W-1:0]               sum;
  byte_bits_t                                add_cout;

  // element summaries, spread over the bytes of each element
  logic       [    LANE_W-1:0]               out_bits;
  byte_bits_t                                carry;
  byte_bits_t                                equal;
  byte_bits_t                                a_msb;
  byte_bits_t                                b_msb;
  byte_bits_t                                sum_msb;
  byte_bits_t                                less_u;
  byte_bits_t                                less_s;
  byte_bits_t                                less;
  byte_bits_t                                overflow;
  byte_bits_t                                flag_byte;

  // narrowing
  logic       [    LANE_W-1:0]               narrow_src;
  logic       [LANE_ELEMS-1:0]               narrow_sat;
  logic       [   NBYTE/2-1:0]               high_zero;
  logic       [   NBYTE/2-1:0]               high_ones;
  logic       [   NBYTE/2-1:0]               low_msb;
  logic       [   NBYTE/2-1:0]               high_msb;
  logic       [  LANE_W/2-1:0]               narrow16;
  logic       [  LANE_W/2-1:0]               narrow32;

  assign width = i_ctrl.width;

  function automatic byte_bits_t from_top(byte_bits_t value, sew_e w);
    byte_bits_t out;
    for (int b = 0; b < NBYTE; b++) begin
      case (w)
        SEW8: out[b] = value[b];
        SEW16: out[b] = value[b|1];
        default: out[b] = value[b|3];
      endcase
    end
    return out;
  endfunction

  function automatic byte_bits_t from_first(byte_bits_t value, sew_e w);
    byte_bits_t out;
    for (int b = 0; b < NBYTE; b++) begin
      case (w)
        SEW8: out[b] = value[b];
        SEW16: out[b] = value[b&~1];
        default: out[b] = value[b&~3];
      endcase
    end
    return out;
  endfunction

  function automatic byte_bits_t any_in_element(byte_bits_t value, sew_e w);
    byte_bits_t out;
    for (int b = 0; b < NBYTE; b++) begin
      case (w)
        SEW8: out[b] = value[b];
        SEW16: out[b] = |value[b&~1+:2];
        default: out[b] = |value[b&~3+:4];
      endcase
    end
    return out;
  endfunction

  function automatic byte_bits_t all_in_element(byte_bits_t value, sew_e w);
    return ~any_in_element(~value, w);
  endfunction

  // position of a lane bit inside its element
  function automatic logic [AMOUNT_W-1:0] position(int i, sew_e w);
    case (w)
      SEW8: return AMOUNT_W'(i % 8);
      SEW16: return AMOUNT_W'(i % 16);
      default: return AMOUNT_W'(i % 32);
    endcase
  endfunction

  function automatic logic [LANE_W-1:0] reverse(logic [LANE_W-1:0] value);
    logic [LANE_W-1:0] out;
    for (int i = 0; i < LANE_W; i++) out[i] = value[LANE_W-1-i];
    return out;
  endfunction

  function automatic int element_bits(sew_e w);
    case (w)
      SEW8: return 8;
      SEW16: return 16;
      default: return 32;
    endcase
  endfunction

  // element layout
  always_comb begin
    byte_bits_t a_top;
    byte_bits_t b_top;
    byte_bits_t a_low;
    byte_bits_t b_low;
    for (int b = 0; b < NBYTE; b++) begin
      case (width)
        SEW8: begin
          top_byte[b] = 1'b1;
          v0_byte[b]  = i_v0[b];
          amount[b]   = AMOUNT_W'(i_b[8*b+:3]);
        end
        SEW16: begin
          top_byte[b] = b % 2 == 1;
          v0_byte[b]  = i_v0[b/2];
          amount[b]   = AMOUNT_W'(i_b[16*(b/2)+:4]);
        end
        default: begin
          top_byte[b] = b % 4 == 3;
          v0_byte[b]  = i_v0[b/4];
          amount[b]   = i_b[32*(b/4)+:5];
        end
      endcase
      a_top[b] = i_a[8*b+7];
      b_top[b] = i_b[8*b+7];
      a_low[b] = i_a[8*b];
      b_low[b] = i_b[8*b];
    end
    a_msb = from_top(a_top, width);
    b_msb = from_top(b_top, width);
    a0 = from_first(a_low, width);
    b0 = from_first(b_low, width);
    sign_byte = i_ctrl.op_signed ? a_msb : '0;
  end

  // segmented right shifter, left shifts run on the reversed lane
  always_comb begin
    logic [LANE_W-1:0] level;
    logic [LANE_W-1:0] next_level;
    for (int b = 0; b < NBYTE; b++) begin
      stage_amount[b] = i_ctrl.shift_left ? amount[NBYTE-1-b] : amount[b];
      stage_fill[b]   = !i_ctrl.shift_left && sign_byte[b];
    end
    level = i_ctrl.shift_left ? reverse(i_a) : i_a;
    for (int k = 0; k < STAGES; k++) begin
      for (int i = 0; i < LANE_W; i++) begin
        logic same_element;
        same_element  = int'(position(i, width)) + (1 << k) < element_bits(width);
        next_level[i] = level[i];
        if (stage_amount[i/8][k]) begin
          if (same_element && i + (1 << k) < LANE_W) next_level[i] = level[i+(1<<k)];
          else next_level[i] = stage_fill[i/8];
        end
      end
      level = next_level;
    end
    shifted = i_ctrl.shift_left ? reverse(level) : level;
  end

  // rounding bits of a right shift, found beside the shifter
  always_comb begin
    byte_bits_t round_byte;
    byte_bits_t sticky_byte;
    byte_bits_t kept_byte;
    for (int i = 0; i < LANE_W; i++) begin
      logic [AMOUNT_W:0] pos;
      logic [AMOUNT_W:0] shift;
      pos = {1'b0, position(i, width)};
      shift = {1'b0, amount[i/8]};
      round_pick[i] = i_a[i] && pos + 1'b1 == shift;
      sticky_pick[i] = i_a[i] && pos + 1'b1 < shift;
      kept_pick[i] = i_a[i] && pos == shift;
    end
    for (int b = 0; b < NBYTE; b++) begin
      round_byte[b]  = |round_pick[8*b+:8];
      sticky_byte[b] = |sticky_pick[8*b+:8];
      kept_byte[b]   = |kept_pick[8*b+:8];
    end
    round_bit = any_in_element(round_byte, width);
    sticky = any_in_element(sticky_byte, width);
    kept_lsb = any_in_element(kept_byte, width);
    for (int b = 0; b < NBYTE; b++) begin
      shift_round[b] = round_increment(i_ctrl.vxrm, kept_lsb[b], round_bit[b], sticky[b]);
    end
  end

  // averaging adds take both operands halved and round from the dropped bits
  always_comb begin
    byte_bits_t a1;
    byte_bits_t b1;
    for (int i = 0; i < LANE_W; i++) begin
      if (i % 8 == 7 && top_byte[i/8]) begin
        a_half[i] = i_ctrl.op_signed & i_a[i];
        b_half[i] = i_ctrl.op_signed & i_b[i];
      end else begin
        a_half[i] = i_a[(i+1)%LANE_W];
        b_half[i] = i_b[(i+1)%LANE_W];
      end
    end
    for (int b = 0; b < NBYTE; b++) begin
      a1[b] = i_a[8*b+1];
      b1[b] = i_b[8*b+1];
    end
    a1 = from_first(a1, width);
    b1 = from_first(b1, width);
    for (int b = 0; b < NBYTE; b++) begin
      logic add_bit1;
      logic sub_bit1;
      logic odd;
      odd = a0[b] ^ b0[b];
      add_bit1 = a1[b] ^ b1[b] ^ (a0[b] & b0[b]);
      sub_bit1 = a1[b] ^ !b1[b] ^ (a0[b] | !b0[b]);
      avg_round[b] = round_increment(i_ctrl.vxrm, add_bit1, odd, 1'b0);
      avg_sub_round[b] = round_increment(i_ctrl.vxrm, sub_bit1, odd, 1'b0);
    end
  end

  // adder operands, with carry-in and extra unit used at element boundaries only
  always_comb begin
    add_x   = i_a;
    add_y   = i_b;
    add_z   = '0;
    add_cin = '0;
    case (i_ctrl.add_mode)
      ADD_SUB: begin
        add_y   = ~i_b;
        add_cin = ~(i_ctrl.use_borrow ? v0_byte : '0);
      end
      ADD_RSUB: begin
        add_x   = i_b;
        add_y   = ~i_a;
        add_cin = '1;
      end
      ADD_AVG: begin
        add_x   = a_half;
        add_y   = b_half;
        add_cin = (a0 & b0) | avg_round;
      end
      // the low bits of an averaged difference can carry two units into the kept part, so one
      // enters at the element lsb through the carry-save input and the rounding as carry-in
      ADD_AVG_SUB: begin
        add_x   = a_half;
        add_y   = ~b_half;
        add_z   = a0 | ~b0;
        add_cin = avg_sub_round;
      end
      ADD_ROUND: begin
        add_x   = shifted;
        add_y   = '0;
        add_cin = shift_round;
      end
      default: add_cin = i_ctrl.use_carry ? v0_byte : '0;
    endcase
  end

  scp_alu_adder u_adder (
      .i_sew (width),
      .i_x   (add_x),
      .i_y   (add_y),
      .i_z   (add_z),
      .i_cin (add_cin),
      .o_sum (sum),
      .o_cout(add_cout)
  );

  // element summaries
  always_comb begin
    byte_bits_t byte_equal;
    byte_bits_t sum_top;
    for (int b = 0; b < NBYTE; b++) begin
      byte_equal[b] = i_a[8*b+:8] == i_b[8*b+:8];
      sum_top[b] = sum[8*b+7];
    end
    carry = from_top(add_cout, width);
    sum_msb = from_top(sum_top, width);
    equal = all_in_element(byte_equal, width);
    less_u = ~carry;
    less_s = (a_msb ^ b_msb) & a_msb | ~(a_msb ^ b_msb) & sum_msb;
    less = i_ctrl.op_signed ? less_s : less_u;
    case (i_ctrl.result)
      RES_SADDU: overflow = carry;
      RES_SADD:  overflow = ~(a_msb ^ b_msb) & (sum_msb ^ a_msb);
      RES_SSUBU: overflow = ~carry;
      RES_SSUB:  overflow = (a_msb ^ b_msb) & (sum_msb ^ a_msb);
      default:   overflow = '0;
    endcase
    case (i_ctrl.flag)
      FLAG_EQ: flag_byte = equal;
      FLAG_NE: flag_byte = ~equal;
      FLAG_LTU: flag_byte = less_u;
      FLAG_LT: flag_byte = less_s;
      FLAG_LEU: flag_byte = less_u | equal;
      FLAG_LE: flag_byte = less_s | equal;
      FLAG_GTU: flag_byte = ~(less_u | equal);
      FLAG_GT: flag_byte = ~(less_s | equal);
      FLAG_CARRY: flag_byte = carry;
      FLAG_BORROW: flag_byte = ~carry;
      default: flag_byte = '0;
    endcase
  end

  // results
  always_comb begin
    for (int b = 0; b < NBYTE; b++) begin
      logic [7:0] a;
      logic [7:0] b_value;
      logic [7:0] limit;
      a = i_a[8*b+:8];
      b_value = i_b[8*b+:8];
      limit = top_byte[b] ? {a_msb[b], {7{!a_msb[b]}}} : {8{!a_msb[b]}};
      case (i_ctrl.result)
        RES_AND: out_bits[8*b+:8] = a & b_value;
        RES_OR: out_bits[8*b+:8] = a | b_value;
        RES_XOR: out_bits[8*b+:8] = a ^ b_value;
        RES_SHIFT: out_bits[8*b+:8] = shifted[8*b+:8];
        RES_MIN: out_bits[8*b+:8] = less[b] ? a : b_value;
        RES_MAX: out_bits[8*b+:8] = less[b] ? b_value : a;
        RES_MERGE: out_bits[8*b+:8] = i_ctrl.vm || v0_byte[b] ? b_value : a;
        RES_PASS: out_bits[8*b+:8] = a;
        RES_SADDU: out_bits[8*b+:8] = carry[b] ? 8'hff : sum[8*b+:8];
        RES_SSUBU: out_bits[8*b+:8] = carry[b] ? sum[8*b+:8] : 8'h00;
        RES_SADD, RES_SSUB: out_bits[8*b+:8] = overflow[b] ? limit : sum[8*b+:8];
        default: out_bits[8*b+:8] = sum[8*b+:8];
      endcase
    end
  end

  assign o_result   = out_bits;

  // narrowing from 16 or 32 bits to the low half, packed
  assign narrow_src = i_ctrl.narrow == NARROW_SHIFT ? shifted : sum;

  // high half of each wide element all zeros or all ones, with the msb of the low half
  always_comb begin
    byte_bits_t byte_zero;
    byte_bits_t byte_ones;
    for (int b = 0; b < NBYTE; b++) begin
      byte_zero[b] = narrow_src[8*b+:8] == '0;
      byte_ones[b] = &narrow_src[8*b+:8];
    end
    for (int j = 0; j < NBYTE / 2; j++) begin
      if (width == SEW16) begin
        high_zero[j] = byte_zero[2*j+1];
        high_ones[j] = byte_ones[2*j+1];
        low_msb[j]   = narrow_src[16*j+7];
        high_msb[j]  = narrow_src[16*j+15];
      end else begin
        high_zero[j] = j < 2 && byte_zero[4*(j%2)+2] && byte_zero[4*(j%2)+3];
        high_ones[j] = j < 2 && byte_ones[4*(j%2)+2] && byte_ones[4*(j%2)+3];
        low_msb[j]   = j < 2 && narrow_src[32*(j%2)+15];
        high_msb[j]  = j < 2 && narrow_src[32*(j%2)+31];
      end
      case (i_ctrl.narrow)
        NARROW_CLIPU: narrow_sat[j] = !high_zero[j];
        NARROW_CLIP:
        narrow_sat[j] = !(high_ones[j] && low_msb[j]) && !(high_zero[j] && !low_msb[j]);
        default: narrow_sat[j] = 1'b0;
      endcase
      if (width != SEW16 && j >= 2) narrow_sat[j] = 1'b0;
    end
    narrow_sat[LANE_ELEMS-1:NBYTE/2] = '0;
  end

  // packed low halves, clipped
  always_comb begin
    for (int j = 0; j < NBYTE / 2; j++) begin
      narrow16[8*j+:8] = narrow_src[16*j+:8];
      if (narrow_sat[j]) begin
        narrow16[8*j+:8] = i_ctrl.narrow == NARROW_CLIPU ? 8'hff : {high_msb[j], {7{!high_msb[j]}}};
      end
    end
    for (int j = 0; j < 2; j++) begin
      narrow32[16*j+:16] = narrow_src[32*j+:16];
      if (narrow_sat[j]) begin
        narrow32[16*j+:16] = i_ctrl.narrow == NARROW_CLIPU ? 16'hffff :
            {high_msb[j], {15{!high_msb[j]}}};
      end
    end
    o_narrow = width == SEW16 ? narrow16 : narrow32;
  end

  // per-element flags and saturation in element order
  always_comb begin
    o_flag = '0;
    o_sat  = '0;
    for (int j = 0; j < LANE_ELEMS; j++) begin
      case (width)
        SEW8: begin
          o_flag[j] = flag_byte[j];
          o_sat[j]  = overflow[j];
        end
        SEW16: begin
          if (j < NBYTE / 2) begin
            o_flag[j] = flag_byte[2*j];
            o_sat[j]  = overflow[2*j];
          end
        end
        default: begin
          if (j < NBYTE / 4) begin
            o_flag[j] = flag_byte[4*j];
            o_sat[j]  = overflow[4*j];
          end
        end
      endcase
    end
    if (i_ctrl.narrow != NARROW_NONE) o_sat = narrow_sat;
  end

endmodule
