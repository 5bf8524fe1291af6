package scp_rq_pkg;

  import scp_pkg::*;

  localparam int unsigned RQ_SLOTS = 2;
  // three steps in the queue let a multiplier or shift read lose one arbitration while chaining
  localparam int unsigned RQ_QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_PTR_W = $clog2(RQ_QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(RQ_QUEUE_DEPTH + 1);
  localparam int unsigned RQ_ELEMS = DLEN / 32;
  localparam int unsigned RQ_LANES = EG_PER_REG;
  localparam int unsigned RQ_LANE_W = DLEN / RQ_LANES;
  localparam int unsigned PART_W = 17;
  localparam int unsigned PARTIAL_W = 2 * PART_W;
  localparam int unsigned PRODUCT_W = 64;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned OUT_EG_W = 3;

  // operand ports
  localparam int unsigned SRC_ACC = 0;
  localparam int unsigned SRC_MUL = 1;
  localparam int unsigned SRC_SHIFT = 2;
  localparam int unsigned SRC_OLD = 3;

  typedef enum logic [1:0] {
    OPERAND_WAIT,
    OPERAND_REQ,
    OPERAND_INFLIGHT,
    OPERAND_FULL
  } operand_state_e;

  // one input eg, an output eg with no body element, or the v0 fetch
  typedef struct packed {
    logic             slot;
    logic [GEG_W-1:0] index;
    logic             compute;
    logic             writes;
    logic             last;
    logic             mask;
  } rq_step_t;

  // instruction held in a slot
  typedef struct packed {
    tag_t                           tag;
    vxrm_e                          vxrm;
    logic [XLEN-1:0]                zero_point;
    vlen_t                          evl;
    vlen_t                          vstart;
    logic                           vm;
    logic                           vta;
    logic                           vma;
    logic                           trappable;
    logic                           rd_vd;
    logic [GEG_W-1:0]               first_eg;
    logic [GEG_W-1:0]               last_eg;
    logic [OUT_EG_W-1:0]            last_out;
    logic [1:0][PREG_W-1:0]         pvd;
    logic [1:0][PREG_W-1:0]         pvd_old;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs1;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs2;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs3;
    preg_t                          pv0;
  } rq_slot_t;

  typedef logic signed [PARTIAL_W-1:0] partial_t;

  // stage a beside the partial products, which scp_rq_mul holds
  typedef struct packed {
    rq_step_t                         step;
    logic [RQ_ELEMS-1:0][SHIFT_W-1:0] shift;
    eg_data_t                         old;
  } rq_stage_a_t;

  // stage b beside the rounded q31 product, which scp_rq_sum holds
  typedef struct packed {
    rq_step_t                         step;
    logic [RQ_ELEMS-1:0]              mul_sat;
    logic [RQ_ELEMS-1:0][SHIFT_W-1:0] shift;
    eg_data_t                         old;
  } rq_stage_b_t;

  function automatic rq_slot_t slot_of(ruop_t r);
    rq_slot_t s;
    s.tag = r.tag;
    s.vxrm = r.u.vxrm;
    s.zero_point = r.u.scalar;
    s.evl = r.u.evl;
    s.vstart = r.u.vstart;
    s.vm = r.u.vm;
    s.vta = r.u.vtype.vta;
    s.vma = r.u.vtype.vma;
    s.trappable = r.u.trappable;
    s.rd_vd = r.u.rd_vd;
    s.first_eg = r.u.vstart[GEG_W+2:3];
    s.last_eg = GEG_W'((r.u.evl - vlen_t'(1)) >> 3);
    s.last_out = (r.u.nreg_vd > 4'd1) ? OUT_EG_W'(7) : OUT_EG_W'(3);
    s.pvd = {r.pvd[1], r.pvd[0]};
    s.pvd_old = {r.pvd_old[1], r.pvd_old[0]};
    s.pvs1 = r.pvs1;
    s.pvs2 = r.pvs2;
    s.pvs3 = r.pvs3;
    s.pv0 = r.pv0;
    return s;
  endfunction

endpackage
