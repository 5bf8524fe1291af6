module scp_rq
  import scp_pkg::*;
  import scp_rq_pkg::*;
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

  // slots
  logic        [        RQ_SLOTS-1:0]                slot_valid_r;
  rq_slot_t    [        RQ_SLOTS-1:0]                slot_r;
  eg_data_t    [        RQ_SLOTS-1:0]                slot_v0_r;
  logic        [        RQ_SLOTS-1:0]                slot_trap_r;
  vlen_t       [        RQ_SLOTS-1:0]                slot_trap_elem_r;
  logic        [        RQ_SLOTS-1:0]                slot_vxsat_r;
  logic        [        RQ_SLOTS-1:0]                slot_killed;
  tag_t        [        RQ_SLOTS-1:0]                slot_tag;
  logic                                              head_r;
  logic                                              alloc;
  logic                                              load;
  rq_slot_t                                          load_info;

  // fetch
  logic        [        RQ_SLOTS-1:0][    GEG_W-1:0] fetch_index_r;
  logic        [        RQ_SLOTS-1:0]                fetch_mask_r;
  logic        [        RQ_SLOTS-1:0]                fetch_done_r;
  logic                                              fetch_slot;
  logic                                              fetch_active;
  // fetch and stage s each use a few fields of the slot
  /* verilator lint_off UNUSEDSIGNAL */
  rq_slot_t                                          fetch_info;
  rq_slot_t                                          stage_s_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [           GEG_W-1:0]                fetch_index;
  logic        [        OUT_EG_W-1:0]                fetch_out;
  logic        [        OUT_EG_W-1:0]                fetch_next_out;
  logic        [           GEG_W-1:0]                fetch_next_index;
  logic                                              fetch_body;
  rq_step_t                                          fetch_step;
  logic        [             NRP-1:0]                fetch_need;
  preg_t       [             NRP-1:0]                fetch_preg;
  logic        [             NRP-1:0][     EG_W-1:0] fetch_eg;
  logic                                              push;

  // operand queue
  logic                                              queue_full;
  logic                                              head_ready;
  rq_step_t                                          head_step;
  eg_data_t    [             NRP-1:0]                head_data;
  logic                                              pop;

  // pipeline
  logic                                              pipe_go;
  logic                                              stage_a_valid_r;
  rq_stage_a_t                                       stage_a_r;
  rq_stage_a_t                                       stage_a_nxt;
  logic                                              stage_b_valid_r;
  rq_stage_b_t                                       stage_b_r;
  rq_stage_b_t                                       stage_b_nxt;

  // stage registers inside the multipliers and sums
  partial_t    [        RQ_ELEMS-1:0][          3:0] stage_a_partial;
  logic        [        RQ_ELEMS-1:0]                stage_a_both_min;
  logic        [        RQ_ELEMS-1:0][     XLEN-1:0] stage_b_scaled;

  // stage s
  logic                                              stage_s_fire;
  logic        [        OUT_EG_W-1:0]                stage_s_out;
  logic        [                 1:0]                stage_s_lane;
  logic        [        RQ_ELEMS-1:0][          7:0] stage_s_result;
  logic        [        RQ_ELEMS-1:0]                stage_s_sat;
  logic        [        RQ_ELEMS-1:0]                stage_s_active;
  logic        [        RQ_ELEMS-1:0]                stage_s_hit;
  logic                                              stage_s_trap;
  logic        [$clog2(RQ_ELEMS)-1:0]                stage_s_first;
  vlen_t                                             stage_s_trap_elem;
  eg_data_t                                          stage_s_cut;
  eg_data_t                                          stage_s_assembled;
  eg_data_t                                          policy_new;
  eg_data_t                                          policy_ones;
  eg_data_t                                          keep_new;
  eg_data_t                                          keep_ones;
  eg_data_t                                          write_data;
  logic                                              policy_active;
  logic        [        RQ_LANES-1:0][RQ_LANE_W-1:0] assembly_r;

  // write buffer
  logic                                              wb_room;
  logic                                              wb_empty;
  logic                                              wb_push;
  logic                                              retire;
  tag_t                                              retire_tag;

  // reports
  unit_rpt_t                                         rpt_nxt;
  unit_rpt_t                                         rpt_r;

  function automatic logic killed(tag_t tag);
    return i_kill.valid && tag_older(i_kill.tag, tag);
  endfunction

  // slot allocation in age order
  always_comb begin
    for (int s = 0; s < RQ_SLOTS; s++) begin
      slot_tag[s] = slot_r[s].tag;
      slot_killed[s] = slot_valid_r[s] && killed(slot_r[s].tag);
    end
  end

  assign alloc = slot_valid_r[head_r] ? !head_r : head_r;
  assign o_disp_ready = !slot_valid_r[alloc];
  assign load = i_disp_valid && o_disp_ready && !killed(i_disp_uop.tag);
  assign load_info = slot_of(i_disp_uop);

  // next step of the oldest slot still fetching
  always_comb begin
    fetch_slot = (slot_valid_r[head_r] && !fetch_done_r[head_r]) ? head_r : !head_r;
    fetch_active = slot_valid_r[fetch_slot] && !fetch_done_r[fetch_slot] &&
        !slot_killed[fetch_slot];
    fetch_info = slot_r[fetch_slot];
    fetch_index = fetch_index_r[fetch_slot];
    fetch_out = fetch_index[GEG_W-1:EG_W];
    fetch_body = fetch_out >= fetch_info.first_eg[GEG_W-1:EG_W] &&
        fetch_out <= fetch_info.last_eg[GEG_W-1:EG_W];

    fetch_step.slot = fetch_slot;
    fetch_step.index = fetch_index;
    fetch_step.mask = fetch_mask_r[fetch_slot];
    fetch_step.compute = !fetch_step.mask && fetch_body;
    fetch_step.writes = !fetch_step.mask && (!fetch_body || fetch_index == fetch_info.last_eg ||
        fetch_index[EG_W-1:0] == 2'd3);
    fetch_step.last = fetch_step.writes && fetch_out == fetch_info.last_out;

    // sources are no longer read once the instruction has trapped
    fetch_need[SRC_ACC] = fetch_step.compute && !slot_trap_r[fetch_slot];
    fetch_need[SRC_MUL] = fetch_need[SRC_ACC];
    fetch_need[SRC_SHIFT] = fetch_need[SRC_ACC];
    fetch_need[SRC_OLD] = fetch_step.mask || fetch_step.writes && fetch_info.rd_vd;

    fetch_preg[SRC_ACC] = fetch_info.pvs2[fetch_out];
    fetch_preg[SRC_MUL] = fetch_info.pvs1[fetch_out];
    fetch_preg[SRC_SHIFT] = fetch_info.pvs3[fetch_out];
    fetch_preg[SRC_OLD] = fetch_step.mask ? fetch_info.pv0 : fetch_info.pvd_old[fetch_out[2]];
    for (int p = 0; p < NRP; p++) begin
      fetch_eg[p] = fetch_index[EG_W-1:0];
    end
    fetch_eg[SRC_OLD] = fetch_step.mask ? '0 : fetch_out[EG_W-1:0];

    // the next output eg starts at vstart or at its first input eg
    fetch_next_out = fetch_out + 1'b1;
    if (!fetch_step.writes) begin
      fetch_next_index = fetch_index + 1'b1;
    end else if (fetch_next_out == fetch_info.first_eg[GEG_W-1:EG_W]) begin
      fetch_next_index = fetch_info.first_eg;
    end else begin
      fetch_next_index = {fetch_next_out, 2'b00};
    end
  end

  assign push = fetch_active && (!queue_full || pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      head_r <= 1'b0;
      fetch_done_r <= '0;
      fetch_mask_r <= '0;
      fetch_index_r <= '0;
      slot_trap_r <= '0;
      slot_vxsat_r <= '0;
    end else begin
      if (push) begin
        if (fetch_step.mask) fetch_mask_r[fetch_slot] <= 1'b0;
        else if (fetch_step.last) fetch_done_r[fetch_slot] <= 1'b1;
        else fetch_index_r[fetch_slot] <= fetch_next_index;
      end
      if (stage_s_fire) begin
        if (stage_s_trap) slot_trap_r[stage_b_r.step.slot] <= 1'b1;
        if (!stage_s_info.trappable && |stage_s_hit) slot_vxsat_r[stage_b_r.step.slot] <= 1'b1;
      end
      if (retire) begin
        slot_valid_r[head_r] <= 1'b0;
        head_r <= !head_r;
      end
      for (int s = 0; s < RQ_SLOTS; s++) begin
        if (slot_killed[s]) slot_valid_r[s] <= 1'b0;
      end
      if (load) begin
        slot_valid_r[alloc]  <= 1'b1;
        fetch_done_r[alloc]  <= 1'b0;
        fetch_mask_r[alloc]  <= !i_disp_uop.u.vm;
        fetch_index_r[alloc] <= (load_info.first_eg[GEG_W-1:EG_W] == '0) ? load_info.first_eg : '0;
        slot_trap_r[alloc]   <= 1'b0;
        slot_vxsat_r[alloc]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) slot_r[alloc] <= load_info;
    if (pop && head_step.mask) slot_v0_r[head_step.slot] <= head_data[SRC_OLD];
    if (stage_s_fire && stage_s_trap) slot_trap_elem_r[stage_b_r.step.slot] <= stage_s_trap_elem;
  end

  scp_rq_queue u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (push),
      .i_push_step  (fetch_step),
      .i_push_need  (fetch_need),
      .i_push_preg  (fetch_preg),
      .i_push_eg    (fetch_eg),
      .i_pop        (pop),
      .i_slot_killed(slot_killed),
      .i_slot_tag   (slot_tag),
      .i_wbus       (i_wbus),
      .i_eg_ready   (i_eg_ready),
      .o_rreq       (o_rreq),
      .i_rgnt       (i_rgnt),
      .i_rdata      (i_rdata),
      .o_full       (queue_full),
      .o_head_ready (head_ready),
      .o_head_step  (head_step),
      .o_head_data  (head_data)
  );

  // the pipe holds only while a write waits for a full write buffer
  assign pipe_go = !(stage_b_valid_r && stage_b_r.step.writes && !wb_room);
  assign pop = head_ready && (head_step.mask || pipe_go);

  // stage a: partial products. their register sits in scp_rq_mul, so that its own layout run
  // has a registered boundary.
  for (genvar e = 0; e < RQ_ELEMS; e++) begin : g_mul
    scp_rq_mul u_mul (
        .i_clk     (i_clk),
        .i_enable  (pipe_go),
        .i_acc     (head_data[SRC_ACC][XLEN*e+:XLEN]),
        .i_mul     (head_data[SRC_MUL][XLEN*e+:XLEN]),
        .o_partial (stage_a_partial[e]),
        .o_both_min(stage_a_both_min[e])
    );
    assign stage_a_nxt.shift[e] = head_data[SRC_SHIFT][XLEN*e+:SHIFT_W];
  end

  assign stage_a_nxt.step = head_step;
  assign stage_a_nxt.old  = head_data[SRC_OLD];

  // stage b: rounded q31 product, registered in scp_rq_sum
  for (genvar e = 0; e < RQ_ELEMS; e++) begin : g_sum
    scp_rq_sum u_sum (
        .i_clk     (i_clk),
        .i_enable  (pipe_go),
        .i_partial (stage_a_partial[e]),
        .i_both_min(stage_a_both_min[e]),
        .i_vxrm    (slot_r[stage_a_r.step.slot].vxrm),
        .o_product (stage_b_scaled[e])
    );
  end

  assign stage_b_nxt.step = stage_a_r.step;
  assign stage_b_nxt.mul_sat = stage_a_both_min;
  assign stage_b_nxt.shift = stage_a_r.shift;
  assign stage_b_nxt.old = stage_a_r.old;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_a_valid_r <= 1'b0;
      stage_b_valid_r <= 1'b0;
    end else if (pipe_go) begin
      stage_a_valid_r <= pop && !head_step.mask;
      stage_b_valid_r <= stage_a_valid_r && !slot_killed[stage_a_r.step.slot];
    end else begin
      stage_a_valid_r <= stage_a_valid_r && !slot_killed[stage_a_r.step.slot];
      stage_b_valid_r <= stage_b_valid_r && !slot_killed[stage_b_r.step.slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (pipe_go) begin
      stage_a_r <= stage_a_nxt;
      stage_b_r <= stage_b_nxt;
    end
  end

  // stage s: shift, zero point, narrowing
  assign stage_s_info = slot_r[stage_b_r.step.slot];
  assign stage_s_fire = stage_b_valid_r && pipe_go && !slot_killed[stage_b_r.step.slot];
  assign stage_s_out  = stage_b_r.step.index[GEG_W-1:EG_W];
  assign stage_s_lane = stage_b_r.step.index[EG_W-1:0];

  for (genvar e = 0; e < RQ_ELEMS; e++) begin : g_clip
    scp_rq_clip u_clip (
        .i_product   (stage_b_scaled[e]),
        .i_mul_sat   (stage_b_r.mul_sat[e]),
        .i_shift     (stage_b_r.shift[e]),
        .i_zero_point(stage_s_info.zero_point),
        .i_vxrm      (stage_s_info.vxrm),
        .o_result    (stage_s_result[e]),
        .o_sat       (stage_s_sat[e])
    );
  end

  // element policy of the output eg; a trap found earlier cuts every element from it on
  scp_mask_elem u_policy (
      .i_eew      (SEW8),
      .i_vd_mask  (1'b0),
      .i_eg       (GEG_W'(stage_s_out)),
      .i_evl      (stage_s_info.evl),
      .i_vstart   (stage_s_info.vstart),
      .i_cut_valid(slot_trap_r[stage_b_r.step.slot]),
      .i_cut      (slot_trap_elem_r[stage_b_r.step.slot]),
      .i_vm       (stage_s_info.vm),
      .i_v0       (slot_v0_r[stage_b_r.step.slot]),
      .i_vta      (stage_s_info.vta),
      .i_vma      (stage_s_info.vma),
      .o_new      (policy_new),
      .o_ones     (policy_ones),
      .o_active   (policy_active)
  );

  // first saturating active element
  always_comb begin
    for (int e = 0; e < RQ_ELEMS; e++) begin
      stage_s_active[e] = stage_b_r.step.compute && policy_new[RQ_LANE_W*stage_s_lane+8*e];
      stage_s_hit[e] = stage_s_sat[e] && stage_s_active[e];
    end
    stage_s_trap  = stage_s_info.trappable && |stage_s_hit;
    stage_s_first = '0;
    for (int e = RQ_ELEMS - 1; e >= 0; e--) begin
      if (stage_s_hit[e]) stage_s_first = ($clog2(RQ_ELEMS))'(e);
    end
    stage_s_trap_elem = vlen_t'({stage_b_r.step.index, stage_s_first});
  end

  // cut from the trapping element to the end of the output eg
  always_comb begin
    stage_s_cut = '0;
    for (int l = 0; l < RQ_LANES; l++) begin
      for (int e = 0; e < RQ_ELEMS; e++) begin
        logic later;
        later = l > int'(stage_s_lane) || l == int'(stage_s_lane) && e >= int'(stage_s_first);
        if (stage_s_trap && later) stage_s_cut[RQ_LANE_W*l+8*e+:8] = 8'hFF;
      end
    end
  end

  always_comb begin
    stage_s_assembled = assembly_r;
    stage_s_assembled[RQ_LANE_W*stage_s_lane+:RQ_LANE_W] = stage_s_result;
    keep_new = policy_new & ~stage_s_cut;
    keep_ones = policy_ones & ~stage_s_cut;
    write_data = (stage_s_assembled & keep_new) | (stage_b_r.old & ~keep_new & ~keep_ones) |
        keep_ones;
  end

  always_ff @(posedge i_clk) begin
    if (stage_s_fire && stage_b_r.step.compute) assembly_r[stage_s_lane] <= stage_s_result;
  end

  // write buffer. the last write of an instruction always belongs to the head slot, because
  // slots retire in order.
  assign wb_push = stage_s_fire && stage_b_r.step.writes;

  scp_perm_wbuf u_wbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (wb_push),
      .i_preg      (stage_s_info.pvd[stage_s_out[2]]),
      .i_eg        (stage_s_out[EG_W-1:0]),
      .i_tag       (stage_s_info.tag),
      .i_data      (write_data),
      .i_write     (1'b1),
      .i_last      (stage_b_r.step.last),
      .o_room      (wb_room),
      .o_empty     (wb_empty),
      .o_wreq      (o_wreq),
      .i_wgnt      (i_wgnt),
      .i_kill      (i_kill),
      .o_done_valid(retire),
      .o_done_tag  (retire_tag)
  );

  // reports
  always_comb begin
    rpt_nxt = '0;
    if (pop && head_step.last) begin
      rpt_nxt.rdone_valid = 1'b1;
      rpt_nxt.rdone_tag   = slot_r[head_step.slot].tag;
    end
    if (retire) begin
      rpt_nxt.done_valid = 1'b1;
      rpt_nxt.done_tag   = retire_tag;
      rpt_nxt.done_vxsat = slot_vxsat_r[head_r];
    end
    if (stage_s_fire && stage_s_info.trappable &&
        (stage_s_trap || stage_b_r.step.last && !slot_trap_r[stage_b_r.step.slot])) begin
      rpt_nxt.st_valid = 1'b1;
      rpt_nxt.st_tag   = stage_s_info.tag;
      rpt_nxt.st_trap  = stage_s_trap;
      rpt_nxt.st_cause = stage_s_trap ? CAUSE_RQ_SAT : '0;
      rpt_nxt.st_elem  = stage_s_trap ? stage_s_trap_elem : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rpt_r <= '0;
    end else begin
      rpt_r <= rpt_nxt;
    end
  end

  assign o_rpt = rpt_r;

`ifndef SYNTHESIS
  a_disp_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_valid && o_disp_ready |->
      rq_op_e'(i_disp_uop.u.op) == RQ_REQUANT && i_disp_uop.u.unit == UNIT_RQ);
  // cut elements are merged from the old destination, so a trappable instruction must read it
  a_trap_reads_old :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_valid && o_disp_ready &&
      i_disp_uop.u.trappable |-> i_disp_uop.u.rd_vd);
  a_wb_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_empty |-> !o_wreq.valid);
  a_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |slot_valid_r |-> slot_valid_r[head_r]);
  a_retire_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |->
      retire_tag == slot_r[head_r].tag && slot_valid_r[head_r]);
  a_fire_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_b_valid_r |->
      slot_valid_r[stage_b_r.step.slot]);
  a_active_policy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_s_fire && |stage_s_active |->
      policy_active);
  a_cut_no_new :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_s_fire &&
      slot_trap_r[stage_b_r.step.slot] |-> !stage_s_trap);
  for (genvar p = 0; p < NRP; p++) begin : g_read_return
    a_read_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rreq[p].valid && i_rgnt[p] |=>
        i_rvalid[p]);
  end
`endif

endmodule
