package scp_formal_pkg;
  import scp_pkg::*;

  localparam int unsigned IDX_W = $clog2(WIN);
  localparam int unsigned GRP_W = $clog2(MAX_GRP);
  localparam int unsigned NEG = NPHYS * EG_PER_REG;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [NPHYS-1:0] pmask_t;
  typedef logic [MAX_GRP-1:0][PREG_W-1:0] group_t;

  // free choices of the environment, one set per cycle
  typedef struct packed {
    logic                        dec_valid;
    logic [AREG_W-1:0]           dec_vd;
    logic [AREG_W-1:0]           dec_vs2;
    logic [1:0]                  dec_lmul;
    logic                        dec_write;
    logic                        dec_none;
    logic                        dec_trappable;
    logic                        dec_result;
    logic                        dec_lsu;
    logic                        dec_quiet;
    logic                        cmt_ready;
    logic [NUNIT-1:0]            disp_ready;
    logic [NUNIT-1:0]            rdone_valid;
    idx_t [NUNIT-1:0]            rdone_index;
    logic [NUNIT-1:0]            done_valid;
    idx_t [NUNIT-1:0]            done_index;
    logic [NUNIT-1:0]            st_valid;
    idx_t [NUNIT-1:0]            st_index;
    logic [NUNIT-1:0]            st_trap;
    logic [NBANK-1:0]            write_valid;
    idx_t [NBANK-1:0]            write_index;
    logic [NBANK-1:0][GRP_W-1:0] write_reg;
  } choice_t;

  function automatic pmask_t group_mask(group_t regs, logic [3:0] count);
    pmask_t mask;
    mask = '0;
    for (int k = 0; k < MAX_GRP; k++) begin
      if (k < int'(count)) mask[regs[k]] = 1'b1;
    end
    return mask;
  endfunction

  function automatic pmask_t map_members(preg_t [NARCH-1:0] map);
    pmask_t mask;
    mask = '0;
    for (int r = 0; r < NARCH; r++) mask[map[r]] = 1'b1;
    return mask;
  endfunction

endpackage
