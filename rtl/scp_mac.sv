module scp_mac
  import scp_pkg::*;
  import scp_mac_pkg::*;
  import scp_unit_pkg::*;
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

  typedef logic [INSN_W-1:0] insn_idx_t;

  typedef struct packed {
    insn_idx_t        insn;
    tag_t             tag;
    preg_t            preg;
    logic [GEG_W-1:0] dest;
    logic             final_pass;
    logic             last;
    sew_e             eew;
    result_e          result;
    vxrm_e            vxrm;
    logic             trap_en;
  } stage_t;


  // instructions
  logic           [   MAC_INSNS-1:0]           insn_valid_r;
  mac_insn_t      [   MAC_INSNS-1:0]           insn_r;
  logic           [   MAC_INSNS-1:0]           insn_fetched_r;
  logic           [   MAC_INSNS-1:0]           insn_rdone_r;
  logic           [   MAC_INSNS-1:0]           insn_vxsat_r;
  logic           [   MAC_INSNS-1:0]           insn_cut_r;
  logic           [   MAC_INSNS-1:0]           insn_killed;
  insn_idx_t                                   insn_head_r;
  insn_idx_t                                   insn_tail_r;
  logic                                        dispatch;
  logic                                        retire;
  logic           [        INSN_W:0]           insn_survivors;

  // fetch
  logic                                        fetch_valid;
  insn_idx_t                                   fetch_insn;
  logic           [       GEG_W-1:0]           fetch_dest_r;
  mac_insn_t                                   fetch_info;
  mac_step_t                                   fetch_step;
  preg_t          [         NRP-1:0]           fetch_preg;
  logic           [         NRP-1:0][EG_W-1:0] fetch_eg;
  logic                                        fetch_last;
  logic                                        fetch_mask_valid_r;
  logic           [        EG_W-1:0]           fetch_mask_eg_r;
  logic                                        fetch_mask_reuse;
  logic           [         NRP-1:0]           fetch_need;
  logic                                        push;

  // operand queue
  mac_entry_t                                  push_entry;
  tag_t           [   MAC_INSNS-1:0]           insn_tag;
  logic                                        queue_full;
  logic           [ QUEUE_DEPTH-1:0]           queue_reading;
  mac_entry_t     [ QUEUE_DEPTH-1:0]           queue_entry;
  logic                                        head_killed;
  logic           [     QUEUE_W-1:0]           queue_head;
  logic           [ QUEUE_DEPTH-1:0]           queue_valid;
  logic           [ QUEUE_DEPTH-1:0]           queue_killed;
  mac_entry_t     [ QUEUE_DEPTH-1:0]           queue;
  operand_state_e [ QUEUE_DEPTH-1:0][ NRP-1:0] queue_state;
  eg_data_t       [ QUEUE_DEPTH-1:0][ NRP-1:0] queue_data;
  logic           [ QUEUE_DEPTH-1:0][ NRP-1:0] queue_spare;

  // issue
  mac_entry_t                                  head;
  // issue and the sum stage look at a few fields of the instruction
  /* verilator lint_off UNUSEDSIGNAL */
  mac_insn_t                                   head_info;
  logic                                        policy_active;
  /* verilator lint_on UNUSEDSIGNAL */
  eg_data_t       [         NRP-1:0]           head_data;
  eg_data_t                                    shared_a_r;
  eg_data_t                                    shared_b_r;
  eg_data_t                                    mask_r;
  logic                                        head_ready;
  logic           [             1:0]           pass_r;
  logic           [             1:0]           pass_last;
  logic                                        issue;
  logic                                        pop;
  logic           [          WB_W:0]           wb_commitments;
  logic           [       QUEUE_W:0]           queue_count;
  logic                                        queue_slack;
  eg_data_t                                    operand_b;
  eg_data_t                                    policy_new;
  eg_data_t                                    policy_ones;

  // multiply stage register, beside the rows held in scp_mac_mul
  logic                                        stage_valid_r;
  stage_t                                      stage_r;
  wide_data_t                                  stage_total;
  eg_data_t                                    stage_new_r;
  eg_data_t                                    stage_ones_r;
  eg_data_t                                    stage_old_r;

  // sum stage
  logic                                        stage_live;
  logic                                        stage_write;
  eg_data_t                                    result;
  logic           [MAX_EG_ELEMS-1:0]           sat;
  logic           [MAX_EG_ELEMS-1:0]           overflow;
  logic           [MAX_EG_ELEMS-1:0]           active;
  logic           [MAX_EG_ELEMS-1:0]           offending;
  logic           [MAX_EG_ELEMS-1:0]           before_offender;
  logic           [        VL_W-1:0]           offender;
  logic                                        trap_now;
  logic                                        sat_any;
  eg_data_t                                    keep_new;
  eg_data_t                                    merge_new;
  eg_data_t                                    merge_ones;
  eg_data_t                                    write_data;

  // write buffer
  logic           [          WB_W:0]           wb_count;
  logic                                        wb_push;
  logic                                        wb_pop;
  mac_write_t                                  wb_new;
  // reports take the tag, vxsat and last flag of the head
  /* verilator lint_off UNUSEDSIGNAL */
  mac_write_t                                  wb_head;
  /* verilator lint_on UNUSEDSIGNAL */

  // reports
  logic                                        rdone_found;
  insn_idx_t                                   rdone_insn;
  logic                                        rdone_ok;
  unit_rpt_t                                   rpt_nxt;
  unit_rpt_t                                   rpt_r;

  function automatic logic killed(tag_t tag);
    return i_kill.valid && tag_older(i_kill.tag, tag);
  endfunction

  // instruction slots, allocated in order
  assign o_disp_ready = !insn_valid_r[insn_tail_r];
  assign dispatch = i_disp_valid && o_disp_ready;

  always_comb begin
    insn_survivors = '0;
    for (int i = 0; i < MAC_INSNS; i++) begin
      insn_killed[i] = insn_valid_r[i] && killed(insn_r[i].tag);
      if (insn_valid_r[i] && !insn_killed[i]) insn_survivors = insn_survivors + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      insn_valid_r <= '0;
      insn_fetched_r <= '0;
      insn_rdone_r <= '0;
      insn_vxsat_r <= '0;
      insn_cut_r <= '0;
      insn_head_r <= '0;
      insn_tail_r <= '0;
    end else begin
      if (push && fetch_last) insn_fetched_r[fetch_insn] <= 1'b1;
      if (rdone_ok) insn_rdone_r[rdone_insn] <= 1'b1;
      if (stage_write) insn_vxsat_r[stage_r.insn] <= insn_vxsat_r[stage_r.insn] || sat_any;
      if (trap_now) insn_cut_r[stage_r.insn] <= 1'b1;
      if (retire) begin
        insn_valid_r[insn_head_r] <= 1'b0;
        insn_head_r <= insn_head_r + 1'b1;
      end
      for (int i = 0; i < MAC_INSNS; i++) begin
        if (insn_killed[i]) insn_valid_r[i] <= 1'b0;
      end
      if (i_kill.valid) insn_tail_r <= insn_head_r + INSN_W'(insn_survivors);
      if (dispatch) begin
        insn_valid_r[insn_tail_r] <= 1'b1;
        insn_fetched_r[insn_tail_r] <= 1'b0;
        insn_rdone_r[insn_tail_r] <= 1'b0;
        insn_vxsat_r[insn_tail_r] <= 1'b0;
        insn_cut_r[insn_tail_r] <= 1'b0;
        insn_tail_r <= insn_tail_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dispatch) insn_r[insn_tail_r] <= insn_of(i_disp_uop);
  end

  // fetch walks the destination egs of the oldest instruction not yet fetched
  always_comb begin
    fetch_valid = 1'b0;
    fetch_insn  = insn_head_r;
    for (int i = MAC_INSNS - 1; i >= 0; i--) begin
      insn_idx_t slot;
      slot = insn_head_r + INSN_W'(i);
      if (insn_valid_r[slot] && !insn_fetched_r[slot]) begin
        fetch_valid = 1'b1;
        fetch_insn  = slot;
      end
    end
    fetch_info = insn_r[fetch_insn];
    fetch_step = plan(fetch_info, fetch_dest_r);
    fetch_last = fetch_dest_r == fetch_info.last_dest;
    fetch_preg[SRC_A] = fetch_info.swap ? fetch_info.pvd_old[fetch_step.index[SRC_A][GEG_W-1:EG_W]]
        : fetch_info.pvs2[fetch_step.index[SRC_A][GEG_W-1:EG_W]];
    fetch_preg[SRC_B] = fetch_info.pvs1[fetch_step.index[SRC_B][GEG_W-1:EG_W]];
    fetch_preg[SRC_C] = fetch_info.swap ? fetch_info.pvs2[fetch_step.index[SRC_C][GEG_W-1:EG_W]]
        : fetch_info.pvd_old[fetch_step.index[SRC_C][GEG_W-1:EG_W]];
    fetch_preg[SRC_V0] = fetch_info.pv0;
    for (int p = 0; p < NRP; p++) begin
      fetch_eg[p] = fetch_step.index[p][EG_W-1:0];
    end
  end


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_dest_r <= '0;
    end else if (i_kill.valid && fetch_valid && insn_killed[fetch_insn]) begin
      fetch_dest_r <= '0;
    end else if (push) begin
      fetch_dest_r <= fetch_last ? '0 : fetch_dest_r + 1'b1;
    end
  end

  // one v0 eg covers several destination egs, so only the first of them reads it and the rest take
  // it from the register that entry leaves at issue. A read per eg would lose to the sources in
  // their bank and fall behind.
  assign fetch_mask_reuse = fetch_step.need[SRC_V0] && fetch_mask_valid_r &&
      fetch_mask_eg_r == fetch_eg[SRC_V0];

  always_comb begin
    fetch_need = fetch_step.need;
    if (fetch_mask_reuse) fetch_need[SRC_V0] = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_mask_valid_r <= 1'b0;
      fetch_mask_eg_r <= '0;
    end else if (i_kill.valid && fetch_valid && insn_killed[fetch_insn]) begin
      fetch_mask_valid_r <= 1'b0;
    end else if (push && fetch_last) begin
      fetch_mask_valid_r <= 1'b0;
    end else if (push && fetch_step.need[SRC_V0]) begin
      fetch_mask_valid_r <= 1'b1;
      fetch_mask_eg_r <= fetch_eg[SRC_V0];
    end
  end

  // operand queue
  assign push = fetch_valid && !i_kill.valid && (!queue_full || pop);

  always_comb begin
    push_entry.insn = fetch_insn;
    push_entry.dest = fetch_dest_r;
    push_entry.body = fetch_step.body;
    push_entry.reuse = fetch_step.reuse;
    push_entry.mask_reuse = fetch_mask_reuse;
    push_entry.last = fetch_last;
    for (int i = 0; i < MAC_INSNS; i++) begin
      insn_tag[i] = insn_r[i].tag;
    end
  end

  scp_mac_queue u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (push),
      .i_push_entry (push_entry),
      .i_push_preg  (fetch_preg),
      .i_push_eg    (fetch_eg),
      .i_push_need  (fetch_need),
      .i_pop        (pop),
      .i_insn_killed(insn_killed),
      .i_insn_tag   (insn_tag),
      .i_wbus       (i_wbus),
      .i_eg_ready   (i_eg_ready),
      .i_rgnt       (i_rgnt),
      .i_rvalid     (i_rvalid),
      .i_rdata      (i_rdata),
      .o_rreq       (o_rreq),
      .o_full       (queue_full),
      .o_head       (queue_head),
      .o_valid      (queue_valid),
      .o_killed     (queue_killed),
      .o_queue      (queue),
      .o_state      (queue_state),
      .o_data       (queue_data),
      .o_spare      (queue_spare),
      .o_reading    (queue_reading),
      .o_entry      (queue_entry)
  );


  // issue the head entry once per pass
  always_comb begin
    head = queue[queue_head];
    head_killed = queue_killed[queue_head];
    head_info = insn_r[head.insn];
    head_ready = queue_valid[queue_head] && !head_killed;
    for (int p = 0; p < NRP; p++) begin
      head_ready = head_ready && (queue_state[queue_head][p] == OPERAND_FULL ||
          queue_state[queue_head][p] == OPERAND_INFLIGHT);
      head_data[p] = queue_data[queue_head][p];
    end
    if (head.reuse) begin
      head_data[SRC_A] = shared_a_r;
      head_data[SRC_B] = shared_b_r;
    end
    if (head.mask_reuse) head_data[SRC_V0] = mask_r;

    // read data arrives late, so it takes the last select
    for (int p = 0; p < NRP; p++) begin
      if (queue_state[queue_head][p] == OPERAND_INFLIGHT) begin
        head_data[p] = queue_spare[queue_head][p] ? i_rdata[SRC_V0] : i_rdata[p];
      end
    end

    if (head.body && !head_info.dot) begin
      case (head_info.sew)
        SEW8: pass_last = 2'd0;
        SEW16: pass_last = 2'd1;
        default: pass_last = 2'd3;
      endcase
    end else begin
      pass_last = 2'd0;
    end
  end

  // the write buffer must hold every final pass already issued, with no grant counted
  always_comb begin
    wb_commitments = wb_count + (WB_W + 1)'(stage_valid_r && stage_r.final_pass);
  end

  // While its own instruction still has egs to fetch, the head issues only from a full queue. The
  // two entries this holds back give a read that loses bank ties two cycles to retry without
  // stalling the head. A fully fetched head is never held, so a younger fetch does not split its
  // writes.
  always_comb begin
    queue_count = '0;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      queue_count = queue_count + (QUEUE_W + 1)'(queue_valid[e]);
    end
    queue_slack = queue_count > (QUEUE_W + 1)'(3) || insn_fetched_r[head.insn];
  end

  assign issue = head_ready && queue_slack && (wb_commitments < (WB_W + 1)'(WB_DEPTH));
  assign pop   = issue && pass_r == pass_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= '0;
    end else if (pop || head_killed) begin
      pass_r <= '0;
    end else if (issue) begin
      pass_r <= pass_r + 1'b1;
    end
  end

  // multiplicands of the even half of a widening step
  always_ff @(posedge i_clk) begin
    if (issue && head_info.wide && !head.dest[0]) begin
      shared_a_r <= head_data[SRC_A];
      shared_b_r <= head_data[SRC_B];
    end
  end

  // mask of the destination egs that follow under the same v0 eg
  always_ff @(posedge i_clk) begin
    if (issue && head.body && !head.mask_reuse) mask_r <= head_data[SRC_V0];
  end

  assign operand_b = head_info.src1_scalar ? replicate(
      head_info.scalar, head_info.sew
  ) : head_data[SRC_B];

  // the multiplier holds the stage register and the final add, so that only the short result pick
  // of scp_mac_sum runs from port to port in a layout run
  scp_mac_mul u_mul (
      .i_clk        (i_clk),
      .i_enable     (issue),
      .i_a          (head_data[SRC_A]),
      .i_b          (operand_b),
      .i_addend     (head_data[SRC_C]),
      .i_addend_kind(head_info.addend),
      .i_sew        (head_info.sew),
      .i_eew        (head_info.eew_vd),
      .i_vxrm       (head_info.vxrm),
      .i_wide       (head_info.wide),
      .i_half       (head.dest[0]),
      .i_dot        (head_info.dot),
      .i_a_signed   (head_info.a_signed),
      .i_b_signed   (head_info.b_signed),
      .i_pass       (pass_r),
      .o_total      (stage_total)
  );

  scp_mask_elem u_policy (
      .i_eew      (head_info.eew_vd),
      .i_vd_mask  (1'b0),
      .i_eg       (head.dest),
      .i_evl      (head_info.evl),
      .i_vstart   (head_info.vstart),
      .i_cut_valid(1'b0),
      .i_cut      ('0),
      .i_vm       (head_info.vm),
      .i_v0       (head_data[SRC_V0]),
      .i_vta      (head_info.vta),
      .i_vma      (head_info.vma),
      .o_new      (policy_new),
      .o_ones     (policy_ones),
      .o_active   (policy_active)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      stage_r.insn <= head.insn;
      stage_r.tag <= head_info.tag;
      stage_r.preg <= head_info.pvd[head.dest[GEG_W-1:EG_W]];
      stage_r.eew <= head_info.eew_vd;
      stage_r.result <= head_info.result;
      stage_r.vxrm <= head_info.vxrm;
      stage_r.trap_en <= head_info.trap_en;
      stage_r.dest <= head.dest;
      stage_r.final_pass <= pass_r == pass_last;
      stage_r.last <= head.last && pass_r == pass_last;
      stage_new_r <= policy_new;
      stage_ones_r <= policy_ones;
      stage_old_r <= head_info.swap ? head_data[SRC_A] : head_data[SRC_C];
    end
  end

  // sum stage
  assign stage_live  = stage_valid_r && !killed(stage_r.tag);
  assign stage_write = stage_live && stage_r.final_pass;

  scp_mac_sum u_sum (
      .i_total      (stage_total),
      .i_eew        (stage_r.eew),
      .i_vxrm       (stage_r.vxrm),
      .i_result_kind(stage_r.result),
      .o_result     (result),
      .o_sat        (sat),
      .o_overflow   (overflow)
  );

  // active elements, and the first one to overflow
  always_comb begin
    logic seen;
    for (int e = 0; e < MAX_EG_ELEMS; e++) begin
      case (stage_r.eew)
        SEW8: active[e] = stage_new_r[8*e];
        SEW16: active[e] = e < DLEN / 16 && stage_new_r[16*e];
        default: active[e] = e < DLEN / 32 && stage_new_r[32*e];
      endcase
    end
    offending = overflow & active & {MAX_EG_ELEMS{stage_r.trap_en}};
    seen = 1'b0;
    for (int e = 0; e < MAX_EG_ELEMS; e++) begin
      before_offender[e] = !seen;
      seen = seen || offending[e];
    end
    offender = '0;
    for (int e = DLEN / 32 - 1; e >= 0; e--) begin
      if (offending[e]) offender = VL_W'(e);
    end
    offender = offender + (vlen_t'(stage_r.dest) << elems_log2(stage_r.eew));
    trap_now = stage_write && !insn_cut_r[stage_r.insn] && |offending;
    sat_any  = |(sat & active);
  end

  // merge; past a trap every element keeps its old value
  always_comb begin
    keep_new = spread_flags(before_offender & ~offending, stage_r.eew);
    if (insn_cut_r[stage_r.insn]) keep_new = '0;
    merge_new  = stage_new_r & keep_new;
    merge_ones = stage_ones_r & keep_new;
    write_data = (result & merge_new) | (stage_old_r & ~merge_new & ~merge_ones) | merge_ones;
  end

  // write buffer
  always_comb begin
    wb_new.preg = stage_r.preg;
    wb_new.eg = stage_r.dest[EG_W-1:0];
    wb_new.tag = stage_r.tag;
    wb_new.data = write_data;
    wb_new.last = stage_r.last;
    wb_new.vxsat = insn_vxsat_r[stage_r.insn] || sat_any;
  end

  assign wb_push = stage_write;

  scp_mac_wbuf u_wbuf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (wb_push),
      .i_write(wb_new),
      .i_wgnt (i_wgnt),
      .i_kill (i_kill),
      .o_wreq (o_wreq),
      .o_pop  (wb_pop),
      .o_head (wb_head),
      .o_count(wb_count)
  );

  assign retire = wb_pop && wb_head.last;

  // last read: every eg fetched and no operand still waiting for a read grant
  always_comb begin
    rdone_found = 1'b0;
    rdone_insn  = insn_head_r;
    for (int i = MAC_INSNS - 1; i >= 0; i--) begin
      insn_idx_t slot;
      slot = insn_head_r + INSN_W'(i);
      if (insn_valid_r[slot] && !insn_rdone_r[slot]) begin
        rdone_found = 1'b1;
        rdone_insn  = slot;
      end
    end
    rdone_ok = rdone_found && !insn_killed[rdone_insn] &&
        (insn_fetched_r[rdone_insn] || push && fetch_last && fetch_insn == rdone_insn);
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (queue_reading[e] && queue_entry[e].insn == rdone_insn) rdone_ok = 1'b0;
    end
  end

  // reports, registered to keep the grants off the path to the window
  always_comb begin
    rpt_nxt = '0;
    if (rdone_ok) begin
      rpt_nxt.rdone_valid = 1'b1;
      rpt_nxt.rdone_tag   = insn_r[rdone_insn].tag;
    end
    if (retire) begin
      rpt_nxt.done_valid = 1'b1;
      rpt_nxt.done_tag   = wb_head.tag;
      rpt_nxt.done_vxsat = wb_head.vxsat;
    end
    if (trap_now) begin
      rpt_nxt.st_valid = 1'b1;
      rpt_nxt.st_tag   = stage_r.tag;
      rpt_nxt.st_trap  = 1'b1;
      rpt_nxt.st_cause = CAUSE_DOT_OVF;
      rpt_nxt.st_elem  = offender;
    end else if (stage_write && stage_r.last && stage_r.trap_en && !insn_cut_r[stage_r.insn]) begin
      rpt_nxt.st_valid = 1'b1;
      rpt_nxt.st_tag   = stage_r.tag;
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
  logic [MAC_INSNS-1:0][GEG_W:0] written_r;
  logic [MAC_INSNS-1:0] bounded_r;

  always_ff @(posedge i_clk) begin
    if (dispatch) written_r[insn_tail_r] <= '0;
    if (wb_push) written_r[stage_r.insn] <= written_r[stage_r.insn] + 1'b1;
    if (dispatch) bounded_r[insn_tail_r] <= i_disp_uop.u.dotovf_en && !i_disp_uop.u.trappable;
  end

  // a dot product sent without its overflow check must never overflow
  a_bounded_dot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_write && bounded_r[stage_r.insn] |-> (overflow & active) == '0);

  a_disp_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_valid && o_disp_ready |->
      mac_op_e'(i_disp_uop.u.op) inside {[MAC_MUL:MAC_QDOTU]});
  a_disp_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch |-> insn_killed == '0);
  a_write_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_push |->
      written_r[stage_r.insn] == (GEG_W + 1)'(stage_r.dest));
  a_write_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_push && stage_r.last |->
      stage_r.dest == insn_r[stage_r.insn].last_dest);
  a_retire_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |->
      insn_r[insn_head_r].tag == wb_head.tag &&
      insn_rdone_r[insn_head_r]);
  for (genvar p = 0; p < NRP; p++) begin : g_read_check
    a_request_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rreq[p].valid && !killed(
        o_rreq[p].tag
    ) |-> i_eg_ready[{
      o_rreq[p].preg, o_rreq[p].eg
    }]);
  end
  a_pass_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> pass_r <= pass_last);
  a_dot_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && head_info.dot |->
      head_info.sew == SEW32 && head_info.eew_vd == SEW32);
  a_wide_width :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && head_info.wide |->
      head_info.sew != SEW32 && head_info.eew_vd == sew_e'(head_info.sew + 1'b1));
  a_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !killed(head_info.tag));

  // the queue count holds back only a head whose instruction is still being fetched
  a_fetched_head_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_ready && !(fetch_valid && fetch_insn == head.insn) |-> queue_slack);

  insn_idx_t shared_insn_r;
  logic [GEG_W-1:0] shared_dest_r;

  always_ff @(posedge i_clk) begin
    if (issue && head_info.wide && !head.dest[0]) begin
      shared_insn_r <= head.insn;
      shared_dest_r <= head.dest;
    end
  end

  // a reusing half issues right behind the even half that loaded the multiplicands
  a_reuse_partner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && head.reuse |->
      shared_insn_r == head.insn && shared_dest_r == (head.dest ^ GEG_W'(1)));

  insn_idx_t mask_insn_r;
  logic [EG_W-1:0] mask_eg_r;
  // the check looks at the v0 index alone
  /* verilator lint_off UNUSEDSIGNAL */
  mac_step_t head_step;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_step = plan(head_info, head.dest);

  always_ff @(posedge i_clk) begin
    if (issue && head.body && !head.mask_reuse) begin
      mask_insn_r <= head.insn;
      mask_eg_r   <= head_step.index[SRC_V0][EG_W-1:0];
    end
  end

  // a mask-reusing entry issues behind the entry of its instruction that read the same v0 eg
  a_mask_partner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && head.mask_reuse |->
      head.body && mask_insn_r == head.insn && mask_eg_r == head_step.index[SRC_V0][EG_W-1:0]);
`endif

endmodule
