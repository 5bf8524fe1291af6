module scp_lsu
  import scp_pkg::*;
  import scp_lsu_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_disp_valid,
    output logic                             o_disp_ready,
    // only the memory fields of the uop are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ruop_t                            i_disp_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    output vrf_rreq_t [             NRP-1:0] o_rreq,
    input  logic      [             NRP-1:0] i_rgnt,
    input  logic      [             NRP-1:0] i_rvalid,
    input  eg_data_t  [             NRP-1:0] i_rdata,
    output vrf_wr_t                          o_wreq,
    input  logic                             i_wgnt,
    // no operand capture in this unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  vrf_wr_t   [           NBANK-1:0] i_wbus,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NPHYS*EG_PER_REG-1:0] i_eg_ready,
    input  kill_t                            i_kill,
    output unit_rpt_t                        o_rpt,
    input  tag_t                             i_cmt_tag,
    input  region_t   [         NREGION-1:0] i_regions,
    output buserr_t                          o_buserr,
    output logic                             o_idle,
    output logic                             o_axi_arvalid,
    input  logic                             i_axi_arready,
    output logic      [        AXI_ID_W-1:0] o_axi_arid,
    output logic      [      AXI_ADDR_W-1:0] o_axi_araddr,
    output logic      [                 7:0] o_axi_arlen,
    output logic      [                 2:0] o_axi_arsize,
    output logic      [                 1:0] o_axi_arburst,
    input  logic                             i_axi_rvalid,
    output logic                             o_axi_rready,
    input  logic      [        AXI_ID_W-1:0] i_axi_rid,
    input  logic      [      AXI_DATA_W-1:0] i_axi_rdata,
    input  logic      [                 1:0] i_axi_rresp,
    input  logic                             i_axi_rlast,
    output logic                             o_axi_awvalid,
    input  logic                             i_axi_awready,
    output logic      [        AXI_ID_W-1:0] o_axi_awid,
    output logic      [      AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic      [                 7:0] o_axi_awlen,
    output logic      [                 2:0] o_axi_awsize,
    output logic      [                 1:0] o_axi_awburst,
    output logic                             o_axi_wvalid,
    input  logic                             i_axi_wready,
    output logic      [      AXI_DATA_W-1:0] o_axi_wdata,
    output logic      [      AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                             o_axi_wlast,
    input  logic                             i_axi_bvalid,
    output logic                             o_axi_bready,
    input  logic      [        AXI_ID_W-1:0] i_axi_bid,
    input  logic      [                 1:0] i_axi_bresp
);

  // instruction table, each pipeline reading only its own fields of a view
  logic chk_valid;
  lsu_idx_t chk_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_entry_t chk_entry;
  lsu_view_t ar_view;
  lsu_view_t fe_view;
  lsu_view_t dr_view;
  lsu_view_t ahead_view;
  lsu_view_t st_view;
  lsu_entry_t el_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  lsu_group_t chk_pvs2;
  lsu_group_t fe_pvd_old;
  lsu_group_t dr_pvd;
  lsu_group_t ahead_pvd;
  lsu_order_t ahead_order;
  logic dr_bare;
  logic ahead_take;
  logic ahead_next;
  logic ahead_busy;
  lsu_group_t st_pvd_old;
  lsu_regs_t el_regs;
  logic res_early;
  logic ar_take;
  logic fe_take;
  logic dr_take;
  logic st_take;
  lsu_idx_t head_idx;
  tag_t head_tag;
  logic el_start;
  logic el_store;
  logic [LSU_DEPTH-1:0] entry_live;
  logic [LSU_DEPTH-1:0] entry_killed;
  logic [LSU_DEPTH-1:0] entry_checked;
  logic [LSU_DEPTH-1:0] entry_ld_done;
  logic [LSU_DEPTH-1:0] entry_store;
  logic [LSU_DEPTH-1:0] entry_vm;
  tag_t [LSU_DEPTH-1:0] entry_tags;
  logic [LSU_DEPTH-1:0] rdone_sent;
  logic [LSU_DEPTH-1:0] done_sent;
  logic table_empty;
  logic disp_take;
  lsu_idx_t disp_idx;

  // unit-stride paths, muxed with the element engine at the ports
  vrf_rreq_t [NRP-1:0] unit_rreq;
  logic [NRP-1:0] unit_rgnt;
  logic [NRP-1:0] unit_rvalid;
  logic rob_arvalid;
  logic rob_arready;
  logic [AXI_ID_W-1:0] rob_arid;
  logic [AXI_ADDR_W-1:0] rob_araddr;
  logic [7:0] rob_arlen;
  logic [2:0] rob_arsize;
  logic [1:0] rob_arburst;
  logic rob_rvalid;
  logic rob_rready;
  logic st_awvalid;
  logic st_awready;
  logic [AXI_ID_W-1:0] st_awid;
  logic [AXI_ADDR_W-1:0] st_awaddr;
  logic [7:0] st_awlen;
  logic [2:0] st_awsize;
  logic [1:0] st_awburst;
  logic st_wvalid;
  logic st_wready;
  logic [AXI_DATA_W-1:0] st_wdata;
  logic [AXI_STRB_W-1:0] st_wstrb;
  logic st_wlast;
  logic st_bvalid;
  logic st_bready;
  vrf_wr_t drain_wreq;
  logic drain_wgnt;
  logic [AXI_ID_W-1:0] r_id;
  logic [AXI_DATA_W-1:0] r_beat;
  logic [1:0] r_resp;
  logic r_last;
  logic [AXI_ID_W-1:0] b_id;
  logic [1:0] b_resp;
  logic port_busy;

  // register-file writes
  vrf_wr_t unit_wreq;
  logic unit_wgnt;
  logic wb_out_valid;
  tag_t wb_out_tag;
  logic wb_skid_valid;
  tag_t wb_skid_tag;

  // address check
  logic chk_advance;
  logic chk_push;
  logic chk_push_ready;
  logic chk_push_go;
  preg_t chk_push_preg;
  logic [EG_W-1:0] chk_push_eg;
  tag_t chk_push_tag;
  logic chk_fetch_valid;
  eg_data_t v0_fetch_data;
  logic chk_pop;
  logic res_valid;
  lsu_idx_t res_idx;
  logic res_fault;
  logic res_trap;
  vlen_t res_cut;
  logic [AXI_ADDR_W-1:0] res_last;
  logic res_empty;
  logic res_defer;
  lsu_kept_t res_kept;
  logic chk_idle;
  logic st_valid;
  tag_t st_tag;
  logic st_trap;
  logic [CAUSE_W-1:0] st_cause;
  vlen_t st_elem;
  logic [XLEN-1:0] st_data;
  logic st_vl_valid;
  vlen_t st_vl;
  logic v0_fetch_valid;
  logic v0_fetch_owner;

  assign chk_fetch_valid = v0_fetch_valid && v0_fetch_owner;

  scp_lsu_check #(
      .IDX_W(LSU_IDX_W)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (chk_valid),
      .i_idx        (chk_idx),
      .i_tag        (chk_entry.tag),
      .i_store      (chk_entry.store),
      .i_ff         (chk_entry.ff),
      .i_wshift     (chk_entry.wshift),
      .i_base       (chk_entry.base),
      .i_vstart     (chk_entry.vstart),
      .i_evl        (chk_entry.evl),
      .i_vm         (chk_entry.vm),
      .i_pv0        (chk_entry.pv0),
      .i_lo         (chk_entry.lo),
      .i_last       (chk_entry.last),
      .i_lo_wrap    (chk_entry.lo_wrap),
      .i_wrap       (chk_entry.wrap),
      .i_aligned    (chk_entry.aligned),
      .i_elem       (chk_entry.elem),
      .i_indexed    (chk_entry.indexed),
      .i_stride     (chk_entry.stride),
      .i_seg_bytes  (({3'b000, chk_entry.nf} + 6'd1) << chk_entry.wshift),
      .i_ishift     (chk_entry.ishift),
      .i_pvs2       (chk_pvs2),
      .i_regions    (i_regions),
      .i_kill       (i_kill),
      .o_advance    (chk_advance),
      .o_fetch_push (chk_push),
      .i_fetch_ready(chk_push_ready),
      .o_fetch_preg (chk_push_preg),
      .o_fetch_eg   (chk_push_eg),
      .o_fetch_tag  (chk_push_tag),
      .i_fetch_valid(chk_fetch_valid),
      .i_fetch_data (v0_fetch_data),
      .o_fetch_pop  (chk_pop),
      .o_res_valid  (res_valid),
      .o_res_idx    (res_idx),
      .o_res_fault  (res_fault),
      .o_res_trap   (res_trap),
      .o_res_cut    (res_cut),
      .o_res_last   (res_last),
      .o_res_empty  (res_empty),
      .o_res_defer  (res_defer),
      .o_res_kept   (res_kept),
      .o_st_valid   (st_valid),
      .o_st_tag     (st_tag),
      .o_st_trap    (st_trap),
      .o_st_cause   (st_cause),
      .o_st_elem    (st_elem),
      .o_st_data    (st_data),
      .o_st_vl_valid(st_vl_valid),
      .o_st_vl      (st_vl),
      .o_idle       (chk_idle)
  );

  // read address and reorder buffer
  logic ar_next;
  logic ar_start;
  lsu_order_t ar_order;
  logic ahead_rob_en;
  logic ahead_rob_sel;
  lsu_order_t ahead_rob_order;
  logic [2:0] ahead_rob_beat;
  logic ahead_rob_ready;
  logic rob_en;
  logic [2:0] rob_beat;
  logic rob_ready;
  eg_data_t rob_data;
  logic rerr_valid;
  logic [1:0] rerr_resp;
  logic [AXI_ADDR_W-1:0] rerr_addr;
  logic rob_idle;


  scp_lsu_rob u_rob (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ar_valid   (ar_take),
      .i_ar_tag     (ar_view.e.tag),
      .i_ar_first   (ar_view.beat_first),
      .i_ar_last    (ar_view.beat_last),
      .o_ar_next    (ar_next),
      .o_ar_start   (ar_start),
      .o_ar_order   (ar_order),
      .o_axi_arvalid(rob_arvalid),
      .i_axi_arready(rob_arready),
      .o_axi_arid   (rob_arid),
      .o_axi_araddr (rob_araddr),
      .o_axi_arlen  (rob_arlen),
      .o_axi_arsize (rob_arsize),
      .o_axi_arburst(rob_arburst),
      .i_axi_rvalid (rob_rvalid),
      .o_axi_rready (rob_rready),
      .i_axi_rid    (r_id),
      .i_axi_rdata  (r_beat),
      .i_axi_rresp  (r_resp),
      .i_axi_rlast  (r_last),
      .i_rd_en      (rob_en),
      .i_rd_beat    (rob_beat),
      .o_rd_ready   (rob_ready),
      .o_rd_data    (rob_data),
      .i_ahead_en   (ahead_rob_en),
      .i_ahead_sel  (ahead_rob_sel),
      .i_ahead_order(ahead_rob_order),
      .i_ahead_beat (ahead_rob_beat),
      .o_ahead_ready(ahead_rob_ready),
      .i_kill       (i_kill),
      .o_rerr_valid (rerr_valid),
      .o_rerr_resp  (rerr_resp),
      .o_rerr_addr  (rerr_addr),
      .o_idle       (rob_idle)
  );

  logic fe_next;

  // register-file reads, one queue per port
  logic old_push;
  logic old_skip;
  logic old_ready;
  preg_t old_preg;
  logic [EG_W-1:0] old_eg;
  tag_t fe_tag;
  logic old_valid;
  eg_data_t old_data;
  logic old_pop;
  logic old_owner_unused;
  logic old_empty;
  logic ld_v0_push;
  logic ld_v0_ready;
  logic [EG_W-1:0] ld_v0_eg;
  logic ld_v0_pop;
  logic v0_ready;
  logic v0_empty;
  logic sd_push;
  logic sd_skip;
  logic sd_ready;
  preg_t sd_preg;
  logic [EG_W-1:0] sd_eg;
  logic sd_valid;
  eg_data_t sd_data;
  logic sd_pop;
  logic sd_owner_unused;
  logic sd_empty;
  logic sv_push;
  logic sv_ready;
  preg_t sv_preg;
  logic [EG_W-1:0] sv_eg;
  logic sv_valid;
  eg_data_t sv_data;
  logic sv_pop;
  logic sv_owner_unused;
  logic sv_empty;
  logic old_last_valid;
  lsu_idx_t old_last_idx;
  logic v0_last_valid;
  lsu_idx_t v0_last_idx;
  logic sd_last_unused;
  lsu_idx_t sd_mark_unused;
  logic sv_last_unused;
  lsu_idx_t sv_mark_unused;

  scp_lsu_fetch_entry u_fetch_old (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (old_push),
      .o_push_ready(old_ready),
      .i_push_skip (old_skip),
      .i_push_owner(1'b0),
      .i_push_last (fe_next),
      .i_push_mark (fe_view.idx),
      .i_push_preg (old_preg),
      .i_push_eg   (old_eg),
      .i_push_tag  (fe_tag),
      .o_rreq      (unit_rreq[0]),
      .i_rgnt      (unit_rgnt[0]),
      .i_rvalid    (unit_rvalid[0]),
      .i_rdata     (i_rdata[0]),
      .o_valid     (old_valid),
      .o_owner     (old_owner_unused),
      .o_data      (old_data),
      .i_pop       (old_pop),
      .i_kill      (i_kill),
      .o_empty     (old_empty),
      .o_last_valid(old_last_valid),
      .o_last_mark (old_last_idx)
  );

  // The check stepper shares the load mask port. It queues a read only once v0 is written,
  // because v0 may come from a load still draining behind the same queue.
  assign chk_push_ready = v0_ready && i_eg_ready[{chk_push_preg, chk_push_eg}];
  assign chk_push_go = chk_push && chk_push_ready;
  assign ld_v0_ready = v0_ready && !chk_push_go;

  scp_lsu_fetch_entry u_fetch_v0 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (chk_push_go || ld_v0_push),
      .o_push_ready(v0_ready),
      .i_push_skip (1'b0),
      .i_push_owner(chk_push_go),
      .i_push_last (!chk_push_go && fe_next),
      .i_push_mark (fe_view.idx),
      .i_push_preg (chk_push_go ? chk_push_preg : fe_view.e.pv0),
      .i_push_eg   (chk_push_go ? chk_push_eg : ld_v0_eg),
      .i_push_tag  (chk_push_go ? chk_push_tag : fe_tag),
      .o_rreq      (unit_rreq[1]),
      .i_rgnt      (unit_rgnt[1]),
      .i_rvalid    (unit_rvalid[1]),
      .i_rdata     (i_rdata[1]),
      .o_valid     (v0_fetch_valid),
      .o_owner     (v0_fetch_owner),
      .o_data      (v0_fetch_data),
      .i_pop       (chk_pop || ld_v0_pop),
      .i_kill      (i_kill),
      .o_empty     (v0_empty),
      .o_last_valid(v0_last_valid),
      .o_last_mark (v0_last_idx)
  );

  // stores enter these queues only after they have responded, so no kill applies
  scp_lsu_fetch_entry u_fetch_data (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (sd_push),
      .o_push_ready(sd_ready),
      .i_push_skip (sd_skip),
      .i_push_owner(1'b0),
      .i_push_last (1'b0),
      .i_push_mark ('0),
      .i_push_preg (sd_preg),
      .i_push_eg   (sd_eg),
      .i_push_tag  (st_view.e.tag),
      .o_rreq      (unit_rreq[2]),
      .i_rgnt      (unit_rgnt[2]),
      .i_rvalid    (unit_rvalid[2]),
      .i_rdata     (i_rdata[2]),
      .o_valid     (sd_valid),
      .o_owner     (sd_owner_unused),
      .o_data      (sd_data),
      .i_pop       (sd_pop),
      .i_kill      ('0),
      .o_empty     (sd_empty),
      .o_last_valid(sd_last_unused),
      .o_last_mark (sd_mark_unused)
  );

  scp_lsu_fetch_entry u_fetch_mask (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (sv_push),
      .o_push_ready(sv_ready),
      .i_push_skip (1'b0),
      .i_push_owner(1'b0),
      .i_push_last (1'b0),
      .i_push_mark ('0),
      .i_push_preg (sv_preg),
      .i_push_eg   (sv_eg),
      .i_push_tag  (st_view.e.tag),
      .o_rreq      (unit_rreq[3]),
      .i_rgnt      (unit_rgnt[3]),
      .i_rvalid    (unit_rvalid[3]),
      .i_rdata     (i_rdata[3]),
      .o_valid     (sv_valid),
      .o_owner     (sv_owner_unused),
      .o_data      (sv_data),
      .i_pop       (sv_pop),
      .i_kill      ('0),
      .o_empty     (sv_empty),
      .o_last_valid(sv_last_unused),
      .o_last_mark (sv_mark_unused)
  );

  // load drain
  logic dr_next;
  logic ld_done_valid;
  tag_t ld_done_tag;
  lsu_idx_t ld_done_idx;
  logic drain_idle;


  scp_lsu_drain #(
      .IDX_W(LSU_IDX_W)
  ) u_drain (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (i_kill),
      .i_fe_valid  (fe_take),
      .i_fe_tag    (fe_view.e.tag),
      .i_fe_pvd_old(fe_pvd_old),

      .i_fe_eew         (fe_view.e.eew),
      .i_fe_vm          (fe_view.e.vm),
      .i_fe_vma         (fe_view.e.vma),
      .i_fe_vta         (fe_view.e.vta || fe_view.e.mask_layout),
      .i_fe_trap        (fe_view.e.trap),
      .i_fe_egs         (fe_view.e.egs),
      .i_fe_new_lo      (fe_view.byte_lo),
      .i_fe_new_hi      (fe_view.byte_hi),
      .o_fe_next        (fe_next),
      .o_old_push       (old_push),
      .o_old_skip       (old_skip),
      .i_old_ready      (old_ready),
      .o_old_preg       (old_preg),
      .o_old_eg         (old_eg),
      .o_v0_push        (ld_v0_push),
      .i_v0_ready       (ld_v0_ready),
      .o_v0_eg          (ld_v0_eg),
      .o_fe_tag         (fe_tag),
      .i_dr_valid       (dr_take),
      .i_dr_idx         (dr_view.idx),
      .i_dr_tag         (dr_view.e.tag),
      .i_dr_pvd         (dr_pvd),
      .i_dr_eew         (dr_view.e.eew),
      .i_dr_vm          (dr_view.e.vm),
      .i_dr_vta         (dr_view.e.vta || dr_view.e.mask_layout),
      .i_dr_vma         (dr_view.e.vma),
      .i_dr_vstart      (dr_view.e.vstart),
      .i_dr_vl          (dr_view.vl),
      .i_dr_cut_valid   (dr_view.e.trap),
      .i_dr_cut         (dr_view.e.cut),
      .i_dr_egs         (dr_view.e.egs),
      .i_dr_off         (dr_view.off),
      .i_dr_beat0       (dr_view.e.base[7:5]),
      .i_dr_empty       (dr_view.e.empty),
      .i_dr_first       (dr_view.pos_first),
      .i_dr_last        (dr_view.pos_last),
      .i_dr_bare        (dr_bare),
      .o_dr_next        (dr_next),
      .i_ahead_valid    (ahead_take),
      .i_ahead_idx      (ahead_view.idx),
      .i_ahead_tag      (ahead_view.e.tag),
      .i_ahead_pvd      (ahead_pvd),
      .i_ahead_eew      (ahead_view.e.eew),
      .i_ahead_vta      (ahead_view.e.vta || ahead_view.e.mask_layout),
      .i_ahead_vma      (ahead_view.e.vma),
      .i_ahead_vl       (ahead_view.vl),
      .i_ahead_egs      (ahead_view.e.egs),
      .i_ahead_off      (ahead_view.off),
      .i_ahead_beat0    (ahead_view.e.base[7:5]),
      .i_ahead_first    (ahead_view.pos_first),
      .i_ahead_last     (ahead_view.pos_last),
      .i_ahead_order    (ahead_order),
      .o_ahead_next     (ahead_next),
      .o_ahead_busy     (ahead_busy),
      .i_old_valid      (old_valid),
      .i_old_data       (old_data),
      .o_old_pop        (old_pop),
      .i_v0_valid       (v0_fetch_valid && !v0_fetch_owner),
      .i_v0_data        (v0_fetch_data),
      .o_v0_pop         (ld_v0_pop),
      .o_rob_en         (rob_en),
      .o_rob_beat       (rob_beat),
      .i_rob_ready      (rob_ready),
      .i_rob_data       (rob_data),
      .o_ahead_rob_en   (ahead_rob_en),
      .o_ahead_rob_sel  (ahead_rob_sel),
      .o_ahead_rob_order(ahead_rob_order),
      .o_ahead_rob_beat (ahead_rob_beat),
      .i_ahead_rob_ready(ahead_rob_ready),
      .o_wreq           (drain_wreq),
      .i_wgnt           (drain_wgnt),
      .o_done_valid     (ld_done_valid),
      .o_done_tag       (ld_done_tag),
      .o_done_idx       (ld_done_idx),
      .o_idle           (drain_idle)
  );

  // store path
  logic st_next;
  logic sd_done;
  tag_t sd_done_tag;
  logic bdone;
  lsu_idx_t bdone_idx;
  logic berr_valid;
  logic [1:0] berr_resp;
  logic [AXI_ADDR_W-1:0] berr_addr;
  logic st_idle;
  lsu_pos_t st_rd_first;
  lsu_pos_t st_rd_last;


  assign st_rd_first = lsu_pos_t'(st_view.byte_lo >> 5);
  assign st_rd_last  = lsu_pos_t'((st_view.byte_hi - 1'b1) >> 5);

  scp_lsu_st #(
      .IDX_W(LSU_IDX_W)
  ) u_st (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (st_take),
      .i_idx        (st_view.idx),
      .i_tag        (st_view.e.tag),
      .i_pvs3       (st_pvd_old),
      .i_pv0        (st_view.e.pv0),
      .i_eew        (st_view.e.eew),
      .i_vm         (st_view.e.vm),
      .i_vstart     (st_view.e.vstart),
      .i_evl        (st_view.e.evl),
      .i_cut_valid  (st_view.e.fault),
      .i_cut        (st_view.e.cut),
      .i_egs        (st_view.e.egs),
      .i_off        (st_view.off),
      .i_empty      (st_view.e.empty),
      .i_first      (st_view.pos_first),
      .i_last       (st_view.pos_last),
      .i_rd_first   (st_rd_first),
      .i_rd_last    (st_rd_last),
      .i_beat_first (st_view.beat_first),
      .i_beat_last  (st_view.beat_last),
      .o_next       (st_next),
      .o_data_push  (sd_push),
      .o_data_skip  (sd_skip),
      .i_data_ready (sd_ready),
      .o_data_preg  (sd_preg),
      .o_data_eg    (sd_eg),
      .o_v0_push    (sv_push),
      .i_v0_ready   (sv_ready),
      .o_v0_preg    (sv_preg),
      .o_v0_eg      (sv_eg),
      .i_data_valid (sd_valid),
      .i_data       (sd_data),
      .o_data_pop   (sd_pop),
      .i_v0_valid   (sv_valid),
      .i_v0         (sv_data),
      .o_v0_pop     (sv_pop),
      .o_rd_done    (sd_done),
      .o_rd_done_tag(sd_done_tag),
      .o_bdone      (bdone),
      .o_bdone_idx  (bdone_idx),
      .o_berr_valid (berr_valid),
      .o_berr_resp  (berr_resp),
      .o_berr_addr  (berr_addr),
      .o_idle       (st_idle),
      .o_axi_awvalid(st_awvalid),
      .i_axi_awready(st_awready),
      .o_axi_awid   (st_awid),
      .o_axi_awaddr (st_awaddr),
      .o_axi_awlen  (st_awlen),
      .o_axi_awsize (st_awsize),
      .o_axi_awburst(st_awburst),
      .o_axi_wvalid (st_wvalid),
      .i_axi_wready (st_wready),
      .o_axi_wdata  (st_wdata),
      .o_axi_wstrb  (st_wstrb),
      .o_axi_wlast  (st_wlast),
      .i_axi_bvalid (st_bvalid),
      .o_axi_bready (st_bready),
      .i_axi_bid    (b_id),
      .i_axi_bresp  (b_resp)
  );

  // element engine
  logic el_busy;
  logic el_own_old;
  logic el_own_st;
  logic el_port_old;
  logic el_port_data;
  logic rd_own_old;
  logic el_chk_valid;
  logic el_chk_ready;
  logic el_chk_fault;
  logic el_chk_trap;
  logic [CAUSE_W-1:0] el_chk_cause;
  vlen_t el_chk_elem;
  logic [XLEN-1:0] el_chk_data;
  logic el_go;
  logic el_rd_done;
  logic el_issued;
  logic el_bdone;
  logic el_ld_done;
  vrf_rreq_t el_old_rreq;
  vrf_rreq_t el_a_rreq;
  vrf_rreq_t el_b_rreq;
  vrf_wr_t el_wreq;
  logic el_arvalid;
  logic [AXI_ID_W-1:0] el_arid;
  logic [AXI_ADDR_W-1:0] el_araddr;
  logic [2:0] el_arsize;
  logic el_rready;
  logic el_awvalid;
  logic [AXI_ADDR_W-1:0] el_awaddr;
  logic [2:0] el_awsize;
  logic el_wvalid;
  logic [AXI_DATA_W-1:0] el_wdata;
  logic [AXI_STRB_W-1:0] el_wstrb;
  logic el_bready;
  logic el_arready;
  logic el_rvalid;
  logic el_awready;
  logic el_wready;
  logic el_bvalid;
  logic el_rerr_valid;
  logic [1:0] el_rerr_resp;
  logic [AXI_ADDR_W-1:0] el_rerr_addr;
  logic el_berr_valid;
  logic [1:0] el_berr_resp;
  logic [AXI_ADDR_W-1:0] el_berr_addr;

  assign el_chk_ready = !st_valid;

  scp_lsu_elem u_elem (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_kill       (i_kill),
      .i_start      (el_start),
      .i_tag        (el_entry.tag),
      .i_store      (el_entry.store),
      .i_ff         (el_entry.ff),
      .i_indexed    (el_entry.indexed),
      .i_defer      (el_entry.defer),
      .i_kept       (el_entry.kept),
      .i_dshift     (el_entry.wshift),
      .i_ishift     (el_entry.ishift),
      .i_nf         (el_entry.nf),
      .i_rlog       (el_entry.rlog),
      .i_base       (el_entry.base),
      .i_stride     (el_entry.stride),
      .i_vstart     (el_entry.vstart),
      .i_evl        (el_entry.evl),
      .i_vm         (el_entry.vm),
      .i_vta        (el_entry.vta),
      .i_vma        (el_entry.vma),
      .i_pvd        (el_regs.pvd),
      .i_pvd_old    (el_regs.pvd_old),
      .i_pvs2       (el_regs.pvs2),
      .i_pv0        (el_entry.pv0),
      .i_commit_ok  (!tag_older(i_cmt_tag, el_entry.tag)),
      .i_regions    (i_regions),
      .o_busy       (el_busy),
      .o_port_old   (el_port_old),
      .o_port_data  (el_port_data),
      .o_chk_valid  (el_chk_valid),
      .i_chk_ready  (el_chk_ready),
      .o_chk_fault  (el_chk_fault),
      .o_chk_trap   (el_chk_trap),
      .o_chk_cause  (el_chk_cause),
      .o_chk_elem   (el_chk_elem),
      .o_chk_data   (el_chk_data),
      .o_go         (el_go),
      .o_rd_done    (el_rd_done),
      .o_issued     (el_issued),
      .o_bdone      (el_bdone),
      .o_ld_done    (el_ld_done),
      .o_old_rreq   (el_old_rreq),
      .i_old_rgnt   (rd_own_old && i_rgnt[0]),
      .i_old_rvalid (rd_own_old && i_rvalid[0]),
      .i_old_rdata  (i_rdata[0]),
      .o_a_rreq     (el_a_rreq),
      .i_a_rgnt     (el_port_data && i_rgnt[2]),
      .i_a_rvalid   (el_port_data && i_rvalid[2]),
      .i_a_rdata    (i_rdata[2]),
      .o_b_rreq     (el_b_rreq),
      .i_b_rgnt     (el_port_data && i_rgnt[3]),
      .i_b_rvalid   (el_port_data && i_rvalid[3]),
      .i_b_rdata    (i_rdata[3]),
      .o_wreq       (el_wreq),
      .i_wgnt       (el_own_old && unit_wgnt),
      .o_axi_arvalid(el_arvalid),
      .i_axi_arready(el_arready),
      .o_axi_arid   (el_arid),
      .o_axi_araddr (el_araddr),
      .o_axi_arsize (el_arsize),
      .i_axi_rvalid (el_rvalid),
      .o_axi_rready (el_rready),
      .i_axi_rid    (r_id),
      .i_axi_rdata  (r_beat),
      .i_axi_rresp  (r_resp),
      .o_axi_awvalid(el_awvalid),
      .i_axi_awready(el_awready),
      .o_axi_awaddr (el_awaddr),
      .o_axi_awsize (el_awsize),
      .o_axi_wvalid (el_wvalid),
      .i_axi_wready (el_wready),
      .o_axi_wdata  (el_wdata),
      .o_axi_wstrb  (el_wstrb),
      .i_axi_bvalid (el_bvalid),
      .o_axi_bready (el_bready),
      .i_axi_bresp  (b_resp),
      .o_rerr_valid (el_rerr_valid),
      .o_rerr_resp  (el_rerr_resp),
      .o_rerr_addr  (el_rerr_addr),
      .o_berr_valid (el_berr_valid),
      .o_berr_resp  (el_berr_resp),
      .o_berr_addr  (el_berr_addr)
  );

  // the wide write and AXI selects take the store flag from the entry copy, which holds the same
  // value, so that the flag of the read-port select drives only a few gates
  assign el_own_old = (el_busy || el_start) && !el_entry.store;
  assign el_own_st  = (el_busy || el_start) && el_entry.store;

  // the read ports are switched by the engine's port flops, set a cycle ahead, and not by its state,
  // because the select is on the path through register-file arbitration into the other units
  assign rd_own_old = el_port_old || (el_start && !el_store);

  // ports: the engine takes the old-value, data and store mask ports while it runs
  always_comb begin
    o_rreq = unit_rreq;
    unit_rgnt = i_rgnt;
    unit_rvalid = i_rvalid;
    if (rd_own_old) begin
      o_rreq[0] = el_old_rreq;
      unit_rgnt[0] = 1'b0;
      unit_rvalid[0] = 1'b0;
    end
    if (el_port_data) begin
      o_rreq[2] = el_a_rreq;
      o_rreq[3] = el_b_rreq;
      unit_rgnt[3:2] = '0;
      unit_rvalid[3:2] = '0;
    end
  end

  // register-file writes leave from a register
  assign unit_wreq  = el_own_old ? el_wreq : drain_wreq;
  assign drain_wgnt = !el_own_old && unit_wgnt;

  scp_lsu_wbuf u_wbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (i_kill),
      .i_wreq      (unit_wreq),
      .o_wgnt      (unit_wgnt),
      .o_wreq      (o_wreq),
      .i_wgnt      (i_wgnt),
      .o_out_valid (wb_out_valid),
      .o_out_tag   (wb_out_tag),
      .o_skid_valid(wb_skid_valid),
      .o_skid_tag  (wb_skid_tag)
  );

  // axi channels
  scp_lsu_port u_port (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_el_own_old (el_own_old),
      .i_el_own_st  (el_own_st),
      .i_rob_arvalid(rob_arvalid),
      .o_rob_arready(rob_arready),
      .i_rob_arid   (rob_arid),
      .i_rob_araddr (rob_araddr),
      .i_rob_arlen  (rob_arlen),
      .i_rob_arsize (rob_arsize),
      .i_rob_arburst(rob_arburst),
      .o_rob_rvalid (rob_rvalid),
      .i_rob_rready (rob_rready),
      .i_el_arvalid (el_arvalid),
      .o_el_arready (el_arready),
      .i_el_arid    (el_arid),
      .i_el_araddr  (el_araddr),
      .i_el_arsize  (el_arsize),
      .o_el_rvalid  (el_rvalid),
      .i_el_rready  (el_rready),
      .o_r_id       (r_id),
      .o_r_data     (r_beat),
      .o_r_resp     (r_resp),
      .o_r_last     (r_last),
      .i_st_awvalid (st_awvalid),
      .o_st_awready (st_awready),
      .i_st_awid    (st_awid),
      .i_st_awaddr  (st_awaddr),
      .i_st_awlen   (st_awlen),
      .i_st_awsize  (st_awsize),
      .i_st_awburst (st_awburst),
      .i_st_wvalid  (st_wvalid),
      .o_st_wready  (st_wready),
      .i_st_wdata   (st_wdata),
      .i_st_wstrb   (st_wstrb),
      .i_st_wlast   (st_wlast),
      .o_st_bvalid  (st_bvalid),
      .i_st_bready  (st_bready),
      .i_el_awvalid (el_awvalid),
      .o_el_awready (el_awready),
      .i_el_awaddr  (el_awaddr),
      .i_el_awsize  (el_awsize),
      .i_el_wvalid  (el_wvalid),
      .o_el_wready  (el_wready),
      .i_el_wdata   (el_wdata),
      .i_el_wstrb   (el_wstrb),
      .o_el_bvalid  (el_bvalid),
      .i_el_bready  (el_bready),
      .o_b_id       (b_id),
      .o_b_resp     (b_resp),
      .o_busy       (port_busy),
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

  // instruction table
  scp_lsu_table u_table (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_disp_valid   (i_disp_valid),
      .o_disp_ready   (o_disp_ready),
      .i_disp_uop     (i_disp_uop),
      .i_kill         (i_kill),
      .i_cmt_tag      (i_cmt_tag),
      .o_chk_valid    (chk_valid),
      .o_chk_idx      (chk_idx),
      .o_chk_entry    (chk_entry),
      .o_chk_pvs2     (chk_pvs2),
      .i_chk_advance  (chk_advance),
      .i_res_valid    (res_valid),
      .i_res_idx      (res_idx),
      .i_res_fault    (res_fault),
      .i_res_trap     (res_trap),
      .i_res_cut      (res_cut),
      .i_res_last     (res_last),
      .i_res_empty    (res_empty),
      .i_res_defer    (res_defer),
      .i_res_kept     (res_kept),
      .o_res_early    (res_early),
      .o_ar_view      (ar_view),
      .o_ar_take      (ar_take),
      .i_ar_next      (ar_next),
      .i_ar_start     (ar_start),
      .i_ar_order     (ar_order),
      .o_fe_view      (fe_view),
      .o_fe_pvd_old   (fe_pvd_old),
      .o_fe_take      (fe_take),
      .i_fe_next      (fe_next),
      .o_dr_view      (dr_view),
      .o_dr_pvd       (dr_pvd),
      .o_dr_take      (dr_take),
      .o_dr_bare      (dr_bare),
      .i_dr_next      (dr_next),
      .o_ahead_view   (ahead_view),
      .o_ahead_pvd    (ahead_pvd),
      .o_ahead_order  (ahead_order),
      .o_ahead_take   (ahead_take),
      .i_ahead_next   (ahead_next),
      .i_ahead_busy   (ahead_busy),
      .i_ld_done_valid(ld_done_valid),
      .i_ld_done_idx  (ld_done_idx),
      .o_st_view      (st_view),
      .o_st_pvd_old   (st_pvd_old),
      .o_st_take      (st_take),
      .i_st_next      (st_next),
      .i_bdone        (bdone),
      .i_bdone_idx    (bdone_idx),
      .i_el_free      (!el_busy && sd_empty && sv_empty),
      .i_ld_idle      (rob_idle && drain_idle && old_empty),
      .i_st_idle      (st_idle),
      .o_head_idx     (head_idx),
      .o_head_tag     (head_tag),
      .o_el_start_r   (el_start),
      .o_el_store_r   (el_store),
      .o_el_entry_r   (el_entry),
      .o_el_regs_r    (el_regs),
      .i_el_chk_take  (el_chk_valid && el_chk_ready),
      .i_el_chk_fault (el_chk_fault),
      .i_el_chk_trap  (el_chk_trap),
      .i_el_chk_elem  (el_chk_elem),
      .i_el_go        (el_go),
      .i_el_issued    (el_issued),
      .i_el_bdone     (el_bdone),
      .i_el_ld_done   (el_ld_done),
      .i_rdone_sent   (rdone_sent),
      .i_done_sent    (done_sent),
      .o_live         (entry_live),
      .o_killed       (entry_killed),
      .o_checked      (entry_checked),
      .o_ld_done      (entry_ld_done),
      .o_store        (entry_store),
      .o_vm           (entry_vm),
      .o_tags         (entry_tags),
      .o_empty        (table_empty),
      .o_disp_take    (disp_take),
      .o_disp_idx     (disp_idx)
  );

  // reports
  logic report_busy;

  scp_lsu_report u_report (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_live          (entry_live),
      .i_killed        (entry_killed),
      .i_checked       (entry_checked),
      .i_ld_done       (entry_ld_done),
      .i_store         (entry_store),
      .i_vm            (entry_vm),
      .i_tags          (entry_tags),
      .i_head_idx      (head_idx),
      .i_head_tag      (head_tag),
      .i_disp_take     (disp_take),
      .i_disp_idx      (disp_idx),
      .i_res_valid     (res_valid),
      .i_res_idx       (res_idx),
      .i_res_early     (res_early),
      .i_res_defer     (res_defer),
      .i_old_last_valid(old_last_valid),
      .i_old_last_idx  (old_last_idx),
      .i_old_skip_last (old_push && old_skip && fe_next),
      .i_fe_idx        (fe_view.idx),
      .i_v0_last_valid (v0_last_valid),
      .i_v0_last_idx   (v0_last_idx),
      .i_sd_done       (sd_done),
      .i_st_idx        (st_view.idx),
      .i_el_rd_done    (el_rd_done),
      .i_el_store      (el_store),
      .i_wb_out_valid  (wb_out_valid),
      .i_wb_out_tag    (wb_out_tag),
      .i_wb_skid_valid (wb_skid_valid),
      .i_wb_skid_tag   (wb_skid_tag),
      .i_st_valid      (st_valid),
      .i_st_tag        (st_tag),
      .i_st_trap       (st_trap),
      .i_st_cause      (st_cause),
      .i_st_elem       (st_elem),
      .i_st_data       (st_data),
      .i_st_vl_valid   (st_vl_valid),
      .i_st_vl         (st_vl),
      .i_el_chk_valid  (el_chk_valid),
      .i_el_chk_fault  (el_chk_fault),
      .i_el_chk_trap   (el_chk_trap),
      .i_el_chk_cause  (el_chk_cause),
      .i_el_chk_elem   (el_chk_elem),
      .i_el_chk_data   (el_chk_data),
      .i_rerr_valid    (rerr_valid),
      .i_rerr_resp     (rerr_resp),
      .i_rerr_addr     (rerr_addr),
      .i_berr_valid    (berr_valid),
      .i_berr_resp     (berr_resp),
      .i_berr_addr     (berr_addr),
      .i_el_rerr_valid (el_rerr_valid),
      .i_el_rerr_resp  (el_rerr_resp),
      .i_el_rerr_addr  (el_rerr_addr),
      .i_el_berr_valid (el_berr_valid),
      .i_el_berr_resp  (el_berr_resp),
      .i_el_berr_addr  (el_berr_addr),
      .o_rdone_sent    (rdone_sent),
      .o_done_sent     (done_sent),
      .o_busy          (report_busy),
      .o_rpt           (o_rpt),
      .o_buserr        (o_buserr)
  );

  // idle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b1;
    end else begin
      o_idle <= table_empty && !disp_take && rob_idle && st_idle && drain_idle && chk_idle &&
          old_empty && v0_empty && sd_empty && sv_empty && !report_busy && !el_busy &&
          !wb_out_valid && !port_busy;
    end
  end

`ifndef SYNTHESIS
  logic owners_unused;
  assign owners_unused = old_owner_unused ^ sd_owner_unused ^ sv_owner_unused ^ sd_last_unused ^
      sv_last_unused ^ (|sd_mark_unused) ^ (|sv_mark_unused) ^ (|ld_done_tag) ^ (|sd_done_tag);

  read_owner_old :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_own_old == el_own_old);

  read_owner_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) el_port_data == el_busy);

  store_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> !table_empty);

`endif

endmodule
