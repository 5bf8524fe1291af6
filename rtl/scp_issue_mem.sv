module scp_issue_mem
  import scp_pkg::*;
  import scp_issue_pkg::*;
(
    // the vs1 and vd fields are decoded by scp_issue_dec
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [XLEN-1:0] i_insn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  eew_log2_t              i_sew,
    output insn_class_t            o_class
);

  localparam logic [1:0] MOP_UNIT = 2'b00;
  localparam logic [1:0] MOP_INDEXED_U = 2'b01;
  localparam logic [1:0] MOP_STRIDED = 2'b10;

  localparam logic [4:0] UMOP_UNIT = 5'b00000;
  localparam logic [4:0] UMOP_WHOLE = 5'b01000;
  localparam logic [4:0] UMOP_MASK = 5'b01011;
  localparam logic [4:0] UMOP_FF = 5'b10000;

  logic [2:0] nf;
  logic       mew;
  logic [1:0] mop;
  logic       vm;
  logic [4:0] umop;
  logic [2:0] width;
  logic [6:0] opcode;
  logic       store;

  assign nf = i_insn[31:29];
  assign mew = i_insn[28];
  assign mop = i_insn[27:26];
  assign vm = i_insn[25];
  assign umop = i_insn[24:20];
  assign width = i_insn[14:12];
  assign opcode = i_insn[6:0];
  assign store = opcode == OPC_STORE_FP;

  // vector widths only; 64-bit elements are decoded so that they fail the width check
  logic      width_vector;
  eew_log2_t eew;

  always_comb begin
    width_vector = 1'b1;
    eew = EEW8;
    case (width)
      3'b000:  eew = EEW8;
      3'b101:  eew = EEW16;
      3'b110:  eew = EEW32;
      3'b111:  eew = 3'd6;
      default: width_vector = 1'b0;
    endcase
  end

  logic nf_pow2;

  assign nf_pow2 = (nf == 3'd0) || (nf == 3'd1) || (nf == 3'd3) || (nf == 3'd7);

  insn_class_t cls;

  always_comb begin
    cls = CLASS_NONE;
    cls.valid = ((opcode == OPC_LOAD_FP) || store) && width_vector && !mew;
    cls.unit = UNIT_LSU;
    cls.op = store ? LSU_STORE : LSU_LOAD;
    cls.vd_kind = OPND_GRP;
    cls.vd_eew = eew;
    cls.vd_write = !store;
    cls.vd_read = store;
    cls.src = SRC_X;
    cls.masked = 1'b1;
    cls.keep_old = 1'b1;
    cls.trap = TRAP_MEM;
    cls.nf = nf;

    case (mop)
      MOP_UNIT: begin
        case (umop)
          UMOP_UNIT: cls.lsu_mode = LSU_UNIT;
          UMOP_WHOLE: begin
            cls.lsu_mode = LSU_WHOLE;
            cls.vd_kind = OPND_WHOLE;
            cls.vtype_dep = 1'b0;
            cls.masked = 1'b0;
            cls.evl = EVL_WHOLE;
            if (!vm || !nf_pow2 || (store && (width != 3'b000))) cls.valid = 1'b0;
          end
          UMOP_MASK: begin
            cls.lsu_mode = LSU_MASK;
            cls.vd_kind = OPND_MASK;
            cls.masked = 1'b0;
            cls.evl = EVL_MASK;
            if (!vm || (nf != 3'd0) || (width != 3'b000)) cls.valid = 1'b0;
          end
          UMOP_FF: begin
            cls.lsu_mode = LSU_FF;
            cls.hold_vl  = 1'b1;
            if (store) cls.valid = 1'b0;
          end
          default:   cls.valid = 1'b0;
        endcase
      end
      MOP_STRIDED: begin
        cls.lsu_mode = LSU_STRIDED;
      end
      default: begin
        // indexed: the data takes SEW and the index vector takes the encoded width
        cls.lsu_mode = (mop == MOP_INDEXED_U) ? LSU_INDEXED_U : LSU_INDEXED_O;
        cls.vd_eew   = i_sew;
        cls.vs2_kind = OPND_GRP;
        cls.vs2_eew  = eew;
        cls.vs2_ovl  = store ? OVL_FREE : ((nf != 3'd0) ? OVL_NONE : OVL_RULE);
      end
    endcase
  end

  assign o_class = cls;

endmodule
