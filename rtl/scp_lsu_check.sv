module scp_lsu_check
  import scp_pkg::*;
#(
    parameter int unsigned IDX_W = 3
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_valid,
    input  logic     [     IDX_W-1:0]             i_idx,
    input  tag_t                                  i_tag,
    input  logic                                  i_store,
    input  logic                                  i_ff,
    input  logic     [           1:0]             i_wshift,
    input  logic     [AXI_ADDR_W-1:0]             i_base,
    input  vlen_t                                 i_vstart,
    input  vlen_t                                 i_evl,
    input  logic                                  i_vm,
    input  preg_t                                 i_pv0,
    input  logic     [AXI_ADDR_W-1:0]             i_lo,
    input  logic     [AXI_ADDR_W-1:0]             i_last,
    input  logic                                  i_lo_wrap,
    input  logic                                  i_wrap,
    input  logic                                  i_aligned,
    input  logic                                  i_elem,
    input  logic                                  i_indexed,
    input  logic     [AXI_ADDR_W-1:0]             i_stride,
    input  logic     [           5:0]             i_seg_bytes,
    input  logic     [           1:0]             i_ishift,
    input  logic     [   MAX_GRP-1:0][PREG_W-1:0] i_pvs2,
    input  region_t  [   NREGION-1:0]             i_regions,
    input  kill_t                                 i_kill,
    output logic                                  o_advance,
    output logic                                  o_fetch_push,
    input  logic                                  i_fetch_ready,
    output preg_t                                 o_fetch_preg,
    output logic     [      EG_W-1:0]             o_fetch_eg,
    output tag_t                                  o_fetch_tag,
    input  logic                                  i_fetch_valid,
    input  eg_data_t                              i_fetch_data,
    output logic                                  o_fetch_pop,
    output logic                                  o_res_valid,
    output logic     [     IDX_W-1:0]             o_res_idx,
    output logic                                  o_res_fault,
    output logic                                  o_res_trap,
    output vlen_t                                 o_res_cut,
    output logic     [AXI_ADDR_W-1:0]             o_res_last,
    output logic                                  o_res_empty,
    output logic                                  o_res_defer,
    output logic                                  o_st_valid,
    output tag_t                                  o_st_tag,
    output logic                                  o_st_trap,
    output logic     [   CAUSE_W-1:0]             o_st_cause,
    output vlen_t                                 o_st_elem,
    output logic     [      XLEN-1:0]             o_st_data,
    output logic                                  o_st_vl_valid,
    output vlen_t                                 o_st_vl,
    output logic                                  o_idle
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

  localparam int unsigned WIDE_W = AXI_ADDR_W + VL_W + 2;
  localparam int unsigned STEP_MAX = DLEN_B;
  localparam int unsigned STEP_W = $clog2(STEP_MAX);
  localparam int unsigned SLOTS = DLEN / XLEN;
  localparam int unsigned SPAN_W = AXI_ADDR_W + 2;
  localparam int unsigned BYTE_W = VL_W + 2;

  chk_state_e                              state_r;
  chk_state_e                              state_nxt;
  vlen_t                                   elem_r;
  vlen_t                                   elem_nxt;
  logic       [  AXI_ADDR_W:0]             addr_r;
  logic       [  AXI_ADDR_W:0]             addr_nxt;
  logic                                    first_granule_r;
  logic                                    first_granule_nxt;
  eg_data_t                                mask_r;
  logic       [           1:0]             mask_eg_r;
  logic                                    mask_ok_r;

  logic                                    killed;
  logic                                    aligned;
  logic                                    empty;
  logic                                    range_inside;
  logic                                    elem_inside;
  logic                                    mask_missing;
  logic       [           4:0]             granule_left;
  vlen_t                                   step_last;
  logic       [      STEP_W:0]             step_count;
  logic       [           2:0]             step_carry;
  logic       [  STEP_MAX-1:0]             step_window;
  logic       [  STEP_MAX-1:0]             step_active;
  logic       [    STEP_W-1:0]             step_first;
  vlen_t                                   fault_elem;
  logic       [AXI_ADDR_W-1:0]             fault_addr;

  logic                                    finish;
  logic                                    finish_fault;
  logic                                    finish_misalign;
  logic                                    finish_defer;

  // operands of the slow checks, copied while idle so the table read stays off their paths
  logic       [AXI_ADDR_W-1:0]             base_r;
  vlen_t                                   vstart_r;
  vlen_t                                   evl_last_r;
  logic       [AXI_ADDR_W-1:0]             stride_r;
  logic       [           5:0]             seg_bytes_r;
  logic       [           1:0]             wshift_r;
  logic       [           1:0]             ishift_r;
  logic       [   MAX_GRP-1:0][PREG_W-1:0] pvs2_r;

  always_ff @(posedge i_clk) begin
    if (state_r == CHK_IDLE) begin
      base_r      <= i_base;
      vstart_r    <= i_vstart;
      evl_last_r  <= i_evl - 1'b1;
      stride_r    <= i_stride;
      seg_bytes_r <= i_seg_bytes;
      wshift_r    <= i_wshift;
      ishift_r    <= i_ishift;
      pvs2_r      <= i_pvs2;
    end
  end

  // strided bounding range, one step each for the multiplies, the adds and the region compare
  logic signed [WIDE_W-1:0] first_off_r;
  logic signed [WIDE_W-1:0] last_off_r;
  logic signed [WIDE_W-1:0] first_addr_r;
  logic signed [WIDE_W-1:0] first_end_r;
  logic signed [WIDE_W-1:0] last_addr_r;
  logic signed [WIDE_W-1:0] last_end_r;
  // the granule bits are all the region checks need
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WIDE_W-1:0] bound_lo;
  logic signed [WIDE_W-1:0] bound_hi;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     bound_inside;
  logic                     bound_ok;

  assign bound_lo = stride_r[AXI_ADDR_W-1] ? last_addr_r : first_addr_r;
  assign bound_hi = stride_r[AXI_ADDR_W-1] ? first_end_r : last_end_r;
  assign bound_ok = bound_lo[WIDE_W-1:AXI_ADDR_W] == '0 && bound_hi[WIDE_W-1:AXI_ADDR_W] == '0 &&
      bound_inside;

  scp_lsu_region u_bound (
      .i_regions(i_regions),
      .i_first  (bound_lo[AXI_ADDR_W-1:5]),
      .i_last   (bound_hi[AXI_ADDR_W-1:5]),
      .i_write  (i_store),
      .o_inside (bound_inside)
  );

  always_ff @(posedge i_clk) begin
    if (state_r == CHK_PRODUCT) begin
      first_off_r <= $signed({1'b0, vstart_r}) * $signed(stride_r);
      last_off_r  <= $signed({1'b0, evl_last_r}) * $signed(stride_r);
    end
    if (state_r == CHK_SUM) begin
      first_addr_r <= $signed(WIDE_W'(base_r)) + first_off_r;
      first_end_r <= $signed(
          WIDE_W'(base_r)
      ) + first_off_r + $signed(
          WIDE_W'(seg_bytes_r)
      ) - $signed(
          WIDE_W'(1)
      );
      last_addr_r <= $signed(WIDE_W'(base_r)) + last_off_r;
      last_end_r <= $signed(
          WIDE_W'(base_r)
      ) + last_off_r + $signed(
          WIDE_W'(seg_bytes_r)
      ) - $signed(
          WIDE_W'(1)
      );
    end
  end

  // index range, one index eg per cycle
  logic [   GEG_W-1:0]                 req_geg_r;
  logic [   GEG_W-1:0]                 rsp_geg_r;
  logic [   GEG_W-1:0]                 first_geg_r;
  logic [   GEG_W-1:0]                 last_geg_r;
  logic                                req_done_r;
  logic                                rsp_done_r;
  logic                                index_take;
  logic [         4:0]                 lane_mask;
  logic [         4:0]                 lane_lo;
  logic [         4:0]                 lane_hi;
  logic [STEP_MAX-1:0]                 lane_on;
  logic [         1:0]                 align_mask;
  logic                                index_misaligned;
  logic [   SLOTS-1:0][AXI_ADDR_W-1:0] slot_min;
  logic [   SLOTS-1:0][AXI_ADDR_W-1:0] slot_max;
  logic [   SLOTS-1:0]                 slot_any;

  assign lane_mask = 5'h1f >> ishift_r;
  assign lane_lo = rsp_geg_r == first_geg_r ? vstart_r[4:0] & lane_mask : '0;
  assign lane_hi = rsp_geg_r == last_geg_r ? evl_last_r[4:0] & lane_mask : lane_mask;
  assign align_mask = 2'((3'd1 << wshift_r) - 1'b1);

  always_comb begin
    for (int j = 0; j < STEP_MAX; j++) begin
      lane_on[j] = 5'(j) >= lane_lo && 5'(j) <= lane_hi;
    end
  end

  // Each 32-bit slot is reduced first at the index width, so the 32-bit compares start from eight
  // values. An unused value is left at the neutral end of its compare and never wins.
  always_comb begin
    logic [7:0] byte_min[2];
    logic [7:0] byte_max[2];
    logic [1:0] byte_any;
    logic [7:0] value8[4];
    logic [15:0] value16[2];
    logic [3:0] on8;
    logic [1:0] on16;
    index_misaligned = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int k = 0; k < 4; k++) begin
        value8[k] = i_fetch_data[32*s+8*k+:8];
        on8[k] = lane_on[4*s+k];
      end
      for (int k = 0; k < 2; k++) begin
        value16[k] = i_fetch_data[32*s+16*k+:16];
        on16[k] = lane_on[2*s+k];
      end
      for (int h = 0; h < 2; h++) begin
        byte_min[h] = '1;
        byte_max[h] = '0;
        if (on8[2*h] && on8[2*h+1]) begin
          byte_min[h] = value8[2*h] < value8[2*h+1] ? value8[2*h] : value8[2*h+1];
          byte_max[h] = value8[2*h] > value8[2*h+1] ? value8[2*h] : value8[2*h+1];
        end else if (on8[2*h] || on8[2*h+1]) begin
          byte_min[h] = on8[2*h] ? value8[2*h] : value8[2*h+1];
          byte_max[h] = byte_min[h];
        end
        byte_any[h] = on8[2*h] || on8[2*h+1];
      end
      case (ishift_r)
        2'd0: begin
          slot_min[s] = AXI_ADDR_W'(byte_min[0] < byte_min[1] ? byte_min[0] : byte_min[1]);
          slot_max[s] = AXI_ADDR_W'(byte_max[0] > byte_max[1] ? byte_max[0] : byte_max[1]);
          slot_any[s] = |byte_any;
          for (int k = 0; k < 4; k++) begin
            index_misaligned |= on8[k] && (value8[k][1:0] & align_mask) != '0;
          end
        end
        2'd1: begin
          slot_min[s] = '1;
          slot_max[s] = '0;
          if (on16[0] && on16[1]) begin
            slot_min[s] = AXI_ADDR_W'(value16[0] < value16[1] ? value16[0] : value16[1]);
            slot_max[s] = AXI_ADDR_W'(value16[0] > value16[1] ? value16[0] : value16[1]);
          end else if (on16[0] || on16[1]) begin
            slot_min[s] = AXI_ADDR_W'(on16[0] ? value16[0] : value16[1]);
            slot_max[s] = slot_min[s];
          end
          slot_any[s] = |on16;
          for (int k = 0; k < 2; k++) begin
            index_misaligned |= on16[k] && (value16[k][1:0] & align_mask) != '0;
          end
        end
        default: begin
          slot_any[s] = lane_on[s];
          slot_min[s] = lane_on[s] ? i_fetch_data[32*s+:32] : '1;
          slot_max[s] = lane_on[s] ? i_fetch_data[32*s+:32] : '0;
          index_misaligned |= lane_on[s] && (value8[0][1:0] & align_mask) != '0;
        end
      endcase
    end
  end

  // tree levels
  logic [        3:0]                 level_valid_r;
  logic [  SLOTS-1:0][AXI_ADDR_W-1:0] level1_min_r;
  logic [  SLOTS-1:0][AXI_ADDR_W-1:0] level1_max_r;
  logic [SLOTS/2-1:0][AXI_ADDR_W-1:0] level2_min_r;
  logic [SLOTS/2-1:0][AXI_ADDR_W-1:0] level2_max_r;
  logic [SLOTS/4-1:0][AXI_ADDR_W-1:0] level3_min_r;
  logic [SLOTS/4-1:0][AXI_ADDR_W-1:0] level3_max_r;
  logic [        3:0]                 level_any_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ SPAN_W-1:0]                 span_lo_r;
  logic [ SPAN_W-1:0]                 span_hi_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ SPAN_W-1:0]                 span_lo_pair       [2];
  logic [ SPAN_W-1:0]                 span_hi_pair       [2];
  logic                               span_inside;
  logic                               index_bad_r;
  logic                               index_misaligned_r;
  logic                               index_drained;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      span_lo_pair[p] = SPAN_W'(base_r) + SPAN_W'(level3_min_r[p]);
      span_hi_pair[p] = SPAN_W'(base_r) + SPAN_W'(level3_max_r[p]) + SPAN_W'(seg_bytes_r) - 1'b1;
    end
  end

  scp_lsu_region u_span (
      .i_regions(i_regions),
      .i_first  (span_lo_r[AXI_ADDR_W-1:5]),
      .i_last   (span_hi_r[AXI_ADDR_W-1:5]),
      .i_write  (i_store),
      .o_inside (span_inside)
  );

  assign index_take = state_r == CHK_INDEX && i_fetch_valid && !rsp_done_r;
  assign index_drained = rsp_done_r && level_valid_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_valid_r <= '0;
    end else if (state_r != CHK_INDEX) begin
      level_valid_r <= '0;
    end else begin
      level_valid_r <= {level_valid_r[2:0], index_take};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      level1_min_r[s] <= slot_min[s];
      level1_max_r[s] <= slot_max[s];
    end
    for (int s = 0; s < SLOTS / 2; s++) begin
      level2_min_r[s] <= level1_min_r[2*s] < level1_min_r[2*s+1] ? level1_min_r[2*s] :
          level1_min_r[2*s+1];
      level2_max_r[s] <= level1_max_r[2*s] > level1_max_r[2*s+1] ? level1_max_r[2*s] :
          level1_max_r[2*s+1];
    end
    for (int s = 0; s < SLOTS / 4; s++) begin
      level3_min_r[s] <= level2_min_r[2*s] < level2_min_r[2*s+1] ? level2_min_r[2*s] :
          level2_min_r[2*s+1];
      level3_max_r[s] <= level2_max_r[2*s] > level2_max_r[2*s+1] ? level2_max_r[2*s] :
          level2_max_r[2*s+1];
    end
    span_lo_r   <= level3_min_r[1] < level3_min_r[0] ? span_lo_pair[1] : span_lo_pair[0];
    span_hi_r   <= level3_max_r[1] > level3_max_r[0] ? span_hi_pair[1] : span_hi_pair[0];
    level_any_r <= {level_any_r[2:0], |slot_any};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_geg_r <= '0;
      rsp_geg_r <= '0;
      first_geg_r <= '0;
      last_geg_r <= '0;
      req_done_r <= 1'b0;
      rsp_done_r <= 1'b0;
      index_bad_r <= 1'b0;
      index_misaligned_r <= 1'b0;
    end else if (state_r == CHK_IDLE) begin
      req_geg_r <= GEG_W'((BYTE_W'(i_vstart) << i_ishift) >> 5);
      rsp_geg_r <= GEG_W'((BYTE_W'(i_vstart) << i_ishift) >> 5);
      first_geg_r <= GEG_W'((BYTE_W'(i_vstart) << i_ishift) >> 5);
      last_geg_r <= GEG_W'((BYTE_W'(i_evl - 1'b1) << i_ishift) >> 5);
      req_done_r <= 1'b0;
      rsp_done_r <= 1'b0;
      index_bad_r <= 1'b0;
      index_misaligned_r <= 1'b0;
    end else begin
      if (o_fetch_push && i_fetch_ready && state_r == CHK_INDEX) begin
        req_geg_r  <= req_geg_r + 1'b1;
        req_done_r <= req_geg_r == last_geg_r;
      end
      if (index_take) begin
        rsp_geg_r <= rsp_geg_r + 1'b1;
        rsp_done_r <= rsp_geg_r == last_geg_r;
        index_misaligned_r <= index_misaligned_r || index_misaligned;
      end
      if (level_valid_r[3] && level_any_r[3] &&
          (span_hi_r[SPAN_W-1:AXI_ADDR_W] != '0 || !span_inside)) begin
        index_bad_r <= 1'b1;
      end
    end
  end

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
            if (empty || !aligned) begin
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
        finish_defer = !bound_ok;
      end
      CHK_INDEX: begin
        o_fetch_push = !req_done_r;
        o_fetch_pop  = index_take;
        if (index_drained) begin
          finish = 1'b1;
          finish_defer = index_bad_r || index_misaligned_r;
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
  assign o_fetch_preg = state_r == CHK_INDEX ? pvs2_r[req_geg_r[GEG_W-1:EG_W]] : i_pv0;
  assign o_fetch_eg = state_r == CHK_INDEX ? req_geg_r[EG_W-1:0] : elem_r[9:8];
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
      o_st_valid  <= o_advance && !finish_defer;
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
      o_st_tag <= i_tag;
      o_st_trap <= finish_fault && (!i_ff || fault_elem == '0);
      o_st_cause <= i_store ? (finish_misalign ? CAUSE_ST_MISALIGN : CAUSE_ST_ACCESS) :
          (finish_misalign ? CAUSE_LD_MISALIGN : CAUSE_LD_ACCESS);
      o_st_elem <= finish_fault ? fault_elem : '0;
      o_st_data <= (finish_fault && (!i_ff || fault_elem == '0)) ? fault_addr : '0;
      o_st_vl_valid <= finish_fault && i_ff && fault_elem != '0;
      o_st_vl <= fault_elem;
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

  index_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CHK_INDEX && !req_done_r |-> rsp_geg_r - first_geg_r <= req_geg_r - first_geg_r);

  index_finish_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CHK_INDEX && finish |-> req_done_r && rsp_done_r && level_valid_r == '0);
`endif

endmodule
