module scp_lsu_check_range
  import scp_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_idle,
    input  logic                                  i_product,
    input  logic                                  i_sum,
    input  logic                                  i_index,
    input  logic                                  i_store,
    input  logic     [           1:0]             i_wshift,
    input  logic     [AXI_ADDR_W-1:0]             i_base,
    input  vlen_t                                 i_vstart,
    input  vlen_t                                 i_evl,
    input  logic     [AXI_ADDR_W-1:0]             i_stride,
    input  logic     [           5:0]             i_seg_bytes,
    input  logic     [           1:0]             i_ishift,
    input  logic     [   MAX_GRP-1:0][PREG_W-1:0] i_pvs2,
    input  region_t  [   NREGION-1:0]             i_regions,
    output logic                                  o_bound_ok,
    output logic     [AXI_ADDR_W-1:0]             o_first_addr,
    output logic                                  o_first_outside,
    output logic     [AXI_ADDR_W-6:0]             o_first_end_granule,
    output logic                                  o_first_end_outside,
    output logic                                  o_index_push,
    input  logic                                  i_index_pushed,
    output preg_t                                 o_index_preg,
    output logic     [      EG_W-1:0]             o_index_eg,
    input  logic                                  i_fetch_valid,
    input  eg_data_t                              i_fetch_data,
    output logic                                  o_index_take,
    output logic                                  o_index_drained,
    output logic                                  o_index_bad
);

  localparam int unsigned WIDE_W = AXI_ADDR_W + VL_W + 2;
  localparam int unsigned STEP_MAX = DLEN_B;
  localparam int unsigned SLOTS = DLEN / XLEN;
  localparam int unsigned SPAN_W = AXI_ADDR_W + 2;
  localparam int unsigned BYTE_W = VL_W + 2;

  // operands of the slow checks, copied while idle so the table read stays off their paths
  logic  [AXI_ADDR_W-1:0]             base_r;
  vlen_t                              vstart_r;
  vlen_t                              evl_last_r;
  logic  [AXI_ADDR_W-1:0]             stride_r;
  logic  [           5:0]             seg_bytes_r;
  logic  [           1:0]             wshift_r;
  logic  [           1:0]             ishift_r;
  logic  [   MAX_GRP-1:0][PREG_W-1:0] pvs2_r;

  always_ff @(posedge i_clk) begin
    if (i_idle) begin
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
    if (i_product) begin
      first_off_r <= $signed({1'b0, vstart_r}) * $signed(stride_r);
      last_off_r  <= $signed({1'b0, evl_last_r}) * $signed(stride_r);
    end
    if (i_sum) begin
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

  assign index_take = i_index && i_fetch_valid && !rsp_done_r;
  assign index_drained = rsp_done_r && level_valid_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_valid_r <= '0;
    end else if (!i_index) begin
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
    end else if (i_idle) begin
      req_geg_r <= GEG_W'((BYTE_W'(i_vstart) << i_ishift) >> 5);
      rsp_geg_r <= GEG_W'((BYTE_W'(i_vstart) << i_ishift) >> 5);
      first_geg_r <= GEG_W'((BYTE_W'(i_vstart) << i_ishift) >> 5);
      last_geg_r <= GEG_W'((BYTE_W'(i_evl - 1'b1) << i_ishift) >> 5);
      req_done_r <= 1'b0;
      rsp_done_r <= 1'b0;
      index_bad_r <= 1'b0;
      index_misaligned_r <= 1'b0;
    end else begin
      if (i_index_pushed) begin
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

  assign o_bound_ok = bound_ok;
  assign o_first_addr = first_addr_r[AXI_ADDR_W-1:0];
  assign o_first_outside = first_addr_r[WIDE_W-1:AXI_ADDR_W] != '0;
  assign o_first_end_granule = first_end_r[AXI_ADDR_W-1:5];
  assign o_first_end_outside = first_end_r[WIDE_W-1:AXI_ADDR_W] != '0;
  assign o_index_push = !req_done_r;
  assign o_index_preg = pvs2_r[req_geg_r[GEG_W-1:EG_W]];
  assign o_index_eg = req_geg_r[EG_W-1:0];
  assign o_index_take = index_take;
  assign o_index_drained = index_drained;
  assign o_index_bad = index_bad_r || index_misaligned_r;

`ifndef SYNTHESIS
  index_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_index && !req_done_r |-> rsp_geg_r - first_geg_r <= req_geg_r - first_geg_r);

  index_pushed_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_index_pushed |-> !req_done_r);

  drained_after_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_index && index_drained |-> req_done_r && level_valid_r == '0);
`endif

endmodule
