module scp_seq_window
  import scp_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_ren_valid,
    // only the status fields of the renamed instruction are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ruop_t                            i_ren_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             o_ren_ready,
    output tag_t                             o_ren_tag,
    input  logic      [  NUNIT-1:0]          i_disp_valid,
    input  logic      [  NUNIT-1:0]          i_disp_ready,
    input  logic      [  NUNIT-1:0][WIN-1:0] i_disp_sel,
    input  unit_rpt_t [  NUNIT-1:0]          i_rpt,
    input  logic                             i_cmt_fire,
    input  logic                             i_cmt_kill,
    input  kill_t                            i_kill,
    input  tag_t                             i_rd_tag,
    input  ruop_t     [    WIN-1:0]          i_entry,
    output logic      [    WIN-1:0]          o_valid,
    output logic      [    WIN-1:0]          o_dispatched,
    output logic      [    WIN-1:0]          o_committed,
    output logic      [    WIN-1:0]          o_rdone,
    output logic      [    WIN-1:0]          o_quiet,
    output logic      [    WIN-1:0]          o_done,
    output logic      [    WIN-1:0]          o_st_valid,
    output logic      [    WIN-1:0]          o_st_trap,
    output tag_t                             o_head_tag,
    output tag_t                             o_cmt_tag,
    output tag_t                             o_tail_tag,
    output logic                             o_unresp,
    output logic                             o_busy,
    output logic                             o_trap_seen,
    output logic                             o_cand_valid,
    output ruop_t                            o_cand_uop,
    output logic                             o_cand_st_valid,
    output logic                             o_cand_st_trap,
    output logic      [CAUSE_W-1:0]          o_cand_st_cause,
    output vlen_t                            o_cand_st_elem,
    output logic      [   XLEN-1:0]          o_cand_st_data,
    output logic                             o_cand_st_vl_valid,
    output vlen_t                            o_cand_st_vl,
    output logic                             o_ret_valid,
    output logic                             o_ret_vxsat,
    input  logic                             i_vxsat_clear,
    output logic                             o_sat_busy,
    output logic                             o_sat_pending
);

  localparam int unsigned IDX_W = $clog2(WIN);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [WIN-1:0] wmask_t;

  // per-entry status
  wmask_t valid_r;
  wmask_t valid_nxt;
  wmask_t dispatched_r;
  wmask_t dispatched_nxt;
  wmask_t committed_r;
  wmask_t committed_nxt;
  wmask_t rdone_r;
  wmask_t rdone_nxt;
  wmask_t quiet_r;
  wmask_t quiet_nxt;
  wmask_t done_r;
  wmask_t done_nxt;
  wmask_t vxsat_r;
  wmask_t vxsat_nxt;
  wmask_t never_sat_r;
  wmask_t never_sat_nxt;
  wmask_t st_valid_r;
  wmask_t st_valid_nxt;
  wmask_t st_trap_r;
  wmask_t st_trap_nxt;
  wmask_t st_vl_valid_r;
  wmask_t st_vl_valid_nxt;
  logic [WIN-1:0][CAUSE_W-1:0] st_cause_r;
  logic [WIN-1:0][CAUSE_W-1:0] st_cause_nxt;
  vlen_t [WIN-1:0] st_elem_r;
  vlen_t [WIN-1:0] st_elem_nxt;
  logic [WIN-1:0][XLEN-1:0] st_data_r;
  logic [WIN-1:0][XLEN-1:0] st_data_nxt;
  vlen_t [WIN-1:0] st_vl_r;
  vlen_t [WIN-1:0] st_vl_nxt;

  // window pointers, as tags
  tag_t head_tag_r;
  tag_t head_tag_nxt;
  tag_t cmt_tag_r;
  tag_t cmt_tag_nxt;
  tag_t tail_tag_r;
  tag_t tail_tag_nxt;

  tag_t occupancy;
  logic full;
  idx_t head_idx;
  idx_t cmt_idx;
  idx_t tail_idx;
  logic ren_contiguous;
  logic ren_quiet;
  logic ren_never_sat;
  logic retire;
  wmask_t killed;

  // units learn of a kill one cycle after the trap response, so reports of killed tags are dropped
  // in both cycles
  function automatic logic report_live(tag_t tag, logic kill, tag_t kill_tag, kill_t kill_late);
    return !(kill && tag_older(kill_tag, tag)) &&
        !(kill_late.valid && tag_older(kill_late.tag, tag));
  endfunction

  // an entry that goes to no unit holds its response data in the scalar field
  function automatic ruop_t unfold(ruop_t folded);
    ruop_t entry;
    entry = folded;
    if (folded.u.unit == UNIT_NONE) begin
      entry.u.ldata  = folded.u.scalar;
      entry.u.scalar = '0;
    end
    return entry;
  endfunction

  // pointers and occupancy
  assign occupancy = tail_tag_r - head_tag_r;
  assign full = occupancy == tag_t'(WIN);
  assign head_idx = head_tag_r[IDX_W-1:0];
  assign cmt_idx = cmt_tag_r[IDX_W-1:0];
  assign tail_idx = tail_tag_r[IDX_W-1:0];

  assign o_ren_ready = i_rst_n && !full;
  assign o_ren_tag = tail_tag_r;
  assign o_unresp = cmt_tag_r != tail_tag_r;
  assign o_busy = head_tag_r != tail_tag_r;

  assign o_valid = valid_r;
  assign o_dispatched = dispatched_r;
  assign o_committed = committed_r;
  assign o_rdone = rdone_r;
  assign o_quiet = quiet_r;
  assign o_done = done_r;
  assign o_st_valid = st_valid_r;
  assign o_st_trap = st_trap_r;
  assign o_head_tag = head_tag_r;
  assign o_cmt_tag = cmt_tag_r;
  assign o_tail_tag = tail_tag_r;

  // commit candidate
  always_comb begin
    o_cand_valid = o_unresp;
    o_cand_uop = o_unresp ? unfold(i_entry[cmt_idx]) : '0;
    o_cand_st_valid = o_unresp && st_valid_r[cmt_idx];
    o_cand_st_trap = st_trap_r[cmt_idx];
    o_cand_st_cause = st_cause_r[cmt_idx];
    o_cand_st_elem = st_elem_r[cmt_idx];
    o_cand_st_data = st_data_r[cmt_idx];
    o_cand_st_vl_valid = st_vl_valid_r[cmt_idx];
    o_cand_st_vl = st_vl_r[cmt_idx];
  end

  assign o_trap_seen = o_unresp &&
      ((i_entry[cmt_idx].u.unit == UNIT_NONE && i_entry[cmt_idx].u.ltrap) ||
       (st_valid_r[cmt_idx] && st_trap_r[cmt_idx]));

  always_comb begin
    for (int i = 0; i < WIN; i++) begin
      killed[i] = i_cmt_kill && tag_older(cmt_tag_r, i_entry[i].tag);
    end
  end

  // a unit-stride, mask or whole-register load that is unmasked, starts at element 0 and leaves no
  // undisturbed tail reads no register once its status is clear, so the pointer may pass it then
  // instead of waiting for the unit's rdone, which comes a cycle or two after the commit
  assign ren_contiguous = (i_ren_uop.u.lsu_mode == LSU_UNIT && i_ren_uop.u.nf == '0 &&
      i_ren_uop.u.vtype.vta) || i_ren_uop.u.lsu_mode == LSU_MASK ||
      i_ren_uop.u.lsu_mode == LSU_WHOLE;
  assign ren_quiet = i_ren_uop.u.unit == UNIT_LSU && lsu_op_e'(i_ren_uop.u.op) == LSU_LOAD &&
      i_ren_uop.u.wr_vd && i_ren_uop.u.vm && i_ren_uop.u.vstart == '0 && ren_contiguous;

  assign ren_never_sat = i_ren_uop.u.unit == UNIT_LSU && lsu_op_e'(i_ren_uop.u.op) == LSU_STORE ||
      i_ren_uop.u.unit == UNIT_ALU && alu_op_e'(i_ren_uop.u.op) == ALU_MVXS;

  // retirement waits for the unit's own rdone as well, so that no report comes for a retired tag
  assign retire = o_busy && committed_r[head_idx] && done_r[head_idx] && rdone_r[head_idx] &&
      tag_older(
      head_tag_r, i_rd_tag
  );
  assign o_ret_valid = retire;
  assign o_ret_vxsat = vxsat_r[head_idx];

  // Completion and saturation state for vxsat and vcsr accesses. Stores and vmv.x.s are left out of
  // the busy flag, because their done can come long after their last register read (a store's after
  // its AXI transfers, a move's after it issues in age order for its write-buffer entry), and neither
  // can saturate. Both flags are taken from the registers of the cycle before, which is safe because
  // an entry renamed in that cycle has not yet responded and so still holds the access back in decode.
  logic sat_busy_r;
  logic sat_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_busy_r <= 1'b0;
      sat_pending_r <= 1'b0;
    end else begin
      sat_busy_r <= |(valid_r & ~never_sat_r & ~done_r);
      sat_pending_r <= !i_vxsat_clear && |(valid_r & vxsat_r);
    end
  end

  assign o_sat_busy = sat_busy_r;
  assign o_sat_pending = sat_pending_r;

  // window status
  always_comb begin
    valid_nxt = valid_r;
    dispatched_nxt = dispatched_r;
    committed_nxt = committed_r;
    rdone_nxt = rdone_r;
    quiet_nxt = quiet_r;
    done_nxt = done_r;
    vxsat_nxt = vxsat_r;
    never_sat_nxt = never_sat_r;
    st_valid_nxt = st_valid_r;
    st_trap_nxt = st_trap_r;
    st_vl_valid_nxt = st_vl_valid_r;
    st_cause_nxt = st_cause_r;
    st_elem_nxt = st_elem_r;
    st_data_nxt = st_data_r;
    st_vl_nxt = st_vl_r;
    head_tag_nxt = head_tag_r;
    cmt_tag_nxt = cmt_tag_r;
    tail_tag_nxt = tail_tag_r;

    // dispatch
    for (int u = 0; u < NUNIT; u++) begin
      if (i_disp_valid[u] && i_disp_ready[u]) dispatched_nxt = dispatched_nxt | i_disp_sel[u];
    end

    // unit reports
    for (int u = 0; u < NUNIT; u++) begin
      if (i_rpt[u].rdone_valid && report_live(
              i_rpt[u].rdone_tag, i_cmt_kill, cmt_tag_r, i_kill
          )) begin
        rdone_nxt[i_rpt[u].rdone_tag[IDX_W-1:0]] = 1'b1;
      end
      if (i_rpt[u].done_valid && report_live(
              i_rpt[u].done_tag, i_cmt_kill, cmt_tag_r, i_kill
          )) begin
        done_nxt[i_rpt[u].done_tag[IDX_W-1:0]] = 1'b1;
        if (i_rpt[u].done_vxsat) vxsat_nxt[i_rpt[u].done_tag[IDX_W-1:0]] = 1'b1;
      end
      if (i_rpt[u].st_valid && report_live(i_rpt[u].st_tag, i_cmt_kill, cmt_tag_r, i_kill)) begin
        st_valid_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = 1'b1;
        st_trap_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_trap;
        st_cause_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_cause;
        st_elem_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_elem;
        st_data_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_data;
        st_vl_valid_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_vl_valid;
        st_vl_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_vl;
      end
    end

    // a software write replaces the saturation of every entry, all of them older than the write
    if (i_vxsat_clear) vxsat_nxt = '0;

    // commit and kill
    if (i_cmt_fire) begin
      committed_nxt[cmt_idx] = 1'b1;
      cmt_tag_nxt = cmt_tag_r + 1'b1;
    end
    if (i_cmt_kill) begin
      valid_nxt = valid_nxt & ~killed;
      tail_tag_nxt = cmt_tag_r + 1'b1;
    end

    // retire
    if (retire) begin
      valid_nxt[head_idx] = 1'b0;
      head_tag_nxt = head_tag_r + 1'b1;
    end

    // rename
    if (i_ren_valid) begin
      valid_nxt[tail_idx] = 1'b1;
      dispatched_nxt[tail_idx] = 1'b0;
      committed_nxt[tail_idx] = 1'b0;
      rdone_nxt[tail_idx] = i_ren_uop.u.unit == UNIT_NONE;
      quiet_nxt[tail_idx] = ren_quiet;
      done_nxt[tail_idx] = i_ren_uop.u.unit == UNIT_NONE;
      vxsat_nxt[tail_idx] = 1'b0;
      never_sat_nxt[tail_idx] = ren_never_sat;
      st_valid_nxt[tail_idx] = 1'b0;
      tail_tag_nxt = tail_tag_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      dispatched_r <= '0;
      committed_r <= '0;
      rdone_r <= '0;
      quiet_r <= '0;
      done_r <= '0;
      vxsat_r <= '0;
      never_sat_r <= '0;
      st_valid_r <= '0;
      st_trap_r <= '0;
      st_vl_valid_r <= '0;
      st_cause_r <= '0;
      st_elem_r <= '0;
      st_data_r <= '0;
      st_vl_r <= '0;
      head_tag_r <= '0;
      cmt_tag_r <= '0;
      tail_tag_r <= '0;
    end else begin
      valid_r <= valid_nxt;
      dispatched_r <= dispatched_nxt;
      committed_r <= committed_nxt;
      rdone_r <= rdone_nxt;
      quiet_r <= quiet_nxt;
      done_r <= done_nxt;
      vxsat_r <= vxsat_nxt;
      never_sat_r <= never_sat_nxt;
      st_valid_r <= st_valid_nxt;
      st_trap_r <= st_trap_nxt;
      st_vl_valid_r <= st_vl_valid_nxt;
      st_cause_r <= st_cause_nxt;
      st_elem_r <= st_elem_nxt;
      st_data_r <= st_data_nxt;
      st_vl_r <= st_vl_nxt;
      head_tag_r <= head_tag_nxt;
      cmt_tag_r <= cmt_tag_nxt;
      tail_tag_r <= tail_tag_nxt;
    end
  end

`ifndef SYNTHESIS

  function automatic logic in_window(tag_t tag, tag_t head, tag_t tail);
    return tag_t'(tag - head) < tag_t'(tail - head);
  endfunction

  function automatic wmask_t window_range(tag_t from, tag_t to);
    wmask_t mask;
    tag_t   tag;
    mask = '0;
    for (int n = 0; n < WIN; n++) begin
      tag = from + tag_t'(n);
      if (in_window(tag, from, to)) mask[tag[IDX_W-1:0]] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic live_tag(tag_t tag, wmask_t valid, wmask_t dispatched,
                                    ruop_t [WIN-1:0] entries, unit_e unit);
    idx_t index;
    index = tag[IDX_W-1:0];
    return valid[index] && dispatched[index] && entries[index].tag == tag &&
        entries[index].u.unit == unit;
  endfunction

  // window fifo discipline
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occupancy <= tag_t'(WIN));
  a_cmt_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_t'(cmt_tag_r - head_tag_r) <= occupancy);
  a_valid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == window_range(
      head_tag_r, tail_tag_r
  ));
  a_committed_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (committed_r & valid_r) == window_range(
      head_tag_r, cmt_tag_r
  ));
  a_push_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ren_valid |-> !full);
  a_push_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ren_valid |-> i_ren_uop.tag == tail_tag_r);
  a_push_not_on_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_ren_valid && (i_cmt_kill || i_kill.valid)));
  a_fire_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmt_fire |-> o_unresp);
  a_kill_is_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmt_kill |-> i_cmt_fire);
  a_entry_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy |-> i_entry[head_idx].tag == head_tag_r);

  // no group becomes architectural ahead of an older unresponded instruction
  a_commit_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmt_fire |-> valid_r[cmt_idx] && !committed_r[cmt_idx]);

  // reports name live tags, once each
  for (genvar u = 0; u < NUNIT; u++) begin : g_assert_unit
    logic rdone_ok;
    logic done_ok;
    logic st_ok;
    logic st_wanted;
    logic rdone_taken;
    logic done_taken;
    logic st_taken;
    idx_t rdone_idx;
    idx_t done_idx;
    idx_t st_idx;

    assign rdone_idx = i_rpt[u].rdone_tag[IDX_W-1:0];
    assign done_idx = i_rpt[u].done_tag[IDX_W-1:0];
    assign st_idx = i_rpt[u].st_tag[IDX_W-1:0];
    assign rdone_ok = live_tag(
        i_rpt[u].rdone_tag, valid_r, dispatched_r, i_entry, unit_e'(u)
    ) && !rdone_r[rdone_idx];
    assign done_ok = live_tag(
        i_rpt[u].done_tag, valid_r, dispatched_r, i_entry, unit_e'(u)
    ) && !done_r[done_idx];
    assign st_ok = live_tag(
        i_rpt[u].st_tag, valid_r, dispatched_r, i_entry, unit_e'(u)
    ) && !st_valid_r[st_idx];
    assign st_wanted = i_entry[st_idx].u.trappable || i_entry[st_idx].u.result;
    assign rdone_taken = report_live(i_rpt[u].rdone_tag, i_cmt_kill, cmt_tag_r, i_kill);
    assign done_taken = report_live(i_rpt[u].done_tag, i_cmt_kill, cmt_tag_r, i_kill);
    assign st_taken = report_live(i_rpt[u].st_tag, i_cmt_kill, cmt_tag_r, i_kill);

    a_rdone_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rpt[u].rdone_valid && rdone_taken |-> rdone_ok);
    a_done_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rpt[u].done_valid && done_taken |-> done_ok);
    a_st_live :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rpt[u].st_valid && st_taken |-> st_ok);
    a_st_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rpt[u].st_valid && st_taken |-> st_wanted);

    // a saturation the access did not wait for would be missed by a vxsat read
    a_vxsat_never_sat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rpt[u].done_valid && i_rpt[u].done_vxsat && done_taken |-> !never_sat_r[done_idx]);
  end

  // a vxsat write comes only with the window quiet
  a_vxsat_clear_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_vxsat_clear |-> !o_unresp && !sat_busy_r && !i_ren_valid);

  // a retiring entry has reported everything
  a_retire_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> valid_r[head_idx] && rdone_r[head_idx] && (dispatched_r[head_idx] ||
      i_entry[head_idx].u.unit == UNIT_NONE));

`endif

endmodule
