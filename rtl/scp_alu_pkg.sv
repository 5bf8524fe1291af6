package scp_alu_pkg;

  import scp_pkg::*;
  import scp_unit_pkg::*;

  localparam int unsigned ALU_SLOTS = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned STEP_W = 7;
  localparam int unsigned EG_BIT_W = $clog2(DLEN);

  // operand ports, one queue each
  localparam int unsigned SRC_VS1 = 0;
  localparam int unsigned SRC_VS2 = 1;
  localparam int unsigned SRC_OLD = 2;
  localparam int unsigned SRC_V0 = 3;

  localparam int unsigned LANE_ELEMS = LANE_W / 8;
  localparam int unsigned V0_WINDOW = 32;

  typedef logic [STEP_W-1:0] step_idx_t;

  typedef enum logic [2:0] {
    ADD_PLAIN,
    ADD_SUB,
    ADD_RSUB,
    ADD_AVG,
    ADD_AVG_SUB,
    ADD_ROUND
  } add_mode_e;

  typedef enum logic [3:0] {
    RES_SUM,
    RES_AND,
    RES_OR,
    RES_XOR,
    RES_SHIFT,
    RES_MIN,
    RES_MAX,
    RES_MERGE,
    RES_PASS,
    RES_SADDU,
    RES_SADD,
    RES_SSUBU,
    RES_SSUB
  } result_e;

  typedef enum logic [1:0] {
    NARROW_NONE,
    NARROW_SHIFT,
    NARROW_CLIPU,
    NARROW_CLIP
  } narrow_e;

  typedef enum logic [3:0] {
    FLAG_NONE,
    FLAG_EQ,
    FLAG_NE,
    FLAG_LTU,
    FLAG_LT,
    FLAG_LEU,
    FLAG_LE,
    FLAG_GTU,
    FLAG_GT,
    FLAG_CARRY,
    FLAG_BORROW
  } flag_e;

  // lane controls, decoded before the execute register
  typedef struct packed {
    sew_e      width;
    add_mode_e add_mode;
    result_e   result;
    narrow_e   narrow;
    flag_e     flag;
    logic      op_signed;
    logic      shift_left;
    logic      use_carry;
    logic      use_borrow;
    logic      vm;
    vxrm_e     vxrm;
  } lane_ctrl_t;

  typedef enum logic [2:0] {
    KIND_NORMAL,
    KIND_WIDE,
    KIND_NARROW,
    KIND_EXT,
    KIND_MASK,
    KIND_MVXS
  } alu_kind_e;

  typedef enum logic [2:0] {
    OPERAND_WAIT,
    OPERAND_REQ,
    OPERAND_INFLIGHT,
    OPERAND_FULL
  } operand_state_e;

  // instruction held in a slot
  typedef struct packed {
    tag_t                           tag;
    alu_op_e                        op;
    alu_kind_e                      kind;
    sew_e                           sew;
    sew_e                           eew_vd;
    logic                           vd_mask;
    logic                           wide_vs2;
    logic                           op_signed;
    logic [1:0]                     ext_shift;
    vlen_t                          evl;
    vlen_t                          vstart;
    logic                           vm;
    logic                           vta;
    logic                           vma;
    vxrm_e                          vxrm;
    logic                           src1_scalar;
    logic [XLEN-1:0]                scalar;
    logic                           rd_vs1;
    logic                           rd_vs2;
    logic                           rd_vd;
    logic                           result;
    step_idx_t                      step_count;
    step_idx_t                      body_steps;
    logic [1:0]                     last_mask_eg;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd_old;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs1;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs2;
    preg_t                          pv0;
    preg_t                          vs1_last;
    preg_t                          vs2_last;
  } alu_slot_t;

  // one pass through the pipe
  typedef struct packed {
    step_idx_t                 step;
    logic                      body;
    logic                      chunk;
    logic                      writes;
    logic                      last;
    logic                      half;
    logic [1:0]                part;
    logic [GEG_W-1:0]          dest;
    logic [EG_BIT_W-1:0]       v0_offset;
    logic [NRP-1:0]            need;
    logic [NRP-1:0][GEG_W-1:0] index;
  } alu_step_t;

  // write buffer entry
  typedef struct packed {
    preg_t             preg;
    logic [EG_W-1:0]   eg;
    tag_t              tag;
    eg_data_t          data;
    logic [SLOT_W-1:0] slot;
    logic              last;
    logic              write;
    logic              chained;
  } alu_write_t;

  function automatic logic is_div(alu_op_e op);
    return op inside {ALU_DIVU, ALU_DIV, ALU_REMU, ALU_REM};
  endfunction

  function automatic lane_ctrl_t lane_ctrl(alu_op_e op, sew_e width, vxrm_e vxrm, logic vm);
    lane_ctrl_t c;
    c = '0;
    c.width = width;
    c.vxrm = vxrm;
    c.vm = vm;
    c.add_mode = ADD_PLAIN;
    c.result = RES_SUM;
    c.narrow = NARROW_NONE;
    c.flag = FLAG_NONE;
    case (op)
      ALU_SUB, ALU_WSUBU, ALU_WSUB, ALU_WSUBUW, ALU_WSUBW: c.add_mode = ADD_SUB;
      ALU_RSUB: c.add_mode = ADD_RSUB;
      ALU_AND: c.result = RES_AND;
      ALU_OR: c.result = RES_OR;
      ALU_XOR: c.result = RES_XOR;
      ALU_SLL: begin
        c.result = RES_SHIFT;
        c.shift_left = 1'b1;
      end
      ALU_SRL: c.result = RES_SHIFT;
      ALU_SRA: begin
        c.result = RES_SHIFT;
        c.op_signed = 1'b1;
      end
      ALU_MSEQ: c.flag = FLAG_EQ;
      ALU_MSNE: c.flag = FLAG_NE;
      ALU_MSLTU: c.flag = FLAG_LTU;
      ALU_MSLT: c.flag = FLAG_LT;
      ALU_MSLEU: c.flag = FLAG_LEU;
      ALU_MSLE: c.flag = FLAG_LE;
      ALU_MSGTU: c.flag = FLAG_GTU;
      ALU_MSGT: c.flag = FLAG_GT;
      ALU_MINU: c.result = RES_MIN;
      ALU_MIN: begin
        c.result = RES_MIN;
        c.op_signed = 1'b1;
      end
      ALU_MAXU: c.result = RES_MAX;
      ALU_MAX: begin
        c.result = RES_MAX;
        c.op_signed = 1'b1;
      end
      ALU_ADC: c.use_carry = !vm;
      ALU_MADC: begin
        c.use_carry = !vm;
        c.flag = FLAG_CARRY;
      end
      ALU_SBC: c.use_borrow = !vm;
      ALU_MSBC: begin
        c.use_borrow = !vm;
        c.flag = FLAG_BORROW;
      end
      ALU_MERGE: c.result = RES_MERGE;
      ALU_NSRL: c.narrow = NARROW_SHIFT;
      ALU_NSRA: begin
        c.narrow = NARROW_SHIFT;
        c.op_signed = 1'b1;
      end
      ALU_SADDU: c.result = RES_SADDU;
      ALU_SADD: c.result = RES_SADD;
      ALU_SSUBU: c.result = RES_SSUBU;
      ALU_SSUB: c.result = RES_SSUB;
      ALU_AADDU: c.add_mode = ADD_AVG;
      ALU_AADD: begin
        c.add_mode  = ADD_AVG;
        c.op_signed = 1'b1;
      end
      ALU_ASUBU: c.add_mode = ADD_AVG_SUB;
      ALU_ASUB: begin
        c.add_mode  = ADD_AVG_SUB;
        c.op_signed = 1'b1;
      end
      ALU_SSRL: c.add_mode = ADD_ROUND;
      ALU_SSRA: begin
        c.add_mode  = ADD_ROUND;
        c.op_signed = 1'b1;
      end
      ALU_NCLIPU: begin
        c.add_mode = ADD_ROUND;
        c.narrow   = NARROW_CLIPU;
      end
      ALU_NCLIP: begin
        c.add_mode  = ADD_ROUND;
        c.narrow    = NARROW_CLIP;
        c.op_signed = 1'b1;
      end
      ALU_ZEXT, ALU_SEXT, ALU_MVNR, ALU_MVXS, ALU_DIVU, ALU_DIV, ALU_REMU, ALU_REM:
      c.result = RES_PASS;
      default: ;
    endcase
    // compares, min and max, and the subtracting saturations run on a subtraction
    if (c.flag inside {[FLAG_EQ : FLAG_GT], FLAG_BORROW} ||
        c.result inside {RES_MIN, RES_MAX, RES_SSUBU, RES_SSUB} || op == ALU_SBC)
      c.add_mode = ADD_SUB;
    return c;
  endfunction

  // both functions take whole structs and use part of them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic alu_slot_t slot_of(ruop_t r);
    alu_slot_t s;
    alu_op_e op;
    logic [GEG_W:0] group_egs;
    vlen_t rounded;

    op = alu_op_e'(r.u.op);
    s = '0;
    s.tag = r.tag;
    s.op = op;
    s.sew = r.u.vtype.vsew;
    s.eew_vd = r.u.eew_vd;
    s.vd_mask = r.u.vd_mask;
    s.evl = r.u.evl;
    s.vstart = r.u.vstart;
    s.vm = r.u.vm;
    s.vta = r.u.vtype.vta;
    s.vma = r.u.vtype.vma;
    s.vxrm = r.u.vxrm;
    s.src1_scalar = r.u.src1_scalar;
    s.scalar = r.u.scalar;
    s.rd_vs1 = r.u.rd_vs1;
    s.rd_vs2 = r.u.rd_vs2;
    s.rd_vd = r.u.rd_vd;
    s.result = r.u.result;
    s.pvd = r.pvd;
    s.pvd_old = r.pvd_old;
    s.pvs1 = r.pvs1;
    s.pvs2 = r.pvs2;
    s.pv0 = r.pv0;
    s.vs1_last = r.pvs1[3'(r.u.nreg_vs1-1'b1)];
    s.vs2_last = r.pvs2[3'(r.u.nreg_vs2-1'b1)];
    s.wide_vs2 = op inside {ALU_WADDUW, ALU_WADDW, ALU_WSUBUW, ALU_WSUBW};
    s.op_signed = op inside {ALU_WADD, ALU_WSUB, ALU_WADDW, ALU_WSUBW, ALU_SEXT};
    s.ext_shift = 2'(r.u.vtype.vsew - r.u.eew_vs2);

    case (op)
      ALU_WADDU, ALU_WADD, ALU_WSUBU, ALU_WSUB, ALU_WADDUW, ALU_WADDW, ALU_WSUBUW, ALU_WSUBW:
      s.kind = KIND_WIDE;
      ALU_NSRL, ALU_NSRA, ALU_NCLIPU, ALU_NCLIP: s.kind = KIND_NARROW;
      ALU_ZEXT, ALU_SEXT: s.kind = KIND_EXT;
      ALU_MSEQ, ALU_MSNE, ALU_MSLTU, ALU_MSLT, ALU_MSLEU, ALU_MSLE, ALU_MSGTU, ALU_MSGT,
      ALU_MADC, ALU_MSBC:
      s.kind = KIND_MASK;
      ALU_MVXS: s.kind = KIND_MVXS;
      default: s.kind = KIND_NORMAL;
    endcase

    // step counts
    group_egs = {r.u.nreg_vd, 2'b00};
    rounded = r.u.evl + ((vlen_t'(1) << elems_log2(s.sew)) - 1'b1);
    s.body_steps = step_idx_t'(rounded >> elems_log2(s.sew));
    s.last_mask_eg = 2'((vlen_t'(s.body_steps) - 1'b1) << elems_log2(s.sew) >> EG_BIT_W);
    case (s.kind)
      KIND_NARROW: s.step_count = step_idx_t'({group_egs, 1'b0});
      KIND_MASK: s.step_count = s.body_steps + step_idx_t'(3) - step_idx_t'(s.last_mask_eg);
      KIND_MVXS: s.step_count = step_idx_t'(1);
      default: s.step_count = step_idx_t'(group_egs);
    endcase
    return s;
  endfunction

  function automatic alu_step_t plan(alu_slot_t s, step_idx_t step);
    alu_step_t p;
    logic [2:0] elems_shift;
    vlen_t first;
    vlen_t after;
    vlen_t dest_first;
    vlen_t dest_after;
    logic [GEG_W-1:0] k;
    logic [1:0] mask_eg;

    p = '0;
    p.step = step;
    p.last = step == s.step_count - 1'b1;
    p.writes = 1'b1;
    k = step[GEG_W-1:0];
    elems_shift = elems_log2(s.eew_vd);

    case (s.kind)
      KIND_WIDE: begin
        p.dest = k;
        p.half = step[0];
        p.index[SRC_VS1] = k >> 1;
        p.index[SRC_VS2] = s.wide_vs2 ? k : k >> 1;
        first = vlen_t'(k) << elems_shift;
        after = first + (vlen_t'(1) << elems_shift);
      end
      KIND_NARROW: begin
        p.dest = step[GEG_W:1];
        p.half = step[0];
        p.writes = step[0];
        p.index[SRC_VS1] = step[GEG_W:1];
        p.index[SRC_VS2] = k;
        first = (vlen_t'(p.dest) << elems_shift) + (vlen_t'(step[0]) << (elems_shift - 1'b1));
        after = first + (vlen_t'(1) << (elems_shift - 1'b1));
        dest_first = vlen_t'(p.dest) << elems_shift;
        dest_after = dest_first + (vlen_t'(1) << elems_shift);
      end
      KIND_EXT: begin
        p.dest = k;
        p.part = 2'(k & ((GEG_W'(1) << s.ext_shift) - 1'b1));
        p.index[SRC_VS2] = k >> s.ext_shift;
        first = vlen_t'(k) << elems_shift;
        after = first + (vlen_t'(1) << elems_shift);
      end
      KIND_MASK: begin
        elems_shift = elems_log2(s.sew);
        if (step < s.body_steps) begin
          first = vlen_t'(k) << elems_shift;
          after = first + (vlen_t'(1) << elems_shift);
          mask_eg = first[EG_BIT_W+:EG_W];
          p.writes = after[EG_BIT_W-1:0] == '0 || after >= s.evl;
          p.index[SRC_VS1] = k;
          p.index[SRC_VS2] = k;
        end else begin
          first   = '0;
          after   = '0;
          mask_eg = s.last_mask_eg + 2'(step - s.body_steps) + 1'b1;
        end
        p.dest = GEG_W'(mask_eg);
      end
      KIND_MVXS: begin
        p.writes = 1'b0;
        first = '0;
        after = vlen_t'(1);
      end
      default: begin
        p.dest = k;
        p.index[SRC_VS1] = k;
        p.index[SRC_VS2] = k;
        first = vlen_t'(k) << elems_shift;
        after = first + (vlen_t'(1) << elems_shift);
      end
    endcase

    p.body = (first < s.evl) && (after > s.vstart);
    if (s.kind != KIND_NARROW) begin
      dest_first = first;
      dest_after = after;
    end
    p.v0_offset = first[EG_BIT_W-1:0];
    p.index[SRC_OLD] = p.dest;
    p.index[SRC_V0] = GEG_W'(first[EG_BIT_W+:EG_W]);
    p.need[SRC_VS1] = s.rd_vs1 && !s.src1_scalar && p.body;
    p.need[SRC_VS2] = s.rd_vs2 && p.body || s.kind == KIND_MVXS;
    // a mask eg is merged step by step, and mask egs past the body are all tail
    p.chunk = s.kind == KIND_MASK && step < s.body_steps;
    p.need[SRC_OLD] = s.rd_vd && (s.kind == KIND_MASK ? p.chunk : p.writes);
    // a narrowing step covers half of its eg, but the mask applies to the whole eg
    p.need[SRC_V0] = !s.vm && (dest_first < s.evl) && (dest_after > s.vstart);
    return p;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
