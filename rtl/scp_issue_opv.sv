module scp_issue_opv
  import scp_pkg::*;
  import scp_issue_pkg::*;
(
    // the vd fields are decoded by scp_issue_dec
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [XLEN-1:0] i_insn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  eew_log2_t              i_sew,
    output insn_class_t            o_class
);

  logic [5:0] funct6;
  logic       vm;
  logic [4:0] vs2_field;
  logic [4:0] vs1_field;
  logic [2:0] funct3;
  logic [6:0] opcode;

  assign funct6 = i_insn[31:26];
  assign vm = i_insn[25];
  assign vs2_field = i_insn[24:20];
  assign vs1_field = i_insn[19:15];
  assign funct3 = i_insn[14:12];
  assign opcode = i_insn[6:0];

  // operand forms
  logic form_vv;
  logic form_vx;
  logic form_vi;
  logic group_opi;
  logic group_opm;

  assign form_vv   = (funct3 == F3_OPIVV) || (funct3 == F3_OPMVV);
  assign form_vx   = (funct3 == F3_OPIVX) || (funct3 == F3_OPMVX);
  assign form_vi   = funct3 == F3_OPIVI;
  assign group_opi = (funct3 == F3_OPIVV) || (funct3 == F3_OPIVX) || (funct3 == F3_OPIVI);
  assign group_opm = (funct3 == F3_OPMVV) || (funct3 == F3_OPMVX);

  eew_log2_t wide;
  eew_log2_t half;
  eew_log2_t quarter;
  eew_log2_t eighth;

  assign wide = i_sew + 3'd1;
  assign half = i_sew - 3'd1;
  assign quarter = i_sew - 3'd2;
  assign eighth = i_sew - 3'd3;

  insn_class_t cls;

  always_comb begin
    cls = CLASS_NONE;
    cls.unit = UNIT_ALU;
    cls.vd_kind = OPND_GRP;
    cls.vd_eew = i_sew;
    cls.vd_write = 1'b1;
    cls.vs1_kind = form_vv ? OPND_GRP : OPND_NONE;
    cls.vs1_eew = i_sew;
    cls.vs1_ovl = OVL_RULE;
    cls.vs2_kind = OPND_GRP;
    cls.vs2_eew = i_sew;
    cls.vs2_ovl = OVL_RULE;
    cls.src = form_vv ? SRC_VEC : (form_vx ? SRC_X : SRC_SIMM);
    cls.masked = 1'b1;

    if (opcode == OPC_OP_V && group_opi) begin
      case (funct6)
        6'b000000: begin
          cls.valid = 1'b1;
          cls.op = ALU_ADD;
        end
        6'b000010: begin
          cls.valid = !form_vi;
          cls.op = ALU_SUB;
        end
        6'b000011: begin
          cls.valid = !form_vv;
          cls.op = ALU_RSUB;
        end
        6'b000100, 6'b000101, 6'b000110, 6'b000111: begin
          cls.valid = !form_vi;
          case (funct6[1:0])
            2'b00:   cls.op = ALU_MINU;
            2'b01:   cls.op = ALU_MIN;
            2'b10:   cls.op = ALU_MAXU;
            default: cls.op = ALU_MAX;
          endcase
        end
        6'b001001, 6'b001010, 6'b001011: begin
          cls.valid = 1'b1;
          case (funct6[1:0])
            2'b01:   cls.op = ALU_AND;
            2'b10:   cls.op = ALU_OR;
            default: cls.op = ALU_XOR;
          endcase
        end

        // gathers and slides
        6'b001100: begin
          cls.valid = 1'b1;
          cls.unit = UNIT_PERM;
          cls.op = PERM_RGATHER;
          cls.vs1_ovl = OVL_NONE;
          cls.vs2_ovl = OVL_NONE;
          if (form_vi) cls.src = SRC_UIMM;
        end
        6'b001110: begin
          cls.valid = 1'b1;
          cls.unit = UNIT_PERM;
          cls.vs1_ovl = OVL_NONE;
          cls.vs2_ovl = OVL_NONE;
          if (form_vv) begin
            cls.op = PERM_RGATHEREI16;
            cls.vs1_eew = EEW16;
          end else begin
            cls.op = PERM_SLIDEUP;
            cls.keep_old = 1'b1;
            if (form_vi) cls.src = SRC_UIMM;
          end
        end
        6'b001111: begin
          cls.valid = !form_vv;
          cls.unit = UNIT_PERM;
          cls.op = PERM_SLIDEDOWN;
          if (form_vi) cls.src = SRC_UIMM;
        end

        // carry and merge use v0 as an operand rather than as a mask, so vadc and vsbc need vm clear
        6'b010000, 6'b010001, 6'b010010, 6'b010011: begin
          cls.valid  = (funct6[0] || !vm) && !(funct6[1] && form_vi);
          cls.masked = 1'b0;
          if (funct6[0]) cls.vd_kind = OPND_MASK;
          case (funct6[1:0])
            2'b00:   cls.op = ALU_ADC;
            2'b01:   cls.op = ALU_MADC;
            2'b10:   cls.op = ALU_SBC;
            default: cls.op = ALU_MSBC;
          endcase
        end
        6'b010111: begin
          cls.op = ALU_MERGE;
          cls.masked = 1'b0;
          if (vm) begin
            cls.valid = vs2_field == 5'd0;
            cls.vs2_kind = OPND_NONE;
          end else begin
            cls.valid = 1'b1;
          end
        end

        // compares
        6'b011000, 6'b011001, 6'b011010, 6'b011011, 6'b011100, 6'b011101, 6'b011110, 6'b011111:
        begin
          cls.vd_kind = OPND_MASK;
          case (funct6[2:1])
            2'b01:   cls.valid = !form_vi;
            2'b11:   cls.valid = !form_vv;
            default: cls.valid = 1'b1;
          endcase
          case (funct6[2:0])
            3'd0:    cls.op = ALU_MSEQ;
            3'd1:    cls.op = ALU_MSNE;
            3'd2:    cls.op = ALU_MSLTU;
            3'd3:    cls.op = ALU_MSLT;
            3'd4:    cls.op = ALU_MSLEU;
            3'd5:    cls.op = ALU_MSLE;
            3'd6:    cls.op = ALU_MSGTU;
            default: cls.op = ALU_MSGT;
          endcase
        end

        // saturating adds and shifts
        6'b100000, 6'b100001, 6'b100010, 6'b100011: begin
          cls.valid = !(funct6[1] && form_vi);
          case (funct6[1:0])
            2'b00:   cls.op = ALU_SADDU;
            2'b01:   cls.op = ALU_SADD;
            2'b10:   cls.op = ALU_SSUBU;
            default: cls.op = ALU_SSUB;
          endcase
        end
        6'b100101: begin
          cls.valid = 1'b1;
          cls.op = ALU_SLL;
          if (form_vi) cls.src = SRC_UIMM;
        end
        6'b100111: begin
          if (form_vi) begin
            // vmv<nr>r.v: the immediate holds the register count minus one
            cls.valid = vm && ((vs1_field == 5'd0) || (vs1_field == 5'd1) ||
                               (vs1_field == 5'd3) || (vs1_field == 5'd7));
            cls.op = ALU_MVNR;
            cls.src = SRC_VEC;
            cls.vd_kind = OPND_WHOLE;
            cls.vs2_kind = OPND_WHOLE;
            cls.vs2_ovl = OVL_FREE;
            cls.masked = 1'b0;
            cls.vtype_dep = 1'b0;
            cls.evl = EVL_MOVE;
            cls.nf = vs1_field[2:0];
          end else begin
            cls.valid = 1'b1;
            cls.unit = UNIT_MAC;
            cls.op = MAC_SMUL;
          end
        end
        6'b101000, 6'b101001, 6'b101010, 6'b101011: begin
          cls.valid = 1'b1;
          if (form_vi) cls.src = SRC_UIMM;
          case (funct6[1:0])
            2'b00:   cls.op = ALU_SRL;
            2'b01:   cls.op = ALU_SRA;
            2'b10:   cls.op = ALU_SSRL;
            default: cls.op = ALU_SSRA;
          endcase
        end

        // narrowing shifts and clips
        6'b101100, 6'b101101, 6'b101110, 6'b101111: begin
          cls.valid   = 1'b1;
          cls.vs2_eew = wide;
          if (form_vi) cls.src = SRC_UIMM;
          case (funct6[1:0])
            2'b00:   cls.op = ALU_NSRL;
            2'b01:   cls.op = ALU_NSRA;
            2'b10:   cls.op = ALU_NCLIPU;
            default: cls.op = ALU_NCLIP;
          endcase
        end

        // widening reductions
        6'b110000, 6'b110001: begin
          cls.valid = form_vv;
          cls.unit = UNIT_PERM;
          cls.op = funct6[0] ? PERM_WREDSUM : PERM_WREDSUMU;
          cls.vd_kind = OPND_ELEM;
          cls.vd_eew = wide;
          cls.vs1_kind = OPND_ELEM;
          cls.vs1_eew = wide;
          cls.vs1_ovl = OVL_FREE;
          cls.vs2_ovl = OVL_FREE;
          cls.vstart_zero = 1'b1;
        end
        default: cls.valid = 1'b0;
      endcase
    end

    if (opcode == OPC_OP_V && group_opm) begin
      case (funct6)
        // single-width reductions
        6'b000000, 6'b000001, 6'b000010, 6'b000011, 6'b000100, 6'b000101, 6'b000110, 6'b000111:
        begin
          cls.valid = form_vv;
          cls.unit = UNIT_PERM;
          cls.vd_kind = OPND_ELEM;
          cls.vs1_kind = OPND_ELEM;
          cls.vs1_ovl = OVL_FREE;
          cls.vs2_ovl = OVL_FREE;
          cls.vstart_zero = 1'b1;
          case (funct6[2:0])
            3'd0:    cls.op = PERM_REDSUM;
            3'd1:    cls.op = PERM_REDAND;
            3'd2:    cls.op = PERM_REDOR;
            3'd3:    cls.op = PERM_REDXOR;
            3'd4:    cls.op = PERM_REDMINU;
            3'd5:    cls.op = PERM_REDMIN;
            3'd6:    cls.op = PERM_REDMAXU;
            default: cls.op = PERM_REDMAX;
          endcase
        end

        // averaging adds
        6'b001000, 6'b001001, 6'b001010, 6'b001011: begin
          cls.valid = 1'b1;
          case (funct6[1:0])
            2'b00:   cls.op = ALU_AADDU;
            2'b01:   cls.op = ALU_AADD;
            2'b10:   cls.op = ALU_ASUBU;
            default: cls.op = ALU_ASUB;
          endcase
        end

        6'b001110: begin
          cls.valid = form_vx;
          cls.unit = UNIT_PERM;
          cls.op = PERM_SLIDE1UP;
          cls.vs2_ovl = OVL_NONE;
        end
        6'b001111: begin
          cls.valid = form_vx;
          cls.unit = UNIT_PERM;
          cls.op = PERM_SLIDE1DOWN;
        end

        // scalar moves, vcpop and vfirst
        6'b010000: begin
          cls.vs1_kind = OPND_NONE;
          if (form_vx) begin
            cls.valid = vm && (vs2_field == 5'd0);
            cls.unit = UNIT_PERM;
            cls.op = PERM_MVSX;
            cls.vd_kind = OPND_ELEM;
            cls.vs2_kind = OPND_NONE;
          end else if (vs1_field == 5'b00000) begin
            cls.valid = vm;
            cls.op = ALU_MVXS;
            cls.vd_kind = OPND_NONE;
            cls.vd_write = 1'b0;
            cls.vs2_kind = OPND_ELEM;
            cls.vs2_ovl = OVL_FREE;
            cls.always_run = 1'b1;
            cls.evl = EVL_ONE;
            cls.result = 1'b1;
          end else begin
            cls.valid = (vs1_field == 5'b10000) || (vs1_field == 5'b10001);
            cls.unit = UNIT_MASK;
            cls.op = vs1_field[0] ? MASK_FIRST : MASK_CPOP;
            cls.vd_kind = OPND_NONE;
            cls.vd_write = 1'b0;
            cls.vs2_kind = OPND_MASK;
            cls.vs2_ovl = OVL_FREE;
            cls.vstart_zero = 1'b1;
            cls.result = 1'b1;
            cls.empty_ones = vs1_field[0];
          end
        end

        // zero and sign extension
        6'b010010: begin
          cls.valid = form_vv && (vs1_field[4:3] == 2'b00) && (vs1_field[2:1] != 2'b00);
          cls.vs1_kind = OPND_NONE;
          cls.op = vs1_field[0] ? ALU_SEXT : ALU_ZEXT;
          case (vs1_field[2:1])
            2'b11:   cls.vs2_eew = half;
            2'b10:   cls.vs2_eew = quarter;
            default: cls.vs2_eew = eighth;
          endcase
        end

        // mask-set, iota and id
        6'b010100: begin
          cls.vs1_kind = OPND_NONE;
          cls.unit = UNIT_MASK;
          case (vs1_field)
            5'b00001, 5'b00010, 5'b00011: begin
              cls.valid = form_vv;
              cls.vd_kind = OPND_MASK;
              cls.vs2_kind = OPND_MASK;
              cls.vs2_ovl = OVL_NONE;
              cls.v0_excl = 1'b1;
              cls.vstart_zero = 1'b1;
              case (vs1_field[1:0])
                2'b01:   cls.op = MASK_SBF;
                2'b10:   cls.op = MASK_SOF;
                default: cls.op = MASK_SIF;
              endcase
            end
            5'b10000: begin
              cls.valid = form_vv;
              cls.op = MASK_IOTA;
              cls.vs2_kind = OPND_MASK;
              cls.vs2_ovl = OVL_NONE;
              cls.vstart_zero = 1'b1;
            end
            5'b10001: begin
              cls.valid = form_vv && (vs2_field == 5'd0);
              cls.op = MASK_ID;
              cls.vs2_kind = OPND_NONE;
            end
            default: cls.valid = 1'b0;
          endcase
        end

        6'b010111: begin
          cls.valid = form_vv && vm;
          cls.unit = UNIT_PERM;
          cls.op = PERM_COMPRESS;
          cls.vs1_kind = OPND_MASK;
          cls.vs1_ovl = OVL_NONE;
          cls.vs2_ovl = OVL_NONE;
          cls.vstart_zero = 1'b1;
          cls.tail_open = 1'b1;
        end

        // mask-register logic
        6'b011000, 6'b011001, 6'b011010, 6'b011011, 6'b011100, 6'b011101, 6'b011110, 6'b011111:
        begin
          cls.valid = form_vv && vm;
          cls.unit = UNIT_MASK;
          cls.vd_kind = OPND_MASK;
          cls.vs1_kind = OPND_MASK;
          cls.vs2_kind = OPND_MASK;
          cls.vs1_ovl = OVL_FREE;
          cls.vs2_ovl = OVL_FREE;
          case (funct6[2:0])
            3'd0:    cls.op = MASK_ANDN;
            3'd1:    cls.op = MASK_AND;
            3'd2:    cls.op = MASK_OR;
            3'd3:    cls.op = MASK_XOR;
            3'd4:    cls.op = MASK_ORN;
            3'd5:    cls.op = MASK_NAND;
            3'd6:    cls.op = MASK_NOR;
            default: cls.op = MASK_XNOR;
          endcase
        end

        // divide
        6'b100000, 6'b100001, 6'b100010, 6'b100011: begin
          cls.valid = 1'b1;
          case (funct6[1:0])
            2'b00:   cls.op = ALU_DIVU;
            2'b01:   cls.op = ALU_DIV;
            2'b10:   cls.op = ALU_REMU;
            default: cls.op = ALU_REM;
          endcase
        end

        // multiply
        6'b100100, 6'b100101, 6'b100110, 6'b100111: begin
          cls.valid = 1'b1;
          cls.unit  = UNIT_MAC;
          case (funct6[1:0])
            2'b00:   cls.op = MAC_MULHU;
            2'b01:   cls.op = MAC_MUL;
            2'b10:   cls.op = MAC_MULHSU;
            default: cls.op = MAC_MULH;
          endcase
        end
        6'b101001, 6'b101011, 6'b101101, 6'b101111: begin
          cls.valid = 1'b1;
          cls.unit = UNIT_MAC;
          cls.vd_read = 1'b1;
          case (funct6[2:1])
            2'b00:   cls.op = MAC_MADD;
            2'b01:   cls.op = MAC_NMSUB;
            2'b10:   cls.op = MAC_MACC;
            default: cls.op = MAC_NMSAC;
          endcase
        end

        // widening add and subtract
        6'b110000, 6'b110001, 6'b110010, 6'b110011, 6'b110100, 6'b110101, 6'b110110, 6'b110111:
        begin
          cls.valid  = 1'b1;
          cls.vd_eew = wide;
          if (funct6[2]) cls.vs2_eew = wide;
          case (funct6[2:0])
            3'd0:    cls.op = ALU_WADDU;
            3'd1:    cls.op = ALU_WADD;
            3'd2:    cls.op = ALU_WSUBU;
            3'd3:    cls.op = ALU_WSUB;
            3'd4:    cls.op = ALU_WADDUW;
            3'd5:    cls.op = ALU_WADDW;
            3'd6:    cls.op = ALU_WSUBUW;
            default: cls.op = ALU_WSUBW;
          endcase
        end

        // widening multiply and multiply-add
        6'b111000, 6'b111010, 6'b111011: begin
          cls.valid  = 1'b1;
          cls.unit   = UNIT_MAC;
          cls.vd_eew = wide;
          case (funct6[1:0])
            2'b00:   cls.op = MAC_WMULU;
            2'b10:   cls.op = MAC_WMULSU;
            default: cls.op = MAC_WMUL;
          endcase
        end
        6'b111100, 6'b111101, 6'b111110, 6'b111111: begin
          cls.valid = (funct6[1:0] != 2'b10) || form_vx;
          cls.unit = UNIT_MAC;
          cls.vd_eew = wide;
          cls.vd_read = 1'b1;
          case (funct6[1:0])
            2'b00:   cls.op = MAC_WMACCU;
            2'b01:   cls.op = MAC_WMACC;
            2'b10:   cls.op = MAC_WMACCUS;
            default: cls.op = MAC_WMACCSU;
          endcase
        end
        default: cls.valid = 1'b0;
      endcase
    end

    // custom instructions, SEW 32 only
    if (opcode == OPC_CUSTOM2) begin
      cls.unit = UNIT_MAC;
      cls.vd_eew = EEW32;
      cls.vs1_eew = EEW32;
      cls.vs2_eew = EEW32;
      cls.vs1_ovl = OVL_FREE;
      cls.vs2_ovl = OVL_FREE;
      case (funct3)
        3'b000, 3'b100: begin
          cls.valid = (i_sew == EEW32) && (funct6[5:2] == 4'b0000) && (funct6[1:0] != 2'b11);
          cls.vs1_kind = (funct3 == 3'b000) ? OPND_GRP : OPND_NONE;
          cls.src = (funct3 == 3'b000) ? SRC_VEC : SRC_X;
          cls.vd_read = 1'b1;
          cls.trap = TRAP_DOT;
          case (funct6[1:0])
            2'b00:   cls.op = MAC_QDOT;
            2'b01:   cls.op = MAC_QDOTUS;
            default: cls.op = MAC_QDOTU;
          endcase
        end
        3'b001: begin
          cls.valid = (i_sew == EEW32) && !i_insn[26];
          cls.unit = UNIT_RQ;
          cls.op = RQ_REQUANT;
          cls.vd_eew = EEW8;
          cls.vs1_kind = OPND_GRP;
          cls.vs2_ovl = OVL_RULE;
          cls.src = SRC_X;
          cls.trap = TRAP_RQ;
          cls.vrq = 1'b1;
        end
        default: cls.valid = 1'b0;
      endcase
    end
  end

  assign o_class = cls;

endmodule
