package scp_formal_pkg;
  import scp_pkg::*;

  localparam int unsigned IDX_W = $clog2(WIN);
  localparam int unsigned GRP_W = $clog2(MAX_GRP);

  typedef logic [IDX_W-1:0] idx_t;

  // free choices of the environment, one set per cycle
  typedef struct packed {
    logic                        dec_valid;
    logic [AREG_W-1:0]           dec_vd;
    logic [1:0]                  dec_lmul;
    logic                        dec_write;
    logic                        dec_none;
    logic                        dec_ltrap;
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
    logic [NUNIT-1:0]            done_vxsat;
    logic [NUNIT-1:0]            st_valid;
    idx_t [NUNIT-1:0]            st_index;
    logic [NUNIT-1:0]            st_trap;
    logic [NBANK-1:0]            write_valid;
    idx_t [NBANK-1:0]            write_index;
    logic [NBANK-1:0][GRP_W-1:0] write_reg;
  } choice_t;

  function automatic logic [NPHYS-1:0] group_mask(logic [MAX_GRP-1:0][PREG_W-1:0] regs,
                                                  logic [3:0] count);
    logic [NPHYS-1:0] mask;
    mask = '0;
    for (int k = 0; k < MAX_GRP; k++) begin
      if (k < int'(count)) mask[regs[k]] = 1'b1;
    end
    return mask;
  endfunction

endpackage
