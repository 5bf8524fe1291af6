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

  localparam int unsigned DEPTH = 8;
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
    tag_t                           tag;
    logic                           store;
    logic                           ff;
    logic                           mask_layout;
    sew_e                           eew;
    logic [1:0]                     wshift;
    logic [AXI_ADDR_W-1:0]          base;
    vlen_t                          vstart;
    vlen_t                          evl;
    logic                           vm;
    logic                           vta;
    logic                           vma;
    pos_t                           egs;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd_old;
    preg_t                          pv0;
    logic [AXI_ADDR_W-1:0]          lo;
    logic [AXI_ADDR_W-1:0]          last;
    logic                           wrap;
    logic                           fault;
    logic                           trap;
    vlen_t                          cut;
    logic                           empty;
  } entry_t;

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
  logic   [DEPTH-1:0] checked_r;
  logic   [DEPTH-1:0] ld_done_r;
  logic   [DEPTH-1:0] st_done_r;
  logic   [DEPTH-1:0] b_done_r;
  logic   [DEPTH-1:0] st_go_r;
  logic   [DEPTH-1:0] responded_r;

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
        entry_r[j].wrap,
        ar_view.e.lo,
        ar_view.e.last,
        ar_view.e.wrap
      );
      meets_st[j] = ranges_meet(
        entry_r[j].lo,
        entry_r[j].last,
        entry_r[j].wrap,
        st_view.e.lo,
        st_view.e.last,
        st_view.e.wrap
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
      .i_wrap       (chk_view.e.wrap),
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
      !ar_blocked;

  scp_lsu_rob u_rob (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ar_valid   (ar_take),
      .i_ar_tag     (ar_view.e.tag),
      .i_ar_first   (ar_view.beat_first),
      .i_ar_last    (ar_view.beat_last),
      .o_ar_next    (ar_next),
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

  scp_lsu_fetch u_fetch_old (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (old_push),
      .o_push_ready(old_ready),
      .i_push_skip (old_skip),
      .i_push_owner(1'b0),
      .i_push_preg (old_preg),
      .i_push_eg   (old_eg),
      .i_push_tag  (fe_tag),
      .o_rreq      (o_rreq[0]),
      .i_rgnt      (i_rgnt[0]),
      .i_rvalid    (i_rvalid[0]),
      .i_rdata     (i_rdata[0]),
      .o_valid     (old_valid),
      .o_owner     (old_owner_unused),
      .o_data      (old_data),
      .i_pop       (old_pop),
      .i_kill      (i_kill),
      .o_empty     (old_empty)
  );

  // The check stepper shares the load mask port. It queues a read only once v0 is written,
  // because v0 may come from a load still draining behind the same queue.
  assign chk_push_ready = v0_ready && i_eg_ready[{chk_push_preg, chk_push_eg}];
  assign chk_push_go = chk_push && chk_push_ready;
  assign ld_v0_ready = v0_ready && !chk_push_go;

  scp_lsu_fetch u_fetch_v0 (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (chk_push_go || ld_v0_push),
      .o_push_ready(v0_ready),
      .i_push_skip (1'b0),
      .i_push_owner(chk_push_go),
      .i_push_preg (chk_push_go ? chk_push_preg : fe_view.e.pv0),
      .i_push_eg   (chk_push_go ? chk_push_eg : ld_v0_eg),
      .i_push_tag  (chk_push_go ? chk_push_tag : fe_tag),
      .o_rreq      (o_rreq[1]),
      .i_rgnt      (i_rgnt[1]),
      .i_rvalid    (i_rvalid[1]),
      .i_rdata     (i_rdata[1]),
      .o_valid     (v0_fetch_valid),
      .o_owner     (v0_fetch_owner),
      .o_data      (v0_fetch_data),
      .i_pop       (chk_pop || ld_v0_pop),
      .i_kill      (i_kill),
      .o_empty     (v0_empty)
  );

  // stores enter these queues only after they have responded, so no kill applies
  scp_lsu_fetch u_fetch_data (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (sd_push),
      .o_push_ready(sd_ready),
      .i_push_skip (sd_skip),
      .i_push_owner(1'b0),
      .i_push_preg (sd_preg),
      .i_push_eg   (sd_eg),
      .i_push_tag  (st_view.e.tag),
      .o_rreq      (o_rreq[2]),
      .i_rgnt      (i_rgnt[2]),
      .i_rvalid    (i_rvalid[2]),
      .i_rdata     (i_rdata[2]),
      .o_valid     (sd_valid),
      .o_owner     (sd_owner_unused),
      .o_data      (sd_data),
      .i_pop       (sd_pop),
      .i_kill      ('0),
      .o_empty     (sd_empty)
  );

  scp_lsu_fetch u_fetch_mask (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (sv_push),
      .o_push_ready(sv_ready),
      .i_push_skip (1'b0),
      .i_push_owner(1'b0),
      .i_push_preg (sv_preg),
      .i_push_eg   (sv_eg),
      .i_push_tag  (st_view.e.tag),
      .o_rreq      (o_rreq[3]),
      .i_rgnt      (i_rgnt[3]),
      .i_rvalid    (i_rvalid[3]),
      .i_rdata     (i_rdata[3]),
      .o_valid     (sv_valid),
      .o_owner     (sv_owner_unused),
      .o_data      (sv_data),
      .i_pop       (sv_pop),
      .i_kill      ('0),
      .o_empty     (sv_empty)
  );

  // load drain
  logic fe_take;
  logic fe_next;
  logic dr_take;
  logic dr_next;
  logic ld_done_valid;
  tag_t ld_done_tag;
  idx_t ld_done_idx;
  logic drain_idle;

  assign fe_take = fe_view.present && fe_view.checked && !fe_view.e.store;
  assign dr_take = dr_view.present && dr_view.checked && !dr_view.e.store;

  scp_lsu_drain #(
      .IDX_W(IDX_W)
  ) u_drain (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_kill      (i_kill),
      .i_fe_valid  (fe_take),
      .i_fe_tag    (fe_view.e.tag),
      .i_fe_pvd_old(fe_view.e.pvd_old),

      .i_fe_eew      (fe_view.e.eew),
      .i_fe_vm       (fe_view.e.vm),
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
      .i_dr_pvd      (dr_view.e.pvd),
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
      .o_wreq        (o_wreq),
      .i_wgnt        (i_wgnt),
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
  assign st_take = st_view.present && st_view.checked && st_view.e.store &&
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
      .i_pvs3       (st_view.e.pvd_old),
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

  // pointer moves: each pipeline passes over entries of the other kind
  logic head_retire;
  logic chk_move;
  logic ar_move;
  logic fe_move;
  logic dr_move;
  logic st_move;



  assign head_retire = count != '0 && checked_r[idx_t'(head_r)] &&
      !entry_killed[idx_t'(head_r)] && (entry_r[idx_t'(head_r)].store ?
      (st_done_r[idx_t'(head_r)] && b_done_r[idx_t'(head_r)]) : ld_done_r[idx_t'(head_r)]);
  assign chk_move = chk_advance;
  assign ar_move = ar_view.present && ar_view.checked &&
      (ar_view.e.store || ar_view.e.empty || ar_next);
  assign fe_move = fe_view.present && fe_view.checked && (fe_view.e.store || fe_next);
  assign dr_move = dr_view.present && dr_view.checked && (dr_view.e.store || dr_next);
  assign st_move = st_view.present && st_view.checked && (!st_view.e.store || st_next);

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
  logic [AXI_ADDR_W:0] disp_end;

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
    disp_entry.pvd = i_disp_uop.pvd;
    disp_entry.pvd_old = i_disp_uop.pvd_old;
    disp_entry.pv0 = i_disp_uop.pv0;
    disp_entry.lo = i_disp_uop.u.scalar +
        AXI_ADDR_W'(BYTE_W'(i_disp_uop.u.vstart) << disp_entry.wshift);
    disp_end = {1'b0, i_disp_uop.u.scalar} +
        (AXI_ADDR_W + 1)'(BYTE_W'(i_disp_uop.u.evl) << disp_entry.wshift) - 1'b1;
    disp_entry.last = disp_end[AXI_ADDR_W-1:0];
    disp_entry.wrap = disp_end[AXI_ADDR_W];
    disp_entry.cut = i_disp_uop.u.evl;
    disp_entry.empty = i_disp_uop.u.vstart >= i_disp_uop.u.evl;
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
      if (disp_take) begin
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
    end
    if (disp_take) begin
      entry_r[disp_idx] <= disp_entry;
    end
  end

  // reports; a store finishing with a load waits one cycle
  // A store reports only after it has responded, so no kill applies to its reports.
  logic rd_pend_r;
  tag_t rd_pend_tag_r;
  logic rd_out_r;
  tag_t rd_out_tag_r;
  logic ld_killed;

  assign ld_killed = i_kill.valid && tag_older(i_kill.tag, ld_done_tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= 1'b0;
      rd_out_r <= 1'b0;
      rd_pend_tag_r <= '0;
      rd_out_tag_r <= '0;
    end else begin
      rd_out_r <= 1'b0;
      if (ld_done_valid && !ld_killed) begin
        rd_out_r <= 1'b1;
        rd_out_tag_r <= ld_done_tag;
        if (sd_done) begin
          rd_pend_r <= 1'b1;
          rd_pend_tag_r <= sd_done_tag;
        end
      end else if (rd_pend_r) begin
        rd_out_r <= 1'b1;
        rd_out_tag_r <= rd_pend_tag_r;
        rd_pend_r <= sd_done;
        rd_pend_tag_r <= sd_done_tag;
      end else if (sd_done) begin
        rd_out_r <= 1'b1;
        rd_out_tag_r <= sd_done_tag;
      end
    end
  end

  always_comb begin
    o_rpt = '0;
    o_rpt.rdone_valid = rd_out_r;
    o_rpt.rdone_tag = rd_out_tag_r;
    o_rpt.done_valid = rd_out_r;
    o_rpt.done_tag = rd_out_tag_r;
    o_rpt.st_valid = st_valid;
    o_rpt.st_tag = st_tag;
    o_rpt.st_trap = st_trap;
    o_rpt.st_cause = st_cause;
    o_rpt.st_elem = st_elem;
    o_rpt.st_data = st_data;
    o_rpt.st_vl_valid = st_vl_valid;
    o_rpt.st_vl = st_vl;
  end

  // bus errors, the read side first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_buserr <= '0;
    end else begin
      o_buserr.valid <= rerr_valid || berr_valid;
      o_buserr.write <= !rerr_valid;
      o_buserr.resp  <= rerr_valid ? rerr_resp : berr_resp;
      o_buserr.addr  <= rerr_valid ? rerr_addr : berr_addr;
    end
  end

  // idle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b1;
    end else begin
      o_idle <= count == '0 && !disp_take && rob_idle && st_idle && drain_idle && chk_idle &&
          old_empty && v0_empty && sd_empty && sv_empty && !rd_out_r && !rd_pend_r;
    end
  end

`ifndef SYNTHESIS
  logic owners_unused;
  assign owners_unused = old_owner_unused ^ sd_owner_unused ^ sv_owner_unused;

  pointers_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chk_r - head_r <= count && ar_r - head_r <= count && fe_r - head_r <= count &&
      dr_r - head_r <= count && st_r - head_r <= count);

  checks_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_r - head_r <= chk_r - head_r && fe_r - head_r <= chk_r - head_r &&
      dr_r - head_r <= chk_r - head_r && st_r - head_r <= chk_r - head_r);

  report_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pend_r && ld_done_valid |-> !sd_done);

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
