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

  // structs cross the cocotb boundary as flat vectors, packed and unpacked in python
  uop_t dec_uop;
  cmt_t cmt;
  rollback_t rollback;
  ruop_t ren_uop;
  ruop_t cand_uop;
  ruop_t [NUNIT-1:0] disp_uop;
  unit_rpt_t [NUNIT-1:0] rpt;
  vrf_wr_t [NBANK-1:0] wbus;
  kill_t kill;

  // candidate link
  logic cand_valid;
  logic cand_st_valid;
  logic cand_st_trap;
  logic [CAUSE_W-1:0] cand_st_cause;
  vlen_t cand_st_elem;
  logic [XLEN-1:0] cand_st_data;
  logic cand_st_vl_valid;
  vlen_t cand_st_vl;
  logic seq_unresp;
  logic seq_busy;

  assign dec_uop = i_dec_uop;
  assign rpt = i_rpt;
  assign wbus = i_wbus;
  assign o_cmt = cmt;
  assign o_rollback = rollback;
  assign o_ren_uop = ren_uop;
  assign o_disp_uop = disp_uop;
  assign o_kill = kill;

  scp_shadow u_shadow (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_dec_valid       (i_dec_valid),
      .o_dec_ready       (o_dec_ready),
      .i_dec_uop         (dec_uop),
      .o_cmt             (cmt),
      .i_cmt_ready       (i_cmt_ready),
      .o_rollback        (rollback),
      .o_win_unresp      (o_win_unresp),
      .o_win_busy        (o_win_busy),
      .o_vxsat_set       (o_vxsat_set),
      .o_ren_valid       (o_ren_valid),
      .o_ren_uop         (ren_uop),
      .i_ren_ready       (o_ren_ready),
      .i_ren_tag         (o_ren_tag),
      .i_cand_valid      (cand_valid),
      .i_cand_uop        (cand_uop),
      .i_cand_st_valid   (cand_st_valid),
      .i_cand_st_trap    (cand_st_trap),
      .i_cand_st_cause   (cand_st_cause),
      .i_cand_st_elem    (cand_st_elem),
      .i_cand_st_data    (cand_st_data),
      .i_cand_st_vl_valid(cand_st_vl_valid),
      .i_cand_st_vl      (cand_st_vl),
      .o_cmt_fire        (o_cmt_fire),
      .o_cmt_kill        (o_cmt_kill),
      .i_cand_rdone      (o_cand_rdone),
      .i_release         (o_release),
      .i_reg_written     (o_reg_written),
      .i_ret_valid       (o_ret_valid),
      .i_ret_vxsat       (o_ret_vxsat),
      .i_seq_unresp      (seq_unresp),
      .i_seq_busy        (seq_busy)
  );

  scp_seq u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ren_valid       (o_ren_valid),
      .i_ren_uop         (ren_uop),
      .o_ren_ready       (o_ren_ready),
      .o_ren_tag         (o_ren_tag),
      .o_cand_valid      (cand_valid),
      .o_cand_uop        (cand_uop),
      .o_cand_st_valid   (cand_st_valid),
      .o_cand_st_trap    (cand_st_trap),
      .o_cand_st_cause   (cand_st_cause),
      .o_cand_st_elem    (cand_st_elem),
      .o_cand_st_data    (cand_st_data),
      .o_cand_st_vl_valid(cand_st_vl_valid),
      .o_cand_st_vl      (cand_st_vl),
      .i_cmt_fire        (o_cmt_fire),
      .i_cmt_kill        (o_cmt_kill),
      .o_cand_rdone      (o_cand_rdone),
      .o_release         (o_release),
      .o_reg_written     (o_reg_written),
      .o_ret_valid       (o_ret_valid),
      .o_ret_vxsat       (o_ret_vxsat),
      .o_seq_unresp      (seq_unresp),
      .o_seq_busy        (seq_busy),
      .o_disp_valid      (o_disp_valid),
      .i_disp_ready      (i_disp_ready),
      .o_disp_uop        (disp_uop),
      .i_rpt             (rpt),
      .i_wbus            (wbus),
      .o_eg_ready        (o_eg_ready),
      .o_kill            (kill),
      .o_cmt_tag         (o_cmt_tag)
  );

endmodule
