package scp_perm_pkg;
  import scp_pkg::*;
  import scp_unit_pkg::*;

  // register-file read ports of the unit
  localparam int unsigned PORT_SRC = 0;
  localparam int unsigned PORT_AUX = 1;
  localparam int unsigned PORT_OLD = 2;
  localparam int unsigned PORT_V0 = 3;

  localparam int unsigned MAX_ELEMS = DLEN_B;
  localparam int unsigned COUNT_W = GEG_W + 1;

  typedef logic [COUNT_W-1:0] eg_count_t;
  typedef logic [$clog2(MAX_ELEMS)-1:0] elem_idx_t;

  typedef enum logic [3:0] {
    KIND_TAIL,
    KIND_MVSX,
    KIND_RSRC,
    KIND_RHEAD,
    KIND_SLIDE,
    KIND_SPLAT,
    KIND_SWEEP,
    KIND_GWRITE,
    KIND_CSRC,
    KIND_CDEST
  } step_kind_e;

  typedef enum logic [2:0] {
    PHASE_TAIL,
    PHASE_SRC,
    PHASE_WAIT,
    PHASE_HEAD,
    PHASE_DEST
  } phase_e;

  // instruction being stepped, with the values derived from it at dispatch
  typedef struct packed {
    tag_t                           tag;
    perm_op_e                       op;
    sew_e                           sew;
    sew_e                           eew_vd;
    logic                           vm;
    logic                           vta;
    logic                           vma;
    logic                           rd_vd;
    vlen_t                          evl;
    vlen_t                          vstart;
    logic [XLEN-1:0]                scalar;
    vlen_t                          vlmax;
    logic                           beyond;
    logic [4:0]                     eg_shift;
    elem_idx_t                      elem_shift;
    vlen_t                          slide_start;
    vlen_t                          slide_limit;
    vlen_t                          insert_at;
    eg_count_t                      src_egs;
    eg_count_t                      dest_egs;
    eg_count_t                      sweep_egs;
    eg_count_t                      body_egs;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd_old;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs1;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs2;
    preg_t                          pv0;
  } perm_inst_t;

  // one step of work, as it waits in the fetch queue
  typedef struct packed {
    step_kind_e                     kind;
    perm_op_e                       op;
    sew_e                           sew;
    sew_e                           eew_vd;
    sew_e                           policy_eew;
    logic [GEG_W-1:0]               policy_eg;
    vlen_t                          policy_evl;
    vlen_t                          policy_vstart;
    logic                           policy_vm;
    logic                           vta;
    logic                           vma;
    logic [GEG_W-1:0]               dest;
    logic [GEG_W-1:0]               src;
    logic                           low_valid;
    logic                           high_valid;
    logic [5:0]                     byte_shift;
    vlen_t                          limit;
    logic                           insert;
    elem_idx_t                      insert_elem;
    logic [XLEN-1:0]                scalar;
    vlen_t                          vlmax;
    logic                           index_half;
    logic                           sweep_first;
    logic                           sweep_last;
    logic                           write;
    logic                           last;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd;
  } perm_step_t;

  typedef logic signed [GEG_W+1:0] eg_offset_t;

  function automatic logic is_reduction(perm_op_e op);
    return op inside {[PERM_REDSUM : PERM_WREDSUM]};
  endfunction

  function automatic logic is_slide(perm_op_e op);
    return op inside {PERM_SLIDEUP, PERM_SLIDEDOWN, PERM_SLIDE1UP, PERM_SLIDE1DOWN};
  endfunction

  function automatic logic is_slide1(perm_op_e op);
    return op inside {PERM_SLIDE1UP, PERM_SLIDE1DOWN};
  endfunction

  function automatic logic is_up(perm_op_e op);
    return op inside {PERM_SLIDEUP, PERM_SLIDE1UP};
  endfunction

  // element width in bytes, as a shift
  function automatic logic [1:0] byte_log2(sew_e sew);
    case (sew)
      SEW8: return 2'd0;
      SEW16: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // mask eg that holds the bits of element group g at width sew
  function automatic logic [EG_W-1:0] mask_eg(logic [GEG_W-1:0] g, sew_e sew);
    return EG_W'(g >> (3'd3 + 3'(byte_log2(sew))));
  endfunction

  // one flag per element from a byte-spread vector
  function automatic logic [MAX_ELEMS-1:0] gather_flags(eg_data_t bits, sew_e sew);
    logic [MAX_ELEMS-1:0] out;
    for (int j = 0; j < MAX_ELEMS; j++) begin
      case (sew)
        SEW8: out[j] = bits[8*j];
        SEW16: out[j] = j < 16 && bits[16*(j%16)];
        default: out[j] = j < 8 && bits[32*(j%8)];
      endcase
    end
    return out;
  endfunction

endpackage
