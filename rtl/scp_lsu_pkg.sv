package scp_lsu_pkg;
  import scp_pkg::*;

  localparam int unsigned LSU_DEPTH = 16;
  localparam int unsigned LSU_IDX_W = $clog2(LSU_DEPTH);
  localparam int unsigned LSU_PTR_W = LSU_IDX_W + 1;
  localparam int unsigned LSU_BYTE_W = VL_W + 2;
  localparam int unsigned LSU_POS_W = GEG_W + 1;
  localparam int unsigned LSU_GRAN_W = AXI_ADDR_W - 5;
  localparam int unsigned LSU_ORDER_W = $clog2(2 * AXI_MAX_RD);

  typedef logic [LSU_IDX_W-1:0] lsu_idx_t;
  typedef logic [LSU_PTR_W-1:0] lsu_ptr_t;
  typedef logic [LSU_POS_W-1:0] lsu_pos_t;
  typedef logic [LSU_ORDER_W-1:0] lsu_order_t;
  typedef logic [MAX_GRP-1:0][PREG_W-1:0] lsu_group_t;

  // A trap at the first active element that the check has answered. The element engine keeps it
  // and never checks the access again, because the regions may have changed since the answer.
  typedef struct packed {
    logic                  valid;
    logic                  misaligned;
    logic [AXI_ADDR_W-1:0] addr;
  } lsu_kept_t;

  // one accepted load or store
  typedef struct packed {
    tag_t                  tag;
    logic                  store;
    logic                  ff;
    logic                  mask_layout;
    sew_e                  eew;
    logic [1:0]            wshift;
    logic [AXI_ADDR_W-1:0] base;
    vlen_t                 vstart;
    vlen_t                 evl;
    logic                  vm;
    logic                  vta;
    logic                  vma;
    lsu_pos_t              egs;
    preg_t                 pv0;
    logic [AXI_ADDR_W-1:0] lo;
    logic                  lo_wrap;
    logic [AXI_ADDR_W-1:0] last;
    logic                  wrap;
    logic                  fault;
    logic                  trap;
    vlen_t                 cut;
    logic                  empty;
    logic                  aligned;
    logic                  elem;
    logic                  indexed;
    logic                  defer;
    lsu_kept_t             kept;
    logic [2:0]            nf;
    logic [1:0]            rlog;
    logic [1:0]            ishift;
    logic [AXI_ADDR_W-1:0] stride;
  } lsu_entry_t;

  // register numbers, in an array of their own so that each table array stays within the
  // 4,096-bit limit on inferred memories
  typedef struct packed {
    lsu_group_t pvd;
    lsu_group_t pvd_old;
    lsu_group_t pvs2;
  } lsu_regs_t;

  // derived fields seen by one pipeline
  typedef struct packed {
    logic                  present;
    lsu_idx_t              idx;
    lsu_entry_t            e;
    logic                  checked;
    logic [4:0]            off;
    logic [LSU_GRAN_W-1:0] beat_first;
    logic [LSU_GRAN_W-1:0] beat_last;
    lsu_pos_t              pos_first;
    lsu_pos_t              pos_last;
    logic [LSU_BYTE_W-1:0] byte_lo;
    logic [LSU_BYTE_W-1:0] byte_hi;
    vlen_t                 vl;
  } lsu_view_t;

endpackage
