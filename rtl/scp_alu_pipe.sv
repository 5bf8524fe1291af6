module scp_alu_pipe
  import scp_pkg::*;
  import scp_alu_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_load,
    input  logic                                       i_issue,
    input  logic       [   SLOT_W-1:0]                 i_slot,
    input  logic                                       i_chained,
    input  alu_step_t                                  i_step,
    input  lane_ctrl_t                                 i_ctrl,
    input  eg_data_t                                   i_a,
    input  eg_data_t                                   i_b,
    input  eg_data_t                                   i_old,
    input  logic       [V0_WINDOW-1:0]                 i_v0,
    input  logic       [    NLANE-1:0][LANE_ELEMS-1:0] i_lane_v0,
    // the execute stage takes a few fields of the slot
    /* verilator lint_off UNUSEDSIGNAL */
    input  alu_slot_t  [ALU_SLOTS-1:0]                 i_slot_info,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ALU_SLOTS-1:0]                 i_slot_load,
    input  kill_t                                      i_kill,
    input  logic                                       i_wb_full,
    output logic                                       o_valid,
    output logic                                       o_push,
    output alu_write_t                                 o_write,
    output logic       [ALU_SLOTS-1:0]                 o_vxsat
);

  // execute register
  logic                      exec_valid_r;
  logic                      exec_chained_r;
  logic      [   SLOT_W-1:0] exec_slot_r;
  /* verilator lint_off UNUSEDSIGNAL */
  alu_step_t                 exec_step_r;
  alu_slot_t                 exec_info_r;
  /* verilator lint_on UNUSEDSIGNAL */
  eg_data_t                  exec_old_r;
  logic      [V0_WINDOW-1:0] exec_v0_r;
  logic                      exec_killed;
  logic                      exec_hold;
  logic                      exec_fire;

  // execute stage
  eg_data_t                  exec_res;
  logic      [   DLEN/2-1:0] exec_narrow;
  logic      [   DLEN_B-1:0] exec_flag;
  logic      [   DLEN_B-1:0] exec_sat;
  eg_data_t                  placed;
  eg_data_t                  chunk;
  eg_data_t                  chunk_merged;
  eg_data_t                  policy_v0;
  eg_data_t                  merged_new;
  eg_data_t                  write_data;
  eg_data_t                  keep_old;
  eg_data_t                  policy_new;
  eg_data_t                  policy_ones;
  logic                      policy_active;
  logic                      policy_vm;
  logic      [   DLEN_B-1:0] sat_active;
  eg_data_t                  sat_base;
  logic                      sat_any;

  eg_data_t  [ALU_SLOTS-1:0] partial_r;
  eg_data_t  [ALU_SLOTS-1:0] partial_nxt;
  logic      [ALU_SLOTS-1:0] vxsat_r;
  logic      [ALU_SLOTS-1:0] vxsat_nxt;

  // execute register
  assign exec_killed = exec_valid_r && i_kill.valid && tag_older(i_kill.tag, exec_info_r.tag);
  assign exec_hold   = exec_valid_r && i_wb_full;
  assign exec_fire   = exec_valid_r && !exec_hold && !exec_killed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_valid_r <= 1'b0;
    end else begin
      exec_valid_r <= i_issue || exec_hold && !exec_killed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      exec_slot_r <= i_slot;
      // a slot is never reloaded while one of its steps is in the pipe, so its fields are copied
      // here to keep them off the paths from the ports
      exec_info_r <= i_slot_info[i_slot];
      exec_chained_r <= i_chained;
      exec_step_r <= i_step;
      exec_old_r <= i_old;
      exec_v0_r <= i_v0;
    end
  end

  // the lane operands and controls are registered inside the lanes' own module, so that its
  // layout run times the lanes from a flop and not from port to port
  scp_alu_exec u_exec (
      .i_clk   (i_clk),
      .i_load  (i_load),
      .i_ctrl  (i_ctrl),
      .i_a     (i_a),
      .i_b     (i_b),
      .i_v0    (i_lane_v0),
      .o_result(exec_res),
      .o_narrow(exec_narrow),
      .o_flag  (exec_flag),
      .o_sat   (exec_sat)
  );

  // element policy
  assign policy_vm = exec_info_r.vm ||
      exec_info_r.op inside {ALU_ADC, ALU_SBC, ALU_MADC, ALU_MSBC, ALU_MERGE};

  scp_mask_elem u_policy (
      .i_eew      (exec_info_r.eew_vd),
      .i_vd_mask  (exec_info_r.vd_mask),
      .i_eg       (exec_step_r.dest),
      .i_evl      (exec_info_r.evl),
      .i_vstart   (exec_info_r.vstart),
      .i_cut_valid(1'b0),
      .i_cut      ('0),
      .i_vm       (policy_vm),
      .i_v0       (policy_v0),
      .i_vta      (exec_info_r.vta),
      .i_vma      (exec_info_r.vma),
      .o_new      (policy_new),
      .o_ones     (policy_ones),
      .o_active   (policy_active)
  );

  // mask egs are merged chunk by chunk, since the v0 operand covers one chunk only. the mask
  // bits outside the chunk are taken as set, so the policy marks only the tail there.
  always_comb begin
    chunk = '0;
    case (exec_info_r.sew)
      SEW8: chunk[32*exec_step_r.v0_offset[7:5]+:32] = '1;
      SEW16: chunk[16*exec_step_r.v0_offset[7:4]+:16] = '1;
      default: chunk[8*exec_step_r.v0_offset[7:3]+:8] = '1;
    endcase
    policy_v0 = {(DLEN / V0_WINDOW) {exec_v0_r}};
    if (exec_info_r.kind == KIND_MASK) policy_v0 = policy_v0 | ~chunk;
  end

  // place partial results and merge
  always_comb begin
    case (exec_info_r.kind)
      KIND_MASK: begin
        case (exec_info_r.sew)
          SEW8: placed = {(DLEN / 32) {exec_flag}} & chunk;
          SEW16: placed = {(DLEN / 16) {exec_flag[15:0]}} & chunk;
          default: placed = {(DLEN / 8) {exec_flag[7:0]}} & chunk;
        endcase
      end
      KIND_NARROW:
      placed = exec_step_r.half ? {exec_narrow, {(DLEN / 2) {1'b0}}} :
          {{(DLEN / 2) {1'b0}}, exec_narrow};
      default: placed = exec_res;
    endcase
    merged_new = placed;
    if (exec_info_r.kind == KIND_NARROW) merged_new = placed | partial_r[exec_slot_r];
    keep_old = ~policy_new & ~policy_ones;
    write_data = (merged_new & policy_new) | (exec_old_r & keep_old) | policy_ones;
    chunk_merged = partial_r[exec_slot_r] | (write_data & chunk);
    if (exec_step_r.chunk) write_data = chunk_merged | (policy_ones & ~chunk);
  end

  // saturation of active elements only
  always_comb begin
    sat_base = policy_new;
    if (exec_info_r.kind == KIND_NARROW && exec_step_r.half) sat_base = policy_new >> (DLEN / 2);
    sat_active = '0;
    for (int j = 0; j < DLEN_B; j++) begin
      case (exec_info_r.sew)
        SEW8: sat_active[j] = sat_base[8*j];
        SEW16: sat_active[j] = j < 16 && sat_base[16*j];
        default: sat_active[j] = j < 8 && sat_base[32*j];
      endcase
    end
    sat_any = |(exec_sat & sat_active);
  end

  always_comb begin
    partial_nxt = partial_r;
    vxsat_nxt   = vxsat_r;
    if (exec_fire) begin
      case (exec_info_r.kind)
        KIND_MASK: partial_nxt[exec_slot_r] = exec_step_r.writes ? '0 : chunk_merged;
        KIND_NARROW: partial_nxt[exec_slot_r] = exec_step_r.writes ? '0 : placed;
        default: ;
      endcase
      vxsat_nxt[exec_slot_r] = vxsat_r[exec_slot_r] || sat_any;
    end
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (i_slot_load[s]) begin
        partial_nxt[s] = '0;
        vxsat_nxt[s]   = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vxsat_r <= '0;
    end else begin
      vxsat_r <= vxsat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    partial_r <= partial_nxt;
  end

  // towards the write buffer
  always_comb begin
    o_write.preg = exec_info_r.pvd[exec_step_r.dest[GEG_W-1:EG_W]];
    o_write.eg = exec_step_r.dest[EG_W-1:0];
    o_write.tag = exec_info_r.tag;
    o_write.data = write_data;
    o_write.slot = exec_slot_r;
    o_write.last = exec_step_r.last;
    o_write.write = exec_step_r.writes;
    o_write.chained = exec_chained_r;
  end

  assign o_push  = exec_fire && (exec_step_r.writes || exec_info_r.kind == KIND_MVXS);
  assign o_valid = exec_valid_r;
  assign o_vxsat = vxsat_r;

`ifndef SYNTHESIS
  a_active_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_fire && policy_active |->
      exec_step_r.writes || exec_info_r.kind inside {KIND_MASK, KIND_NARROW, KIND_MVXS});
  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !exec_hold);
  a_info_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_valid_r |->
      exec_info_r == i_slot_info[exec_slot_r]);
  a_issue_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> i_load);
`endif

endmodule
