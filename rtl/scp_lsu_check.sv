module scp_lsu_check
  import scp_pkg::*;
  import scp_lsu_pkg::*;
#(
    parameter int unsigned IDX_W = 3
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    input  logic      [     IDX_W-1:0]             i_idx,
    input  tag_t                                   i_tag,
    input  logic                                   i_store,
    input  logic                                   i_ff,
    input  logic      [           1:0]             i_wshift,
    input  logic      [AXI_ADDR_W-1:0]             i_base,
    input  vlen_t                                  i_vstart,
    input  vlen_t                                  i_evl,
    input  logic                                   i_vm,
    input  preg_t                                  i_pv0,
    input  logic      [AXI_ADDR_W-1:0]             i_lo,
    input  logic      [AXI_ADDR_W-1:0]             i_last,
    input  logic                                   i_lo_wrap,
    input  logic                                   i_wrap,
    input  logic                                   i_aligned,
    input  logic                                   i_elem,
    input  logic                                   i_indexed,
    input  logic      [AXI_ADDR_W-1:0]             i_stride,
    input  logic      [           5:0]             i_seg_bytes,
    input  logic      [           1:0]             i_ishift,
    input  logic      [   MAX_GRP-1:0][PREG_W-1:0] i_pvs2,
    input  region_t   [   NREGION-1:0]             i_regions,
    input  kill_t                                  i_kill,
    output logic                                   o_advance,
    output logic                                   o_fetch_push,
    input  logic                                   i_fetch_ready,
    output preg_t                                  o_fetch_preg,
    output logic      [      EG_W-1:0]             o_fetch_eg,
    output tag_t                                   o_fetch_tag,
    input  logic                                   i_fetch_valid,
    input  eg_data_t                               i_fetch_data,
    output logic                                   o_fetch_pop,
    output logic                                   o_res_valid,
    output logic      [     IDX_W-1:0]             o_res_idx,
    output logic                                   o_res_fault,
    output logic                                   o_res_trap,
    output vlen_t                                  o_res_cut,
    output logic      [AXI_ADDR_W-1:0]             o_res_last,
    output logic                                   o_res_empty,
    output logic                                   o_res_defer,
    output lsu_kept_t                              o_res_kept,
    output logic                                   o_st_valid,
    output tag_t                                   o_st_tag,
    output logic                                   o_st_trap,
    output logic      [   CAUSE_W-1:0]             o_st_cause,
    output vlen_t                                  o_st_elem,
    output logic      [      XLEN-1:0]             o_st_data,
    output logic                                   o_st_vl_valid,
    output vlen_t                                  o_st_vl,
    output logic                                   o_idle
);

  typedef enum logic [2:0] {
    CHK_IDLE,
    CHK_STEP,
    CHK_MASK_REQ,
    CHK_MASK_WAIT,
    CHK_PRODUCT,
    CHK_SUM,
    CHK_BOUND,
    CHK_INDEX
  } chk_state_e;

  localparam int unsigned STEP_MAX = DLEN_B;
  localparam int unsigned STEP_W = $clog2(STEP_MAX);

  chk_state_e                  state_r;
  chk_state_e                  state_nxt;
  vlen_t                       elem_r;
  vlen_t                       elem_nxt;
  logic       [  AXI_ADDR_W:0] addr_r;
  logic       [  AXI_ADDR_W:0] addr_nxt;
  logic                        first_granule_r;
  logic                        first_granule_nxt;
  eg_data_t                    mask_r;
  logic       [           1:0] mask_eg_r;
  logic                        mask_ok_r;

  logic                        killed;
  logic                        aligned;
  logic                        empty;
  logic                        range_inside;
  logic                        elem_inside;
  logic                        mask_missing;
  logic       [           4:0] granule_left;
  vlen_t                       step_last;
  logic       [      STEP_W:0] step_count;
  logic       [           2:0] step_carry;
  logic       [  STEP_MAX-1:0] step_window;
  logic       [  STEP_MAX-1:0] step_active;
  logic       [    STEP_W-1:0] step_first;
  vlen_t                       fault_elem;
  logic       [AXI_ADDR_W-1:0] fault_addr;

  logic                        finish;
  logic                        finish_fault;
  logic                        finish_misalign;
  logic                        finish_defer;

  // strided bounding range and index range
  logic                        bound_ok;
  logic                        index_push;
  preg_t                       index_preg;
  logic       [      EG_W-1:0] index_eg;
  logic                        index_take;
  logic                        index_drained;
  logic                        index_bad;
  logic       [AXI_ADDR_W-1:0] first_addr;
  logic                        first_outside;
  logic       [AXI_ADDR_W-6:0] first_end_granule;
  logic                        first_end_outside;

  scp_lsu_check_range u_range_check (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_idle             (state_r == CHK_IDLE),
      .i_product          (state_r == CHK_PRODUCT),
      .i_sum              (state_r == CHK_SUM),
      .i_index            (state_r == CHK_INDEX),
      .i_store            (i_store),
      .i_wshift           (i_wshift),
      .i_base             (i_base),
      .i_vstart           (i_vstart),
      .i_evl              (i_evl),
      .i_stride           (i_stride),
      .i_seg_bytes        (i_seg_bytes),
      .i_ishift           (i_ishift),
      .i_pvs2             (i_pvs2),
      .i_regions          (i_regions),
      .o_bound_ok         (bound_ok),
      .o_first_addr       (first_addr),
      .o_first_outside    (first_outside),
      .o_first_end_granule(first_end_granule),
      .o_first_end_outside(first_end_outside),
      .o_index_push       (index_push),
      .i_index_pushed     (o_fetch_push && i_fetch_ready && state_r == CHK_INDEX),
      .o_index_preg       (index_preg),
      .o_index_eg         (index_eg),
      .i_fetch_valid      (i_fetch_valid),
      .i_fetch_data       (i_fetch_data),
      .o_index_take       (index_take),
      .o_index_drained    (index_drained),
      .o_index_bad        (index_bad)
  );

  assign killed  = i_kill.valid && tag_older(i_kill.tag, i_tag);
  assign aligned = i_aligned;
  assign empty   = i_vstart >= i_evl;

  // whole range and single element against the regions
  scp_lsu_region u_range (
      .i_regions(i_regions),
      .i_first  (i_lo[AXI_ADDR_W-1:5]),
      .i_last   (i_last[AXI_ADDR_W-1:5]),
      .i_write  (i_store),
      .o_inside (range_inside)
  );

  scp_lsu_region u_elem (
      .i_regions(i_regions),
      .i_first  (addr_r[AXI_ADDR_W-1:5]),
      .i_last   (addr_r[AXI_ADDR_W-1:5]),
      .i_write  (i_store),
      .o_inside (elem_inside)
  );

  assign mask_missing = !i_vm && !(mask_ok_r && mask_eg_r == elem_r[9:8]);

  // first active segment of an element store
  logic                  first_check;
  logic [           1:0] first_align;
  logic                  first_misaligned;
  logic                  first_cross;
  logic                  first_inside;
  logic                  next_inside;
  logic                  first_fault;
  logic                  early_trap;
  logic                  early_misaligned;
  logic                  early_next;
  logic [AXI_ADDR_W-1:0] early_addr;

  // The element engine checks such a store only once it reaches the head of the table. Its first
  // active element, at vstart, is checked here as well from the bound check's own sum, so that a
  // trap on it is reported without waiting for older accesses. The fields of one segment are
  // aligned and at most 32 bytes long, so they touch the granule of the element and at most the
  // next one, which holds the last byte, and the first faulting field starts one of the two.
  assign first_check = i_store && i_elem && !i_indexed && i_vm && !empty;
  assign first_align = 2'((3'd1 << i_wshift) - 3'd1);
  assign first_misaligned = (first_addr[1:0] & first_align) != '0;
  assign first_cross = (7'(first_addr[4:0]) + 7'(i_seg_bytes)) > 7'd32;

  scp_lsu_region u_first (
      .i_regions(i_regions),
      .i_first  (first_addr[AXI_ADDR_W-1:5]),
      .i_last   (first_addr[AXI_ADDR_W-1:5]),
      .i_write  (i_store),
      .o_inside (first_inside)
  );

  scp_lsu_region u_next (
      .i_regions(i_regions),
      .i_first  (first_end_granule),
      .i_last   (first_end_granule),
      .i_write  (i_store),
      .o_inside (next_inside)
  );

  assign first_fault = first_misaligned || first_outside || !first_inside ||
      (first_cross && (first_end_outside || !next_inside));

  assign early_trap = state_r == CHK_BOUND && first_check && first_fault;
  assign early_misaligned = first_misaligned;
  assign early_next = !first_misaligned && !first_outside && first_inside;
  assign early_addr = early_next ? {first_end_granule, 5'd0} : first_addr;

  // one step covers the elements up to the end of the granule, of the v0 eg and of the body
  assign granule_left = (5'd31 - addr_r[4:0]) >> i_wshift;

  always_comb begin
    step_last = elem_r + vlen_t'(granule_left);
    if (step_last[VL_W-1:8] != elem_r[VL_W-1:8]) begin
      step_last = {elem_r[VL_W-1:8], 8'hff};
    end
    if (step_last >= i_evl) begin
      step_last = i_evl - 1'b1;
    end
    step_count  = (STEP_W + 1)'(step_last - elem_r) + 1'b1;
    step_window = STEP_MAX'(mask_r >> elem_r[7:0]);
    step_active = ~({STEP_MAX{1'b1}} << step_count) & (i_vm ? '1 : step_window);
    step_first  = '0;
    for (int b = STEP_MAX - 1; b >= 0; b--) begin
      if (step_active[b]) begin
        step_first = STEP_W'(b);
      end
    end
  end

  assign step_carry = 3'((8'(addr_r[4:0]) + (8'(step_count) << i_wshift)) >> 5);
  assign fault_elem = elem_r + vlen_t'(step_first);
  assign fault_addr = addr_r[AXI_ADDR_W-1:0] + (AXI_ADDR_W'(step_first) << i_wshift);

  // The access stops before the beat of the faulting element. Active elements below it in that
  // beat cannot exist, since they share its granule or its misalignment. Past 2^32 the carry of
  // addr_r is set, and every granule there faults.

  // stepper
  always_comb begin
    state_nxt = state_r;
    elem_nxt = elem_r;
    addr_nxt = addr_r;
    first_granule_nxt = first_granule_r;
    finish = 1'b0;
    finish_fault = 1'b0;
    finish_misalign = 1'b0;
    finish_defer = 1'b0;
    o_fetch_push = 1'b0;
    o_fetch_pop = 1'b0;
    case (state_r)
      CHK_IDLE: begin
        if (i_valid && !killed) begin
          // an element access outside the fast checks is checked element by element at the head
          if (i_elem) begin
            if (empty || (!aligned && !first_check)) begin
              finish = 1'b1;
              finish_defer = !empty;
            end else if (i_indexed) begin
              state_nxt = CHK_INDEX;
            end else begin
              state_nxt = CHK_PRODUCT;
            end
          end else if (empty || (range_inside && aligned && !i_wrap)) begin
            finish = 1'b1;
          end else begin
            state_nxt = CHK_STEP;
            elem_nxt = i_vstart;
            addr_nxt = {i_lo_wrap, i_lo};
            first_granule_nxt = 1'b1;
          end
        end
      end
      CHK_STEP: begin
        if (elem_r >= i_evl) begin
          finish = 1'b1;
        end else if (mask_missing) begin
          state_nxt = CHK_MASK_REQ;
        end else if (step_active != '0 && (!aligned || addr_r[AXI_ADDR_W] || !elem_inside)) begin
          finish = 1'b1;
          finish_fault = 1'b1;
          finish_misalign = !aligned;
        end else begin
          elem_nxt = step_last + 1'b1;
          addr_nxt = addr_r + ((AXI_ADDR_W + 1)'(step_count) << i_wshift);
          first_granule_nxt = first_granule_r && step_carry == '0;
        end
      end
      CHK_PRODUCT: state_nxt = CHK_SUM;
      CHK_SUM: state_nxt = CHK_BOUND;
      CHK_BOUND: begin
        finish = 1'b1;
        finish_defer = !bound_ok || !aligned;
      end
      CHK_INDEX: begin
        o_fetch_push = index_push;
        o_fetch_pop  = index_take;
        if (index_drained) begin
          finish = 1'b1;
          finish_defer = index_bad;
        end
      end
      CHK_MASK_REQ: begin
        o_fetch_push = 1'b1;
        if (i_fetch_ready) begin
          state_nxt = CHK_MASK_WAIT;
        end
      end
      default: begin
        if (i_fetch_valid) begin
          o_fetch_pop = 1'b1;
          state_nxt   = CHK_STEP;
        end
      end
    endcase
    if (finish) begin
      state_nxt = CHK_IDLE;
    end
    if (killed) begin
      state_nxt = CHK_IDLE;
      o_fetch_push = 1'b0;
    end
  end

  assign o_advance = finish && !killed;
  assign o_fetch_preg = state_r == CHK_INDEX ? index_preg : i_pv0;
  assign o_fetch_eg = state_r == CHK_INDEX ? index_eg : elem_r[9:8];
  assign o_fetch_tag = i_tag;
  assign o_idle = state_r == CHK_IDLE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CHK_IDLE;
      elem_r <= '0;
      addr_r <= '0;
      first_granule_r <= 1'b0;
      mask_ok_r <= 1'b0;
      mask_eg_r <= '0;
      o_res_valid <= 1'b0;
      o_st_valid <= 1'b0;
    end else begin
      state_r <= state_nxt;
      elem_r <= elem_nxt;
      addr_r <= addr_nxt;
      first_granule_r <= first_granule_nxt;
      if (state_r == CHK_IDLE) begin
        mask_ok_r <= 1'b0;
      end
      if (o_fetch_pop && state_r != CHK_INDEX) begin
        mask_ok_r <= 1'b1;
        mask_eg_r <= elem_r[9:8];
      end
      o_res_valid <= o_advance;
      o_st_valid  <= o_advance && (!finish_defer || early_trap);
    end
  end

  // result of the finished check
  always_ff @(posedge i_clk) begin
    if (o_fetch_pop && state_r != CHK_INDEX) begin
      mask_r <= i_fetch_data;
    end
    if (o_advance) begin
      o_res_idx   <= i_idx;
      o_res_fault <= finish_fault;
      o_res_trap  <= finish_fault && (!i_ff || fault_elem == '0);
      o_res_cut   <= finish_fault ? fault_elem : i_evl;
      // Beats at or past 2^32 are never read or written, even for inactive elements, because the
      // burst would wrap to address 0.
      if (finish_fault) begin
        o_res_last <= {addr_r[AXI_ADDR_W-1:5], 5'd0} - 1'b1;
      end else begin
        o_res_last <= i_wrap ? '1 : i_last;
      end
      o_res_empty <= empty || (finish_fault ? first_granule_r : i_lo_wrap);
      o_res_defer <= finish_defer;
      o_res_kept <= '{
          valid: finish_defer && early_trap,
          misaligned: early_misaligned,
          addr: early_addr
      };
      o_st_tag <= i_tag;
      o_st_trap <= finish_fault && (!i_ff || fault_elem == '0);
      o_st_cause <= i_store ? (finish_misalign ? CAUSE_ST_MISALIGN : CAUSE_ST_ACCESS) :
          (finish_misalign ? CAUSE_LD_MISALIGN : CAUSE_LD_ACCESS);
      o_st_elem <= finish_fault ? fault_elem : '0;
      o_st_data <= (finish_fault && (!i_ff || fault_elem == '0)) ? fault_addr : '0;
      o_st_vl_valid <= finish_fault && i_ff && fault_elem != '0;
      o_st_vl <= fault_elem;
      if (finish_defer && early_trap) begin
        o_st_trap <= 1'b1;
        o_st_cause <= early_misaligned ? CAUSE_ST_MISALIGN : CAUSE_ST_ACCESS;
        o_st_elem <= i_vstart;
        o_st_data <= early_addr;
        o_st_vl_valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  step_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CHK_STEP |-> elem_r <= i_evl);

  idle_between :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_advance |=> state_r == CHK_IDLE);

  push_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CHK_MASK_REQ && !i_fetch_ready && !killed |=> state_r == CHK_MASK_REQ);

  early_only_deferred :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_advance && early_trap |-> finish_defer && !finish_fault);

  // a faulting first element also fails the bound, so its trap is never left to the engine
  first_fault_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CHK_BOUND && !killed && first_check && first_fault |-> finish && finish_defer);

  early_at_vstart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_advance && early_trap |=> o_st_valid && o_st_trap && o_res_kept.valid &&
      o_st_elem == $past(
      i_vstart
  ) && o_st_data == o_res_kept.addr);

  // every early report marks its entry, so that the engine keeps the trap
  early_marks_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_res_valid |-> o_res_kept.valid == (o_res_defer && o_st_valid && o_st_trap));

  index_finish_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CHK_INDEX && finish |-> index_drained);
`endif

endmodule
