module tb_shadow_seq
  import scp_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_dec_valid,
    output logic                               o_dec_ready,
    input  logic [           $bits(uop_t)-1:0] i_dec_uop,
    output logic [           $bits(cmt_t)-1:0] o_cmt,
    input  logic                               i_cmt_ready,
    output logic [      $bits(rollback_t)-1:0] o_rollback,
    output logic                               o_win_unresp,
    output logic                               o_win_busy,
    output logic                               o_vxsat_set,
    output logic [                  NUNIT-1:0] o_disp_valid,
    input  logic [                  NUNIT-1:0] i_disp_ready,
    output logic [    NUNIT*$bits(ruop_t)-1:0] o_disp_uop,
    input  logic [NUNIT*$bits(unit_rpt_t)-1:0] i_rpt,
    input  logic [  NBANK*$bits(vrf_wr_t)-1:0] i_wbus,
    output logic [       NPHYS*EG_PER_REG-1:0] o_eg_ready,
    output logic [          $bits(kill_t)-1:0] o_kill,
    output logic [                  TAG_W-1:0] o_cmt_tag,
    output logic                               o_ren_valid,
    output logic [          $bits(ruop_t)-1:0] o_ren_uop,
    output logic                               o_ren_ready,
    output logic [                  TAG_W-1:0] o_ren_tag,
    output logic                               o_cmt_fire,
    output logic                               o_cmt_kill,
    output logic                               o_cand_rdone,
    output logic [                  NPHYS-1:0] o_release,
    output logic [                  NPHYS-1:0] o_reg_written,
    output logic                               o_ret_valid,
    output logic                               o_ret_vxsat
);

  `include "scp_window_pair.svh"

  // structs cross the cocotb boundary as flat vectors, packed and unpacked in python
  assign dec_valid = i_dec_valid;
  assign dec_uop = i_dec_uop;
  assign cmt_ready = i_cmt_ready;
  assign disp_ready = i_disp_ready;
  assign rpt = i_rpt;
  assign wbus = i_wbus;
  assign o_dec_ready = dec_ready;
  assign o_cmt = cmt;
  assign o_rollback = rollback;
  assign o_win_unresp = win_unresp;
  assign o_win_busy = win_busy;
  assign o_vxsat_set = vxsat_set;
  assign o_disp_valid = disp_valid;
  assign o_disp_uop = disp_uop;
  assign o_eg_ready = eg_ready;
  assign o_kill = kill;
  assign o_cmt_tag = cmt_tag;
  assign o_ren_valid = ren_valid;
  assign o_ren_uop = ren_uop;
  assign o_ren_ready = ren_ready;
  assign o_ren_tag = ren_tag;
  assign o_cmt_fire = cmt_fire;
  assign o_cmt_kill = cmt_kill;
  assign o_cand_rdone = cand_rdone;
  assign o_release = release_regs;
  assign o_reg_written = reg_written;
  assign o_ret_valid = ret_valid;
  assign o_ret_vxsat = ret_vxsat;

endmodule
