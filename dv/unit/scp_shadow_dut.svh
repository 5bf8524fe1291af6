  // decode and response side of scp_shadow
  logic      dec_valid;
  logic      dec_ready;
  uop_t      dec_uop;
  cmt_t      cmt;
  logic      cmt_ready;
  rollback_t rollback;
  logic      win_unresp;
  logic      win_busy;
  logic      vxsat_set;

  scp_shadow u_shadow (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_dec_valid       (dec_valid),
      .o_dec_ready       (dec_ready),
      .i_dec_uop         (dec_uop),
      .o_cmt             (cmt),
      .i_cmt_ready       (cmt_ready),
      .o_rollback        (rollback),
      .o_win_unresp      (win_unresp),
      .o_win_busy        (win_busy),
      .o_vxsat_set       (vxsat_set),
      .o_ren_valid       (ren_valid),
      .o_ren_uop         (ren_uop),
      .i_ren_ready       (ren_ready),
      .i_ren_tag         (ren_tag),
      .i_cand_valid      (cand_valid),
      .i_cand_uop        (cand_uop),
      .i_cand_st_valid   (cand_st_valid),
      .i_cand_st_trap    (cand_st_trap),
      .i_cand_st_cause   (cand_st_cause),
      .i_cand_st_elem    (cand_st_elem),
      .i_cand_st_data    (cand_st_data),
      .i_cand_st_vl_valid(cand_st_vl_valid),
      .i_cand_st_vl      (cand_st_vl),
      .o_cmt_fire        (cmt_fire),
      .o_cmt_kill        (cmt_kill),
      .i_cand_rdone      (cand_rdone),
      .i_release         (release_regs),
      .i_reg_written     (reg_written),
      .i_ret_valid       (ret_valid),
      .i_ret_vxsat       (ret_vxsat),
      .i_seq_unresp      (seq_unresp),
      .i_seq_busy        (seq_busy)
  );
