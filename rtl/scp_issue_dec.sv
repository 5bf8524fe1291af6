module scp_issue_dec
  import scp_pkg::*;
  import scp_issue_pkg::*;
(
    input  logic        [XLEN-1:0] i_insn,
    input  logic        [XLEN-1:0] i_opa,
    input  logic        [XLEN-1:0] i_opb,
    input  insn_class_t            i_class,
    input  vtype_t                 i_vtype,
    input  vlen_t                  i_vl,
    input  vlen_t                  i_vstart,
    input  vxrm_e                  i_vxrm,
    input  logic                   i_rqsat_en,
    input  logic                   i_dotovf_en,
    output uop_t                   o_uop,
    output logic                   o_legal
);

  typedef logic signed [4:0] log2_t;

  // one operand field after vtype is applied
  typedef struct packed {
    logic [3:0] nreg;
    logic       bad;
    logic       frac;
    eew_log2_t  eew;
  } opnd_t;

  function automatic opnd_t describe(opnd_e kind, eew_log2_t eew, logic [4:0] register,
                                     eew_log2_t sew_log2, log2_t lmul_log2, logic [2:0] nf);
    opnd_t       desc;
    log2_t       emul;
    logic  [4:0] field_count;
    logic  [6:0] total;
    logic  [5:0] last;
    logic  [3:0] align;
    logic  [1:0] emul_pos;

    desc = '{nreg: 4'd1, bad: 1'b0, frac: 1'b0, eew: eew};
    align = 4'd1;
    emul_pos = 2'd0;
    emul = log2_t'({2'b00, eew}) - log2_t'({2'b00, sew_log2}) + lmul_log2;
    field_count = {2'b00, nf} + 5'd1;
    case (kind)
      OPND_GRP: begin
        desc.bad  = (eew < EEW8) || (eew > EEW32) || (emul > 5'sd3) || (emul < -5'sd3);
        desc.frac = emul < 5'sd0;
        case (emul)
          5'sd1:   emul_pos = 2'd1;
          5'sd2:   emul_pos = 2'd2;
          5'sd3:   emul_pos = 2'd3;
          default: emul_pos = 2'd0;
        endcase
        align = 4'd1 << emul_pos;

        // segment fields follow one another, each aligned to EMUL
        total = 7'(field_count) << emul_pos;
        desc.bad = desc.bad || (total > 7'd8);
        desc.nreg = total[3:0];
      end
      OPND_WHOLE: begin
        desc.bad = (eew < EEW8) || (eew > EEW32);
        desc.nreg = field_count[3:0];
        align = field_count[3:0];
      end
      OPND_ELEM: desc.bad = eew > EEW32;
      OPND_MASK: desc.eew = 3'd0;
      default:   ;
    endcase

    last = {1'b0, register} + {2'b00, desc.nreg};
    if ((register & 5'(align - 4'd1)) != '0) desc.bad = 1'b1;
    if (last > 6'd32) desc.bad = 1'b1;
    return desc;
  endfunction

  function automatic logic groups_overlap(logic [4:0] a, logic [4:0] a_count, logic [4:0] b,
                                          logic [4:0] b_count);
    return ({1'b0, a} < {1'b0, b} + {1'b0, b_count}) && ({1'b0, b} < {1'b0, a} + {1'b0, a_count});
  endfunction

  // destination against one source, as the vector specification's section 5.2 allows
  function automatic logic overlap_legal(
      ovl_e rule, logic [4:0] dest_reg, logic [3:0] dest_count, eew_log2_t dest_eew,
      logic [4:0] src_reg, logic [3:0] src_count, eew_log2_t src_eew, logic src_whole);
    logic       ov;
    logic [5:0] dest_end;
    logic [5:0] src_end;
    ov = groups_overlap(dest_reg, {1'b0, dest_count}, src_reg, {1'b0, src_count});
    dest_end = {1'b0, dest_reg} + {2'b00, dest_count};
    src_end = {1'b0, src_reg} + {2'b00, src_count};
    case (rule)
      OVL_FREE: return 1'b1;
      OVL_NONE: return !ov;
      default: begin
        if (!ov || (dest_eew == src_eew)) return 1'b1;
        if (dest_eew < src_eew) return dest_reg == src_reg;
        return src_whole && (src_end == dest_end);
      end
    endcase
  endfunction

  function automatic sew_e to_sew(eew_log2_t eew);
    case (eew)
      EEW16:   return SEW16;
      EEW32:   return SEW32;
      EEW8:    return SEW8;
      3'd0:    return SEW8;
      default: return SEW64;
    endcase
  endfunction

  logic [4:0] vd;
  logic [4:0] vs1;
  logic [4:0] vs2;
  logic       vm;

  assign vd  = i_insn[11:7];
  assign vs1 = i_insn[19:15];
  assign vs2 = i_insn[24:20];
  assign vm  = i_insn[25];

  // vtype in log2 form
  eew_log2_t sew;
  log2_t     lmul;

  assign sew = 3'd3 + i_vtype.vsew;

  always_comb begin
    case (i_vtype.vlmul)
      3'b001:  lmul = 5'sd1;
      3'b010:  lmul = 5'sd2;
      3'b011:  lmul = 5'sd3;
      3'b101:  lmul = -5'sd3;
      3'b110:  lmul = -5'sd2;
      3'b111:  lmul = -5'sd1;
      default: lmul = 5'sd0;
    endcase
  end

  insn_class_t cls;

  assign cls = i_class;

  // operands
  opnd_t dest;
  opnd_t src1;
  opnd_t src2;

  assign dest = describe(cls.vd_kind, cls.vd_eew, vd, sew, lmul, cls.nf);
  assign src1 = describe(cls.vs1_kind, cls.vs1_eew, vs1, sew, lmul, 3'd0);
  assign src2 = describe(
      cls.vs2_kind, cls.vs2_eew, vs2, sew, lmul, (cls.vs2_kind == OPND_WHOLE) ? cls.nf : 3'd0
  );

  logic bad_dest;
  logic bad_src1;
  logic bad_src2;

  assign bad_dest = (cls.vd_kind != OPND_NONE) && dest.bad;
  assign bad_src1 = (cls.vs1_kind != OPND_NONE) && src1.bad;
  assign bad_src2 = (cls.vs2_kind != OPND_NONE) && src2.bad;

  // overlaps
  logic ovl_src1_ok;
  logic ovl_src2_ok;
  logic vrq_ok;
  logic [4:0] shift_span;
  logic [5:0] shift_last;

  assign ovl_src1_ok = !cls.vd_write || (cls.vs1_kind == OPND_NONE) || overlap_legal(
      cls.vs1_ovl, vd, dest.nreg, dest.eew, vs1, src1.nreg, src1.eew, !src1.frac
  );
  assign ovl_src2_ok = !cls.vd_write || (cls.vs2_kind == OPND_NONE) || overlap_legal(
      cls.vs2_ovl, vd, dest.nreg, dest.eew, vs2, src2.nreg, src2.eew, !src2.frac
  );

  // scp.vrq: the shift group follows vs1, and vd stays clear of both
  assign shift_span = {src1.nreg, 1'b0};
  assign shift_last = {1'b0, vs1} + {1'b0, shift_span};
  assign vrq_ok = !cls.vrq || ((shift_last <= 6'd32) && !groups_overlap(
      vd, {1'b0, dest.nreg}, vs1, shift_span
  ));

  logic mask_ok;

  assign mask_ok = vm || !cls.vd_write || (vd != 5'd0) ||
      !((cls.vd_kind == OPND_GRP) || (cls.vd_kind == OPND_WHOLE) || cls.v0_excl);

  // legality
  assign o_legal = cls.valid && !bad_dest && !bad_src1 && !bad_src2 && ovl_src1_ok &&
      ovl_src2_ok && vrq_ok && mask_ok && !(cls.vtype_dep && i_vtype.vill) &&
      !(cls.vstart_zero && (i_vstart != '0));

  // element counts
  vlen_t           evl;
  vlen_t           vlmax;
  logic      [3:0] vlmax_log2;
  eew_log2_t       move_sew;
  logic      [3:0] fields;

  assign vlmax_log2 = 4'(5'sd10 + lmul - log2_t'({2'b00, sew}));
  assign vlmax = vlen_t'(1) << vlmax_log2;
  assign move_sew = i_vtype.vill ? EEW8 : sew;
  assign fields = {1'b0, cls.nf} + 4'd1;

  always_comb begin
    case (cls.evl)
      EVL_WHOLE: evl = (vlen_t'(fields) << 7) >> (cls.vd_eew - EEW8);
      EVL_MASK:  evl = (i_vl + vlen_t'(7)) >> 3;
      EVL_MOVE:  evl = (vlen_t'(fields) << 7) >> (move_sew - EEW8);
      EVL_ONE:   evl = vlen_t'(1);
      default:   evl = i_vl;
    endcase
  end

  logic no_elem;

  assign no_elem = !cls.always_run && ((evl == '0) || (i_vstart >= evl));

  // old destination values
  logic trap_possible;
  logic tail_exists;
  logic need_old;

  assign trap_possible = (cls.trap == TRAP_MEM) || ((cls.trap == TRAP_DOT) && i_dotovf_en) ||
      ((cls.trap == TRAP_RQ) && i_rqsat_en);

  always_comb begin
    case (cls.vd_kind)
      OPND_GRP:  tail_exists = (i_vl < vlmax) || dest.frac;
      OPND_ELEM: tail_exists = 1'b1;
      default:   tail_exists = 1'b0;
    endcase
  end

  assign need_old = cls.vd_read || cls.keep_old || (i_vstart != '0) || trap_possible ||
      (!vm && cls.masked && !i_vtype.vma) || (tail_exists && !i_vtype.vta) ||
      (cls.tail_open && !i_vtype.vta);

  // scalar operand
  logic [XLEN-1:0] scalar;

  always_comb begin
    case (cls.src)
      SRC_X:    scalar = i_opa;
      SRC_SIMM: scalar = {{(XLEN - 5) {vs1[4]}}, vs1};
      SRC_UIMM: scalar = {{(XLEN - 5) {1'b0}}, vs1};
      default:  scalar = '0;
    endcase
  end

  // uop
  logic issue;

  assign issue = o_legal && !no_elem;

  always_comb begin
    o_uop = '0;
    o_uop.unit = issue ? cls.unit : UNIT_NONE;
    o_uop.op = cls.op;
    o_uop.vtype = i_vtype;
    o_uop.vl = i_vl;
    o_uop.evl = evl;
    o_uop.vstart = i_vstart;
    o_uop.vxrm = i_vxrm;
    o_uop.rqsat_en = i_rqsat_en;
    o_uop.dotovf_en = i_dotovf_en;
    o_uop.vm = vm;
    o_uop.vd = vd;
    o_uop.vs1 = vs1;
    o_uop.vs2 = vs2;
    o_uop.src1_scalar = cls.src != SRC_VEC;
    o_uop.scalar = scalar;
    o_uop.opb = i_opb;
    o_uop.rd_vs1 = issue && (cls.vs1_kind != OPND_NONE);
    o_uop.rd_vs2 = issue && (cls.vs2_kind != OPND_NONE);
    o_uop.rd_vs3 = issue && cls.vd_read;
    o_uop.rd_vd = issue && cls.vd_write && need_old;
    o_uop.wr_vd = issue && cls.vd_write;
    o_uop.nreg_vd = dest.nreg;
    o_uop.nreg_vs1 = src1.nreg;
    o_uop.nreg_vs2 = src2.nreg;
    o_uop.eew_vd = to_sew(dest.eew);
    o_uop.eew_vs1 = to_sew(src1.eew);
    o_uop.eew_vs2 = to_sew(src2.eew);
    o_uop.vd_mask = cls.vd_kind == OPND_MASK;
    o_uop.vs1_mask = cls.vs1_kind == OPND_MASK;
    o_uop.vs2_mask = cls.vs2_kind == OPND_MASK;
    o_uop.lsu_mode = cls.lsu_mode;
    o_uop.nf = cls.nf;
    o_uop.trappable = issue && trap_possible;
    o_uop.result = issue && cls.result;
    o_uop.hold_vl = issue && cls.hold_vl;
    o_uop.ltrap = !o_legal;
    o_uop.lcause = o_legal ? '0 : CAUSE_ILLEGAL;
    if (!o_legal) o_uop.ldata = i_insn;
    else if (!issue && cls.empty_ones) o_uop.ldata = '1;
  end

endmodule
