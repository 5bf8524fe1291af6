module scp_lsu_elem_addr
  import scp_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_walk,
    input  logic                                  i_mask_phase,
    input  logic                                  i_abort,
    input  logic                                  i_pass_check,
    input  logic                                  i_pass_store,
    input  logic                                  i_pass_load,
    input  logic                                  i_flush,
    input  logic                                  i_trap,
    input  vlen_t                                 i_cut,
    input  logic                                  i_store,
    input  logic                                  i_indexed,
    input  logic     [           1:0]             i_dshift,
    input  logic     [           1:0]             i_ishift,
    input  logic     [           2:0]             i_nf,
    input  logic     [           1:0]             i_rlog,
    input  logic     [AXI_ADDR_W-1:0]             i_base,
    input  logic     [AXI_ADDR_W-1:0]             i_stride,
    input  vlen_t                                 i_vstart,
    input  vlen_t                                 i_evl,
    input  logic                                  i_vm,
    input  logic                                  i_vta,
    input  logic                                  i_vma,
    input  logic     [EG_PER_REG-1:0][  DLEN-1:0] i_v0,
    input  logic     [        EG_W:0]             i_v0_req,
    input  logic     [        EG_W:0]             i_v0_need,
    input  logic     [   MAX_GRP-1:0][PREG_W-1:0] i_pvd_old,
    input  logic     [   MAX_GRP-1:0][PREG_W-1:0] i_pvs2,
    input  preg_t                                 i_pv0,
    input  region_t  [   NREGION-1:0]             i_regions,
    output logic                                  o_a_push,
    input  logic                                  i_a_ready,
    output preg_t                                 o_a_preg,
    output logic     [      EG_W-1:0]             o_a_eg,
    output logic                                  o_b_push,
    input  logic                                  i_b_ready,
    output preg_t                                 o_b_preg,
    output logic     [      EG_W-1:0]             o_b_eg,
    output logic                                  o_old_push,
    input  logic                                  i_old_ready,
    output logic                                  o_old_skip,
    output preg_t                                 o_old_preg,
    output logic     [      EG_W-1:0]             o_old_eg,
    input  logic                                  i_a_valid,
    input  eg_data_t                              i_a_data,
    output logic                                  o_a_pop,
    input  logic                                  i_b_valid,
    input  eg_data_t                              i_b_data,
    output logic                                  o_b_pop,
    input  logic                                  i_ar_space,
    input  logic                                  i_aw_space,
    input  logic                                  i_gq_space,
    output logic                                  o_walk_done,
    output logic                                  o_d_valid,
    output logic     [           2:0]             o_d_field,
    output logic     [     GEG_W-1:0]             o_d_geg,
    output logic                                  o_d_eg_last,
    output logic                                  o_d_go,
    output logic                                  o_d_ar,
    output logic                                  o_d_aw,
    output logic     [AXI_ADDR_W-1:0]             o_d_addr,
    output logic     [           4:0]             o_d_pos,
    output logic                                  o_check_go,
    output logic                                  o_hit,
    output vlen_t                                 o_seen_elem,
    output logic     [AXI_ADDR_W-1:0]             o_seen_addr,
    output logic                                  o_seen_misaligned
);

  localparam int unsigned DQ_DEPTH = 4;
  localparam int unsigned DQ_W = $clog2(DQ_DEPTH);
  localparam int unsigned PROD_W = AXI_ADDR_W + VL_W;
  localparam int unsigned SUM_W = PROD_W + 1;

  // one element, or one eg with no element, on its way to the address stage
  typedef struct packed {
    logic [VL_W-1:0]   elem;
    logic [2:0]        field;
    logic [GEG_W-1:0]  geg;
    logic              active;
    logic              eg_last;
    logic [PROD_W-1:0] product;
  } desc_t;

  logic [AXI_ADDR_W-1:0] elem_bytes;
  logic [GEG_W:0] field_egs;
  logic [5:0] elems_per_eg;
  vlen_t body_end;

  assign field_egs = (GEG_W + 1)'(EG_PER_REG) << i_rlog;
  assign elems_per_eg = 6'd32 >> i_dshift;
  assign elem_bytes = AXI_ADDR_W'(1) << i_dshift;
  assign body_end = i_cut;

  // register-file requests of the walk
  logic a_push;
  preg_t a_preg;
  logic [EG_W-1:0] a_eg;
  logic b_push;
  preg_t b_preg;
  logic [EG_W-1:0] b_eg;
  logic old_push;
  logic old_skip;
  preg_t old_preg;
  logic [EG_W-1:0] old_eg;
  logic a_pop;
  logic b_pop;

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
  logic check_go;
  logic hit;
  logic seen_valid_r;
  vlen_t seen_elem_r;
  logic [AXI_ADDR_W-1:0] seen_addr_r;
  logic seen_misaligned_r;
  logic seen_outside_r;
  logic seen_inside;

  assign walking = i_walk && !w_done_r;
  assign walk_end = i_pass_check ? i_evl : body_end;
  assign w_active = i_vm || i_v0[w_elem_r[9:8]][w_elem_r[7:0]];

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
    if (i_pass_load) begin
      w_emit = 1'b1;
      w_desc.active = (w_in_eg_r || eg_has_body) && w_active;
      if (!w_in_eg_r) begin
        w_desc.elem = body_lo;
        w_desc.active = eg_has_body && (i_vm || i_v0[body_lo[9:8]][body_lo[7:0]]);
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
  assign w_need_data = w_emit && w_desc.active && i_pass_store;
  assign w_blocked = (w_emit && dq_full) ||
      (w_need_idx && !(i_pass_store ? i_b_ready : i_a_ready)) ||
      (w_need_data && !i_a_ready) || (w_need_old && !i_old_ready);
  assign walk_stop = walking && !i_pass_load && w_elem_r >= walk_end;
  // The walk may emit one element past a fault, which the flush then discards, so that the
  // address stage's region check does not gate the walk in the same cycle.
  assign w_step = walking && !walk_stop && !w_blocked && !i_flush;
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
    if (i_mask_phase) begin
      b_push = i_v0_req < i_v0_need;
      b_preg = i_pv0;
      b_eg   = i_v0_req[EG_W-1:0];
    end else if (w_step) begin
      if (i_pass_store) begin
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
      (eg_hi <= body_end || (i_vta && !i_trap));
  assign old_preg = i_pvd_old[(3'(w_field_r)<<i_rlog)+3'(w_geg_r[GEG_W-1:EG_W])];
  assign old_eg = w_geg_r[EG_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_elem_r  <= '0;
      w_field_r <= '0;
      w_geg_r   <= '0;
      w_in_eg_r <= 1'b0;
      w_done_r  <= 1'b0;
    end else if (!i_walk) begin
      w_elem_r  <= i_vstart;
      w_field_r <= '0;
      w_geg_r   <= '0;
      w_in_eg_r <= 1'b0;
      w_done_r  <= 1'b0;
    end else if (walk_stop) begin
      w_done_r <= 1'b1;
    end else if (w_step) begin
      if (i_pass_load) begin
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
  logic d_go;
  logic [4:0] d_pos;

  assign d_need_idx = d.active && i_indexed;
  assign d_need_data = d.active && i_pass_store;
  assign idx_eg = i_pass_store ? i_b_data : i_a_data;
  assign d_inputs = (!d_need_idx || (i_pass_store ? i_b_valid : i_a_valid)) &&
      (!d_need_data || i_a_valid);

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

  // issue to the bus
  always_comb begin
    d_go = 1'b0;
    if (dq_valid && d_inputs) begin
      if (i_flush || i_pass_check) begin
        d_go = 1'b1;
      end else if (i_pass_store) begin
        d_go = !d.active || i_aw_space;
      end else begin
        d_go = (!d.active || i_ar_space) && (!d.eg_last || i_gq_space);
      end
    end
  end

  assign dq_pop = d_go || (i_abort && dq_valid);
  assign a_pop  = d_go && (i_pass_store ? d_need_data : d_need_idx);
  assign b_pop  = i_mask_phase ? i_b_valid : (d_go && i_pass_store && d_need_idx);

  logic d_ar;
  logic d_aw;

  // A checked element is compared with the regions in the cycle after it leaves, from its
  // registered address, to keep the index and the address sum off the compare. The elements that
  // leave in between are discarded by the flush.
  assign check_go = d_go && !i_flush && !hit && i_pass_check && d.active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_valid_r <= 1'b0;
    end else begin
      seen_valid_r <= check_go;
    end
  end

  always_ff @(posedge i_clk) begin
    seen_elem_r <= d.elem;
    seen_addr_r <= d_addr;
    seen_misaligned_r <= d_misaligned;
    seen_outside_r <= d_outside;
  end

  scp_lsu_region u_region (
      .i_regions(i_regions),
      .i_first  (seen_addr_r[AXI_ADDR_W-1:5]),
      .i_last   (seen_addr_r[AXI_ADDR_W-1:5]),
      .i_write  (i_store),
      .o_inside (seen_inside)
  );

  assign hit = seen_valid_r && (seen_misaligned_r || seen_outside_r || !seen_inside);

  assign d_ar = d_go && !i_flush && i_pass_load && d.active;
  assign d_aw = d_go && !i_flush && i_pass_store && d.active;

  assign o_a_push = a_push;
  assign o_a_preg = a_preg;
  assign o_a_eg = a_eg;
  assign o_b_push = b_push;
  assign o_b_preg = b_preg;
  assign o_b_eg = b_eg;
  assign o_old_push = old_push;
  assign o_old_skip = old_skip;
  assign o_old_preg = old_preg;
  assign o_old_eg = old_eg;
  assign o_a_pop = a_pop;
  assign o_b_pop = b_pop;
  assign o_walk_done = w_done_r;
  assign o_d_valid = dq_valid;
  assign o_d_field = d.field;
  assign o_d_geg = d.geg;
  assign o_d_eg_last = d.eg_last;
  assign o_d_go = d_go;
  assign o_d_ar = d_ar;
  assign o_d_aw = d_aw;
  assign o_d_addr = d_addr;
  assign o_d_pos = d_pos;
  assign o_check_go = check_go;
  assign o_hit = hit;
  assign o_seen_elem = seen_elem_r;
  assign o_seen_addr = seen_addr_r;
  assign o_seen_misaligned = seen_misaligned_r;

`ifndef SYNTHESIS
  dq_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dq_count_r <= (DQ_W + 1)'(DQ_DEPTH));

  pop_only_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dq_pop |-> dq_valid);
`endif

endmodule
