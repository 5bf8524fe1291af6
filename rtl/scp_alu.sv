module scp_alu
  import scp_pkg::*;
  import scp_alu_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_disp_valid,
    output logic                             o_disp_ready,
    input  ruop_t                            i_disp_uop,
    output vrf_rreq_t [             NRP-1:0] o_rreq,
    input  logic      [             NRP-1:0] i_rgnt,
    input  logic      [             NRP-1:0] i_rvalid,
    input  eg_data_t  [             NRP-1:0] i_rdata,
    output vrf_wr_t                          o_wreq,
    input  logic                             i_wgnt,
    input  vrf_wr_t   [           NBANK-1:0] i_wbus,
    input  logic      [NPHYS*EG_PER_REG-1:0] i_eg_ready,
    input  kill_t                            i_kill,
    output unit_rpt_t                        o_rpt
);

  localparam int unsigned WB_DEPTH = 2;

  typedef struct packed {
    preg_t             preg;
    logic [EG_W-1:0]   eg;
    tag_t              tag;
    eg_data_t          data;
    logic [SLOT_W-1:0] slot;
    logic              last;
    logic              write;
    logic              chained;
  } wb_entry_t;

  // slots
  logic       [ALU_SLOTS-1:0]                             slot_valid;
  alu_slot_t  [ALU_SLOTS-1:0]                             slot_info;
  logic       [ALU_SLOTS-1:0]                             slot_full;
  logic       [ALU_SLOTS-1:0]                             slot_ready;
  logic       [ALU_SLOTS-1:0]                             slot_chained;
  alu_step_t  [ALU_SLOTS-1:0]                             slot_step;
  eg_data_t   [ALU_SLOTS-1:0][       NRP-1:0]             slot_data;
  eg_data_t   [ALU_SLOTS-1:0]                             slot_held_vs1;
  eg_data_t   [ALU_SLOTS-1:0]                             slot_held_vs2;
  logic       [ALU_SLOTS-1:0]                             slot_reads_done;
  logic       [ALU_SLOTS-1:0][           1:0][   NRP-1:0] slot_req_valid;
  logic       [ALU_SLOTS-1:0][           1:0][   NRP-1:0] slot_req_entry;
  logic       [ALU_SLOTS-1:0][           1:0][   NRP-1:0] slot_req_chained;
  vrf_rreq_t  [ALU_SLOTS-1:0][           1:0][   NRP-1:0] slot_req;
  vrf_rreq_t  [  ALU_SLOTS:0][       NRP-1:0]             scenario_rreq;
  logic       [  ALU_SLOTS:0][       NRP-1:0][SLOT_W-1:0] scenario_slot;
  logic       [  ALU_SLOTS:0][       NRP-1:0]             scenario_entry;
  logic       [ALU_SLOTS-1:0]                             slot_load;
  logic       [ALU_SLOTS-1:0]                             slot_kill;
  logic       [ALU_SLOTS-1:0]                             slot_free;
  logic       [ALU_SLOTS-1:0]                             slot_pop;
  logic       [ALU_SLOTS-1:0][       NRP-1:0]             slot_grant;
  logic       [ALU_SLOTS-1:0][ ALU_SLOTS-1:0]             slot_older;
  logic       [ALU_SLOTS-1:0]                             slot_div_body;

  // read requests
  vrf_rreq_t  [      NRP-1:0]                             rreq_r;
  vrf_rreq_t  [      NRP-1:0]                             rreq_nxt;
  logic       [      NRP-1:0][    SLOT_W-1:0]             rreq_slot_r;
  logic       [      NRP-1:0][    SLOT_W-1:0]             rreq_slot_nxt;
  logic       [      NRP-1:0]                             rreq_entry_r;
  logic       [      NRP-1:0]                             rreq_entry_nxt;

  // issue select
  logic       [ALU_SLOTS-1:0]                             issuable;
  logic       [ALU_SLOTS-1:0]                             urgent;
  logic       [ALU_SLOTS-1:0]                             chosen;
  logic       [   SLOT_W-1:0]                             issue_slot;
  logic                                                   slot_issue;
  logic                                                   exec_free;
  // the select stage and the execute register take a few fields of the slot and step, and the
  // v0 operand holds only its mask window
  /* verilator lint_off UNUSEDSIGNAL */
  alu_slot_t                                              issue_info;
  alu_step_t                                              issue_step;
  eg_data_t   [      NRP-1:0]                             issue_data;
  /* verilator lint_on UNUSEDSIGNAL */
  eg_data_t                                               issue_src1;
  eg_data_t                                               issue_src2;
  eg_data_t                                               issue_a;
  eg_data_t                                               issue_b;
  sew_e                                                   issue_width;
  logic       [   DLEN_B-1:0]                             issue_v0_bits;
  logic       [    NLANE-1:0][LANE_ELEMS-1:0]             issue_lane_v0;

  // execute register
  logic                                                   exec_valid_r;
  logic                                                   exec_chained_r;
  logic       [   SLOT_W-1:0]                             exec_slot_r;
  /* verilator lint_off UNUSEDSIGNAL */
  alu_step_t                                              exec_step_r;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_ctrl_t                                             exec_ctrl_r;
  eg_data_t                                               exec_a_r;
  eg_data_t                                               exec_b_r;
  eg_data_t                                               exec_old_r;
  logic       [V0_WINDOW-1:0]                             exec_v0_r;
  logic       [    NLANE-1:0][LANE_ELEMS-1:0]             exec_lane_v0_r;
  logic                                                   exec_killed;
  logic                                                   exec_hold;
  logic                                                   exec_fire;

  // execute stage
  /* verilator lint_off UNUSEDSIGNAL */
  alu_slot_t                                              pipe;
  /* verilator lint_on UNUSEDSIGNAL */
  eg_data_t                                               exec_res;
  logic       [   DLEN/2-1:0]                             exec_narrow;
  logic       [   DLEN_B-1:0]                             exec_flag;
  logic       [   DLEN_B-1:0]                             exec_sat;
  eg_data_t                                               placed;
  eg_data_t                                               chunk;
  eg_data_t                                               chunk_merged;
  eg_data_t                                               policy_v0;
  eg_data_t                                               merged_new;
  eg_data_t                                               write_data;
  eg_data_t                                               keep_old;
  eg_data_t                                               policy_new;
  eg_data_t                                               policy_ones;
  logic                                                   policy_active;
  logic                                                   policy_vm;
  logic       [   DLEN_B-1:0]                             sat_active;
  eg_data_t                                               sat_base;
  logic                                                   sat_any;

  eg_data_t   [ALU_SLOTS-1:0]                             partial_r;
  eg_data_t   [ALU_SLOTS-1:0]                             partial_nxt;
  logic       [ALU_SLOTS-1:0]                             vxsat_r;
  logic       [ALU_SLOTS-1:0]                             vxsat_nxt;

  // divider
  logic       [ALU_SLOTS-1:0]                             div_wanted;
  logic       [ALU_SLOTS-1:0]                             div_pick;
  logic       [   SLOT_W-1:0]                             div_pick_slot;
  logic                                                   div_start;
  logic                                                   div_take;
  logic                                                   div_busy;
  logic                                                   div_done;
  logic                                                   div_flush;
  eg_data_t                                               div_divisor;
  eg_data_t                                               div_result;
  logic       [   SLOT_W-1:0]                             div_slot_r;

  // write buffer
  logic       [ WB_DEPTH-1:0]                             wb_valid_r;
  wb_entry_t  [ WB_DEPTH-1:0]                             wb_r;
  logic       [ WB_DEPTH-1:0]                             wb_valid_nxt;
  wb_entry_t  [ WB_DEPTH-1:0]                             wb_nxt;
  logic                                                   wb_push;
  wb_entry_t                                              wb_new;
  logic                                                   wb_pop;
  logic                                                   wb_wait_rdone;
  logic                                                   wb_swap;
  logic       [ WB_DEPTH-1:0]                             wb_killed;
  logic       [ WB_DEPTH-1:0]                             wb_keep;

  // reports
  logic       [ALU_SLOTS-1:0]                             rdone_sent_r;
  logic       [ALU_SLOTS-1:0]                             rdone_sent_nxt;
  logic       [ALU_SLOTS-1:0]                             rdone_pending;
  unit_rpt_t                                              rpt_nxt;
  unit_rpt_t                                              rpt_r;

  function automatic logic killed(tag_t tag);
    return i_kill.valid && tag_older(i_kill.tag, tag);
  endfunction

  // replicate the scalar operand at sew
  function automatic eg_data_t replicate(logic [XLEN-1:0] value, sew_e sew);
    eg_data_t out;
    case (sew)
      SEW8: out = {(DLEN / 8) {value[7:0]}};
      SEW16: out = {(DLEN / 16) {value[15:0]}};
      default: out = {(DLEN / 32) {value}};
    endcase
    return out;
  endfunction

  // widen part of an eg by 2 (shift 1) or 4 (shift 2) from element width sew
  function automatic eg_data_t extend(eg_data_t data, logic [1:0] part, sew_e sew,
                                      logic [1:0] shift, logic sign);
    eg_data_t out;
    out = '0;
    if (shift == 2'd2) begin
      for (int j = 0; j < 8; j++) begin
        logic [7:0] narrow;
        narrow = data[8*(8*part+j)+:8];
        out[32*j+:32] = {{24{sign & narrow[7]}}, narrow};
      end
    end else if (sew == SEW8) begin
      for (int j = 0; j < 16; j++) begin
        logic [7:0] narrow;
        narrow = data[8*(16*part[0]+j)+:8];
        out[16*j+:16] = {{8{sign & narrow[7]}}, narrow};
      end
    end else begin
      for (int j = 0; j < 8; j++) begin
        logic [15:0] narrow;
        narrow = data[16*(8*part[0]+j)+:16];
        out[32*j+:32] = {{16{sign & narrow[15]}}, narrow};
      end
    end
    return out;
  endfunction

  // slots
  always_comb begin
    slot_load = '0;
    for (int s = ALU_SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid[s]) slot_load = ALU_SLOTS'(1) << s;
    end
    if (!i_disp_valid) slot_load = '0;
    for (int s = 0; s < ALU_SLOTS; s++) begin
      slot_kill[s] = slot_valid[s] && killed(slot_info[s].tag);
      slot_div_body[s] = is_div(slot_info[s].op) && slot_step[s].body;
      for (int t = 0; t < ALU_SLOTS; t++) begin
        slot_older[s][t] = tag_older(slot_info[s].tag, slot_info[t].tag);
      end
      for (int p = 0; p < NRP; p++) begin
        slot_grant[s][p] = rreq_r[p].valid && i_rgnt[p] && rreq_slot_r[p] == SLOT_W'(s);
      end
    end
  end

  assign o_disp_ready = !(&slot_valid);

  for (genvar s = 0; s < ALU_SLOTS; s++) begin : g_slot
    scp_alu_slot u_slot (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_load        (slot_load[s]),
        .i_uop         (i_disp_uop),
        .i_kill        (slot_kill[s]),
        .i_free        (slot_free[s]),
        .i_pop         (slot_pop[s]),
        .i_wbus        (i_wbus),
        .i_eg_ready    (i_eg_ready),
        .i_grant       (slot_grant[s]),
        .i_grant_entry (rreq_entry_r),
        .i_rdata       (i_rdata),
        .o_valid       (slot_valid[s]),
        .o_info        (slot_info[s]),
        .o_head_full   (slot_full[s]),
        .o_head_ready  (slot_ready[s]),
        .o_head_chained(slot_chained[s]),
        .o_head_step   (slot_step[s]),
        .o_head_data   (slot_data[s]),
        .o_held_vs1    (slot_held_vs1[s]),
        .o_held_vs2    (slot_held_vs2[s]),
        .o_reads_done  (slot_reads_done[s]),
        .o_req_valid   (slot_req_valid[s]),
        .o_req_entry   (slot_req_entry[s]),
        .o_req_chained (slot_req_chained[s]),
        .o_req         (slot_req[s])
    );
  end

  // read request per port, oldest first, except that a chained entry goes ahead. it must hold its
  // other operands when the capture comes, or it loses its issue cycle. vmv.x.s goes ahead as well because every younger response waits for its result. the requests
  // are arbitrated for every slot that may pop its head in this cycle and for none, and issue select
  // picks one of the outcomes at the end, to keep it off the long path.
  for (genvar k = 0; k <= ALU_SLOTS; k++) begin : g_request
    always_comb begin
      for (int p = 0; p < NRP; p++) begin
        scenario_rreq[k][p]  = '0;
        scenario_slot[k][p]  = '0;
        scenario_entry[k][p] = 1'b0;
        for (int s = 0; s < ALU_SLOTS; s++) begin
          logic beaten;
          beaten = 1'b0;
          for (int t = 0; t < ALU_SLOTS; t++) begin
            logic chained_first;
            logic same_rank;
            logic ahead;
            chained_first = slot_req_chained[t][t==k][p] && !slot_req_chained[s][s==k][p];
            same_rank = slot_req_chained[t][t==k][p] == slot_req_chained[s][s==k][p];
            ahead = chained_first || same_rank && slot_older[t][s];
            if (t != s && slot_req_valid[t][t==k][p] && ahead) beaten = 1'b1;
          end
          if (slot_req_valid[s][s==k][p] && !beaten) begin
            scenario_rreq[k][p]  = slot_req[s][s==k][p];
            scenario_slot[k][p]  = SLOT_W'(s);
            scenario_entry[k][p] = slot_req_entry[s][s==k][p];
          end
        end
      end
    end
  end

  always_comb begin
    rreq_nxt = scenario_rreq[ALU_SLOTS];
    rreq_slot_nxt = scenario_slot[ALU_SLOTS];
    rreq_entry_nxt = scenario_entry[ALU_SLOTS];
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (chosen[s]) begin
        rreq_nxt = scenario_rreq[s];
        rreq_slot_nxt = scenario_slot[s];
        rreq_entry_nxt = scenario_entry[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rreq_r <= '0;
      rreq_slot_r <= '0;
      rreq_entry_r <= '0;
    end else begin
      rreq_r <= rreq_nxt;
      rreq_slot_r <= rreq_slot_nxt;
      rreq_entry_r <= rreq_entry_nxt;
    end
  end

  assign o_rreq = rreq_r;

  // issue select works on the head entries as they stand at the end of the cycle, so an eg
  // captured off the write bus is chosen in the cycle of its capture. a chained head goes first,
  // then vmv.x.s, then the oldest. a chained head stays first after its capture cycle, because the
  // pipe may be held or another operand may still be on its way.
  assign exec_free = !(exec_valid_r && wb_valid_r[1]);

  always_comb begin
    for (int s = 0; s < ALU_SLOTS; s++) begin
      issuable[s] = slot_ready[s] && !slot_kill[s] && exec_free;
      if (slot_div_body[s]) issuable[s] = issuable[s] && div_done && div_slot_r == SLOT_W'(s);
      urgent[s] = issuable[s] && (slot_chained[s] || slot_info[s].kind == KIND_MVXS);
    end
    for (int s = 0; s < ALU_SLOTS; s++) begin
      chosen[s] = issuable[s];
      for (int t = 0; t < ALU_SLOTS; t++) begin
        if (t != s && slot_older[t][s] && (|urgent ? urgent[t] : issuable[t])) chosen[s] = 1'b0;
      end
      if (|urgent && !urgent[s]) chosen[s] = 1'b0;
    end
    issue_slot = '0;
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (chosen[s]) issue_slot = SLOT_W'(s);
    end
  end

  assign slot_issue = |chosen;
  assign slot_pop   = chosen;
  assign div_take   = slot_issue && slot_div_body[issue_slot];

  // operands of the chosen step
  always_comb begin
    issue_info = slot_info[issue_slot];
    issue_step = slot_step[issue_slot];
    issue_data = slot_data[issue_slot];
    issue_src1 = issue_info.src1_scalar ? replicate(issue_info.scalar, issue_info.sew) :
        issue_data[SRC_VS1];
    issue_src2 = div_take ? div_result : issue_data[SRC_VS2];
    issue_a = issue_src2;
    issue_b = issue_src1;
    issue_width = issue_info.sew;
    case (issue_info.kind)
      KIND_WIDE: begin
        issue_width = sew_e'(issue_info.sew + 1'b1);
        if (!issue_info.wide_vs2)
          issue_a = extend(
            issue_src2, {1'b0, issue_step.half}, issue_info.sew, 2'd1, issue_info.op_signed
          );
        issue_b =
            extend(issue_src1, {1'b0, issue_step.half}, issue_info.sew, 2'd1, issue_info.op_signed);
      end
      KIND_NARROW: begin
        issue_width = sew_e'(issue_info.sew + 1'b1);
        issue_b = extend(issue_src1, {1'b0, issue_step.half}, issue_info.sew, 2'd1, 1'b0);
      end
      KIND_EXT: begin
        issue_a = extend(
          issue_src2,
          issue_step.part,
          sew_e'(issue_info.sew - issue_info.ext_shift),
          issue_info.ext_shift,
          issue_info.op_signed
        );
      end
      default: ;
    endcase
  end

  // mask bits of the eg, out of the window
  always_comb begin
    case (issue_info.sew)
      SEW8: issue_v0_bits = issue_data[SRC_V0][V0_WINDOW-1:0];
      SEW16: issue_v0_bits = DLEN_B'(issue_data[SRC_V0][16*issue_step.v0_offset[4]+:16]);
      default: issue_v0_bits = DLEN_B'(issue_data[SRC_V0][8*issue_step.v0_offset[4:3]+:8]);
    endcase
    for (int l = 0; l < NLANE; l++) begin
      case (issue_info.sew)
        SEW8: issue_lane_v0[l] = issue_v0_bits[8*l+:8];
        SEW16: issue_lane_v0[l] = LANE_ELEMS'(issue_v0_bits[4*l+:4]);
        default: issue_lane_v0[l] = LANE_ELEMS'(issue_v0_bits[2*l+:2]);
      endcase
    end
  end

  // execute register
  assign pipe = slot_info[exec_slot_r];
  assign exec_killed = exec_valid_r && killed(pipe.tag);
  assign exec_hold = exec_valid_r && wb_keep[0] && wb_keep[1];
  assign exec_fire = exec_valid_r && !exec_hold && !exec_killed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exec_valid_r <= 1'b0;
    end else begin
      exec_valid_r <= slot_issue || exec_hold && !exec_killed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_issue) begin
      exec_slot_r <= issue_slot;
      exec_chained_r <= slot_chained[issue_slot];
      exec_step_r <= issue_step;
      exec_ctrl_r <= lane_ctrl(issue_info.op, issue_width, issue_info.vxrm, issue_info.vm);
      exec_a_r <= issue_a;
      exec_b_r <= issue_b;
      exec_old_r <= issue_data[SRC_OLD];
      exec_v0_r <= issue_data[SRC_V0][V0_WINDOW-1:0];
      exec_lane_v0_r <= issue_lane_v0;
    end
  end

  scp_alu_exec u_exec (
      .i_ctrl  (exec_ctrl_r),
      .i_a     (exec_a_r),
      .i_b     (exec_b_r),
      .i_v0    (exec_lane_v0_r),
      .o_result(exec_res),
      .o_narrow(exec_narrow),
      .o_flag  (exec_flag),
      .o_sat   (exec_sat)
  );

  // element policy
  assign policy_vm = pipe.vm || pipe.op inside {ALU_ADC, ALU_SBC, ALU_MADC, ALU_MSBC, ALU_MERGE};

  scp_mask_elem u_policy (
      .i_eew      (pipe.eew_vd),
      .i_vd_mask  (pipe.vd_mask),
      .i_eg       (exec_step_r.dest),
      .i_evl      (pipe.evl),
      .i_vstart   (pipe.vstart),
      .i_cut_valid(1'b0),
      .i_cut      ('0),
      .i_vm       (policy_vm),
      .i_v0       (policy_v0),
      .i_vta      (pipe.vta),
      .i_vma      (pipe.vma),
      .o_new      (policy_new),
      .o_ones     (policy_ones),
      .o_active   (policy_active)
  );

  // mask egs are merged chunk by chunk, since the v0 operand covers one chunk only. the mask
  // bits outside the chunk are taken as set, so the policy marks only the tail there.
  always_comb begin
    chunk = '0;
    case (pipe.sew)
      SEW8: chunk[32*exec_step_r.v0_offset[7:5]+:32] = '1;
      SEW16: chunk[16*exec_step_r.v0_offset[7:4]+:16] = '1;
      default: chunk[8*exec_step_r.v0_offset[7:3]+:8] = '1;
    endcase
    policy_v0 = {(DLEN / V0_WINDOW) {exec_v0_r}};
    if (pipe.kind == KIND_MASK) policy_v0 = policy_v0 | ~chunk;
  end

  // place partial results and merge
  always_comb begin
    case (pipe.kind)
      KIND_MASK: begin
        case (pipe.sew)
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
    if (pipe.kind == KIND_NARROW) merged_new = placed | partial_r[exec_slot_r];
    keep_old = ~policy_new & ~policy_ones;
    write_data = (merged_new & policy_new) | (exec_old_r & keep_old) | policy_ones;
    chunk_merged = partial_r[exec_slot_r] | (write_data & chunk);
    if (exec_step_r.chunk) write_data = chunk_merged | (policy_ones & ~chunk);
  end

  // saturation of active elements only
  always_comb begin
    sat_base = policy_new;
    if (pipe.kind == KIND_NARROW && exec_step_r.half) sat_base = policy_new >> (DLEN / 2);
    sat_active = '0;
    for (int j = 0; j < DLEN_B; j++) begin
      case (pipe.sew)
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
      case (pipe.kind)
        KIND_MASK: partial_nxt[exec_slot_r] = exec_step_r.writes ? '0 : chunk_merged;
        KIND_NARROW: partial_nxt[exec_slot_r] = exec_step_r.writes ? '0 : placed;
        default: ;
      endcase
      vxsat_nxt[exec_slot_r] = vxsat_r[exec_slot_r] || sat_any;
    end
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (slot_load[s]) begin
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

  // divider beside the pipe. a divide step stays at the head of its slot until its result is taken,
  // so its old value and mask are held in the operand queue meanwhile.
  always_comb begin
    for (int s = 0; s < ALU_SLOTS; s++) begin
      div_wanted[s] = slot_full[s] && slot_div_body[s] && !slot_kill[s];
    end
    for (int s = 0; s < ALU_SLOTS; s++) begin
      div_pick[s] = div_wanted[s];
      for (int t = 0; t < ALU_SLOTS; t++) begin
        if (t != s && div_wanted[t] && slot_older[t][s]) div_pick[s] = 1'b0;
      end
    end
    div_pick_slot = '0;
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (div_pick[s]) div_pick_slot = SLOT_W'(s);
    end
  end

  assign div_start = !div_busy && |div_pick;
  assign div_flush = div_busy && killed(slot_info[div_slot_r].tag);
  assign div_divisor = slot_info[div_pick_slot].src1_scalar ? replicate(
      slot_info[div_pick_slot].scalar, slot_info[div_pick_slot].sew
  ) : slot_held_vs1[div_pick_slot];

  scp_alu_div u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (div_start),
      .i_op      (slot_info[div_pick_slot].op),
      .i_sew     (slot_info[div_pick_slot].sew),
      .i_dividend(slot_held_vs2[div_pick_slot]),
      .i_divisor (div_divisor),
      .i_flush   (div_flush),
      .i_take    (div_take),
      .o_busy    (div_busy),
      .o_done    (div_done),
      .o_result  (div_result)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_slot_r <= '0;
    end else if (div_start) begin
      div_slot_r <= div_pick_slot;
    end
  end

  // write buffer. the last eg of an instruction is held until its rdone has been reported, so that
  // done never overtakes rdone when several slots finish their reads together. a chained eg moves
  // ahead of an eg of another slot, which may have lost its bank to an older unit, because two lost
  // write ports in a row would miss the chaining target. the execute stage pushes in the cycle the
  // buffer pops, so that a chained eg does not wait a cycle behind a full buffer.
  always_comb begin
    wb_new.preg = pipe.pvd[exec_step_r.dest[GEG_W-1:EG_W]];
    wb_new.eg = exec_step_r.dest[EG_W-1:0];
    wb_new.tag = pipe.tag;
    wb_new.data = write_data;
    wb_new.slot = exec_slot_r;
    wb_new.last = exec_step_r.last;
    wb_new.write = exec_step_r.writes;
    wb_new.chained = exec_chained_r;
    wb_push = exec_fire && (exec_step_r.writes || pipe.kind == KIND_MVXS);

    wb_wait_rdone = wb_r[0].last && !rdone_sent_r[wb_r[0].slot];
    wb_pop = wb_valid_r[0] && !wb_wait_rdone && (!wb_r[0].write || i_wgnt);
    for (int i = 0; i < WB_DEPTH; i++) begin
      wb_killed[i] = wb_valid_r[i] && killed(wb_r[i].tag);
    end
    wb_keep[0] = wb_valid_r[0] && !wb_killed[0] && !wb_pop;
    wb_keep[1] = wb_valid_r[1] && !wb_killed[1];

    wb_valid_nxt = '0;
    wb_nxt = wb_r;
    if (wb_keep[0]) begin
      wb_valid_nxt[0] = 1'b1;
      if (wb_keep[1]) begin
        wb_valid_nxt[1] = 1'b1;
      end else if (wb_push) begin
        wb_valid_nxt[1] = 1'b1;
        wb_nxt[1] = wb_new;
      end
    end else if (wb_keep[1]) begin
      wb_valid_nxt[0] = 1'b1;
      wb_nxt[0] = wb_r[1];
      if (wb_push) begin
        wb_valid_nxt[1] = 1'b1;
        wb_nxt[1] = wb_new;
      end
    end else if (wb_push) begin
      wb_valid_nxt[0] = 1'b1;
      wb_nxt[0] = wb_new;
    end

    wb_swap = wb_valid_nxt[1] && wb_nxt[1].chained && !wb_nxt[0].chained &&
        wb_nxt[1].slot != wb_nxt[0].slot;
    if (wb_swap) wb_nxt = {wb_nxt[0], wb_nxt[1]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= '0;
    end else begin
      wb_valid_r <= wb_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_r <= wb_nxt;
  end

  assign o_wreq.valid = wb_valid_r[0] && wb_r[0].write && !wb_wait_rdone;
  assign o_wreq.preg = wb_r[0].preg;
  assign o_wreq.eg = wb_r[0].eg;
  assign o_wreq.tag = wb_r[0].tag;
  assign o_wreq.data = wb_r[0].data;

  // rdone goes out as soon as a slot can make no further read, one slot per cycle
  always_comb begin
    rdone_pending = slot_reads_done & ~rdone_sent_r & ~slot_kill;
    rdone_sent_nxt = rdone_sent_r & ~slot_load;
    slot_free = '0;
    rpt_nxt = '0;
    for (int s = ALU_SLOTS - 1; s >= 0; s--) begin
      if (rdone_pending[s]) begin
        rpt_nxt.rdone_valid = 1'b1;
        rpt_nxt.rdone_tag   = slot_info[s].tag;
      end
    end
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (rdone_pending[s] && rpt_nxt.rdone_tag == slot_info[s].tag) rdone_sent_nxt[s] = 1'b1;
    end
    if (wb_pop && wb_r[0].last && !wb_killed[0]) begin
      rpt_nxt.done_valid = 1'b1;
      rpt_nxt.done_tag = wb_r[0].tag;
      rpt_nxt.done_vxsat = vxsat_r[wb_r[0].slot];
      slot_free[wb_r[0].slot] = 1'b1;
    end
    if (exec_fire && pipe.kind == KIND_MVXS) begin
      rpt_nxt.st_valid = 1'b1;
      rpt_nxt.st_tag   = pipe.tag;
      case (pipe.sew)
        SEW8: rpt_nxt.st_data = {{24{exec_a_r[7]}}, exec_a_r[7:0]};
        SEW16: rpt_nxt.st_data = {{16{exec_a_r[15]}}, exec_a_r[15:0]};
        default: rpt_nxt.st_data = exec_a_r[XLEN-1:0];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdone_sent_r <= '0;
      rpt_r <= '0;
    end else begin
      rdone_sent_r <= rdone_sent_nxt;
      rpt_r <= rpt_nxt;
    end
  end

  assign o_rpt = rpt_r;

`ifndef SYNTHESIS
  a_disp_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_valid && o_disp_ready |->
      alu_op_e'(i_disp_uop.u.op) inside {[ALU_ADD:ALU_MVXS]});
  a_wb_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_valid_r[1] |-> wb_valid_r[0]);
  a_wb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_push |-> !(wb_keep[0] && wb_keep[1]));
  a_wb_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_swap |->
      wb_nxt[0].slot != wb_nxt[1].slot);
  logic wreq_waiting;
  logic [TAG_W+PREG_W+EG_W-1:0] wreq_target;
  assign wreq_waiting = o_wreq.valid && !i_wgnt && !killed(o_wreq.tag);
  assign wreq_target  = {o_wreq.tag, o_wreq.preg, o_wreq.eg};

  a_wreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wreq_waiting |=>
      o_wreq.valid && ($stable(
      wreq_target
  ) || wb_r[0].chained && !$past(
      wb_r[0].chained
  )));
  for (genvar p = 0; p < NRP; p++) begin : g_read_return
    a_read_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rreq_r[p].valid && i_rgnt[p] |=>
        i_rvalid[p]);
  end
  a_active_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_fire && policy_active |->
      exec_step_r.writes || pipe.kind inside {KIND_MASK, KIND_NARROW, KIND_MVXS});
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(chosen));
  a_issue_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_issue |-> !slot_kill[issue_slot]);
  a_exec_slot_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_valid_r |->
      slot_valid[exec_slot_r]);
  a_rdone_before_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_free[wb_r[0].slot] |->
      rdone_sent_r[wb_r[0].slot]);
  a_div_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_take |-> div_done && !div_flush);
`endif

endmodule
