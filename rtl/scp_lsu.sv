module scp_lsu
  import scp_pkg::*;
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

  localparam int unsigned DEPTH = 16;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = IDX_W + 1;
  localparam int unsigned BYTE_W = VL_W + 2;
  localparam int unsigned POS_W = GEG_W + 1;
  localparam int unsigned GRAN_W = AXI_ADDR_W - 5;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [POS_W-1:0] pos_t;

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
    pos_t                  egs;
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
    logic [2:0]            nf;
    logic [1:0]            rlog;
    logic [1:0]            ishift;
    logic [AXI_ADDR_W-1:0] stride;
  } entry_t;

  // register numbers, in an array of their own so that each table array stays within the
  // 4,096-bit limit on inferred memories
  typedef struct packed {
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd_old;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs2;
  } regs_t;

  // derived fields seen by one pipeline
  typedef struct packed {
    logic              present;
    idx_t              idx;
    entry_t            e;
    logic              checked;
    logic [4:0]        off;
    logic [GRAN_W-1:0] beat_first;
    logic [GRAN_W-1:0] beat_last;
    pos_t              pos_first;
    pos_t              pos_last;
    logic [BYTE_W-1:0] byte_lo;
    logic [BYTE_W-1:0] byte_hi;
    vlen_t             vl;
  } view_t;

  entry_t             entry_r      [DEPTH];
  regs_t              regs_r       [DEPTH];
  logic   [DEPTH-1:0] checked_r;
  logic   [DEPTH-1:0] ld_done_r;
  logic   [DEPTH-1:0] st_done_r;
  logic   [DEPTH-1:0] b_done_r;
  logic   [DEPTH-1:0] st_go_r;
  logic   [DEPTH-1:0] responded_r;
  logic   [DEPTH-1:0] rdone_sent_r;
  logic   [DEPTH-1:0] done_sent_r;

  ptr_t               head_r;
  ptr_t               tail_r;
  ptr_t               chk_r;
  ptr_t               ar_r;
  ptr_t               fe_r;
  ptr_t               dr_r;
  ptr_t               st_r;
  ptr_t               count;
  ptr_t               keep;
  logic   [DEPTH-1:0] entry_live;
  logic   [DEPTH-1:0] entry_killed;
  ptr_t               entry_rel    [DEPTH];

  function automatic view_t view_of(ptr_t ptr, ptr_t tail, entry_t e, logic checked);
    view_t v;
    v.present = ptr != tail;
    v.idx = idx_t'(ptr);
    v.e = e;
    v.checked = checked;
    v.off = e.base[4:0];
    v.beat_first = e.lo[AXI_ADDR_W-1:5];
    v.beat_last = e.last[AXI_ADDR_W-1:5];
    v.pos_first = pos_t'(e.lo[AXI_ADDR_W-1:5] - e.base[AXI_ADDR_W-1:5]);
    v.pos_last = pos_t'(e.last[AXI_ADDR_W-1:5] - e.base[AXI_ADDR_W-1:5]);
    v.byte_lo = BYTE_W'(e.vstart) << e.wshift;
    v.byte_hi = BYTE_W'(e.cut) << e.wshift;
    v.vl = (e.fault && !e.trap) ? e.cut : e.evl;
    return v;
  endfunction

  // each pipeline reads only its own fields of a view
  /* verilator lint_off UNUSEDSIGNAL */
  view_t chk_view;
  view_t ar_view;
  view_t fe_view;
  view_t dr_view;
  view_t st_view;
  /* verilator lint_on UNUSEDSIGNAL */

  assign chk_view = view_of(chk_r, tail_r, entry_r[idx_t'(chk_r)], checked_r[idx_t'(chk_r)]);
  assign ar_view = view_of(ar_r, tail_r, entry_r[idx_t'(ar_r)], checked_r[idx_t'(ar_r)]);
  assign fe_view = view_of(fe_r, tail_r, entry_r[idx_t'(fe_r)], checked_r[idx_t'(fe_r)]);
  assign dr_view = view_of(dr_r, tail_r, entry_r[idx_t'(dr_r)], checked_r[idx_t'(dr_r)]);
  assign st_view = view_of(st_r, tail_r, entry_r[idx_t'(st_r)], checked_r[idx_t'(st_r)]);

  assign count = tail_r - head_r;

  // entry ages
  function automatic logic ranges_meet(logic [AXI_ADDR_W-1:0] a_lo, logic [AXI_ADDR_W-1:0] a_last,
                                       logic a_wrap, logic [AXI_ADDR_W-1:0] b_lo,
                                       logic [AXI_ADDR_W-1:0] b_last, logic b_wrap);
    return a_wrap || b_wrap || (a_lo <= b_last && b_lo <= a_last);
  endfunction

  always_comb begin
    keep = '0;
    for (int j = 0; j < DEPTH; j++) begin
      entry_rel[j] = ptr_t'(idx_t'(idx_t'(j) - idx_t'(head_r)));
      entry_live[j] = entry_rel[j] < count;
      // Compare tags only while the entry has not responded. A responded load can wait here
      // behind an older store's B long after its window entry retired and its tag was reused.
      entry_killed[j] = entry_live[j] && !responded_r[j] && !st_go_r[j] && i_kill.valid &&
          tag_older(i_kill.tag, entry_r[j].tag);
      if (entry_live[j] && !entry_killed[j]) begin
        keep = keep + 1'b1;
      end
    end
  end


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

  // ordering against older accesses
  logic ar_blocked;
  logic st_blocked;
  logic st_commit_ok;
  logic [DEPTH-1:0] before_ar;
  logic [DEPTH-1:0] before_st;
  logic [DEPTH-1:0] meets_ar;
  logic [DEPTH-1:0] meets_st;
  logic [DEPTH-1:0] store_open;
  logic [DEPTH-1:0] load_open;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      before_ar[j] = entry_live[j] && entry_rel[j] < ar_r - head_r;
      before_st[j] = entry_live[j] && entry_rel[j] < st_r - head_r;
      meets_ar[j] = ranges_meet(
        entry_r[j].lo,
        entry_r[j].last,
        entry_r[j].wrap || entry_r[j].elem,
        ar_view.e.lo,
        ar_view.e.last,
        ar_view.e.wrap || ar_view.e.elem
      );
      meets_st[j] = ranges_meet(
        entry_r[j].lo,
        entry_r[j].last,
        entry_r[j].wrap || entry_r[j].elem,
        st_view.e.lo,
        st_view.e.last,
        st_view.e.wrap || st_view.e.elem
      );
      store_open[j] = entry_r[j].store && !b_done_r[j] && !entry_r[j].empty;
      load_open[j] = !entry_r[j].store && !ld_done_r[j] && !entry_r[j].empty;
    end
  end

  assign ar_blocked   = |(before_ar & store_open & meets_ar);
  assign st_blocked   = |(before_st & load_open & meets_st);

  assign st_commit_ok = !tag_older(i_cmt_tag, st_view.e.tag);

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
  idx_t res_idx;
  logic res_fault;
  logic res_trap;
  vlen_t res_cut;
  logic [AXI_ADDR_W-1:0] res_last;
  logic res_empty;
  logic res_defer;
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
      .IDX_W(IDX_W)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (chk_view.present),
      .i_idx        (chk_view.idx),
      .i_tag        (chk_view.e.tag),
      .i_store      (chk_view.e.store),
      .i_ff         (chk_view.e.ff),
      .i_wshift     (chk_view.e.wshift),
      .i_base       (chk_view.e.base),
      .i_vstart     (chk_view.e.vstart),
      .i_evl        (chk_view.e.evl),
      .i_vm         (chk_view.e.vm),
      .i_pv0        (chk_view.e.pv0),
      .i_lo         (chk_view.e.lo),
      .i_last       (chk_view.e.last),
      .i_lo_wrap    (chk_view.e.lo_wrap),
      .i_wrap       (chk_view.e.wrap),
      .i_aligned    (chk_view.e.aligned),
      .i_elem       (chk_view.e.elem),
      .i_indexed    (chk_view.e.indexed),
      .i_stride     (chk_view.e.stride),
      .i_seg_bytes  (({3'b000, chk_view.e.nf} + 6'd1) << chk_view.e.wshift),
      .i_ishift     (chk_view.e.ishift),
      .i_pvs2       (regs_r[chk_view.idx].pvs2),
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
  logic ar_take;
  logic ar_next;
  logic rob_en;
  logic [2:0] rob_beat;
  logic rob_ready;
  eg_data_t rob_data;
  logic rerr_valid;
  logic [1:0] rerr_resp;
  logic [AXI_ADDR_W-1:0] rerr_addr;
  logic rob_idle;

  assign ar_take = ar_view.present && ar_view.checked && !ar_view.e.store && !ar_view.e.empty &&
      !ar_view.e.elem && !ar_blocked;

  scp_lsu_rob u_rob (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ar_valid   (ar_take),
      .i_ar_tag     (ar_view.e.tag),
      .i_ar_first   (ar_view.beat_first),
      .i_ar_last    (ar_view.beat_last),
      .o_ar_next    (ar_next),
      .o_axi_arvalid(rob_arvalid),
      .i_axi_arready(rob_arready),
      .o_axi_arid   (rob_arid),
      .o_axi_araddr (rob_araddr),
      .o_axi_arlen  (rob_arlen),
      .o_axi_arsize (rob_arsize),
      .o_axi_arburst(rob_arburst),
      .i_axi_rvalid (rob_rvalid),
      .o_axi_rready (rob_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_rd_en      (rob_en),
      .i_rd_beat    (rob_beat),
      .o_rd_ready   (rob_ready),
      .o_rd_data    (rob_data),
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
  idx_t old_last_idx;
  logic v0_last_valid;
  idx_t v0_last_idx;
  logic sd_last_unused;
  idx_t sd_mark_unused;
  logic sv_last_unused;
  idx_t sv_mark_unused;

  scp_lsu_fetch #(
      .MARK_W(IDX_W)
  ) u_fetch_old (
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

  scp_lsu_fetch #(
      .MARK_W(IDX_W)
  ) u_fetch_v0 (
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
  scp_lsu_fetch #(
      .MARK_W(IDX_W)
  ) u_fetch_data (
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

  scp_lsu_fetch #(
      .MARK_W(IDX_W)
  ) u_fetch_mask (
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
  logic fe_take;
  logic dr_take;
  logic dr_next;
  logic ld_done_valid;
  tag_t ld_done_tag;
  idx_t ld_done_idx;
  logic drain_idle;

  assign fe_take = fe_view.present && fe_view.checked && !fe_view.e.store && !fe_view.e.elem;
  assign dr_take = dr_view.present && dr_view.checked && !dr_view.e.store && !dr_view.e.elem;

  scp_lsu_drain #(
      .IDX_W(IDX_W)
  ) u_drain (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (i_kill),
      .i_fe_valid  (fe_take),
      .i_fe_tag    (fe_view.e.tag),
      .i_fe_pvd_old(regs_r[fe_view.idx].pvd_old),

      .i_fe_eew      (fe_view.e.eew),
      .i_fe_vm       (fe_view.e.vm),
      .i_fe_vma      (fe_view.e.vma),
      .i_fe_vta      (fe_view.e.vta || fe_view.e.mask_layout),
      .i_fe_trap     (fe_view.e.trap),
      .i_fe_egs      (fe_view.e.egs),
      .i_fe_new_lo   (fe_view.byte_lo),
      .i_fe_new_hi   (fe_view.byte_hi),
      .o_fe_next     (fe_next),
      .o_old_push    (old_push),
      .o_old_skip    (old_skip),
      .i_old_ready   (old_ready),
      .o_old_preg    (old_preg),
      .o_old_eg      (old_eg),
      .o_v0_push     (ld_v0_push),
      .i_v0_ready    (ld_v0_ready),
      .o_v0_eg       (ld_v0_eg),
      .o_fe_tag      (fe_tag),
      .i_dr_valid    (dr_take),
      .i_dr_idx      (dr_view.idx),
      .i_dr_tag      (dr_view.e.tag),
      .i_dr_pvd      (regs_r[dr_view.idx].pvd),
      .i_dr_eew      (dr_view.e.eew),
      .i_dr_vm       (dr_view.e.vm),
      .i_dr_vta      (dr_view.e.vta || dr_view.e.mask_layout),
      .i_dr_vma      (dr_view.e.vma),
      .i_dr_vstart   (dr_view.e.vstart),
      .i_dr_vl       (dr_view.vl),
      .i_dr_cut_valid(dr_view.e.trap),
      .i_dr_cut      (dr_view.e.cut),
      .i_dr_egs      (dr_view.e.egs),
      .i_dr_off      (dr_view.off),
      .i_dr_beat0    (dr_view.e.base[7:5]),
      .i_dr_empty    (dr_view.e.empty),
      .i_dr_first    (dr_view.pos_first),
      .i_dr_last     (dr_view.pos_last),
      .o_dr_next     (dr_next),
      .i_old_valid   (old_valid),
      .i_old_data    (old_data),
      .o_old_pop     (old_pop),
      .i_v0_valid    (v0_fetch_valid && !v0_fetch_owner),
      .i_v0_data     (v0_fetch_data),
      .o_v0_pop      (ld_v0_pop),
      .o_rob_en      (rob_en),
      .o_rob_beat    (rob_beat),
      .i_rob_ready   (rob_ready),
      .i_rob_data    (rob_data),
      .o_wreq        (drain_wreq),
      .i_wgnt        (drain_wgnt),
      .o_done_valid  (ld_done_valid),
      .o_done_tag    (ld_done_tag),
      .o_done_idx    (ld_done_idx),
      .o_idle        (drain_idle)
  );

  // store path
  logic st_take;
  logic st_kill_now;
  logic st_next;
  logic sd_done;
  tag_t sd_done_tag;
  logic bdone;
  idx_t bdone_idx;
  logic berr_valid;
  logic [1:0] berr_resp;
  logic [AXI_ADDR_W-1:0] berr_addr;
  logic st_idle;
  pos_t st_rd_first;
  pos_t st_rd_last;


  // a store killed in the cycle it would start never starts
  assign st_kill_now = i_kill.valid && tag_older(i_kill.tag, st_view.e.tag);
  assign st_take = st_view.present && st_view.checked && st_view.e.store && !st_view.e.elem &&
      (st_go_r[st_view.idx] || (st_commit_ok && !st_blocked && !st_kill_now));

  assign st_rd_first = pos_t'(st_view.byte_lo >> 5);
  assign st_rd_last = pos_t'((st_view.byte_hi - 1'b1) >> 5);

  scp_lsu_st #(
      .IDX_W(IDX_W)
  ) u_st (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (st_take),
      .i_idx        (st_view.idx),
      .i_tag        (st_view.e.tag),
      .i_pvs3       (regs_r[st_view.idx].pvd_old),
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
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp)
  );

  // element engine, run on the entry at the head once everything older has finished
  idx_t head_idx;
  entry_t head_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t el_entry_r;
  /* verilator lint_on UNUSEDSIGNAL */
  regs_t el_regs_r;
  logic el_start;
  logic el_start_r;
  logic head_kill;
  logic el_busy;
  logic el_own_old;
  logic el_own_st;
  logic el_store_r;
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
  logic [DEPTH-1:0] el_started_r;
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
  logic el_rerr_valid;
  logic [1:0] el_rerr_resp;
  logic [AXI_ADDR_W-1:0] el_rerr_addr;
  logic el_berr_valid;
  logic [1:0] el_berr_resp;
  logic [AXI_ADDR_W-1:0] el_berr_addr;

  assign head_idx = idx_t'(head_r);
  assign head_entry = entry_r[head_idx];
  assign el_start = count != '0 && head_entry.elem && checked_r[head_idx] &&
      !entry_killed[head_idx] && !el_started_r[head_idx] && !el_busy && !el_start_r && sd_empty &&
      sv_empty &&
      (head_entry.store ? st_idle : (rob_idle && drain_idle && old_empty));
  assign el_chk_ready = !st_valid;

  scp_lsu_elem u_elem (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_kill       (i_kill),
      .i_start      (el_start_r),
      .i_tag        (el_entry_r.tag),
      .i_store      (el_entry_r.store),
      .i_ff         (el_entry_r.ff),
      .i_indexed    (el_entry_r.indexed),
      .i_defer      (el_entry_r.defer),
      .i_dshift     (el_entry_r.wshift),
      .i_ishift     (el_entry_r.ishift),
      .i_nf         (el_entry_r.nf),
      .i_rlog       (el_entry_r.rlog),
      .i_base       (el_entry_r.base),
      .i_stride     (el_entry_r.stride),
      .i_vstart     (el_entry_r.vstart),
      .i_evl        (el_entry_r.evl),
      .i_vm         (el_entry_r.vm),
      .i_vta        (el_entry_r.vta),
      .i_vma        (el_entry_r.vma),
      .i_pvd        (el_regs_r.pvd),
      .i_pvd_old    (el_regs_r.pvd_old),
      .i_pvs2       (el_regs_r.pvs2),
      .i_pv0        (el_entry_r.pv0),
      .i_commit_ok  (!tag_older(i_cmt_tag, el_entry_r.tag)),
      .i_regions    (i_regions),
      .o_busy       (el_busy),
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
      .i_old_rgnt   (el_own_old && i_rgnt[0]),
      .i_old_rvalid (el_own_old && i_rvalid[0]),
      .i_old_rdata  (i_rdata[0]),
      .o_a_rreq     (el_a_rreq),
      .i_a_rgnt     (el_busy && i_rgnt[2]),
      .i_a_rvalid   (el_busy && i_rvalid[2]),
      .i_a_rdata    (i_rdata[2]),
      .o_b_rreq     (el_b_rreq),
      .i_b_rgnt     (el_busy && i_rgnt[3]),
      .i_b_rvalid   (el_busy && i_rvalid[3]),
      .i_b_rdata    (i_rdata[3]),
      .o_wreq       (el_wreq),
      .i_wgnt       (el_own_old && i_wgnt),
      .o_axi_arvalid(el_arvalid),
      .i_axi_arready(el_own_old && i_axi_arready),
      .o_axi_arid   (el_arid),
      .o_axi_araddr (el_araddr),
      .o_axi_arsize (el_arsize),
      .i_axi_rvalid (i_axi_rvalid && el_own_old),
      .o_axi_rready (el_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .o_axi_awvalid(el_awvalid),
      .i_axi_awready(el_own_st && i_axi_awready),
      .o_axi_awaddr (el_awaddr),
      .o_axi_awsize (el_awsize),
      .o_axi_wvalid (el_wvalid),
      .i_axi_wready (el_own_st && i_axi_wready),
      .o_axi_wdata  (el_wdata),
      .o_axi_wstrb  (el_wstrb),
      .i_axi_bvalid (i_axi_bvalid && el_own_st),
      .o_axi_bready (el_bready),
      .i_axi_bresp  (i_axi_bresp),
      .o_rerr_valid (el_rerr_valid),
      .o_rerr_resp  (el_rerr_resp),
      .o_rerr_addr  (el_rerr_addr),
      .o_berr_valid (el_berr_valid),
      .o_berr_resp  (el_berr_resp),
      .o_berr_addr  (el_berr_addr)
  );

  // The engine takes its access from a register one cycle after the start, to keep the table
  // read off its walk and address paths.
  assign head_kill = i_kill.valid && tag_older(i_kill.tag, head_entry.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      el_store_r <= 1'b0;
      el_start_r <= 1'b0;
    end else begin
      el_start_r <= el_start && !head_kill;
      if (el_start) begin
        el_store_r <= head_entry.store;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (el_start) begin
      el_entry_r <= head_entry;
      el_regs_r  <= regs_r[head_idx];
    end
  end

  assign el_own_old = (el_busy || el_start_r) && !el_store_r;
  assign el_own_st  = (el_busy || el_start_r) && el_store_r;

  // ports: the engine takes the old-value, data and store mask ports while it runs
  always_comb begin
    o_rreq = unit_rreq;
    unit_rgnt = i_rgnt;
    unit_rvalid = i_rvalid;
    if (el_own_old) begin
      o_rreq[0] = el_old_rreq;
      unit_rgnt[0] = 1'b0;
      unit_rvalid[0] = 1'b0;
    end
    if (el_busy) begin
      o_rreq[2] = el_a_rreq;
      o_rreq[3] = el_b_rreq;
      unit_rgnt[3:2] = '0;
      unit_rvalid[3:2] = '0;
    end
  end

  assign o_wreq = el_own_old ? el_wreq : drain_wreq;
  assign drain_wgnt = !el_own_old && i_wgnt;

  // axi channels
  assign o_axi_arvalid = el_own_old ? el_arvalid : rob_arvalid;
  assign o_axi_arid = el_own_old ? el_arid : rob_arid;
  assign o_axi_araddr = el_own_old ? el_araddr : rob_araddr;
  assign o_axi_arlen = el_own_old ? 8'd0 : rob_arlen;
  assign o_axi_arsize = el_own_old ? el_arsize : rob_arsize;
  assign o_axi_arburst = rob_arburst;
  assign rob_arready = !el_own_old && i_axi_arready;
  assign rob_rvalid = !el_own_old && i_axi_rvalid;
  assign o_axi_rready = el_own_old ? el_rready : rob_rready;

  assign o_axi_awvalid = el_own_st ? el_awvalid : st_awvalid;
  assign o_axi_awid = st_awid;
  assign o_axi_awaddr = el_own_st ? el_awaddr : st_awaddr;
  assign o_axi_awlen = el_own_st ? 8'd0 : st_awlen;
  assign o_axi_awsize = el_own_st ? el_awsize : st_awsize;
  assign o_axi_awburst = st_awburst;
  assign st_awready = !el_own_st && i_axi_awready;
  assign o_axi_wvalid = el_own_st ? el_wvalid : st_wvalid;
  assign o_axi_wdata = el_own_st ? el_wdata : st_wdata;
  assign o_axi_wstrb = el_own_st ? el_wstrb : st_wstrb;
  assign o_axi_wlast = el_own_st ? 1'b1 : st_wlast;
  assign st_wready = !el_own_st && i_axi_wready;
  assign st_bvalid = !el_own_st && i_axi_bvalid;
  assign o_axi_bready = el_own_st ? el_bready : st_bready;

  // pointer moves: each pipeline passes over entries of the other kind
  logic head_retire;
  logic chk_move;
  logic ar_move;
  logic fe_move;
  logic dr_move;
  logic st_move;



  assign head_retire = count != '0 && checked_r[idx_t'(head_r)] &&
      !entry_killed[idx_t'(head_r)] && rdone_sent_r[idx_t'(head_r)] &&
      done_sent_r[idx_t'(head_r)] && (entry_r[idx_t'(head_r)].store ?
      (st_done_r[idx_t'(head_r)] && b_done_r[idx_t'(head_r)]) : ld_done_r[idx_t'(head_r)]);
  assign chk_move = chk_advance;
  assign ar_move = ar_view.present && ar_view.checked && (ar_view.e.elem ?
      (ar_view.e.store || ld_done_r[ar_view.idx]) :
      (ar_view.e.store || ar_view.e.empty || ar_next));
  assign fe_move = fe_view.present && fe_view.checked && (fe_view.e.elem ?
      (fe_view.e.store || ld_done_r[fe_view.idx]) : (fe_view.e.store || fe_next));
  assign dr_move = dr_view.present && dr_view.checked && (dr_view.e.elem ?
      (dr_view.e.store || ld_done_r[dr_view.idx]) : (dr_view.e.store || dr_next));
  assign st_move = st_view.present && st_view.checked && (st_view.e.elem ?
      (!st_view.e.store || (st_done_r[st_view.idx] && b_done_r[st_view.idx])) :
      (!st_view.e.store || st_next));

  function automatic ptr_t clamp(ptr_t ptr, logic move, ptr_t head, ptr_t kept, logic kill);
    ptr_t moved;
    moved = ptr + ptr_t'(move);
    if (kill && moved - head > kept) begin
      moved = head + kept;
    end
    return moved;
  endfunction

  // dispatch
  entry_t disp_entry;
  logic disp_take;
  idx_t disp_idx;
  logic [AXI_ADDR_W:0] disp_lo;
  logic [AXI_ADDR_W:0] disp_end;
  logic signed [3:0] disp_emul;
  logic [AXI_ADDR_W-1:0] disp_field_bytes;

  assign o_disp_ready = count != ptr_t'(DEPTH) && i_rst_n;
  assign disp_take = i_disp_valid && o_disp_ready;
  assign disp_idx = idx_t'(head_r + keep);

  always_comb begin
    disp_entry = '0;
    disp_entry.tag = i_disp_uop.tag;
    disp_entry.store = i_disp_uop.u.op == OP_W'(LSU_STORE);
    disp_entry.ff = i_disp_uop.u.lsu_mode == LSU_FF;
    disp_entry.mask_layout = i_disp_uop.u.lsu_mode == LSU_MASK;
    disp_entry.eew = i_disp_uop.u.eew_vd;
    case (i_disp_uop.u.eew_vd)
      SEW8: disp_entry.wshift = 2'd0;
      SEW16: disp_entry.wshift = 2'd1;
      default: disp_entry.wshift = 2'd2;
    endcase
    disp_entry.base = i_disp_uop.u.scalar;
    disp_entry.vstart = i_disp_uop.u.vstart;
    disp_entry.evl = i_disp_uop.u.evl;
    disp_entry.vm = i_disp_uop.u.vm;
    disp_entry.vta = i_disp_uop.u.vtype.vta;
    disp_entry.vma = i_disp_uop.u.vtype.vma;
    disp_entry.egs = pos_t'({i_disp_uop.u.nreg_vd, 2'b00});
    disp_entry.pv0 = i_disp_uop.pv0;
    disp_lo = {1'b0, i_disp_uop.u.scalar} +
        (AXI_ADDR_W + 1)'(BYTE_W'(i_disp_uop.u.vstart) << disp_entry.wshift);
    disp_entry.lo = disp_lo[AXI_ADDR_W-1:0];
    disp_entry.lo_wrap = disp_lo[AXI_ADDR_W];
    disp_end = {1'b0, i_disp_uop.u.scalar} +
        (AXI_ADDR_W + 1)'(BYTE_W'(i_disp_uop.u.evl) << disp_entry.wshift) - 1'b1;
    disp_entry.last = disp_end[AXI_ADDR_W-1:0];
    disp_entry.wrap = disp_end[AXI_ADDR_W];
    disp_entry.cut = i_disp_uop.u.evl;
    disp_entry.empty = i_disp_uop.u.vstart >= i_disp_uop.u.evl;

    // strided, indexed and segment accesses go element by element
    disp_entry.indexed = i_disp_uop.u.lsu_mode == LSU_INDEXED_U ||
        i_disp_uop.u.lsu_mode == LSU_INDEXED_O;
    disp_entry.nf = i_disp_uop.u.nf;
    disp_entry.elem = disp_entry.indexed || i_disp_uop.u.lsu_mode == LSU_STRIDED ||
        ((i_disp_uop.u.lsu_mode == LSU_UNIT || i_disp_uop.u.lsu_mode == LSU_FF) &&
         i_disp_uop.u.nf != '0);
    case (i_disp_uop.u.eew_vs2)
      SEW8: disp_entry.ishift = 2'd0;
      SEW16: disp_entry.ishift = 2'd1;
      default: disp_entry.ishift = 2'd2;
    endcase
    disp_emul = $signed({i_disp_uop.u.vtype.vlmul[2], i_disp_uop.u.vtype.vlmul}) +
        $signed({2'b00, disp_entry.wshift}) - $signed({1'b0, i_disp_uop.u.vtype.vsew});
    disp_entry.rlog = (disp_emul > 4'sd0) ? 2'(disp_emul) : 2'd0;
    disp_field_bytes = AXI_ADDR_W'({1'b0, i_disp_uop.u.nf} + 4'd1) << disp_entry.wshift;
    disp_entry.stride = (i_disp_uop.u.lsu_mode == LSU_STRIDED) ? i_disp_uop.u.opb :
        disp_field_bytes;

    // base alignment, and for a strided access the stride's as well, known before the check
    disp_entry.aligned = (((disp_entry.elem ? disp_entry.stride : '0) | disp_entry.base) &
        ((AXI_ADDR_W'(1) << disp_entry.wshift) - 1'b1)) == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      chk_r <= '0;
      ar_r <= '0;
      fe_r <= '0;
      dr_r <= '0;
      st_r <= '0;
      checked_r <= '0;
      el_started_r <= '0;
      ld_done_r <= '0;
      st_done_r <= '0;
      b_done_r <= '0;
      st_go_r <= '0;
      responded_r <= '0;
    end else begin
      head_r <= head_r + ptr_t'(head_retire);
      tail_r <= head_r + keep + ptr_t'(disp_take);
      chk_r  <= clamp(chk_r, chk_move, head_r, keep, i_kill.valid);
      ar_r   <= clamp(ar_r, ar_move, head_r, keep, i_kill.valid);
      fe_r   <= clamp(fe_r, fe_move, head_r, keep, i_kill.valid);
      dr_r   <= clamp(dr_r, dr_move, head_r, keep, i_kill.valid);
      st_r   <= clamp(st_r, st_move, head_r, keep, i_kill.valid);

      // responded, sampled while the tag is still live
      for (int j = 0; j < DEPTH; j++) begin
        if (entry_live[j] && tag_older(entry_r[j].tag, i_cmt_tag)) begin
          responded_r[j] <= 1'b1;
        end
      end

      // completion flags
      if (res_valid) begin
        checked_r[res_idx] <= 1'b1;
        if (entry_r[res_idx].store && res_empty) begin
          b_done_r[res_idx] <= 1'b1;
        end
      end
      if (ld_done_valid) begin
        ld_done_r[ld_done_idx] <= 1'b1;
      end
      if (st_take) begin
        st_go_r[st_view.idx] <= 1'b1;
      end
      if (st_next) begin
        st_done_r[st_view.idx] <= 1'b1;
      end
      if (bdone) begin
        b_done_r[bdone_idx] <= 1'b1;
      end
      if (el_start) begin
        el_started_r[head_idx] <= 1'b1;
      end
      if (el_go) begin
        st_go_r[head_idx] <= 1'b1;
      end
      if (el_issued) begin
        st_done_r[head_idx] <= 1'b1;
      end
      if (el_bdone) begin
        b_done_r[head_idx] <= 1'b1;
      end
      if (el_ld_done) begin
        ld_done_r[head_idx] <= 1'b1;
      end
      if (disp_take) begin
        el_started_r[disp_idx] <= 1'b0;
        checked_r[disp_idx] <= 1'b0;
        ld_done_r[disp_idx] <= 1'b0;
        st_done_r[disp_idx] <= 1'b0;
        b_done_r[disp_idx] <= 1'b0;
        st_go_r[disp_idx] <= 1'b0;
        responded_r[disp_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_valid) begin
      entry_r[res_idx].fault <= res_fault;
      entry_r[res_idx].trap  <= res_trap;
      entry_r[res_idx].cut   <= res_cut;
      entry_r[res_idx].last  <= res_last;
      entry_r[res_idx].empty <= res_empty;
      entry_r[res_idx].defer <= res_defer;
    end
    if (el_chk_valid && el_chk_ready) begin
      entry_r[head_idx].fault <= el_chk_fault;
      entry_r[head_idx].trap  <= el_chk_trap;
      entry_r[head_idx].cut   <= el_chk_elem;
    end
    if (disp_take) begin
      entry_r[disp_idx] <= disp_entry;
      regs_r[disp_idx] <= '{
          pvd: i_disp_uop.pvd,
          pvd_old: i_disp_uop.pvd_old,
          pvs2: i_disp_uop.pvs2
      };
    end
  end

  // last-read and completion reports
  // A load whose old values and mask are never read reports its last read once its check is
  // clear. Any other load reports when the reads of its last eg have returned.
  logic [DEPTH-1:0] early_r;
  logic [DEPTH-1:0] old_read_r;
  logic [DEPTH-1:0] v0_read_r;
  logic [DEPTH-1:0] st_read_r;
  logic [DEPTH-1:0] el_read_r;
  logic [DEPTH-1:0] rdone_due;
  logic [DEPTH-1:0] done_due;
  logic res_early;
  logic [BYTE_W:0] res_body_end;
  logic rdone_pick_valid;
  idx_t rdone_pick;
  logic done_pick_valid;
  idx_t done_pick;
  logic rdone_out_r;
  tag_t rdone_out_tag_r;
  logic done_out_r;
  tag_t done_out_tag_r;

  assign res_body_end = (BYTE_W + 1)'(res_cut) << entry_r[res_idx].wshift;
  assign res_early = !entry_r[res_idx].elem && entry_r[res_idx].vm &&
      entry_r[res_idx].vstart == '0 && !res_trap &&
      (entry_r[res_idx].vta || entry_r[res_idx].mask_layout ||
       res_body_end == (BYTE_W + 1)'({entry_r[res_idx].egs, 5'd0}));

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      if (entry_r[j].store) begin
        rdone_due[j] = st_read_r[j];
        done_due[j]  = st_read_r[j];
      end else begin
        rdone_due[j] = checked_r[j] && (early_r[j] || el_read_r[j] ||
            (old_read_r[j] && (entry_r[j].vm || v0_read_r[j])));
        done_due[j] = ld_done_r[j];
      end
      rdone_due[j] = rdone_due[j] && entry_live[j] && !entry_killed[j] && !rdone_sent_r[j];
      done_due[j]  = done_due[j] && entry_live[j] && !entry_killed[j] && !done_sent_r[j];
    end
  end

  // oldest due report first
  always_comb begin
    rdone_pick_valid = 1'b0;
    rdone_pick = '0;
    done_pick_valid = 1'b0;
    done_pick = '0;
    for (int r = DEPTH - 1; r >= 0; r--) begin
      if (rdone_due[idx_t'(head_r)+idx_t'(r)]) begin
        rdone_pick_valid = 1'b1;
        rdone_pick = idx_t'(head_r) + idx_t'(r);
      end
      if (done_due[idx_t'(head_r)+idx_t'(r)]) begin
        done_pick_valid = 1'b1;
        done_pick = idx_t'(head_r) + idx_t'(r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_r <= '0;
      old_read_r <= '0;
      v0_read_r <= '0;
      st_read_r <= '0;
      el_read_r <= '0;
      rdone_sent_r <= '0;
      done_sent_r <= '0;
      rdone_out_r <= 1'b0;
      done_out_r <= 1'b0;
      rdone_out_tag_r <= '0;
      done_out_tag_r <= '0;
    end else begin
      if (res_valid && res_early) begin
        early_r[res_idx] <= 1'b1;
      end
      if (old_last_valid) begin
        old_read_r[old_last_idx] <= 1'b1;
      end
      if (old_push && old_skip && fe_next) begin
        old_read_r[fe_view.idx] <= 1'b1;
      end
      if (v0_last_valid) begin
        v0_read_r[v0_last_idx] <= 1'b1;
      end
      if (sd_done) begin
        st_read_r[st_view.idx] <= 1'b1;
      end
      if (el_rd_done) begin
        if (el_store_r) begin
          st_read_r[head_idx] <= 1'b1;
        end else begin
          el_read_r[head_idx] <= 1'b1;
        end
      end

      rdone_out_r <= rdone_pick_valid;
      done_out_r  <= done_pick_valid;
      if (rdone_pick_valid) begin
        rdone_sent_r[rdone_pick] <= 1'b1;
        rdone_out_tag_r <= entry_r[rdone_pick].tag;
      end
      if (done_pick_valid) begin
        done_sent_r[done_pick] <= 1'b1;
        done_out_tag_r <= entry_r[done_pick].tag;
      end

      if (disp_take) begin
        early_r[disp_idx] <= 1'b0;
        old_read_r[disp_idx] <= 1'b0;
        v0_read_r[disp_idx] <= 1'b0;
        st_read_r[disp_idx] <= 1'b0;
        el_read_r[disp_idx] <= 1'b0;
        rdone_sent_r[disp_idx] <= 1'b0;
        done_sent_r[disp_idx] <= 1'b0;
      end
    end
  end

  always_comb begin
    o_rpt = '0;
    o_rpt.rdone_valid = rdone_out_r;
    o_rpt.rdone_tag = rdone_out_tag_r;
    o_rpt.done_valid = done_out_r;
    o_rpt.done_tag = done_out_tag_r;
    o_rpt.st_valid = st_valid;
    o_rpt.st_tag = st_tag;
    o_rpt.st_trap = st_trap;
    o_rpt.st_cause = st_cause;
    o_rpt.st_elem = st_elem;
    o_rpt.st_data = st_data;
    o_rpt.st_vl_valid = st_vl_valid;
    o_rpt.st_vl = st_vl;
    if (!st_valid && el_chk_valid) begin
      o_rpt.st_valid = 1'b1;
      o_rpt.st_tag = head_entry.tag;
      o_rpt.st_trap = el_chk_trap;
      o_rpt.st_cause = el_chk_cause;
      o_rpt.st_elem = el_chk_fault ? el_chk_elem : '0;
      o_rpt.st_data = el_chk_data;
      o_rpt.st_vl_valid = el_chk_fault && !el_chk_trap;
      o_rpt.st_vl = el_chk_elem;
    end
  end

  // bus errors, the read side first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_buserr <= '0;
    end else begin
      o_buserr.valid <= rerr_valid || berr_valid || el_rerr_valid || el_berr_valid;
      o_buserr.write <= !rerr_valid && !el_rerr_valid;
      if (rerr_valid || el_rerr_valid) begin
        o_buserr.resp <= rerr_valid ? rerr_resp : el_rerr_resp;
        o_buserr.addr <= rerr_valid ? rerr_addr : el_rerr_addr;
      end else begin
        o_buserr.resp <= berr_valid ? berr_resp : el_berr_resp;
        o_buserr.addr <= berr_valid ? berr_addr : el_berr_addr;
      end
    end
  end

  // idle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b1;
    end else begin
      o_idle <= count == '0 && !disp_take && rob_idle && st_idle && drain_idle && chk_idle &&
          old_empty && v0_empty && sd_empty && sv_empty && !rdone_out_r && !done_out_r && !el_busy;
    end
  end

`ifndef SYNTHESIS
  logic owners_unused;
  assign owners_unused = old_owner_unused ^ sd_owner_unused ^ sv_owner_unused ^ sd_last_unused ^
      sv_last_unused ^ (|sd_mark_unused) ^ (|sv_mark_unused) ^ (|ld_done_tag) ^ (|sd_done_tag);

  pointers_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chk_r - head_r <= count && ar_r - head_r <= count && fe_r - head_r <= count &&
      dr_r - head_r <= count && st_r - head_r <= count);

  checks_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_r - head_r <= chk_r - head_r && fe_r - head_r <= chk_r - head_r &&
      dr_r - head_r <= chk_r - head_r && st_r - head_r <= chk_r - head_r);

  load_done_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_pick_valid && !entry_r[done_pick].store |-> rdone_sent_r[done_pick] ||
      (rdone_pick_valid && rdone_pick == done_pick));

  store_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axi_awvalid |-> count != '0);

  // kill scope
  logic [DEPTH-1:0] kept_but_killed;
  logic [DEPTH-1:0] killed_but_kept;
  logic [DEPTH-1:0] tag_out_of_window;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      kept_but_killed[j] = entry_live[j] && entry_rel[j] < keep && entry_killed[j];
      killed_but_kept[j] = entry_live[j] && entry_rel[j] >= keep && !entry_killed[j];
      tag_out_of_window[j] = entry_live[j] && !responded_r[j] && !tag_older(
          entry_r[j].tag, i_cmt_tag) && tag_t'(entry_r[j].tag - i_kill.tag) >= tag_t'(WIN);
    end
  end

  kill_removes_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kill.valid |-> kept_but_killed == '0 && killed_but_kept == '0);

  kill_compares_live_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kill.valid |-> tag_out_of_window == '0);
`endif

endmodule
