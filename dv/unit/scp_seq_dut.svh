  // dispatch, unit report and register-file side of scp_seq
  logic      [           NUNIT-1:0] disp_valid;
  logic      [           NUNIT-1:0] disp_ready;
  ruop_t     [           NUNIT-1:0] disp_uop;
  unit_rpt_t [           NUNIT-1:0] rpt;
  vrf_wr_t   [           NBANK-1:0] wbus;
  logic      [NPHYS*EG_PER_REG-1:0] eg_ready;
  kill_t                            kill;
  tag_t                             cmt_tag;
  logic                             sat_busy;
  logic                             sat_pending;

  scp_seq u_seq (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_ren_valid       (ren_valid),
      .i_ren_uop         (ren_uop),
      .o_ren_ready       (ren_ready),
      .o_ren_tag         (ren_tag),
      .o_cand_valid      (cand_valid),
      .o_cand_uop        (cand_uop),
      .o_cand_st_valid   (cand_st_valid),
      .o_cand_st_trap    (cand_st_trap),
      .o_cand_st_cause   (cand_st_cause),
      .o_cand_st_elem    (cand_st_elem),
      .o_cand_st_data    (cand_st_data),
      .o_cand_st_vl_valid(cand_st_vl_valid),
      .o_cand_st_vl      (cand_st_vl),
      .i_cmt_fire        (cmt_fire),
      .i_cmt_kill        (cmt_kill),
      .o_cand_rdone      (cand_rdone),
      .o_release         (release_regs),
      .o_reg_written     (reg_written),
      .o_ret_valid       (ret_valid),
      .o_ret_vxsat       (ret_vxsat),
      .i_vxsat_clear     (1'b0),
      .o_sat_busy        (sat_busy),
      .o_sat_pending     (sat_pending),
      .o_seq_unresp      (seq_unresp),
      .o_seq_busy        (seq_busy),
      .o_disp_valid      (disp_valid),
      .i_disp_ready      (disp_ready),
      .o_disp_uop        (disp_uop),
      .i_rpt             (rpt),
      .i_wbus            (wbus),
      .o_eg_ready        (eg_ready),
      .o_kill            (kill),
      .o_cmt_tag         (cmt_tag)
  );
