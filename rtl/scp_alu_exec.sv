module scp_alu_exec
  import scp_pkg::*;
(
    input  alu_op_e               i_op,
    input  sew_e                  i_width,
    input  vxrm_e                 i_vxrm,
    input  logic                  i_vm,
    input  eg_data_t              i_a,
    input  eg_data_t              i_b,
    input  logic     [DLEN_B-1:0] i_v0,
    output eg_data_t              o_result,
    output logic     [DLEN_B-1:0] o_flag,
    output logic     [DLEN_B-1:0] o_sat
);

  localparam int unsigned NUM_WIDTHS = 3;

  typedef enum logic [2:0] {
    ADD_PLAIN,
    ADD_SUB,
    ADD_RSUB,
    ADD_AVG,
    ADD_AVG_SUB,
    ADD_ROUND
  } add_mode_e;

  add_mode_e                              add_mode;
  logic                                   op_signed;
  logic                                   use_carry;
  logic                                   use_borrow;

  logic      [NUM_WIDTHS-1:0][  DLEN-1:0] x_sew;
  logic      [NUM_WIDTHS-1:0][  DLEN-1:0] y_sew;
  logic      [NUM_WIDTHS-1:0][DLEN_B-1:0] z_sew;
  logic      [NUM_WIDTHS-1:0][DLEN_B-1:0] cin_sew;
  logic      [NUM_WIDTHS-1:0][  DLEN-1:0] result_sew;
  logic      [NUM_WIDTHS-1:0][DLEN_B-1:0] flag_sew;
  logic      [NUM_WIDTHS-1:0][DLEN_B-1:0] sat_sew;

  eg_data_t                               add_x;
  eg_data_t                               add_y;
  logic      [    DLEN_B-1:0]             add_z;
  logic      [    DLEN_B-1:0]             add_cin;
  eg_data_t                               add_sum;
  logic      [    DLEN_B-1:0]             add_cout;

  // adder use per op
  always_comb begin
    add_mode   = ADD_PLAIN;
    op_signed  = 1'b0;
    use_carry  = 1'b0;
    use_borrow = 1'b0;
    case (i_op)
      ALU_SUB, ALU_WSUBU, ALU_WSUB, ALU_WSUBUW, ALU_WSUBW, ALU_SSUBU, ALU_SSUB: add_mode = ADD_SUB;
      ALU_MSEQ, ALU_MSNE, ALU_MSLTU, ALU_MSLT, ALU_MSLEU, ALU_MSLE, ALU_MSGTU, ALU_MSGT:
      add_mode = ADD_SUB;
      ALU_MINU, ALU_MIN, ALU_MAXU, ALU_MAX: add_mode = ADD_SUB;
      ALU_RSUB: add_mode = ADD_RSUB;
      ALU_AADDU, ALU_AADD: add_mode = ADD_AVG;
      ALU_ASUBU, ALU_ASUB: add_mode = ADD_AVG_SUB;
      ALU_SSRL, ALU_SSRA, ALU_NCLIPU, ALU_NCLIP: add_mode = ADD_ROUND;
      ALU_SBC, ALU_MSBC: begin
        add_mode   = ADD_SUB;
        use_borrow = !i_vm;
      end
      ALU_ADC, ALU_MADC: use_carry = !i_vm;
      default: add_mode = ADD_PLAIN;
    endcase
    case (i_op)
      ALU_AADD, ALU_ASUB, ALU_SSRA, ALU_NCLIP, ALU_NSRA: op_signed = 1'b1;
      default: op_signed = 1'b0;
    endcase
  end

  for (genvar s = 0; s < NUM_WIDTHS; s++) begin : g_sew
    localparam int unsigned W = 8 << s;
    localparam int unsigned N = DLEN / W;
    localparam int unsigned SH_W = 3 + s;
    localparam int unsigned HALF = W / 2;

    // adder operands
    always_comb begin
      x_sew[s]   = '0;
      y_sew[s]   = '0;
      z_sew[s]   = '0;
      cin_sew[s] = '0;
      for (int j = 0; j < N; j++) begin
        logic [W-1:0] a;
        logic [W-1:0] b;
        logic [W-1:0] a_half;
        logic [W-1:0] b_half;
        logic [W-1:0] shifted;
        logic [W-1:0] below;
        logic [SH_W-1:0] amount;
        logic round_bit;
        logic sticky;
        logic kept_lsb;
        logic diff_bit1;
        logic round;

        a = i_a[j*W+:W];
        b = i_b[j*W+:W];
        amount = b[SH_W-1:0];
        a_half = {op_signed & a[W-1], a[W-1:1]};
        b_half = {op_signed & b[W-1], b[W-1:1]};
        shifted = op_signed ? W'($signed(a) >>> amount) : a >> amount;
        below = ~({W{1'b1}} << amount);
        round_bit = (amount != 0) && a[amount-1'b1];
        sticky = |(a & (below >> 1));
        kept_lsb = shifted[0];
        round = 1'b0;
        diff_bit1 = 1'b0;

        case (add_mode)
          ADD_SUB: begin
            x_sew[s][j*W+:W]  = a;
            y_sew[s][j*W+:W]  = ~b;
            cin_sew[s][j*W/8] = !(use_borrow && i_v0[j]);
          end
          ADD_RSUB: begin
            x_sew[s][j*W+:W]  = b;
            y_sew[s][j*W+:W]  = ~a;
            cin_sew[s][j*W/8] = 1'b1;
          end
          ADD_AVG: begin
            diff_bit1 = a[1] ^ b[1] ^ (a[0] & b[0]);
            case (i_vxrm)
              VXRM_RNU: round = a[0] ^ b[0];
              VXRM_RNE: round = (a[0] ^ b[0]) & diff_bit1;
              VXRM_RDN: round = 1'b0;
              default:  round = (a[0] ^ b[0]) & !diff_bit1;
            endcase
            x_sew[s][j*W+:W]  = a_half;
            y_sew[s][j*W+:W]  = b_half;
            cin_sew[s][j*W/8] = (a[0] & b[0]) | round;
          end
          // the low bits of an averaged difference can carry two units into the kept part, so
          // one enters at the element lsb through the carry-save input and rounding as carry-in
          ADD_AVG_SUB: begin
            diff_bit1 = a[1] ^ !b[1] ^ (a[0] | !b[0]);
            case (i_vxrm)
              VXRM_RNU: round = a[0] ^ b[0];
              VXRM_RNE: round = (a[0] ^ b[0]) & diff_bit1;
              VXRM_RDN: round = 1'b0;
              default:  round = (a[0] ^ b[0]) & !diff_bit1;
            endcase
            x_sew[s][j*W+:W]  = a_half;
            y_sew[s][j*W+:W]  = ~b_half;
            z_sew[s][j*W/8]   = a[0] | !b[0];
            cin_sew[s][j*W/8] = round;
          end
          ADD_ROUND: begin
            case (i_vxrm)
              VXRM_RNU: round = round_bit;
              VXRM_RNE: round = round_bit & (sticky | kept_lsb);
              VXRM_RDN: round = 1'b0;
              default:  round = !kept_lsb & (round_bit | sticky);
            endcase
            x_sew[s][j*W+:W]  = shifted;
            cin_sew[s][j*W/8] = round;
          end
          default: begin
            x_sew[s][j*W+:W]  = a;
            y_sew[s][j*W+:W]  = b;
            cin_sew[s][j*W/8] = use_carry && i_v0[j];
          end
        endcase
      end
    end

    // results
    always_comb begin
      result_sew[s] = '0;
      flag_sew[s] = '0;
      sat_sew[s] = '0;
      for (int j = 0; j < N; j++) begin
        logic [W-1:0] a;
        logic [W-1:0] b;
        logic [W-1:0] sum;
        logic [W-1:0] result;
        logic [SH_W-1:0] amount;
        logic carry;
        logic equal;
        logic less_u;
        logic less_s;
        logic overflow;
        logic [W-1:0] signed_limit;
        logic [HALF-1:0] narrow;

        a = i_a[j*W+:W];
        b = i_b[j*W+:W];
        sum = add_sum[j*W+:W];
        carry = add_cout[j*W/8+W/8-1];
        amount = b[SH_W-1:0];
        equal = a == b;
        less_u = !carry;
        less_s = (a[W-1] ^ b[W-1]) ? a[W-1] : sum[W-1];
        signed_limit = {a[W-1], {(W - 1) {!a[W-1]}}};
        overflow = 1'b0;
        narrow = '0;
        result = sum;

        case (i_op)
          ALU_AND: result = a & b;
          ALU_OR: result = a | b;
          ALU_XOR: result = a ^ b;
          ALU_SLL: result = a << amount;
          ALU_SRL: result = a >> amount;
          ALU_SRA: result = W'($signed(a) >>> amount);
          ALU_MINU: result = less_u ? a : b;
          ALU_MIN: result = less_s ? a : b;
          ALU_MAXU: result = less_u ? b : a;
          ALU_MAX: result = less_s ? b : a;
          ALU_MERGE: result = (i_vm || i_v0[j]) ? b : a;
          ALU_ZEXT, ALU_SEXT, ALU_MVNR, ALU_MVXS, ALU_DIVU, ALU_DIV, ALU_REMU, ALU_REM: result = a;
          ALU_SADDU: begin
            overflow = carry;
            result   = carry ? '1 : sum;
          end
          ALU_SADD: begin
            overflow = (a[W-1] == b[W-1]) && (sum[W-1] != a[W-1]);
            result   = overflow ? signed_limit : sum;
          end
          ALU_SSUBU: begin
            overflow = !carry;
            result   = carry ? sum : '0;
          end
          ALU_SSUB: begin
            overflow = (a[W-1] != b[W-1]) && (sum[W-1] != a[W-1]);
            result   = overflow ? signed_limit : sum;
          end
          ALU_NSRL: narrow = HALF'(a >> amount);
          ALU_NSRA: narrow = HALF'($signed(a) >>> amount);
          ALU_NCLIPU: begin
            overflow = |sum[W-1:HALF];
            narrow   = overflow ? '1 : sum[HALF-1:0];
          end
          ALU_NCLIP: begin
            overflow = !(&sum[W-1:HALF-1]) && (|sum[W-1:HALF-1]);
            narrow   = overflow ? {sum[W-1], {(HALF - 1) {!sum[W-1]}}} : sum[HALF-1:0];
          end
          default: result = sum;
        endcase

        case (i_op)
          ALU_NSRL, ALU_NSRA, ALU_NCLIPU, ALU_NCLIP: result_sew[s][j*HALF+:HALF] = narrow;
          default: result_sew[s][j*W+:W] = result;
        endcase
        sat_sew[s][j] = overflow;

        case (i_op)
          ALU_MSEQ:  flag_sew[s][j] = equal;
          ALU_MSNE:  flag_sew[s][j] = !equal;
          ALU_MSLTU: flag_sew[s][j] = less_u;
          ALU_MSLT:  flag_sew[s][j] = less_s;
          ALU_MSLEU: flag_sew[s][j] = less_u || equal;
          ALU_MSLE:  flag_sew[s][j] = less_s || equal;
          ALU_MSGTU: flag_sew[s][j] = !(less_u || equal);
          ALU_MSGT:  flag_sew[s][j] = !(less_s || equal);
          ALU_MADC:  flag_sew[s][j] = carry;
          ALU_MSBC:  flag_sew[s][j] = !carry;
          default:   flag_sew[s][j] = 1'b0;
        endcase
      end
    end
  end

  // shared split adder
  always_comb begin
    case (i_width)
      SEW8: begin
        add_x   = x_sew[0];
        add_y   = y_sew[0];
        add_z   = z_sew[0];
        add_cin = cin_sew[0];
      end
      SEW16: begin
        add_x   = x_sew[1];
        add_y   = y_sew[1];
        add_z   = z_sew[1];
        add_cin = cin_sew[1];
      end
      default: begin
        add_x   = x_sew[2];
        add_y   = y_sew[2];
        add_z   = z_sew[2];
        add_cin = cin_sew[2];
      end
    endcase
  end

  for (genvar l = 0; l < NLANE; l++) begin : g_lane
    scp_alu_adder u_adder (
        .i_sew (i_width),
        .i_x   (add_x[l*LANE_W+:LANE_W]),
        .i_y   (add_y[l*LANE_W+:LANE_W]),
        .i_z   (add_z[l*LANE_W/8+:LANE_W/8]),
        .i_cin (add_cin[l*LANE_W/8+:LANE_W/8]),
        .o_sum (add_sum[l*LANE_W+:LANE_W]),
        .o_cout(add_cout[l*LANE_W/8+:LANE_W/8])
    );
  end

  // width select
  always_comb begin
    case (i_width)
      SEW8: begin
        o_result = result_sew[0];
        o_flag = flag_sew[0];
        o_sat = sat_sew[0];
      end
      SEW16: begin
        o_result = result_sew[1];
        o_flag = flag_sew[1];
        o_sat = sat_sew[1];
      end
      default: begin
        o_result = result_sew[2];
        o_flag = flag_sew[2];
        o_sat = sat_sew[2];
      end
    endcase
  end

endmodule
