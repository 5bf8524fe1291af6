module scp_lsu_elem
  import scp_pkg::*;
  import scp_lsu_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  kill_t                                  i_kill,
    input  logic                                   i_start,
    input  tag_t                                   i_tag,
    input  logic                                   i_store,
    input  logic                                   i_ff,
    input  logic                                   i_indexed,
    input  logic                                   i_defer,
    input  lsu_kept_t                              i_kept,
    input  logic      [           1:0]             i_dshift,
    input  logic      [           1:0]             i_ishift,
    input  logic      [           2:0]             i_nf,
    input  logic      [           1:0]             i_rlog,
    input  logic      [AXI_ADDR_W-1:0]             i_base,
    input  logic      [AXI_ADDR_W-1:0]             i_stride,
    input  vlen_t                                  i_vstart,
    input  vlen_t                                  i_evl,
    input  logic                                   i_vm,
    input  logic                                   i_vta,
    input  logic                                   i_vma,
    input  logic      [   MAX_GRP-1:0][PREG_W-1:0] i_pvd,
    input  logic      [   MAX_GRP-1:0][PREG_W-1:0] i_pvd_old,
    input  logic      [   MAX_GRP-1:0][PREG_W-1:0] i_pvs2,
    input  preg_t                                  i_pv0,
    input  logic                                   i_commit_ok,
    input  region_t   [   NREGION-1:0]             i_regions,
    output logic                                   o_busy,
    output logic                                   o_port_old,
    output logic                                   o_port_data,
    output logic                                   o_chk_valid,
    input  logic                                   i_chk_ready,
    output logic                                   o_chk_fault,
    output logic                                   o_chk_trap,
    output logic      [   CAUSE_W-1:0]             o_chk_cause,
    output vlen_t                                  o_chk_elem,
    output logic      [      XLEN-1:0]             o_chk_data,
    output logic                                   o_go,
    output logic                                   o_rd_done,
    output logic                                   o_issued,
    output logic                                   o_bdone,
    output logic                                   o_ld_done,
    output vrf_rreq_t                              o_old_rreq,
    input  logic                                   i_old_rgnt,
    input  logic                                   i_old_rvalid,
    input  eg_data_t                               i_old_rdata,
    output vrf_rreq_t                              o_a_rreq,
    input  logic                                   i_a_rgnt,
    input  logic                                   i_a_rvalid,
    input  eg_data_t                               i_a_rdata,
    output vrf_rreq_t                              o_b_rreq,
    input  logic                                   i_b_rgnt,
    input  logic                                   i_b_rvalid,
    input  eg_data_t                               i_b_rdata,
    output vrf_wr_t                                o_wreq,
    input  logic                                   i_wgnt,
    output logic                                   o_axi_arvalid,
    input  logic                                   i_axi_arready,
    output logic      [  AXI_ID_W-1:0]             o_axi_arid,
    output logic      [AXI_ADDR_W-1:0]             o_axi_araddr,
    output logic      [           2:0]             o_axi_arsize,
    input  logic                                   i_axi_rvalid,
    output logic                                   o_axi_rready,
    input  logic      [  AXI_ID_W-1:0]             i_axi_rid,
    input  logic      [AXI_DATA_W-1:0]             i_axi_rdata,
    input  logic      [           1:0]             i_axi_rresp,
    output logic                                   o_axi_awvalid,
    input  logic                                   i_axi_awready,
    output logic      [AXI_ADDR_W-1:0]             o_axi_awaddr,
    output logic      [           2:0]             o_axi_awsize,
    output logic                                   o_axi_wvalid,
    input  logic                                   i_axi_wready,
    output logic      [AXI_DATA_W-1:0]             o_axi_wdata,
    output logic      [AXI_STRB_W-1:0]             o_axi_wstrb,
    input  logic                                   i_axi_bvalid,
    output logic                                   o_axi_bready,
    input  logic      [           1:0]             i_axi_bresp,
    output logic                                   o_rerr_valid,
    output logic      [           1:0]             o_rerr_resp,
    output logic      [AXI_ADDR_W-1:0]             o_rerr_addr,
    output logic                                   o_berr_valid,
    output logic      [           1:0]             o_berr_resp,
    output logic      [AXI_ADDR_W-1:0]             o_berr_addr
);

  localparam int unsigned GQ_DEPTH = 4;
  localparam int unsigned GQ_W = $clog2(GQ_DEPTH);
  localparam int unsigned V0_EGS = EG_PER_REG;

  typedef enum logic [2:0] {
    EL_IDLE,
    EL_MASK,
    EL_CHECK,
    EL_REPORT,
    EL_COMMIT,
    EL_ACCESS,
    EL_FINISH,
    EL_ABORT
  } el_state_e;

  // one destination eg waiting for its data
  typedef struct packed {
    preg_t            preg;
    logic [EG_W-1:0]  eg;
    logic [GEG_W-1:0] geg;
    logic [5:0]       count;
  } egq_t;

  el_state_e state_r;
  el_state_e state_nxt;
  tag_t tag_r;
  logic killed;
  logic pass_check_r;
  logic pass_store_r;
  logic pass_load_r;
  sew_e eew;

  // a store that has started writing is never killed
  assign killed = i_kill.valid && tag_older(i_kill.tag, tag_r) && !pass_store_r;

  always_comb begin
    case (i_dshift)
      2'd0: eew = SEW8;
      2'd1: eew = SEW16;
      default: eew = SEW32;
    endcase
  end

  // result of the element check
  logic fault_r;
  logic trap_r;
  vlen_t cut_r;
  logic [CAUSE_W-1:0] cause_r;
  logic [AXI_ADDR_W-1:0] fault_addr_r;
  vlen_t vl_eff;

  assign vl_eff = (fault_r && !trap_r) ? cut_r : i_evl;

  // mask register, read whole before any element is walked
  logic [V0_EGS-1:0][DLEN-1:0] v0_r;
  logic [EG_W:0] v0_req_r;
  logic [EG_W:0] v0_got_r;
  logic [EG_W:0] v0_need;

  assign v0_need = i_vm ? '0 : (EG_W + 1)'(((i_evl - 1'b1) >> 8) + 1'b1);

  // read queues: a holds indices of loads and data of stores, b holds the mask and indices of
  // stores, old holds old destination values
  logic a_push;
  logic a_ready;
  preg_t a_preg;
  logic [EG_W-1:0] a_eg;
  logic a_valid;
  eg_data_t a_data;
  logic a_pop;
  logic a_empty;
  logic b_push;
  logic b_ready;
  preg_t b_preg;
  logic [EG_W-1:0] b_eg;
  logic b_valid;
  eg_data_t b_data;
  logic b_pop;
  logic b_empty;
  logic old_push;
  logic old_skip;
  logic old_ready;
  preg_t old_preg;
  logic [EG_W-1:0] old_eg;
  logic old_valid;
  eg_data_t old_data;
  logic old_pop;
  logic old_empty;
  logic [2:0] owner_unused;
  logic [2:0] last_unused;
  logic [2:0] mark_unused;

  scp_lsu_fetch_elem u_fetch_a (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (a_push),
      .o_push_ready(a_ready),
      .i_push_skip (1'b0),
      .i_push_owner(1'b0),
      .i_push_last (1'b0),
      .i_push_mark (1'b0),
      .i_push_preg (a_preg),
      .i_push_eg   (a_eg),
      .i_push_tag  (tag_r),
      .o_rreq      (o_a_rreq),
      .i_rgnt      (i_a_rgnt),
      .i_rvalid    (i_a_rvalid),
      .i_rdata     (i_a_rdata),
      .o_valid     (a_valid),
      .o_owner     (owner_unused[0]),
      .o_data      (a_data),
      .i_pop       (a_pop),
      .i_kill      (i_kill),
      .o_empty     (a_empty),
      .o_last_valid(last_unused[0]),
      .o_last_mark (mark_unused[0])
  );

  scp_lsu_fetch_elem u_fetch_b (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (b_push),
      .o_push_ready(b_ready),
      .i_push_skip (1'b0),
      .i_push_owner(1'b0),
      .i_push_last (1'b0),
      .i_push_mark (1'b0),
      .i_push_preg (b_preg),
      .i_push_eg   (b_eg),
      .i_push_tag  (tag_r),
      .o_rreq      (o_b_rreq),
      .i_rgnt      (i_b_rgnt),
      .i_rvalid    (i_b_rvalid),
      .i_rdata     (i_b_rdata),
      .o_valid     (b_valid),
      .o_owner     (owner_unused[1]),
      .o_data      (b_data),
      .i_pop       (b_pop),
      .i_kill      (i_kill),
      .o_empty     (b_empty),
      .o_last_valid(last_unused[1]),
      .o_last_mark (mark_unused[1])
  );

  scp_lsu_fetch_elem u_fetch_old (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (old_push),
      .o_push_ready(old_ready),
      .i_push_skip (old_skip),
      .i_push_owner(1'b0),
      .i_push_last (1'b0),
      .i_push_mark (1'b0),
      .i_push_preg (old_preg),
      .i_push_eg   (old_eg),
      .i_push_tag  (tag_r),
      .o_rreq      (o_old_rreq),
      .i_rgnt      (i_old_rgnt),
      .i_rvalid    (i_old_rvalid),
      .i_rdata     (i_old_rdata),
      .o_valid     (old_valid),
      .o_owner     (owner_unused[2]),
      .o_data      (old_data),
      .i_pop       (old_pop),
      .i_kill      (i_kill),
      .o_empty     (old_empty),
      .o_last_valid(last_unused[2]),
      .o_last_mark (mark_unused[2])
  );

  // walk and addresses
  logic flush_r;
  logic walk_done;
  logic d_valid;
  logic [2:0] d_field;
  logic [GEG_W-1:0] d_geg;
  logic d_eg_last;
  logic d_go;
  logic d_ar;
  logic d_aw;
  logic [AXI_ADDR_W-1:0] d_addr;
  logic [4:0] d_pos;
  logic check_go;
  logic hit;
  vlen_t seen_elem;
  logic [AXI_ADDR_W-1:0] seen_addr;
  logic seen_misaligned;
  logic ar_space;
  logic aw_space;
  logic gq_space;
  logic [GQ_W:0] gq_count_r;

  scp_lsu_elem_addr u_addr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_walk           (state_r == EL_CHECK || state_r == EL_ACCESS),
      .i_mask_phase     (state_r == EL_MASK),
      .i_abort          (state_r == EL_ABORT),
      .i_pass_check     (pass_check_r),
      .i_pass_store     (pass_store_r),
      .i_pass_load      (pass_load_r),
      .i_flush          (flush_r),
      .i_trap           (trap_r),
      .i_cut            (cut_r),
      .i_store          (i_store),
      .i_indexed        (i_indexed),
      .i_dshift         (i_dshift),
      .i_ishift         (i_ishift),
      .i_nf             (i_nf),
      .i_rlog           (i_rlog),
      .i_base           (i_base),
      .i_stride         (i_stride),
      .i_vstart         (i_vstart),
      .i_evl            (i_evl),
      .i_vm             (i_vm),
      .i_vta            (i_vta),
      .i_vma            (i_vma),
      .i_v0             (v0_r),
      .i_v0_req         (v0_req_r),
      .i_v0_need        (v0_need),
      .i_pvd_old        (i_pvd_old),
      .i_pvs2           (i_pvs2),
      .i_pv0            (i_pv0),
      .i_regions        (i_regions),
      .o_a_push         (a_push),
      .i_a_ready        (a_ready),
      .o_a_preg         (a_preg),
      .o_a_eg           (a_eg),
      .o_b_push         (b_push),
      .i_b_ready        (b_ready),
      .o_b_preg         (b_preg),
      .o_b_eg           (b_eg),
      .o_old_push       (old_push),
      .i_old_ready      (old_ready),
      .o_old_skip       (old_skip),
      .o_old_preg       (old_preg),
      .o_old_eg         (old_eg),
      .i_a_valid        (a_valid),
      .i_a_data         (a_data),
      .o_a_pop          (a_pop),
      .i_b_valid        (b_valid),
      .i_b_data         (b_data),
      .o_b_pop          (b_pop),
      .i_ar_space       (ar_space),
      .i_aw_space       (aw_space),
      .i_gq_space       (gq_space),
      .o_walk_done      (walk_done),
      .o_d_valid        (d_valid),
      .o_d_field        (d_field),
      .o_d_geg          (d_geg),
      .o_d_eg_last      (d_eg_last),
      .o_d_go           (d_go),
      .o_d_ar           (d_ar),
      .o_d_aw           (d_aw),
      .o_d_addr         (d_addr),
      .o_d_pos          (d_pos),
      .o_check_go       (check_go),
      .o_hit            (hit),
      .o_seen_elem      (seen_elem),
      .o_seen_addr      (seen_addr),
      .o_seen_misaligned(seen_misaligned)
  );

  // bus
  logic take_open;
  logic r_take;
  eg_data_t acc;
  logic reads_idle;
  logic ar_idle;
  logic writes_idle;

  scp_lsu_elem_bus u_bus (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dshift     (i_dshift),
      .i_d_ar       (d_ar),
      .i_d_aw       (d_aw),
      .i_d_addr     (d_addr),
      .i_d_pos      (d_pos),
      .i_store_data (a_data),
      .i_take_open  (take_open),
      .o_ar_space   (ar_space),
      .o_aw_space   (aw_space),
      .o_r_take     (r_take),
      .o_acc        (acc),
      .o_reads_idle (reads_idle),
      .o_ar_idle    (ar_idle),
      .o_writes_idle(writes_idle),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arsize (o_axi_arsize),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bresp  (i_axi_bresp),
      .o_rerr_valid (o_rerr_valid),
      .o_rerr_resp  (o_rerr_resp),
      .o_rerr_addr  (o_rerr_addr),
      .o_berr_valid (o_berr_valid),
      .o_berr_resp  (o_berr_resp),
      .o_berr_addr  (o_berr_addr)
  );

  assign gq_space = gq_count_r != (GQ_W + 1)'(GQ_DEPTH);

  // destination egs in walk order
  egq_t gq_r[GQ_DEPTH];
  logic [GQ_W-1:0] gq_head_r;
  egq_t g;
  logic gq_push;
  logic gq_pop;
  logic [5:0] resp_count_r;
  logic [5:0] eg_count_r;
  logic eg_complete;
  logic next_reads;

  assign gq_push = d_go && !flush_r && pass_load_r && d_eg_last;
  assign g = gq_r[gq_head_r];
  assign eg_complete = gq_count_r != '0 && resp_count_r == g.count;

  // the counts of a killed access are dropped with it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eg_count_r <= '0;
    end else if (state_r == EL_ABORT) begin
      eg_count_r <= '0;
    end else if (gq_push) begin
      eg_count_r <= '0;
    end else if (d_ar) begin
      eg_count_r <= eg_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gq_push) begin
      gq_r[GQ_W'(gq_head_r+GQ_W'(gq_count_r))] <= '{
          preg: i_pvd[(3'(d_field)<<i_rlog)+3'(d_geg[GEG_W-1:EG_W])],
          eg: d_geg[EG_W-1:0],
          geg: d_geg,
          count: eg_count_r + 6'(d_ar)
      };
    end
  end

  // Responses are taken into the eg in issue order. The first response of the next eg is taken
  // in the cycle the complete one is written out, unless an eg with no reads is queued in between.
  assign next_reads = gq_count_r == (GQ_W + 1)'(1) || gq_r[GQ_W'(gq_head_r+1'b1)].count != '0;
  assign take_open  = !eg_complete || (gq_pop && next_reads) || state_r == EL_ABORT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_count_r <= '0;
    end else if (state_r == EL_ABORT) begin
      resp_count_r <= '0;
    end else if (gq_pop) begin
      resp_count_r <= 6'(r_take);
    end else if (r_take) begin
      resp_count_r <= resp_count_r + 1'b1;
    end
  end

  // merge and write
  eg_data_t take_new;
  eg_data_t take_ones;
  logic active_unused;
  eg_data_t merged;
  logic [EG_W-1:0] v0_eg;
  vrf_wr_t wreq_r;
  logic write_free;
  logic write_killed;

  always_comb begin
    case (i_dshift)
      2'd0: v0_eg = g.geg[4:3];
      2'd1: v0_eg = {1'b0, g.geg[4]};
      default: v0_eg = '0;
    endcase
  end

  scp_mask_elem u_elem (
      .i_eew      (eew),
      .i_vd_mask  (1'b0),
      .i_eg       (g.geg),
      .i_evl      (vl_eff),
      .i_vstart   (i_vstart),
      .i_cut_valid(trap_r),
      .i_cut      (cut_r),
      .i_vm       (i_vm),
      .i_v0       (i_vm ? '0 : v0_r[v0_eg]),
      .i_vta      (i_vta),
      .i_vma      (i_vma),
      .o_new      (take_new),
      .o_ones     (take_ones),
      .o_active   (active_unused)
  );

  // a valid write always carries tag_r, so the kill is compared with tag_r alone
  assign write_killed = i_kill.valid && tag_older(i_kill.tag, tag_r);
  assign merged = (acc & take_new) | take_ones | (old_data & ~(take_new | take_ones));
  assign write_free = !wreq_r.valid || i_wgnt;
  assign gq_pop = eg_complete && old_valid && write_free && state_r != EL_ABORT;
  assign old_pop = gq_pop || (state_r == EL_ABORT && old_valid);
  assign o_wreq = wreq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wreq_r <= '0;
      gq_head_r <= '0;
      gq_count_r <= '0;
    end else begin
      if (i_wgnt) begin
        wreq_r.valid <= 1'b0;
      end
      if (gq_pop) begin
        wreq_r <= '{valid: 1'b1, preg: g.preg, eg: g.eg, tag: tag_r, data: merged};
        gq_head_r <= gq_head_r + 1'b1;
      end

      // An EG completed in the kill cycle is dropped too. The buffer behind refuses killed writes
      // only while the kill is valid, and this one would reach it a cycle later.
      if (write_killed) begin
        wreq_r.valid <= 1'b0;
      end
      if (state_r == EL_ABORT) begin
        gq_count_r <= '0;
      end else begin
        gq_count_r <= gq_count_r + (GQ_W + 1)'(gq_push) - (GQ_W + 1)'(gq_pop);
      end
    end
  end

  // sequence
  logic queues_empty;
  logic walk_finished;
  logic rd_done_sent_r;
  logic port_old_r;
  logic port_data_r;

  assign queues_empty  = a_empty && b_empty && old_empty;
  assign walk_finished = walk_done && !d_valid;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      EL_IDLE: begin
        if (i_start && !(i_kill.valid && tag_older(i_kill.tag, i_tag))) state_nxt = EL_MASK;
      end
      EL_MASK: begin
        if (v0_got_r == v0_need) begin
          if (i_defer && i_kept.valid) state_nxt = EL_REPORT;
          else if (i_defer) state_nxt = EL_CHECK;
          else if (i_store) state_nxt = EL_COMMIT;
          else state_nxt = EL_ACCESS;
        end
      end
      EL_CHECK: begin
        if ((walk_finished || (flush_r && !d_valid)) && !check_go && !hit) state_nxt = EL_REPORT;
      end
      EL_REPORT: begin
        if (i_chk_ready) state_nxt = i_store ? EL_COMMIT : EL_ACCESS;
      end
      EL_COMMIT: begin
        if (i_commit_ok) state_nxt = EL_ACCESS;
      end
      EL_ACCESS: begin
        if (walk_finished) state_nxt = EL_FINISH;
      end
      EL_FINISH: begin
        if (pass_load_r && gq_count_r == '0 && !wreq_r.valid && reads_idle) state_nxt = EL_IDLE;
        if (pass_store_r && writes_idle) state_nxt = EL_IDLE;
      end
      default: begin
        if (reads_idle && queues_empty && !d_valid && ar_idle) state_nxt = EL_IDLE;
      end
    endcase
    if (killed && state_r != EL_IDLE && state_r != EL_ABORT) state_nxt = EL_ABORT;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EL_IDLE;
      port_old_r <= 1'b0;
      port_data_r <= 1'b0;
      tag_r <= '0;
      pass_check_r <= 1'b0;
      pass_store_r <= 1'b0;
      pass_load_r <= 1'b0;
      v0_req_r <= '0;
      v0_got_r <= '0;
      flush_r <= 1'b0;
      fault_r <= 1'b0;
      trap_r <= 1'b0;
      cut_r <= '0;
      cause_r <= '0;
      fault_addr_r <= '0;
      rd_done_sent_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      port_old_r <= state_nxt != EL_IDLE && !i_store;
      port_data_r <= state_nxt != EL_IDLE;

      case (state_r)
        EL_IDLE: begin
          if (i_start && !(i_kill.valid && tag_older(i_kill.tag, i_tag))) begin
            tag_r <= i_tag;
            v0_req_r <= '0;
            v0_got_r <= '0;
            fault_r <= 1'b0;
            trap_r <= 1'b0;
            cut_r <= i_evl;
            rd_done_sent_r <= 1'b0;
          end
        end
        EL_MASK: begin
          if (b_push && b_ready) begin
            v0_req_r <= v0_req_r + 1'b1;
          end
          if (b_valid) begin
            v0_got_r <= v0_got_r + 1'b1;
          end
          if (v0_got_r == v0_need) begin
            // The check has already answered a trap at the first element, so the report repeats
            // it instead of walking the access against regions that may have changed since.
            if (i_defer && i_kept.valid) begin
              fault_r <= 1'b1;
              trap_r <= 1'b1;
              cut_r <= i_vstart;
              cause_r <= i_store ?
                  (i_kept.misaligned ? CAUSE_ST_MISALIGN : CAUSE_ST_ACCESS) :
                  (i_kept.misaligned ? CAUSE_LD_MISALIGN : CAUSE_LD_ACCESS);
              fault_addr_r <= i_kept.addr;
            end else if (i_defer) begin
              pass_check_r <= 1'b1;
            end else if (!i_store) begin
              pass_load_r <= 1'b1;
            end
          end
        end
        EL_CHECK: begin
          if (hit) begin
            flush_r <= 1'b1;
            fault_r <= 1'b1;
            trap_r <= !i_ff || seen_elem == '0;
            cut_r <= seen_elem;
            cause_r <= i_store ? (seen_misaligned ? CAUSE_ST_MISALIGN : CAUSE_ST_ACCESS) :
                (seen_misaligned ? CAUSE_LD_MISALIGN : CAUSE_LD_ACCESS);
            fault_addr_r <= seen_addr;
          end
          if ((walk_finished || (flush_r && !d_valid)) && !check_go && !hit) begin
            pass_check_r <= 1'b0;
            flush_r <= 1'b0;
          end
        end
        EL_REPORT: begin
          if (i_chk_ready) begin
            pass_load_r <= !i_store;
          end
        end
        EL_COMMIT: begin
          if (i_commit_ok) begin
            pass_store_r <= 1'b1;
          end
        end
        EL_FINISH: begin
          if (queues_empty && !rd_done_sent_r) begin
            rd_done_sent_r <= 1'b1;
          end
          if (pass_load_r && gq_count_r == '0 && !wreq_r.valid && reads_idle) begin
            pass_load_r <= 1'b0;
          end
          if (pass_store_r && writes_idle) begin
            pass_store_r <= 1'b0;
          end
        end
        default: ;
      endcase

      // the mask eg counters also run in the cycle the walk starts
      if (state_r == EL_ABORT) begin
        pass_check_r <= 1'b0;
        pass_store_r <= 1'b0;
        pass_load_r <= 1'b0;
        flush_r <= 1'b0;
      end

      // no element leaves after the kill cycle
      if (killed) begin
        pass_check_r <= 1'b0;
        pass_load_r  <= 1'b0;
      end
    end
  end

  // the mask arrives in request order
  always_ff @(posedge i_clk) begin
    if (state_r == EL_MASK && b_valid) begin
      v0_r[v0_got_r[EG_W-1:0]] <= b_data;
    end
  end

  // reports
  assign o_busy = state_r != EL_IDLE;
  assign o_port_old = port_old_r;
  assign o_port_data = port_data_r;
  assign o_chk_valid = state_r == EL_REPORT;
  assign o_chk_fault = fault_r;
  assign o_chk_trap = trap_r;
  assign o_chk_cause = cause_r;
  assign o_chk_elem = cut_r;
  assign o_chk_data = trap_r ? fault_addr_r : '0;
  assign o_go = state_r == EL_COMMIT && i_commit_ok;
  assign o_rd_done = state_r == EL_FINISH && queues_empty && !rd_done_sent_r;
  assign o_issued = state_r == EL_ACCESS && walk_finished && pass_store_r;
  assign o_ld_done = state_r == EL_FINISH && pass_load_r && gq_count_r == '0 && !wreq_r.valid &&
      reads_idle;
  assign o_bdone = state_r == EL_FINISH && pass_store_r && writes_idle;

`ifndef SYNTHESIS
  logic unused_ok;
  assign unused_ok = ^{owner_unused, last_unused, mark_unused, active_unused};

  gq_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gq_count_r <= (GQ_W + 1)'(GQ_DEPTH));

  port_old_matches_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    port_old_r == (state_r != EL_IDLE && !i_store));

  port_data_matches_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_data_r == (state_r != EL_IDLE));

  eg_responses_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gq_count_r != '0 |-> resp_count_r <= g.count);

  // Each read in flight is marked with the run of the engine that sent it, in issue order, which is
  // the order responses are taken in. Outside an abort every response taken must be of the running
  // access, and every EG written must hold exactly its own responses.
  localparam int unsigned READ_W = $clog2(AXI_MAX_RD);

  logic [7:0] run_r;
  logic [7:0] read_run_r[AXI_MAX_RD];
  logic [READ_W-1:0] read_head_r;
  logic [READ_W-1:0] read_tail_r;
  logic [5:0] own_taken_r;
  logic own_take;

  assign own_take = r_take && state_r != EL_ABORT && read_run_r[read_head_r] == run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
      read_head_r <= '0;
      read_tail_r <= '0;
      own_taken_r <= '0;
    end else begin
      if (state_r == EL_IDLE && state_nxt != EL_IDLE) begin
        run_r <= run_r + 1'b1;
        own_taken_r <= '0;
      end else if (gq_pop) begin
        own_taken_r <= 6'(own_take);
      end else if (own_take) begin
        own_taken_r <= own_taken_r + 1'b1;
      end
      if (d_ar) begin
        read_run_r[read_tail_r] <= run_r;
        read_tail_r <= read_tail_r + 1'b1;
      end
      if (r_take) begin
        read_head_r <= read_head_r + 1'b1;
      end
    end
  end

  response_of_running_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_take && state_r != EL_ABORT |-> read_run_r[read_head_r] == run_r);

  eg_of_own_responses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gq_pop |-> own_taken_r == g.count);

  // an answered trap is neither checked again nor followed by any access
  kept_trap_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r != EL_IDLE && i_defer && i_kept.valid |-> !check_go && !d_ar && !d_aw);

  no_write_after_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_killed |=> !wreq_r.valid);
`endif

endmodule
