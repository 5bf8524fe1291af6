module scp_seq
  import scp_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_ren_valid,
    input  ruop_t                            i_ren_uop,
    output logic                             o_ren_ready,
    output tag_t                             o_ren_tag,
    output logic                             o_cand_valid,
    output ruop_t                            o_cand_uop,
    output logic                             o_cand_st_valid,
    output logic                             o_cand_st_trap,
    output logic      [         CAUSE_W-1:0] o_cand_st_cause,
    output vlen_t                            o_cand_st_elem,
    output logic      [            XLEN-1:0] o_cand_st_data,
    output logic                             o_cand_st_vl_valid,
    output vlen_t                            o_cand_st_vl,
    input  logic                             i_cmt_fire,
    input  logic                             i_cmt_kill,
    output logic                             o_cand_rdone,
    output logic      [           NPHYS-1:0] o_release,
    output logic      [           NPHYS-1:0] o_reg_written,
    output logic                             o_ret_valid,
    output logic                             o_ret_vxsat,
    output logic                             o_seq_unresp,
    output logic                             o_seq_busy,
    output logic      [           NUNIT-1:0] o_disp_valid,
    input  logic      [           NUNIT-1:0] i_disp_ready,
    output ruop_t     [           NUNIT-1:0] o_disp_uop,
    input  unit_rpt_t [           NUNIT-1:0] i_rpt,
    input  vrf_wr_t   [           NBANK-1:0] i_wbus,
    output logic      [NPHYS*EG_PER_REG-1:0] o_eg_ready,
    output kill_t                            o_kill,
    output tag_t                             o_cmt_tag
);

  localparam int unsigned IDX_W = $clog2(WIN);
  localparam int unsigned NEG = NPHYS * EG_PER_REG;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [WIN-1:0] wmask_t;

  // window payload, written at rename only
  ruop_t [WIN-1:0] entry_r;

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

  // in-order reads-done pointer: every entry older than it has made its last read
  tag_t rd_tag_r;
  tag_t rd_tag_nxt;

  // kill towards the units, one cycle after the trap response
  kill_t kill_r;

  logic [NEG-1:0] eg_ready_r;
  logic [NEG-1:0] eg_ready_nxt;

  tag_t occupancy;
  logic full;
  idx_t head_idx;
  idx_t cmt_idx;
  idx_t tail_idx;
  idx_t rd_idx;
  logic ren_contiguous;
  logic ren_quiet;
  wmask_t read_over;
  logic rd_advance;
  logic retire;
  logic trap_seen;
  wmask_t killed;
  wmask_t from_head;
  wmask_t [NUNIT-1:0] disp_cand;
  wmask_t [NUNIT-1:0] disp_sel;

  function automatic wmask_t first_one(wmask_t vector);
    wmask_t onehot;
    logic   seen;
    onehot = '0;
    seen   = 1'b0;
    for (int i = 0; i < WIN; i++) begin
      onehot[i] = vector[i] && !seen;
      seen = seen || vector[i];
    end
    return onehot;
  endfunction

  // units learn of a kill one cycle after the trap response, so reports of killed tags are dropped
  // in both cycles
  function automatic logic report_live(tag_t tag, logic kill, tag_t kill_tag, kill_t kill_late);
    return !(kill && tag_older(kill_tag, tag)) &&
        !(kill_late.valid && tag_older(kill_late.tag, tag));
  endfunction

  // an entry that goes to no unit keeps its response data in the scalar field, which only units read,
  // so the window holds no separate response word
  function automatic ruop_t fold(ruop_t entry);
    ruop_t folded;
    folded = entry;
    if (entry.u.unit == UNIT_NONE) folded.u.scalar = entry.u.ldata;
    folded.u.ldata = '0;
    return folded;
  endfunction

  function automatic ruop_t unfold(ruop_t folded);
    ruop_t entry;
    entry = folded;
    if (folded.u.unit == UNIT_NONE) begin
      entry.u.ldata  = folded.u.scalar;
      entry.u.scalar = '0;
    end
    return entry;
  endfunction

  function automatic logic [NPHYS-1:0] group_mask(logic [MAX_GRP-1:0][PREG_W-1:0] regs,
                                                  logic [3:0] count);
    logic [NPHYS-1:0] mask;
    mask = '0;
    for (int k = 0; k < MAX_GRP; k++) begin
      if (k < int'(count)) mask[regs[k]] = 1'b1;
    end
    return mask;
  endfunction

  // pointers and occupancy
  assign occupancy = tail_tag_r - head_tag_r;
  assign full = occupancy == tag_t'(WIN);
  assign head_idx = head_tag_r[IDX_W-1:0];
  assign cmt_idx = cmt_tag_r[IDX_W-1:0];
  assign tail_idx = tail_tag_r[IDX_W-1:0];
  assign rd_idx = rd_tag_r[IDX_W-1:0];

  assign o_ren_ready = i_rst_n && !full;
  assign o_ren_tag = tail_tag_r;
  assign o_seq_unresp = cmt_tag_r != tail_tag_r;
  assign o_seq_busy = head_tag_r != tail_tag_r;
  assign o_cmt_tag = cmt_tag_r;
  assign o_eg_ready = eg_ready_r;

  // commit candidate
  always_comb begin
    o_cand_valid = o_seq_unresp;
    o_cand_uop = o_seq_unresp ? unfold(entry_r[cmt_idx]) : '0;
    o_cand_st_valid = o_seq_unresp && st_valid_r[cmt_idx];
    o_cand_st_trap = st_trap_r[cmt_idx];
    o_cand_st_cause = st_cause_r[cmt_idx];
    o_cand_st_elem = st_elem_r[cmt_idx];
    o_cand_st_data = st_data_r[cmt_idx];
    o_cand_st_vl_valid = st_vl_valid_r[cmt_idx];
    o_cand_st_vl = st_vl_r[cmt_idx];
  end

  // kill
  assign o_kill = kill_r;

  always_comb begin
    for (int i = 0; i < WIN; i++) begin
      killed[i] = i_cmt_kill && tag_older(cmt_tag_r, entry_r[i].tag);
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

  // release of superseded registers
  assign read_over = rdone_r | (quiet_r & st_valid_r & ~st_trap_r);
  assign rd_advance = (rd_tag_r != tail_tag_r) && read_over[rd_idx];
  assign o_release = (rd_advance && committed_r[rd_idx] && entry_r[rd_idx].u.wr_vd) ? group_mask(
      entry_r[rd_idx].pvd_old, entry_r[rd_idx].u.nreg_vd
  ) : '0;

  // an entry committing as the pointer passes it is released by scp_shadow at its commit
  assign o_cand_rdone = o_seq_unresp && (tag_older(
      cmt_tag_r, rd_tag_r
  ) || (rd_tag_r == cmt_tag_r && read_over[cmt_idx]));

  always_comb begin
    for (int p = 0; p < NPHYS; p++) o_reg_written[p] = &eg_ready_r[p*EG_PER_REG+:EG_PER_REG];
  end

  // retirement waits for the unit's own rdone as well, so that no report comes for a retired tag
  assign retire = o_seq_busy && committed_r[head_idx] && done_r[head_idx] && rdone_r[head_idx] &&
      tag_older(
      head_tag_r, rd_tag_r
  );
  assign o_ret_valid = retire;
  assign o_ret_vxsat = vxsat_r[head_idx];

  // dispatch, oldest first per unit
  assign trap_seen = o_seq_unresp &&
      ((entry_r[cmt_idx].u.unit == UNIT_NONE && entry_r[cmt_idx].u.ltrap) ||
       (st_valid_r[cmt_idx] && st_trap_r[cmt_idx]));

  always_comb begin
    for (int i = 0; i < WIN; i++) from_head[i] = idx_t'(i) >= head_idx;
  end

  // nothing younger than a known trap at the commit point is dispatched, since it is about to be killed
  always_comb begin
    for (int u = 0; u < NUNIT; u++) begin
      for (int i = 0; i < WIN; i++) begin
        disp_cand[u][i] = valid_r[i] && !dispatched_r[i] && entry_r[i].u.unit == unit_e'(u);
      end
      disp_sel[u] = (|(disp_cand[u] & from_head)) ? first_one(disp_cand[u] & from_head) :
          first_one(disp_cand[u]);
      o_disp_valid[u] = |disp_cand[u] && !trap_seen;
      o_disp_uop[u] = '0;
      for (int i = 0; i < WIN; i++) begin
        if (disp_sel[u][i]) o_disp_uop[u] = o_disp_uop[u] | entry_r[i];
      end
    end
  end

  // window status
  always_comb begin
    valid_nxt = valid_r;
    dispatched_nxt = dispatched_r;
    committed_nxt = committed_r;
    rdone_nxt = rdone_r;
    quiet_nxt = quiet_r;
    done_nxt = done_r;
    vxsat_nxt = vxsat_r;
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
    rd_tag_nxt = rd_advance ? rd_tag_r + 1'b1 : rd_tag_r;

    // dispatch
    for (int u = 0; u < NUNIT; u++) begin
      if (o_disp_valid[u] && i_disp_ready[u]) dispatched_nxt = dispatched_nxt | disp_sel[u];
    end

    // unit reports
    for (int u = 0; u < NUNIT; u++) begin
      if (i_rpt[u].rdone_valid && report_live(
              i_rpt[u].rdone_tag, i_cmt_kill, cmt_tag_r, kill_r
          )) begin
        rdone_nxt[i_rpt[u].rdone_tag[IDX_W-1:0]] = 1'b1;
      end
      if (i_rpt[u].done_valid && report_live(
              i_rpt[u].done_tag, i_cmt_kill, cmt_tag_r, kill_r
          )) begin
        done_nxt[i_rpt[u].done_tag[IDX_W-1:0]] = 1'b1;
        if (i_rpt[u].done_vxsat) vxsat_nxt[i_rpt[u].done_tag[IDX_W-1:0]] = 1'b1;
      end
      if (i_rpt[u].st_valid && report_live(i_rpt[u].st_tag, i_cmt_kill, cmt_tag_r, kill_r)) begin
        st_valid_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = 1'b1;
        st_trap_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_trap;
        st_cause_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_cause;
        st_elem_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_elem;
        st_data_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_data;
        st_vl_valid_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_vl_valid;
        st_vl_nxt[i_rpt[u].st_tag[IDX_W-1:0]] = i_rpt[u].st_vl;
      end
    end

    // commit and kill
    if (i_cmt_fire) begin
      committed_nxt[cmt_idx] = 1'b1;
      cmt_tag_nxt = cmt_tag_r + 1'b1;
    end
    // tags after T are given again, so a pointer past T moves back to T + 1
    if (i_cmt_kill) begin
      valid_nxt = valid_nxt & ~killed;
      tail_tag_nxt = cmt_tag_r + 1'b1;
      if (tag_older(cmt_tag_r + 1'b1, rd_tag_nxt)) rd_tag_nxt = cmt_tag_r + 1'b1;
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
      st_valid_nxt[tail_idx] = 1'b0;
      tail_tag_nxt = tail_tag_r + 1'b1;
    end
  end

  // scoreboard
  always_comb begin
    eg_ready_nxt = eg_ready_r;
    for (int b = 0; b < NBANK; b++) begin
      if (i_wbus[b].valid) eg_ready_nxt[{i_wbus[b].preg, i_wbus[b].eg}] = 1'b1;
    end
    if (i_ren_valid && i_ren_uop.u.wr_vd) begin
      for (int k = 0; k < MAX_GRP; k++) begin
        if (k < int'(i_ren_uop.u.nreg_vd)) begin
          eg_ready_nxt[{i_ren_uop.pvd[k], EG_W'(0)}+:EG_PER_REG] = '0;
        end
      end
    end
  end

  // the payload has no reset because every use of it is qualified by valid_r or the window pointers
  always_ff @(posedge i_clk) begin
    if (i_ren_valid) entry_r[tail_idx] <= fold(i_ren_uop);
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
      rd_tag_r <= '0;
      kill_r <= '0;
      eg_ready_r <= {{(NSLOT * EG_PER_REG) {1'b0}}, {(NARCH * EG_PER_REG) {1'b1}}};
    end else begin
      valid_r <= valid_nxt;
      dispatched_r <= dispatched_nxt;
      committed_r <= committed_nxt;
      rdone_r <= rdone_nxt;
      quiet_r <= quiet_nxt;
      done_r <= done_nxt;
      vxsat_r <= vxsat_nxt;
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
      rd_tag_r <= rd_tag_nxt;
      kill_r.valid <= i_cmt_kill;
      kill_r.tag <= cmt_tag_r;
      eg_ready_r <= eg_ready_nxt;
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

  // a register of the group may already be released and given out again once its own four EGs
  // are written, so only registers still held by the entry are looked at
  function automatic logic group_ready(ruop_t entry, logic [NEG-1:0] ready,
                                       tag_t [NPHYS-1:0] owner);
    logic all_ready;
    all_ready = 1'b1;
    for (int k = 0; k < MAX_GRP; k++) begin
      if (entry.u.wr_vd && k < int'(entry.u.nreg_vd) && owner[entry.pvd[k]] == entry.tag &&
          ready[{entry.pvd[k], EG_W'(0)}+:EG_PER_REG] != '1) begin
        all_ready = 1'b0;
      end
    end
    return all_ready;
  endfunction

  // tag of the last instruction each register was allocated to
  tag_t [NPHYS-1:0] owner_r;
  tag_t [NPHYS-1:0] owner_nxt;

  always_comb begin
    owner_nxt = owner_r;
    if (i_ren_valid && i_ren_uop.u.wr_vd) begin
      for (int k = 0; k < MAX_GRP; k++) begin
        if (k < int'(i_ren_uop.u.nreg_vd)) owner_nxt[i_ren_uop.pvd[k]] = i_ren_uop.tag;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) owner_r <= '0;
    else owner_r <= owner_nxt;
  end

  // no older undispatched entry of the same unit is left behind
  function automatic logic oldest_of_unit(wmask_t select, wmask_t valid, wmask_t dispatched,
                                          ruop_t [WIN-1:0] entries, unit_e unit);
    logic ok;
    ok = 1'b1;
    for (int s = 0; s < WIN; s++) begin
      for (int i = 0; i < WIN; i++) begin
        if (select[s] && valid[i] && !dispatched[i] && entries[i].u.unit == unit && tag_older(
                entries[i].tag, entries[s].tag
            )) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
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
  a_push_unit_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ren_valid && i_ren_uop.u.unit != UNIT_NONE |-> i_ren_uop.u.ldata == '0);
  a_push_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ren_valid |-> i_ren_uop.tag == tail_tag_r);
  a_push_not_on_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_ren_valid && (i_cmt_kill || kill_r.valid)));
  a_kill_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmt_kill |=> o_kill.valid && o_kill.tag == $past(
      cmt_tag_r
  ));

  // reads-done pointer stays inside the window and ahead of retirement
  a_rd_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_t'(rd_tag_r - head_tag_r) <= occupancy);
  a_rd_after_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmt_kill |=> !tag_older(
      tail_tag_r, rd_tag_r
  ));
  a_fire_needs_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmt_fire |-> o_seq_unresp);
  a_kill_is_fire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmt_kill |-> i_cmt_fire);
  a_entry_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seq_busy |-> entry_r[head_idx].tag == head_tag_r);

  // no group becomes architectural ahead of an older unresponded instruction
  a_commit_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmt_fire |-> valid_r[cmt_idx] && !committed_r[cmt_idx]);

  for (genvar u = 0; u < NUNIT; u++) begin : g_assert_unit
    logic sel_onehot;
    logic sel_oldest;
    logic sel_young;
    logic rdone_ok;
    logic done_ok;
    logic st_ok;
    logic st_wanted;
    logic rdone_taken;
    logic done_taken;
    logic st_taken;
    logic group_written;
    idx_t rdone_idx;
    idx_t done_idx;
    idx_t st_idx;

    assign rdone_idx = i_rpt[u].rdone_tag[IDX_W-1:0];
    assign done_idx = i_rpt[u].done_tag[IDX_W-1:0];
    assign st_idx = i_rpt[u].st_tag[IDX_W-1:0];
    assign sel_onehot = $onehot(disp_sel[u]);
    assign sel_oldest = oldest_of_unit(disp_sel[u], valid_r, dispatched_r, entry_r, unit_e'(u));
    assign sel_young = tag_older(cmt_tag_r, o_disp_uop[u].tag);
    assign rdone_ok = live_tag(
        i_rpt[u].rdone_tag, valid_r, dispatched_r, entry_r, unit_e'(u)
    ) && !rdone_r[rdone_idx];
    assign done_ok = live_tag(
        i_rpt[u].done_tag, valid_r, dispatched_r, entry_r, unit_e'(u)
    ) && !done_r[done_idx];
    assign st_ok = live_tag(
        i_rpt[u].st_tag, valid_r, dispatched_r, entry_r, unit_e'(u)
    ) && !st_valid_r[st_idx];
    assign st_wanted = entry_r[st_idx].u.trappable || entry_r[st_idx].u.result;
    assign rdone_taken = report_live(i_rpt[u].rdone_tag, i_cmt_kill, cmt_tag_r, kill_r);
    assign done_taken = report_live(i_rpt[u].done_tag, i_cmt_kill, cmt_tag_r, kill_r);
    assign st_taken = report_live(i_rpt[u].st_tag, i_cmt_kill, cmt_tag_r, kill_r);
    assign group_written = group_ready(entry_r[done_idx], eg_ready_nxt, owner_nxt);

    // dispatch in order, never of a killed entry
    a_disp_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_disp_valid[u] |-> sel_onehot);
    a_disp_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_disp_valid[u] |-> sel_oldest);
    a_disp_not_killed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_disp_valid[u] && i_cmt_kill |-> !sel_young);
    a_disp_unit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_disp_valid[u] |-> o_disp_uop[u].u.unit == unit_e'(u));

    // reports name live tags, once each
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

    // every allocated eg is written by the time its instruction is done
    a_done_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rpt[u].done_valid && done_taken |-> group_written);
  end

  function automatic logic write_owned(tag_t tag, preg_t preg, wmask_t valid,
                                       ruop_t [WIN-1:0] entries);
    idx_t index;
    logic owned;
    index = tag[IDX_W-1:0];
    owned = 1'b0;
    for (int k = 0; k < MAX_GRP; k++) begin
      if (entries[index].u.wr_vd && k < int'(entries[index].u.nreg_vd) &&
          entries[index].pvd[k] == preg) begin
        owned = 1'b1;
      end
    end
    return owned && valid[index] && entries[index].tag == tag;
  endfunction

  // every eg is written once per allocation, by the instruction it is allocated to
  for (genvar b = 0; b < NBANK; b++) begin : g_assert_bank
    logic written_before;
    logic owner;
    assign written_before = eg_ready_r[{i_wbus[b].preg, i_wbus[b].eg}];
    assign owner = write_owned(i_wbus[b].tag, i_wbus[b].preg, valid_r, entry_r);

    a_write_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wbus[b].valid |-> !written_before);

    // a killed write can still land in the trap-response cycle, never after its register is reused
    a_write_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wbus[b].valid |-> owner);
  end

  // a retiring entry has reported everything
  a_retire_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> valid_r[head_idx] && rdone_r[head_idx] && (dispatched_r[head_idx] ||
      entry_r[head_idx].u.unit == UNIT_NONE));

`endif

endmodule
