module scp_lsu_elem
  import scp_pkg::*;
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

  localparam int unsigned DQ_DEPTH = 4;
  localparam int unsigned DQ_W = $clog2(DQ_DEPTH);
  localparam int unsigned RT_DEPTH = AXI_MAX_RD;
  localparam int unsigned RT_W = $clog2(RT_DEPTH);
  localparam int unsigned BT_DEPTH = AXI_MAX_WR;
  localparam int unsigned BT_W = $clog2(BT_DEPTH);
  localparam int unsigned GQ_DEPTH = 4;
  localparam int unsigned GQ_W = $clog2(GQ_DEPTH);
  localparam int unsigned V0_EGS = EG_PER_REG;
  localparam int unsigned PROD_W = AXI_ADDR_W + VL_W;
  localparam int unsigned SUM_W = PROD_W + 1;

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

  // one element, or one eg with no element, on its way to the address stage
  typedef struct packed {
    logic [VL_W-1:0]   elem;
    logic [2:0]        field;
    logic [GEG_W-1:0]  geg;
    logic              active;
    logic              eg_last;
    logic [PROD_W-1:0] product;
  } desc_t;

  // one read on the bus
  typedef struct packed {
    logic [4:0]            pos;
    logic [4:0]            lane;
    logic [AXI_ADDR_W-1:0] addr;
  } rtrack_t;

  // one destination eg waiting for its data
  typedef struct packed {
    preg_t            preg;
    logic [EG_W-1:0]  eg;
    logic [GEG_W-1:0] geg;
    logic [5:0]       count;
  } egq_t;

  el_state_e state_r;
  tag_t tag_r;
  logic killed;
  logic pass_check;
  logic pass_store;
  logic pass_load;
  sew_e eew;
  logic [AXI_ADDR_W-1:0] elem_bytes;
  logic [GEG_W:0] field_egs;
  logic [5:0] elems_per_eg;

  // a store that has started writing is never killed
  assign killed = i_kill.valid && tag_older(i_kill.tag, tag_r) && !pass_store;
  assign field_egs = (GEG_W + 1)'(EG_PER_REG) << i_rlog;
  assign elems_per_eg = 6'd32 >> i_dshift;
  assign elem_bytes = AXI_ADDR_W'(1) << i_dshift;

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
  vlen_t body_end;
  vlen_t vl_eff;

  assign body_end = cut_r;
  assign vl_eff   = (fault_r && !trap_r) ? cut_r : i_evl;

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

  scp_lsu_fetch #(
      .MARK_W(1)
  ) u_fetch_a (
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

  scp_lsu_fetch #(
      .MARK_W(1)
  ) u_fetch_b (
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

  scp_lsu_fetch #(
      .MARK_W(1)
  ) u_fetch_old (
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

  // element walk
  logic walking;
  logic walk_stop;
  vlen_t w_elem_r;
  logic [2:0] w_field_r;
  logic [GEG_W-1:0] w_geg_r;
  logic w_in_eg_r;
  logic w_done_r;
  vlen_t walk_end;
  vlen_t eg_lo;
  vlen_t eg_hi;
  vlen_t body_lo;
  vlen_t body_hi;
  logic eg_has_body;
  logic w_active;
  desc_t w_desc;
  logic w_emit;
  logic w_need_idx;
  logic w_need_data;
  logic w_need_old;
  logic w_step;
  logic w_blocked;
  logic [4:0] data_eg;
  logic [4:0] idx_eg_pos;
  logic dq_full;
  logic dq_push;
  logic flush_r;
  logic d_fault_found;
  logic hit_r;
  vlen_t seen_elem_r;
  logic [AXI_ADDR_W-1:0] seen_addr_r;
  logic seen_misaligned_r;

  assign walking = (state_r == EL_CHECK || state_r == EL_ACCESS) && !w_done_r;
  assign walk_end = pass_check ? i_evl : body_end;
  assign w_active = i_vm || v0_r[w_elem_r[9:8]][w_elem_r[7:0]];

  // body of the current destination eg
  assign eg_lo = vlen_t'(w_geg_r) << (3'd5 - {1'b0, i_dshift});
  assign eg_hi = eg_lo + vlen_t'(elems_per_eg);
  assign body_lo = (eg_lo > i_vstart) ? eg_lo : i_vstart;
  assign body_hi = (eg_hi < body_end) ? eg_hi : body_end;
  assign eg_has_body = body_lo < body_hi;

  always_comb begin
    w_desc = '0;
    w_desc.elem = w_elem_r;
    w_desc.field = w_field_r;
    w_desc.geg = w_geg_r;
    w_emit = 1'b0;
    w_need_old = 1'b0;
    if (pass_load) begin
      w_emit = 1'b1;
      w_desc.active = (w_in_eg_r || eg_has_body) && w_active;
      if (!w_in_eg_r) begin
        w_desc.elem = body_lo;
        w_desc.active = eg_has_body && (i_vm || v0_r[body_lo[9:8]][body_lo[7:0]]);
        w_need_old = 1'b1;
      end
      w_desc.eg_last = !eg_has_body || (w_desc.elem + 1'b1 == body_hi);
    end else begin
      w_emit = w_active;
      w_desc.active = w_active;
      w_desc.eg_last = 1'b0;
    end
    w_desc.product = PROD_W'($signed({1'b0, w_desc.elem}) * $signed(i_stride));
  end

  assign w_need_idx = w_emit && w_desc.active && i_indexed;
  assign w_need_data = w_emit && w_desc.active && pass_store;
  assign w_blocked = (w_emit && dq_full) || (w_need_idx && !(pass_store ? b_ready : a_ready)) ||
      (w_need_data && !a_ready) || (w_need_old && !old_ready);
  assign walk_stop = walking && !pass_load && w_elem_r >= walk_end;
  // The walk may emit one element past a fault, which the flush then discards, so that the
  // address stage's region check does not gate the walk in the same cycle.
  assign w_step = walking && !walk_stop && !w_blocked && !flush_r;
  assign dq_push = w_step && w_emit;

  // register-file addresses of the element's index, data and old destination eg
  // register and eg within the group, in 32-byte units
  assign idx_eg_pos = 5'((w_desc.elem << i_ishift) >> 5);
  assign data_eg = 5'((w_desc.elem << i_dshift) >> 5);

  always_comb begin
    a_push = 1'b0;
    a_preg = '0;
    a_eg   = '0;
    b_push = 1'b0;
    b_preg = '0;
    b_eg   = '0;
    if (state_r == EL_MASK) begin
      b_push = v0_req_r < v0_need;
      b_preg = i_pv0;
      b_eg   = v0_req_r[EG_W-1:0];
    end else if (w_step) begin
      if (pass_store) begin
        a_push = w_need_data;
        a_preg = i_pvd_old[(3'(w_desc.field)<<i_rlog)+3'(data_eg[4:2])];
        a_eg   = data_eg[1:0];
        b_push = w_need_idx;
        b_preg = i_pvs2[idx_eg_pos[4:2]];
        b_eg   = idx_eg_pos[1:0];
      end else begin
        a_push = w_need_idx;
        a_preg = i_pvs2[idx_eg_pos[4:2]];
        a_eg   = idx_eg_pos[1:0];
      end
    end
  end

  // old values are skipped wherever every element of the eg is new or agnostic
  assign old_push = w_step && w_need_old;
  assign old_skip = eg_lo >= i_vstart && (i_vm || i_vma) &&
      (eg_hi <= body_end || (i_vta && !trap_r));
  assign old_preg = i_pvd_old[(3'(w_field_r)<<i_rlog)+3'(w_geg_r[GEG_W-1:EG_W])];
  assign old_eg = w_geg_r[EG_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_elem_r  <= '0;
      w_field_r <= '0;
      w_geg_r   <= '0;
      w_in_eg_r <= 1'b0;
      w_done_r  <= 1'b0;
    end else if (state_r != EL_CHECK && state_r != EL_ACCESS) begin
      w_elem_r  <= i_vstart;
      w_field_r <= '0;
      w_geg_r   <= '0;
      w_in_eg_r <= 1'b0;
      w_done_r  <= 1'b0;
    end else if (walk_stop) begin
      w_done_r <= 1'b1;
    end else if (w_step) begin
      if (pass_load) begin
        if (w_desc.eg_last) begin
          w_in_eg_r <= 1'b0;
          if ({1'b0, w_geg_r} + 1'b1 == field_egs) begin
            w_geg_r   <= '0;
            w_field_r <= w_field_r + 1'b1;
            w_done_r  <= w_field_r == i_nf;
          end else begin
            w_geg_r <= w_geg_r + 1'b1;
          end
        end else begin
          w_in_eg_r <= 1'b1;
          w_elem_r  <= w_desc.elem + 1'b1;
        end
      end else if (!w_active || w_field_r == i_nf) begin
        w_field_r <= '0;
        w_elem_r  <= w_elem_r + 1'b1;
      end else begin
        w_field_r <= w_field_r + 1'b1;
      end
    end
  end

  // descriptor queue
  desc_t dq_r[DQ_DEPTH];
  logic [DQ_W-1:0] dq_head_r;
  logic [DQ_W:0] dq_count_r;
  desc_t d;
  logic dq_valid;
  logic dq_pop;

  assign dq_full = dq_count_r == (DQ_W + 1)'(DQ_DEPTH);
  assign dq_valid = dq_count_r != '0;
  assign d = dq_r[dq_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dq_head_r  <= '0;
      dq_count_r <= '0;
    end else begin
      if (dq_pop) begin
        dq_head_r <= dq_head_r + 1'b1;
      end
      dq_count_r <= dq_count_r + (DQ_W + 1)'(dq_push) - (DQ_W + 1)'(dq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (dq_push) begin
      dq_r[DQ_W'(dq_head_r+DQ_W'(dq_count_r))] <= w_desc;
    end
  end

  // address stage
  logic d_need_idx;
  logic d_need_data;
  logic d_inputs;
  eg_data_t idx_eg;
  logic [AXI_ADDR_W-1:0] index_value;
  logic [SUM_W-1:0] d_offset;
  logic [SUM_W-1:0] d_sum;
  logic [AXI_ADDR_W-1:0] d_addr;
  logic d_outside;
  logic d_misaligned;
  logic d_inside;
  logic d_fault;
  logic d_go;
  logic [4:0] d_pos;
  logic [5:0] eg_count_r;

  assign d_need_idx = d.active && i_indexed;
  assign d_need_data = d.active && pass_store;
  assign idx_eg = pass_store ? b_data : a_data;
  assign d_inputs = (!d_need_idx || (pass_store ? b_valid : a_valid)) && (!d_need_data || a_valid);

  always_comb begin
    logic [4:0] idx_pos;
    idx_pos = 5'(d.elem << i_ishift);
    index_value = AXI_ADDR_W'(idx_eg >> {idx_pos, 3'd0});
    case (i_ishift)
      2'd0: index_value = index_value & 32'h0000_00ff;
      2'd1: index_value = index_value & 32'h0000_ffff;
      default: ;
    endcase
  end

  // the sum is kept wide, so an address below 0 or past 2^32 is seen and faults
  assign d_offset = i_indexed ? SUM_W'(index_value) : SUM_W'($signed(d.product));
  assign d_sum = SUM_W'(i_base) + d_offset + (SUM_W'(d.field) << i_dshift);
  assign d_addr = d_sum[AXI_ADDR_W-1:0];
  assign d_outside = d_sum[SUM_W-1:AXI_ADDR_W] != '0;
  assign d_misaligned = (d_addr & (elem_bytes - 1'b1)) != '0;
  assign d_pos = 5'(d.elem << i_dshift);

  scp_lsu_region u_region (
      .i_regions(i_regions),
      .i_first  (d_addr[AXI_ADDR_W-1:5]),
      .i_last   (d_addr[AXI_ADDR_W-1:5]),
      .i_write  (i_store),
      .o_inside (d_inside)
  );

  assign d_fault = d_misaligned || d_outside || !d_inside;

  // bus-side space
  logic ar_valid_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [AXI_ID_W-1:0] ar_id_r;
  logic [RT_W:0] rt_count_r;
  logic aw_valid_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic w_valid_r;
  eg_data_t w_data_r;
  logic [AXI_STRB_W-1:0] w_strb_r;
  logic [BT_W:0] bt_count_r;
  logic [GQ_W:0] gq_count_r;
  logic ar_space;
  logic aw_space;
  logic gq_space;

  assign ar_space = (!ar_valid_r || i_axi_arready) && rt_count_r != (RT_W + 1)'(RT_DEPTH);
  assign aw_space = (!aw_valid_r || i_axi_awready) && (!w_valid_r || i_axi_wready) &&
      bt_count_r != (BT_W + 1)'(BT_DEPTH);
  assign gq_space = gq_count_r != (GQ_W + 1)'(GQ_DEPTH);

  always_comb begin
    d_go = 1'b0;
    if (dq_valid && d_inputs) begin
      if (flush_r || pass_check) begin
        d_go = 1'b1;
      end else if (pass_store) begin
        d_go = !d.active || aw_space;
      end else begin
        d_go = (!d.active || ar_space) && (!d.eg_last || gq_space);
      end
    end
  end

  assign dq_pop = d_go || (state_r == EL_ABORT && dq_valid);
  assign a_pop  = d_go && (pass_store ? d_need_data : d_need_idx);
  assign b_pop  = (state_r == EL_MASK) ? b_valid : (d_go && pass_store && d_need_idx);

  logic d_ar;
  logic d_aw;

  // A fault found in the check is recorded a cycle later from the element kept in that cycle, to
  // keep the region compare off the result registers. The elements checked in between are discarded
  // by the flush.
  assign d_fault_found = d_go && !flush_r && !hit_r && pass_check && d.active && d_fault;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
    end else begin
      hit_r <= d_fault_found;
    end
  end

  always_ff @(posedge i_clk) begin
    seen_elem_r <= d.elem;
    seen_addr_r <= d_addr;
    seen_misaligned_r <= d_misaligned;
  end
  assign d_ar = d_go && !flush_r && pass_load && d.active;
  assign d_aw = d_go && !flush_r && pass_store && d.active;

  // read channel
  rtrack_t rt_r[RT_DEPTH];
  logic [RT_W-1:0] rt_head_r;
  logic r_take;
  logic next_reads;
  logic [4:0] r_lane;
  logic [4:0] r_pos;

  assign o_axi_arvalid = ar_valid_r && i_rst_n;
  assign o_axi_arid = ar_id_r;
  assign o_axi_araddr = ar_addr_r;
  assign o_axi_arsize = {1'b0, i_dshift};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_addr_r  <= '0;
      ar_id_r    <= '0;
    end else begin
      if (ar_valid_r && i_axi_arready) begin
        ar_valid_r <= 1'b0;
      end
      if (d_ar) begin
        ar_valid_r <= 1'b1;
        ar_addr_r  <= d_addr;
        ar_id_r    <= AXI_ID_W'(rt_head_r + RT_W'(rt_count_r));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_ar) begin
      rt_r[RT_W'(rt_head_r+RT_W'(rt_count_r))] <= '{pos: d_pos, lane: d_addr[4:0], addr: d_addr};
    end
  end

  // write channels
  logic [AXI_ADDR_W-1:0] bt_addr_r[BT_DEPTH];
  logic [BT_W-1:0] bt_head_r;
  eg_data_t store_elem;
  logic b_take;

  always_comb begin
    store_elem = a_data >> {d_pos, 3'd0};
    case (i_dshift)
      2'd0: store_elem = store_elem & eg_data_t'(32'h0000_00ff);
      2'd1: store_elem = store_elem & eg_data_t'(32'h0000_ffff);
      default: store_elem = store_elem & eg_data_t'(32'hffff_ffff);
    endcase
  end

  assign o_axi_awvalid = aw_valid_r && i_rst_n;
  assign o_axi_awaddr = aw_addr_r;
  assign o_axi_awsize = {1'b0, i_dshift};
  assign o_axi_wvalid = w_valid_r && i_rst_n;
  assign o_axi_wdata = w_data_r;
  assign o_axi_wstrb = w_strb_r;
  assign o_axi_bready = i_rst_n;
  assign b_take = i_axi_bvalid && bt_count_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_addr_r  <= '0;
      w_valid_r  <= 1'b0;
      w_data_r   <= '0;
      w_strb_r   <= '0;
      bt_head_r  <= '0;
      bt_count_r <= '0;
    end else begin
      if (aw_valid_r && i_axi_awready) begin
        aw_valid_r <= 1'b0;
      end
      if (w_valid_r && i_axi_wready) begin
        w_valid_r <= 1'b0;
      end
      if (d_aw) begin
        aw_valid_r <= 1'b1;
        aw_addr_r  <= d_addr;
        w_valid_r  <= 1'b1;
        w_data_r   <= store_elem << {d_addr[4:0], 3'd0};
        w_strb_r   <= ((AXI_STRB_W'(1) << elem_bytes[2:0]) - 1'b1) << d_addr[4:0];
      end
      if (b_take) begin
        bt_head_r <= bt_head_r + 1'b1;
      end
      bt_count_r <= bt_count_r + (BT_W + 1)'(d_aw) - (BT_W + 1)'(b_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_aw) begin
      bt_addr_r[BT_W'(bt_head_r+BT_W'(bt_count_r))] <= d_addr;
    end
  end

  assign o_bdone = state_r == EL_FINISH && pass_store && bt_count_r == '0 && !aw_valid_r &&
      !w_valid_r;
  assign o_berr_valid = b_take && i_axi_bresp[1];
  assign o_berr_resp = i_axi_bresp;
  assign o_berr_addr = bt_addr_r[bt_head_r];

  // destination egs in walk order
  egq_t gq_r[GQ_DEPTH];
  logic [GQ_W-1:0] gq_head_r;
  egq_t g;
  logic gq_push;
  logic gq_pop;
  logic [5:0] resp_count_r;
  logic eg_complete;

  assign gq_push = d_go && !flush_r && pass_load && d.eg_last;
  assign g = gq_r[gq_head_r];
  assign eg_complete = gq_count_r != '0 && resp_count_r == g.count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
          preg: i_pvd[(3'(d.field)<<i_rlog)+3'(d.geg[GEG_W-1:EG_W])],
          eg: d.geg[EG_W-1:0],
          geg: d.geg,
          count: eg_count_r + 6'(d_ar)
      };
    end
  end

  // Read data. Every read in flight has its own id, so responses can return in any order. Each
  // is parked under its id and taken into the eg in issue order.
  eg_data_t acc_r;
  logic [RT_DEPTH-1:0][ELEN-1:0] rbuf_r;
  logic [RT_DEPTH-1:0] rgot_r;
  logic [AXI_ID_W-1:0] r_id;
  logic r_arrive;
  logic [ELEN-1:0] r_head_elem;

  assign o_axi_rready = i_rst_n;
  assign r_arrive = i_axi_rvalid;
  assign r_id = i_axi_rid;
  // The first response of the next eg is taken in the cycle the complete one is written out,
  // unless an eg with no reads is queued in between.
  assign next_reads = gq_count_r == (GQ_W + 1)'(1) || gq_r[GQ_W'(gq_head_r+1'b1)].count != '0;
  assign r_take = rt_count_r != '0 && rgot_r[rt_head_r] &&
      (!eg_complete || (gq_pop && next_reads) || state_r == EL_ABORT);
  assign r_lane = rt_r[r_id].lane;
  assign r_pos = rt_r[rt_head_r].pos;
  assign r_head_elem = rbuf_r[rt_head_r];
  assign o_rerr_valid = r_arrive && i_axi_rresp[1];
  assign o_rerr_resp = i_axi_rresp;
  assign o_rerr_addr = rt_r[r_id].addr;

  always_ff @(posedge i_clk) begin
    if (r_arrive) begin
      rbuf_r[r_id] <= ELEN'(i_axi_rdata >> {r_lane, 3'd0});
    end
    if (r_take) begin
      case (i_dshift)
        2'd0: acc_r[{r_pos, 3'd0}+:8] <= r_head_elem[7:0];
        2'd1: acc_r[{r_pos, 3'd0}+:16] <= r_head_elem[15:0];
        default: acc_r[{r_pos, 3'd0}+:32] <= r_head_elem;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rt_head_r <= '0;
      rt_count_r <= '0;
      rgot_r <= '0;
      resp_count_r <= '0;
    end else begin
      if (r_take) begin
        rt_head_r <= rt_head_r + 1'b1;
        rgot_r[rt_head_r] <= 1'b0;
      end
      if (r_arrive) begin
        rgot_r[r_id] <= 1'b1;
      end
      rt_count_r <= rt_count_r + (RT_W + 1)'(d_ar) - (RT_W + 1)'(r_take);
      if (gq_pop) begin
        resp_count_r <= 6'(r_take);
      end else if (r_take) begin
        resp_count_r <= resp_count_r + 1'b1;
      end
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

  assign merged = (acc_r & take_new) | take_ones | (old_data & ~(take_new | take_ones));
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
      if (i_wgnt || (i_kill.valid && tag_older(i_kill.tag, wreq_r.tag))) begin
        wreq_r.valid <= 1'b0;
      end
      if (gq_pop) begin
        wreq_r <= '{valid: 1'b1, preg: g.preg, eg: g.eg, tag: tag_r, data: merged};
        gq_head_r <= gq_head_r + 1'b1;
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

  assign queues_empty  = a_empty && b_empty && old_empty;
  assign walk_finished = w_done_r && !dq_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= EL_IDLE;
      tag_r <= '0;
      pass_check <= 1'b0;
      pass_store <= 1'b0;
      pass_load <= 1'b0;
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
      case (state_r)
        EL_IDLE: begin
          if (i_start && !(i_kill.valid && tag_older(i_kill.tag, i_tag))) begin
            state_r <= EL_MASK;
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
            if (i_defer) begin
              state_r <= EL_CHECK;
              pass_check <= 1'b1;
            end else if (i_store) begin
              state_r <= EL_COMMIT;
            end else begin
              state_r   <= EL_ACCESS;
              pass_load <= 1'b1;
            end
          end
        end
        EL_CHECK: begin
          if (hit_r) begin
            flush_r <= 1'b1;
            fault_r <= 1'b1;
            trap_r <= !i_ff || seen_elem_r == '0;
            cut_r <= seen_elem_r;
            cause_r <= i_store ? (seen_misaligned_r ? CAUSE_ST_MISALIGN : CAUSE_ST_ACCESS) :
                (seen_misaligned_r ? CAUSE_LD_MISALIGN : CAUSE_LD_ACCESS);
            fault_addr_r <= seen_addr_r;
          end
          if ((walk_finished || (flush_r && !dq_valid)) && !d_fault_found && !hit_r) begin
            state_r <= EL_REPORT;
            pass_check <= 1'b0;
            flush_r <= 1'b0;
          end
        end
        EL_REPORT: begin
          if (i_chk_ready) begin
            state_r   <= i_store ? EL_COMMIT : EL_ACCESS;
            pass_load <= !i_store;
          end
        end
        EL_COMMIT: begin
          if (i_commit_ok) begin
            state_r <= EL_ACCESS;
            pass_store <= 1'b1;
          end
        end
        EL_ACCESS: begin
          if (walk_finished) begin
            state_r <= EL_FINISH;
          end
        end
        EL_FINISH: begin
          if (queues_empty && !rd_done_sent_r) begin
            rd_done_sent_r <= 1'b1;
          end
          if (pass_load && gq_count_r == '0 && !wreq_r.valid && rt_count_r == '0) begin
            state_r   <= EL_IDLE;
            pass_load <= 1'b0;
          end
          if (pass_store && bt_count_r == '0 && !aw_valid_r && !w_valid_r) begin
            state_r <= EL_IDLE;
            pass_store <= 1'b0;
          end
        end
        default: begin
          if (rt_count_r == '0 && queues_empty && !dq_valid && !ar_valid_r) begin
            state_r <= EL_IDLE;
          end
        end
      endcase

      // the mask eg counters also run in the cycle the walk starts
      if (state_r == EL_ABORT) begin
        pass_check <= 1'b0;
        pass_store <= 1'b0;
        pass_load <= 1'b0;
        flush_r <= 1'b0;
      end
      if (killed && state_r != EL_IDLE && state_r != EL_ABORT) begin
        state_r <= EL_ABORT;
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
  assign o_chk_valid = state_r == EL_REPORT;
  assign o_chk_fault = fault_r;
  assign o_chk_trap = trap_r;
  assign o_chk_cause = cause_r;
  assign o_chk_elem = cut_r;
  assign o_chk_data = trap_r ? fault_addr_r : '0;
  assign o_go = state_r == EL_COMMIT && i_commit_ok;
  assign o_rd_done = state_r == EL_FINISH && queues_empty && !rd_done_sent_r;
  assign o_issued = state_r == EL_ACCESS && walk_finished && pass_store;
  assign o_ld_done = state_r == EL_FINISH && pass_load && gq_count_r == '0 && !wreq_r.valid &&
      rt_count_r == '0;

`ifndef SYNTHESIS
  logic unused_ok;
  assign unused_ok = ^{owner_unused, last_unused, mark_unused, active_unused};

  reads_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rt_count_r <= (RT_W + 1)'(RT_DEPTH));

  writes_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bt_count_r <= (BT_W + 1)'(BT_DEPTH));

  r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_axi_rvalid |-> rt_count_r != '0 && !rgot_r[i_axi_rid]);

  b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_axi_bvalid |-> bt_count_r != '0);

  ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ));

  aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ));

  eg_responses_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gq_count_r != '0 |-> resp_count_r <= g.count);
`endif

endmodule
