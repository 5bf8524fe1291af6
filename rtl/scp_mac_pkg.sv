package scp_mac_pkg;

  import scp_pkg::*;
  import scp_unit_pkg::*;

  localparam int unsigned MAC_INSNS = 4;
  localparam int unsigned INSN_W = 2;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = 2;
  localparam int unsigned WB_DEPTH = 3;
  localparam int unsigned WB_W = 2;
  localparam int unsigned NMUL = DLEN / 8;
  localparam int unsigned MAX_EG_ELEMS = DLEN / 8;
  localparam int unsigned EG_BIT_W = $clog2(DLEN);
  localparam int unsigned WIDE_W = 2 * DLEN;
  localparam int unsigned PRODUCT_W = 18;

  // operand ports, one per read request port. The register file breaks a bank tie within one tag by
  // port number, so the accumulator goes first: it is read for every destination EG, while a widening
  // form reads vs2 and vs1 for every other one and can retry in the gap.
  localparam int unsigned SRC_C = 0;
  localparam int unsigned SRC_A = 1;
  localparam int unsigned SRC_B = 2;
  localparam int unsigned SRC_V0 = 3;

  // each element is held at twice its width between the multipliers and the final add
  typedef logic [WIDE_W-1:0] wide_data_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  typedef enum logic [1:0] {
    ADDEND_NONE,
    ADDEND_PLUS,
    ADDEND_MINUS,
    ADDEND_ROUND
  } addend_e;

  typedef enum logic [2:0] {
    RESULT_LOW,
    RESULT_HIGH,
    RESULT_NEGATED,
    RESULT_ROUNDED,
    RESULT_DOT
  } result_e;

  // write buffer entry
  typedef struct packed {
    preg_t           preg;
    logic [EG_W-1:0] eg;
    tag_t            tag;
    eg_data_t        data;
    logic            last;
    logic            vxsat;
  } mac_write_t;

  // operand queue entry
  typedef struct packed {
    logic [INSN_W-1:0] insn;
    logic [GEG_W-1:0]  dest;
    logic              body;
    logic              reuse;
    logic              mask_reuse;
    logic              last;
  } mac_entry_t;

  typedef enum logic [1:0] {
    OPERAND_WAIT,
    OPERAND_REQ,
    OPERAND_INFLIGHT,
    OPERAND_FULL
  } operand_state_e;

  // instruction held by the unit
  typedef struct packed {
    tag_t                           tag;
    sew_e                           sew;
    sew_e                           eew_vd;
    logic                           wide;
    logic                           dot;
    logic                           swap;
    logic                           a_signed;
    logic                           b_signed;
    addend_e                        addend;
    result_e                        result;
    vlen_t                          evl;
    vlen_t                          vstart;
    logic                           vm;
    logic                           vta;
    logic                           vma;
    vxrm_e                          vxrm;
    logic                           trap_en;
    logic                           src1_scalar;
    logic [XLEN-1:0]                scalar;
    logic                           rd_vs1;
    logic                           rd_vs2;
    logic                           rd_vd;
    logic [GEG_W-1:0]               last_dest;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd_old;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs1;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs2;
    preg_t                          pv0;
  } mac_insn_t;

  // operands of one destination eg
  typedef struct packed {
    logic                      body;
    logic                      reuse;
    logic [NRP-1:0]            need;
    logic [NRP-1:0][GEG_W-1:0] index;
  } mac_step_t;

  // the function takes the whole renamed uop and keeps part of it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic mac_insn_t insn_of(ruop_t r);
    mac_insn_t s;
    mac_op_e   op;

    op = mac_op_e'(r.u.op);
    s = '0;
    s.tag = r.tag;
    s.sew = r.u.vtype.vsew;
    s.eew_vd = r.u.eew_vd;
    s.evl = r.u.evl;
    s.vstart = r.u.vstart;
    s.vm = r.u.vm;
    s.vta = r.u.vtype.vta;
    s.vma = r.u.vtype.vma;
    s.vxrm = r.u.vxrm;
    s.trap_en = r.u.trappable;
    s.src1_scalar = r.u.src1_scalar;
    s.scalar = r.u.scalar;
    s.rd_vs1 = r.u.rd_vs1;
    s.rd_vs2 = r.u.rd_vs2;
    s.rd_vd = r.u.rd_vd;
    s.last_dest = GEG_W'({r.u.nreg_vd, 2'b00} - 1'b1);
    s.pvd = r.pvd;
    s.pvd_old = r.pvd_old;
    s.pvs1 = r.pvs1;
    s.pvs2 = r.pvs2;
    s.pv0 = r.pv0;

    s.wide = op inside {MAC_WMULU, MAC_WMUL, MAC_WMULSU, MAC_WMACCU, MAC_WMACC, MAC_WMACCSU,
        MAC_WMACCUS};
    s.dot = op inside {MAC_QDOT, MAC_QDOTUS, MAC_QDOTU};
    s.swap = op inside {MAC_MADD, MAC_NMSUB};

    // signedness of the vs2 (a) and vs1 or rs1 (b) operands
    s.a_signed = !(op inside {MAC_MULHU, MAC_WMULU, MAC_WMACCU, MAC_WMACCSU, MAC_QDOTU});
    s.b_signed = !(op inside {MAC_MULHU, MAC_MULHSU, MAC_WMULU, MAC_WMULSU, MAC_WMACCU,
        MAC_WMACCUS, MAC_QDOTUS, MAC_QDOTU});

    case (op)
      MAC_MACC, MAC_MADD, MAC_WMACCU, MAC_WMACC, MAC_WMACCSU, MAC_WMACCUS, MAC_QDOT, MAC_QDOTUS,
      MAC_QDOTU:
      s.addend = ADDEND_PLUS;
      MAC_NMSAC, MAC_NMSUB: s.addend = ADDEND_MINUS;
      MAC_SMUL: s.addend = ADDEND_ROUND;
      default: s.addend = ADDEND_NONE;
    endcase

    case (op)
      MAC_MULH, MAC_MULHU, MAC_MULHSU: s.result = RESULT_HIGH;
      MAC_NMSAC, MAC_NMSUB: s.result = RESULT_NEGATED;
      MAC_SMUL: s.result = RESULT_ROUNDED;
      MAC_QDOT, MAC_QDOTUS, MAC_QDOTU: s.result = RESULT_DOT;
      default: s.result = RESULT_LOW;
    endcase
    return s;
  endfunction

  function automatic mac_step_t plan(mac_insn_t s, logic [GEG_W-1:0] dest);
    mac_step_t p;
    vlen_t first;
    vlen_t after;
    logic [GEG_W-1:0] source;

    first = vlen_t'(dest) << elems_log2(s.eew_vd);
    after = first + (vlen_t'(1) << elems_log2(s.eew_vd));
    source = s.wide ? dest >> 1 : dest;

    p.body = (first < s.evl) && (after > s.vstart);

    // the odd half of a widening step takes vs2 and vs1 from the even half, when that one had a body
    p.reuse = s.wide && dest[0] && p.body && (first > s.vstart);

    p.index[SRC_A] = s.swap ? dest : source;
    p.index[SRC_B] = source;
    p.index[SRC_C] = dest;
    p.index[SRC_V0] = GEG_W'(first[EG_BIT_W+:EG_W]);
    p.need[SRC_A] = s.swap ? (s.rd_vd || p.body) : (s.rd_vs2 && p.body && !p.reuse);
    p.need[SRC_B] = s.rd_vs1 && !s.src1_scalar && p.body && !p.reuse;
    p.need[SRC_C] = s.swap ? (s.rd_vs2 && p.body) : s.rd_vd;
    p.need[SRC_V0] = !s.vm && p.body;
    return p;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
