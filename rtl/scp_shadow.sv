module scp_shadow
  import scp_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_dec_valid,
    output logic                    o_dec_ready,
    input  uop_t                    i_dec_uop,
    output cmt_t                    o_cmt,
    input  logic                    i_cmt_ready,
    output rollback_t               o_rollback,
    output logic                    o_win_unresp,
    output logic                    o_win_busy,
    output logic                    o_vxsat_set,
    output logic                    o_ren_valid,
    output ruop_t                   o_ren_uop,
    input  logic                    i_ren_ready,
    input  tag_t                    i_ren_tag,
    input  logic                    i_cand_valid,
    // only the commit and rollback fields of the candidate are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ruop_t                   i_cand_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_cand_st_valid,
    input  logic                    i_cand_st_trap,
    input  logic      [CAUSE_W-1:0] i_cand_st_cause,
    input  vlen_t                   i_cand_st_elem,
    input  logic      [   XLEN-1:0] i_cand_st_data,
    input  logic                    i_cand_st_vl_valid,
    input  vlen_t                   i_cand_st_vl,
    output logic                    o_cmt_fire,
    output logic                    o_cmt_kill,
    input  logic                    i_cand_rdone,
    input  logic      [  NPHYS-1:0] i_release,
    input  logic      [  NPHYS-1:0] i_reg_written,
    input  logic                    i_ret_valid,
    input  logic                    i_ret_vxsat,
    input  logic                    i_seq_unresp,
    input  logic                    i_seq_busy
);

  localparam int unsigned CNT_W = $clog2(MAX_GRP + 1);
  localparam int unsigned CHUNK = 8;

  // Accumulator bounds count in units of 2^18, the most one four-way dot product can add to an
  // element. A dot product that starts from BOUND_SAFE or below ends below 2^31 and cannot overflow.
  localparam int unsigned BOUND_W = 5;
  localparam logic [BOUND_W-1:0] BOUND_UNKNOWN = '1;
  localparam logic [BOUND_W-1:0] BOUND_SAFE = BOUND_UNKNOWN - BOUND_W'(2);
  localparam logic [BOUND_W-1:0] BOUND_SPLAT = BOUND_W'(1);
  localparam int SPLAT_LIMIT = 1 << 18;

  typedef logic [NPHYS-1:0] pmask_t;
  typedef logic [CNT_W-1:0] pick_cnt_t;

  preg_t [NARCH-1:0] spec_map_r;
  preg_t [NARCH-1:0] spec_map_nxt;
  preg_t [NARCH-1:0] cmt_map_r;
  preg_t [NARCH-1:0] cmt_map_nxt;

  // free registers, registers allocated to instructions that have not responded, and released
  // registers whose own writer has not yet written all four EGs
  pmask_t pool_r;
  pmask_t pool_nxt;
  pmask_t speculative_r;
  pmask_t speculative_nxt;
  pmask_t pending_r;
  pmask_t pending_nxt;

  logic kill_r;

  // the set the preselected registers were taken from, always a subset of the pool
  pmask_t pick_pool_r;
  pmask_t pick_pool_nxt;
  preg_t [MAX_GRP-1:0] pick_r;
  preg_t [MAX_GRP-1:0] pick_nxt;
  pick_cnt_t pick_cnt_r;
  pick_cnt_t pick_cnt_nxt;

  // bound on the magnitude of every element of each physical register, set when it is allocated
  logic [NPHYS-1:0][BOUND_W-1:0] bound_r;
  logic [NPHYS-1:0][BOUND_W-1:0] bound_nxt;
  logic [MAX_GRP-1:0][BOUND_W-1:0] old_bound;
  logic [MAX_GRP-1:0][BOUND_W-1:0] new_bound;
  logic signed [XLEN-1:0] splat_value;
  logic ren_dot;
  logic ren_splat;
  logic dot_bounded;

  // Each architectural register keeps a flag that its mapped register's bound allows an unchecked
  // dot product, so that the rename decision reads no bound. A bound changes only at allocation, so
  // the flags follow the maps.
  logic [NARCH-1:0] spec_safe_r;
  logic [NARCH-1:0] spec_safe_nxt;
  logic [NARCH-1:0] cmt_safe_r;
  logic [NARCH-1:0] cmt_safe_nxt;
  logic bound_grows;

  // position of each architectural register in the renamed group, decoded once for the maps, the flags
  // and the rename decision to keep the load on vd low
  logic [NARCH-1:0][AREG_W-1:0] group_offset;
  logic [NARCH-1:0] in_group;
  logic [3:0] group_size;

  logic [3:0] need;
  logic trap_pending;
  logic ren_fire;
  pmask_t alloc_mask;

  logic cand_none;
  logic cand_known;
  logic cand_trap;
  logic cand_writes;
  pmask_t cand_new_mask;
  pmask_t cand_old_mask;
  pmask_t release_mask;
  pmask_t drain_mask;

  function automatic pmask_t group_mask(logic [MAX_GRP-1:0][PREG_W-1:0] regs, logic [3:0] count);
    pmask_t mask;
    mask = '0;
    for (int k = 0; k < MAX_GRP; k++) begin
      if (k < int'(count)) mask[regs[k]] = 1'b1;
    end
    return mask;
  endfunction

  // lowest free registers in ascending order from the offset-th on: a register's rank is the count of
  // free registers below it, summed per eight-register chunk to keep the adder chain short
  function automatic void pick_free(input pmask_t avail, input logic [3:0] offset,
                                    output preg_t [MAX_GRP-1:0] regs, output pick_cnt_t count);
    logic [CNT_W:0] base;
    logic [CNT_W:0] below;
    logic [CNT_W:0] rank;
    logic [CNT_W:0] left;
    regs = '0;
    base = '0;
    for (int c = 0; c < NPHYS / CHUNK; c++) begin
      below = '0;
      for (int j = 0; j < CHUNK; j++) begin
        rank = base + below;
        for (int k = 0; k < MAX_GRP; k++) begin
          if (avail[c*CHUNK+j] && rank == (CNT_W + 1)'(k) + (CNT_W + 1)'(offset)) begin
            regs[k] = regs[k] | preg_t'(c * CHUNK + j);
          end
        end
        below = below + (CNT_W + 1)'(avail[c*CHUNK+j]);
      end
      base = base + below;
      if (base > (CNT_W + 1)'(2 * MAX_GRP)) base = (CNT_W + 1)'(2 * MAX_GRP);
    end
    left  = (base > (CNT_W + 1)'(offset)) ? base - (CNT_W + 1)'(offset) : '0;
    count = (left > (CNT_W + 1)'(MAX_GRP)) ? pick_cnt_t'(MAX_GRP) : pick_cnt_t'(left);
  endfunction

  // commit decision
  assign cand_none = i_cand_uop.u.unit == UNIT_NONE;
  assign cand_known = i_rst_n && i_cand_valid &&
      (cand_none || !(i_cand_uop.u.trappable || i_cand_uop.u.result) || i_cand_st_valid);
  assign cand_trap = cand_none ? i_cand_uop.u.ltrap : i_cand_st_valid && i_cand_st_trap;
  assign cand_writes = i_cand_uop.u.wr_vd;

  always_comb begin
    o_cmt = '0;
    o_cmt.valid = cand_known;
    o_cmt.trap = cand_trap;
    if (cand_none) begin
      o_cmt.cause = i_cand_uop.u.ltrap ? i_cand_uop.u.lcause : '0;
      o_cmt.data  = i_cand_uop.u.ldata;
    end else if (i_cand_st_valid) begin
      o_cmt.cause = i_cand_st_trap ? i_cand_st_cause : '0;
      o_cmt.data = i_cand_st_data;
      o_cmt.vl_valid = i_cand_st_vl_valid && !i_cand_st_trap;
      o_cmt.vl = i_cand_st_vl;
    end
  end

  assign o_cmt_fire = cand_known && i_cmt_ready;
  assign o_cmt_kill = o_cmt_fire && cand_trap;

  always_comb begin
    o_rollback = '0;
    o_rollback.valid = o_cmt_kill;
    o_rollback.vtype = i_cand_uop.u.vtype;
    o_rollback.vl = i_cand_uop.u.vl;
    o_rollback.vstart = cand_none ? i_cand_uop.u.vstart : i_cand_st_elem;
  end

  assign cand_new_mask = cand_writes ? group_mask(i_cand_uop.pvd, i_cand_uop.u.nreg_vd) : '0;

  // release once the superseder has committed and the reads-done pointer has passed it, from the
  // window or, for the committing entry, here
  assign cand_old_mask = cand_writes ? group_mask(i_cand_uop.pvd_old, i_cand_uop.u.nreg_vd) : '0;
  assign release_mask = i_release | ((o_cmt_fire && i_cand_rdone) ? cand_old_mask : '0);
  assign drain_mask = (pending_r | release_mask) & i_reg_written;
  assign o_vxsat_set = i_ret_valid && i_ret_vxsat;

  // rename
  assign need = i_dec_uop.wr_vd ? i_dec_uop.nreg_vd : 4'd0;

  // a known trap at the commit point kills everything younger, so nothing more is renamed until it
  // leaves, nor in the next cycle, in which the units see the kill
  assign trap_pending = cand_known && cand_trap;

  assign o_dec_ready = i_rst_n && i_ren_ready && !trap_pending && !kill_r && (pick_cnt_r >= need);
  assign ren_fire = i_dec_valid && o_dec_ready;
  assign alloc_mask = group_mask(pick_r, need);

  // accumulator bounds
  assign ren_dot = i_dec_uop.unit == UNIT_MAC &&
      mac_op_e'(i_dec_uop.op) inside {MAC_QDOT, MAC_QDOTUS, MAC_QDOTU};
  assign splat_value = $signed(i_dec_uop.scalar);
  assign ren_splat = i_dec_uop.unit == UNIT_ALU && alu_op_e'(i_dec_uop.op) == ALU_MERGE &&
      i_dec_uop.vm && i_dec_uop.src1_scalar && i_dec_uop.eew_vd == SEW32 &&
      i_dec_uop.vstart == '0 && i_dec_uop.vtype.vta && splat_value >= -SPLAT_LIMIT &&
      splat_value <= SPLAT_LIMIT;

  assign group_size = (i_dec_uop.nreg_vd > 4'(MAX_GRP)) ? 4'(MAX_GRP) : i_dec_uop.nreg_vd;

  always_comb begin
    for (int r = 0; r < NARCH; r++) begin
      group_offset[r] = AREG_W'(r) - i_dec_uop.vd;
      in_group[r] = group_offset[r] < AREG_W'(group_size);
    end
  end

  assign dot_bounded = ren_dot && (&(~in_group | spec_safe_r));

  // The bounds take the same decision from the bound table, so that dot_bounded drives the output
  // alone.
  always_comb begin
    bound_grows = ren_dot;
    for (int k = 0; k < MAX_GRP; k++) begin
      old_bound[k] = bound_r[spec_map_r[i_dec_uop.vd+AREG_W'(k)]];
      if (k < int'(i_dec_uop.nreg_vd) && old_bound[k] > BOUND_SAFE) bound_grows = 1'b0;
    end
    for (int k = 0; k < MAX_GRP; k++) begin
      if (ren_splat) new_bound[k] = BOUND_SPLAT;
      else if (bound_grows) new_bound[k] = old_bound[k] + 1'b1;
      else new_bound[k] = BOUND_UNKNOWN;
    end
  end

  always_comb begin
    bound_nxt = bound_r;
    if (ren_fire && i_dec_uop.wr_vd) begin
      for (int k = 0; k < MAX_GRP; k++) begin
        if (k < int'(i_dec_uop.nreg_vd)) bound_nxt[pick_r[k]] = new_bound[k];
      end
    end
  end

  // the committed flags take the bounds of the committing registers, which are speculative and so
  // cannot be reallocated in this cycle
  always_comb begin
    cmt_safe_nxt = cmt_safe_r;
    if (o_cmt_fire && cand_writes) begin
      for (int k = 0; k < MAX_GRP; k++) begin
        if (k < int'(i_cand_uop.u.nreg_vd)) begin
          cmt_safe_nxt[i_cand_uop.u.vd+AREG_W'(k)] = bound_r[i_cand_uop.pvd[k]] <= BOUND_SAFE;
        end
      end
    end
  end

  // A dot product whose accumulator cannot overflow owes no status, so its response is sent at
  // commit without waiting for its last element group.
  always_comb begin
    o_ren_valid = ren_fire;
    o_ren_uop = '0;
    o_ren_uop.u = i_dec_uop;
    o_ren_uop.u.trappable = i_dec_uop.trappable && !dot_bounded;
    o_ren_uop.tag = i_ren_tag;
    o_ren_uop.pvd = pick_r;
    o_ren_uop.pv0 = spec_map_r[0];
    for (int k = 0; k < MAX_GRP; k++) begin
      o_ren_uop.pvd_old[k] = spec_map_r[i_dec_uop.vd+AREG_W'(k)];
      o_ren_uop.pvs1[k] = spec_map_r[i_dec_uop.vs1+AREG_W'(k)];
      o_ren_uop.pvs2[k] = spec_map_r[i_dec_uop.vs2+AREG_W'(k)];
      o_ren_uop.pvs3[k] = spec_map_r[i_dec_uop.vs1+AREG_W'(i_dec_uop.nreg_vs1)+AREG_W'(k)];
    end
  end

  // free register preselection; an allocation takes the lowest ranks of pick_pool_r, so the next picks
  // start at rank need of the same set, which keeps the decoded group size off the rank adders
  always_comb begin
    preg_t [MAX_GRP-1:0] pick_idle;
    preg_t [MAX_GRP-1:0] pick_taken;
    pick_cnt_t cnt_idle;
    pick_cnt_t cnt_taken;
    pick_free(pool_r, 4'd0, pick_idle, cnt_idle);
    pick_free(pick_pool_r, need, pick_taken, cnt_taken);
    pick_nxt = ren_fire ? pick_taken : pick_idle;
    pick_cnt_nxt = ren_fire ? cnt_taken : cnt_idle;
    pick_pool_nxt = ren_fire ? pick_pool_r & ~alloc_mask : pool_r;
  end

  // maps
  always_comb begin
    cmt_map_nxt = cmt_map_r;
    if (o_cmt_fire && cand_writes) begin
      for (int k = 0; k < MAX_GRP; k++) begin
        if (k < int'(i_cand_uop.u.nreg_vd)) begin
          cmt_map_nxt[i_cand_uop.u.vd+AREG_W'(k)] = i_cand_uop.pvd[k];
        end
      end
    end

    spec_map_nxt  = spec_map_r;
    spec_safe_nxt = spec_safe_r;
    if (o_cmt_kill) begin
      spec_map_nxt  = cmt_map_nxt;
      spec_safe_nxt = cmt_safe_nxt;
    end else if (ren_fire && i_dec_uop.wr_vd) begin
      for (int r = 0; r < NARCH; r++) begin
        if (in_group[r]) begin
          spec_map_nxt[r]  = pick_r[group_offset[r][2:0]];
          spec_safe_nxt[r] = new_bound[group_offset[r][2:0]] <= BOUND_SAFE;
        end
      end
    end
  end

  // pool, with the killed registers returned in one step
  always_comb begin
    speculative_nxt = speculative_r;
    if (ren_fire) speculative_nxt = speculative_nxt | alloc_mask;
    if (o_cmt_fire) speculative_nxt = speculative_nxt & ~cand_new_mask;

    pending_nxt = (pending_r | release_mask) & ~i_reg_written;

    pool_nxt = pool_r | drain_mask;
    if (o_cmt_kill) begin
      pool_nxt = pool_nxt | speculative_nxt;
      speculative_nxt = '0;
    end else if (ren_fire) begin
      pool_nxt = pool_nxt & ~alloc_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < NARCH; r++) begin
        spec_map_r[r] <= preg_t'(r);
        cmt_map_r[r]  <= preg_t'(r);
      end
      pool_r <= {{NSLOT{1'b1}}, {NARCH{1'b0}}};
      speculative_r <= '0;
      pending_r <= '0;
      kill_r <= 1'b0;
      pick_pool_r <= '0;
      pick_r <= '0;
      pick_cnt_r <= '0;
      bound_r <= {NPHYS{BOUND_UNKNOWN}};
      spec_safe_r <= '0;
      cmt_safe_r <= '0;
    end else begin
      spec_map_r <= spec_map_nxt;
      cmt_map_r <= cmt_map_nxt;
      pool_r <= pool_nxt;
      speculative_r <= speculative_nxt;
      pending_r <= pending_nxt;
      kill_r <= o_cmt_kill;
      pick_pool_r <= pick_pool_nxt;
      pick_r <= pick_nxt;
      pick_cnt_r <= pick_cnt_nxt;
      bound_r <= bound_nxt;
      spec_safe_r <= spec_safe_nxt;
      cmt_safe_r <= cmt_safe_nxt;
    end
  end

  // the rename stage holds nothing, so the window status covers every accepted instruction
  assign o_win_unresp = i_seq_unresp;
  assign o_win_busy   = i_seq_busy;

`ifndef SYNTHESIS

  // ownership bookkeeping for the checks: committed registers, and superseded ones awaiting release
  pmask_t arch_r;
  pmask_t held_r;
  pmask_t superseded;
  preg_t [NARCH-1:0] cmt_map_prev_r;
  cmt_t cmt_prev_r;
  logic idle_r;

  assign superseded = o_cmt_fire ? cand_old_mask : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arch_r <= {{NSLOT{1'b0}}, {NARCH{1'b1}}};
      held_r <= '0;
      cmt_map_prev_r <= cmt_map_r;
      cmt_prev_r <= '0;
      idle_r <= 1'b0;
    end else begin
      arch_r <= o_cmt_fire ? (arch_r & ~cand_old_mask) | cand_new_mask : arch_r;
      cmt_map_prev_r <= cmt_map_r;
      cmt_prev_r <= o_cmt;
      held_r <= (held_r | superseded) & ~release_mask;
      idle_r <= !i_seq_busy;
    end
  end

  function automatic pmask_t map_members(preg_t [NARCH-1:0] map);
    pmask_t mask;
    mask = '0;
    for (int r = 0; r < NARCH; r++) mask[map[r]] = 1'b1;
    return mask;
  endfunction

  function automatic logic [NARCH-1:0] arch_group(logic [AREG_W-1:0] vd, logic [3:0] count);
    logic [NARCH-1:0] mask;
    mask = '0;
    for (int k = 0; k < MAX_GRP; k++) begin
      if (k < int'(count)) mask[vd+AREG_W'(k)] = 1'b1;
    end
    return mask;
  endfunction

  pmask_t spec_members;
  pmask_t owned;
  pmask_t spec_stray;
  pmask_t alloc_stray;
  int alloc_count;
  int pick_count;
  int pool_count;
  int cmt_distinct;
  int spec_distinct;
  pmask_t cmt_members;
  pmask_t pick_mask;
  logic supersedes_arch;
  logic [NARCH-1:0] ren_group;
  logic [NARCH-1:0] cmt_group;
  logic [NARCH-1:0] both_touch;

  assign spec_members = map_members(spec_map_r);
  assign owned = pool_r | arch_r | held_r | speculative_r | pending_r;
  assign spec_stray = spec_members & ~(arch_r | speculative_r);
  assign alloc_stray = alloc_mask & ~pool_r;
  assign alloc_count = $countones(alloc_mask);
  assign pick_count = $countones(pick_mask);
  assign pool_count = $countones(pool_r);
  assign cmt_distinct = $countones(cmt_members);
  assign spec_distinct = $countones(spec_members);
  assign cmt_members = map_members(cmt_map_r);
  assign pick_mask = group_mask(pick_r, 4'(pick_cnt_r));
  assign ren_group = arch_group(i_dec_uop.vd, i_dec_uop.nreg_vd);
  assign cmt_group = arch_group(i_cand_uop.u.vd, i_cand_uop.u.nreg_vd);
  assign both_touch = (ren_fire && i_dec_uop.wr_vd && o_cmt_fire && cand_writes) ?
      ren_group & cmt_group : '0;

  always_comb begin
    supersedes_arch = 1'b1;
    for (int k = 0; k < MAX_GRP; k++) begin
      if (k < int'(i_cand_uop.u.nreg_vd) &&
          cmt_map_r[i_cand_uop.u.vd+AREG_W'(k)] != i_cand_uop.pvd_old[k]) begin
        supersedes_arch = 1'b0;
      end
    end
  end

  // exclusive ownership
  a_owner_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((pool_r & arch_r) | (pool_r & held_r) | (pool_r & speculative_r) | (pool_r & pending_r) |
       (arch_r & held_r) | (arch_r & speculative_r) | (arch_r & pending_r) |
       (held_r & speculative_r) | (held_r & pending_r) | (speculative_r & pending_r)) == '0);
  a_owner_cover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owned == '1);
  a_arch_is_cmt_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arch_r == cmt_members);
  a_cmt_map_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmt_distinct == NARCH);
  a_spec_map_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spec_distinct == NARCH);
  a_spec_map_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spec_stray == '0);

  // freed once, allocated from free
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (release_mask & (pool_r | pending_r)) == '0);
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (release_mask & ~(held_r | superseded)) == '0);
  a_drain_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (drain_mask & ~(pending_r | release_mask)) == '0);

  // at idle every register is free, committed or waiting for its writer, exactly once, and the
  // writers have finished so the pending registers leave in one cycle
  a_idle_accounted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_seq_busy |-> held_r == '0 && speculative_r == '0 &&
      (pool_r | cmt_members | pending_r) == '1);
  a_idle_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      idle_r && !i_seq_busy |-> pending_r == '0);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ren_fire |-> alloc_stray == '0);
  a_alloc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ren_fire |-> alloc_count == int'(need));
  a_pick_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_pool_r & ~pool_r) == '0);
  a_pick_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pick_mask & ~pool_r) == '0);
  a_pick_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_count == int'(pick_cnt_r) && pick_count <= pool_count);

  // commit in order, with the committer superseding exactly what is architectural
  a_commit_supersedes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmt_fire && cand_writes |-> supersedes_arch);
  a_cmt_map_only_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_cmt_fire |=> cmt_map_r == cmt_map_prev_r);
  a_cand_new_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmt_fire |-> (cand_new_mask & ~speculative_r) == '0);
  a_none_writes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid && i_dec_uop.unit == UNIT_NONE |-> !i_dec_uop.wr_vd);

  // rollback: nothing renamed in the kill cycle, speculative map equals the committed map after it
  a_no_rename_on_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ren_fire && o_cmt_kill));
  a_reload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmt_kill |=> spec_map_r == cmt_map_r && speculative_r == '0);
  a_no_rename_after_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kill_r |-> !ren_fire);
  // scp_issue answers an instruction that goes to no unit and cannot trap itself
  a_none_traps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid && i_dec_uop.unit == UNIT_NONE |-> i_dec_uop.ltrap);

  // commit and rename of one architectural register in one cycle: each map takes its own instruction
  for (genvar r = 0; r < NARCH; r++) begin : g_assert_arch
    a_commit_rename_same_reg :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        both_touch[r] |=> spec_map_r[r] != cmt_map_r[r] && speculative_r[spec_map_r[r]] &&
        arch_r[cmt_map_r[r]]);
  end

  // the bound flags match the bounds of the mapped registers
  for (genvar r = 0; r < NARCH; r++) begin : g_assert_safe
    a_spec_safe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        spec_safe_r[r] == (bound_r[spec_map_r[r]] <= BOUND_SAFE));
    a_cmt_safe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cmt_safe_r[r] == (bound_r[cmt_map_r[r]] <= BOUND_SAFE));
  end

  // handshakes
  a_cmt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmt.valid && !i_cmt_ready |=> o_cmt.valid && o_cmt == cmt_prev_r);
  a_ren_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ren_valid |-> i_ren_ready);
  a_group_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dec_valid && i_dec_uop.wr_vd |-> i_dec_uop.nreg_vd inside {[4'd1 : 4'd8]});

`endif

endmodule
