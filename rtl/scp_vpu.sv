module scp_vpu
  import scp_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_issue_valid,
    output logic                  o_issue_ready,
    input  logic [      XLEN-1:0] i_issue_insn,
    input  logic [      XLEN-1:0] i_issue_opa,
    input  logic [      XLEN-1:0] i_issue_opb,
    output logic                  o_resp_valid,
    input  logic                  i_resp_ready,
    output logic                  o_resp_trap,
    output logic [   CAUSE_W-1:0] o_resp_cause,
    output logic [      XLEN-1:0] o_resp_data,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_irq_buserr,
    output logic                  o_idle
);

  // decode to rename
  logic dec_valid;
  logic dec_ready;
  uop_t dec_uop;

  // window towards decode
  cmt_t cmt;
  logic cmt_ready;
  rollback_t rollback;
  logic win_unresp;
  logic win_busy;
  logic vxsat_set;
  logic vxsat_clear;
  logic sat_busy;
  logic sat_pending;
  logic issue_busy;

  // rename to window, and the window's commit candidate and retirement
  logic ren_valid;
  ruop_t ren_uop;
  logic ren_ready;
  tag_t ren_tag;
  logic cand_valid;
  ruop_t cand_uop;
  logic cand_st_valid;
  logic cand_st_trap;
  logic [CAUSE_W-1:0] cand_st_cause;
  vlen_t cand_st_elem;
  logic [XLEN-1:0] cand_st_data;
  logic cand_st_vl_valid;
  vlen_t cand_st_vl;
  logic cmt_fire;
  logic cmt_kill;
  logic cand_rdone;
  logic [NPHYS-1:0] release_regs;
  logic [NPHYS-1:0] reg_written;
  logic ret_valid;
  logic ret_vxsat;
  logic seq_unresp;
  logic seq_busy;

  // window towards the units
  logic [NUNIT-1:0] disp_valid;
  logic [NUNIT-1:0] disp_ready;
  ruop_t [NUNIT-1:0] disp_uop;
  unit_rpt_t [NUNIT-1:0] unit_rpt;
  kill_t seq_kill;
  tag_t cmt_tag;
  logic [NPHYS*EG_PER_REG-1:0] eg_ready;

  // register file
  vrf_rreq_t [NRREQ-1:0] vrf_rreq;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NRREQ-1:0] vrf_rgnt;
  logic [NRREQ-1:0] vrf_rvalid;
  eg_data_t [NRREQ-1:0] vrf_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  vrf_wr_t [NUNIT-1:0] vrf_wreq;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUNIT-1:0] vrf_wgnt;
  /* verilator lint_on UNUSEDSIGNAL */
  vrf_wr_t [NBANK-1:0] vrf_wbus;

  // memory side
  region_t [NREGION-1:0] regions;
  buserr_t buserr;
  logic lsu_idle;

  scp_issue u_issue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_issue_valid  (i_issue_valid),
      .o_issue_ready  (o_issue_ready),
      .i_issue_insn   (i_issue_insn),
      .i_issue_opa    (i_issue_opa),
      .i_issue_opb    (i_issue_opb),
      .o_resp_valid   (o_resp_valid),
      .i_resp_ready   (i_resp_ready),
      .o_resp_trap    (o_resp_trap),
      .o_resp_cause   (o_resp_cause),
      .o_resp_data    (o_resp_data),
      .o_dec_valid    (dec_valid),
      .i_dec_ready    (dec_ready),
      .o_dec_uop      (dec_uop),
      .i_cmt          (cmt),
      .o_cmt_ready    (cmt_ready),
      .i_rollback     (rollback),
      .i_win_unresp   (win_unresp),
      .i_sat_busy     (sat_busy),
      .i_vxsat_set    (vxsat_set),
      .i_vxsat_pending(sat_pending),
      .o_vxsat_clear  (vxsat_clear),
      .o_regions      (regions),
      .i_buserr       (buserr),
      .o_irq_buserr   (o_irq_buserr),
      .o_busy         (issue_busy)
  );

  scp_shadow u_shadow (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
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

  scp_seq u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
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
      .i_vxsat_clear     (vxsat_clear),
      .o_sat_busy        (sat_busy),
      .o_sat_pending     (sat_pending),
      .o_seq_unresp      (seq_unresp),
      .o_seq_busy        (seq_busy),
      .o_disp_valid      (disp_valid),
      .i_disp_ready      (disp_ready),
      .o_disp_uop        (disp_uop),
      .i_rpt             (unit_rpt),
      .i_wbus            (vrf_wbus),
      .o_eg_ready        (eg_ready),
      .o_kill            (seq_kill),
      .o_cmt_tag         (cmt_tag)
  );

  scp_vrf u_vrf (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rreq    (vrf_rreq),
      .o_rgnt    (vrf_rgnt),
      .o_rvalid  (vrf_rvalid),
      .o_rdata   (vrf_rdata),
      .i_wreq    (vrf_wreq),
      .o_wgnt    (vrf_wgnt),
      .o_wbus    (vrf_wbus),
      .i_eg_ready(eg_ready),
      .i_kill    (seq_kill)
  );

  scp_alu u_alu (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_disp_valid(disp_valid[UNIT_ALU]),
      .o_disp_ready(disp_ready[UNIT_ALU]),
      .i_disp_uop  (disp_uop[UNIT_ALU]),
      .o_rreq      (vrf_rreq[UNIT_ALU*NRP+:NRP]),
      .i_rgnt      (vrf_rgnt[UNIT_ALU*NRP+:NRP]),
      .i_rvalid    (vrf_rvalid[UNIT_ALU*NRP+:NRP]),
      .i_rdata     (vrf_rdata[UNIT_ALU*NRP+:NRP]),
      .o_wreq      (vrf_wreq[UNIT_ALU]),
      .i_wgnt      (vrf_wgnt[UNIT_ALU]),
      .i_wbus      (vrf_wbus),
      .i_eg_ready  (eg_ready),
      .i_kill      (seq_kill),
      .o_rpt       (unit_rpt[UNIT_ALU])
  );

  scp_lsu u_lsu (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_disp_valid (disp_valid[UNIT_LSU]),
      .o_disp_ready (disp_ready[UNIT_LSU]),
      .i_disp_uop   (disp_uop[UNIT_LSU]),
      .o_rreq       (vrf_rreq[UNIT_LSU*NRP+:NRP]),
      .i_rgnt       (vrf_rgnt[UNIT_LSU*NRP+:NRP]),
      .i_rvalid     (vrf_rvalid[UNIT_LSU*NRP+:NRP]),
      .i_rdata      (vrf_rdata[UNIT_LSU*NRP+:NRP]),
      .o_wreq       (vrf_wreq[UNIT_LSU]),
      .i_wgnt       (vrf_wgnt[UNIT_LSU]),
      .i_wbus       (vrf_wbus),
      .i_eg_ready   (eg_ready),
      .i_kill       (seq_kill),
      .o_rpt        (unit_rpt[UNIT_LSU]),
      .i_cmt_tag    (cmt_tag),
      .i_regions    (regions),
      .o_buserr     (buserr),
      .o_idle       (lsu_idle),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp)
  );

  scp_mac u_mac (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_disp_valid(disp_valid[UNIT_MAC]),
      .o_disp_ready(disp_ready[UNIT_MAC]),
      .i_disp_uop  (disp_uop[UNIT_MAC]),
      .o_rreq      (vrf_rreq[UNIT_MAC*NRP+:NRP]),
      .i_rgnt      (vrf_rgnt[UNIT_MAC*NRP+:NRP]),
      .i_rvalid    (vrf_rvalid[UNIT_MAC*NRP+:NRP]),
      .i_rdata     (vrf_rdata[UNIT_MAC*NRP+:NRP]),
      .o_wreq      (vrf_wreq[UNIT_MAC]),
      .i_wgnt      (vrf_wgnt[UNIT_MAC]),
      .i_wbus      (vrf_wbus),
      .i_eg_ready  (eg_ready),
      .i_kill      (seq_kill),
      .o_rpt       (unit_rpt[UNIT_MAC])
  );

  scp_rq u_rq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_disp_valid(disp_valid[UNIT_RQ]),
      .o_disp_ready(disp_ready[UNIT_RQ]),
      .i_disp_uop  (disp_uop[UNIT_RQ]),
      .o_rreq      (vrf_rreq[UNIT_RQ*NRP+:NRP]),
      .i_rgnt      (vrf_rgnt[UNIT_RQ*NRP+:NRP]),
      .i_rvalid    (vrf_rvalid[UNIT_RQ*NRP+:NRP]),
      .i_rdata     (vrf_rdata[UNIT_RQ*NRP+:NRP]),
      .o_wreq      (vrf_wreq[UNIT_RQ]),
      .i_wgnt      (vrf_wgnt[UNIT_RQ]),
      .i_wbus      (vrf_wbus),
      .i_eg_ready  (eg_ready),
      .i_kill      (seq_kill),
      .o_rpt       (unit_rpt[UNIT_RQ])
  );

  scp_perm u_perm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_disp_valid(disp_valid[UNIT_PERM]),
      .o_disp_ready(disp_ready[UNIT_PERM]),
      .i_disp_uop  (disp_uop[UNIT_PERM]),
      .o_rreq      (vrf_rreq[UNIT_PERM*NRP+:NRP]),
      .i_rgnt      (vrf_rgnt[UNIT_PERM*NRP+:NRP]),
      .i_rvalid    (vrf_rvalid[UNIT_PERM*NRP+:NRP]),
      .i_rdata     (vrf_rdata[UNIT_PERM*NRP+:NRP]),
      .o_wreq      (vrf_wreq[UNIT_PERM]),
      .i_wgnt      (vrf_wgnt[UNIT_PERM]),
      .i_wbus      (vrf_wbus),
      .i_eg_ready  (eg_ready),
      .i_kill      (seq_kill),
      .o_rpt       (unit_rpt[UNIT_PERM])
  );

  scp_mask u_mask (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_disp_valid(disp_valid[UNIT_MASK]),
      .o_disp_ready(disp_ready[UNIT_MASK]),
      .i_disp_uop  (disp_uop[UNIT_MASK]),
      .o_rreq      (vrf_rreq[UNIT_MASK*NRP+:NRP]),
      .i_rgnt      (vrf_rgnt[UNIT_MASK*NRP+:NRP]),
      .i_rvalid    (vrf_rvalid[UNIT_MASK*NRP+:NRP]),
      .i_rdata     (vrf_rdata[UNIT_MASK*NRP+:NRP]),
      .o_wreq      (vrf_wreq[UNIT_MASK]),
      .i_wgnt      (vrf_wgnt[UNIT_MASK]),
      .i_wbus      (vrf_wbus),
      .i_eg_ready  (eg_ready),
      .i_kill      (seq_kill),
      .o_rpt       (unit_rpt[UNIT_MASK])
  );

  assign o_idle = !issue_busy && !win_busy && lsu_idle;

  // no port takes a transfer in reset
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_issue_ready || o_resp_valid || o_axi_arvalid ||
                                                    o_axi_awvalid || o_axi_wvalid || o_axi_rready ||
                                                    o_axi_bready));

endmodule
