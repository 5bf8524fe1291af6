module scp_shadow_owner
  import scp_pkg::*;
  import scp_formal_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input choice_t i_choice
);

  typedef logic [NPHYS-1:0] pmask_t;

  scp_window_env u_env (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_choice(i_choice)
  );

`ifdef FORMAL
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb assume (i_rst_n == started_r);
`endif

  function automatic pmask_t map_members(preg_t [NARCH-1:0] map);
    pmask_t mask;
    mask = '0;
    for (int r = 0; r < NARCH; r++) mask[map[r]] = 1'b1;
    return mask;
  endfunction

  pmask_t pool;
  pmask_t speculative;
  pmask_t pending;
  pmask_t cmt_members;
  pmask_t spec_members;
  pmask_t overlap;
  pmask_t alloc_group;
  pmask_t cand_new;
  pmask_t cand_old;
  pmask_t release_regs;
  pmask_t killed;
  pmask_t drained;
  logic   rename_write;
  logic   cand_write;
  logic   idle;

  assign pool = u_env.u_shadow.pool_r;
  assign speculative = u_env.u_shadow.speculative_r;
  assign pending = u_env.u_shadow.pending_r;
  assign release_regs = u_env.u_shadow.release_mask;
  assign cmt_members = map_members(u_env.u_shadow.cmt_map_r);
  assign spec_members = map_members(u_env.u_shadow.spec_map_r);
  assign rename_write = u_env.ren_valid && u_env.ren_uop.u.wr_vd;
  assign alloc_group = group_mask(u_env.ren_uop.pvd, u_env.ren_uop.u.nreg_vd);
  assign cand_write = u_env.cmt_fire && u_env.cand_uop.u.wr_vd;
  assign cand_new = cand_write ? group_mask(u_env.cand_uop.pvd, u_env.cand_uop.u.nreg_vd) : '0;
  assign cand_old = cand_write ? group_mask(u_env.cand_uop.pvd_old, u_env.cand_uop.u.nreg_vd) : '0;
  assign drained = pending & u_env.reg_written;
  assign idle = !u_env.seq_busy;

  // committed registers, and superseded ones not yet released, kept apart from the design
  pmask_t arch_r;
  pmask_t held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arch_r <= {{NSLOT{1'b0}}, {NARCH{1'b1}}};
      held_r <= '0;
    end else begin
      arch_r <= (arch_r & ~cand_old) | cand_new;
      held_r <= (held_r | cand_old) & ~release_regs;
    end
  end

  assign overlap = (pool & arch_r) | (pool & held_r) | (pool & speculative) | (pool & pending) |
      (arch_r & held_r) | (arch_r & speculative) | (arch_r & pending) | (held_r & speculative) |
      (held_r & pending) | (speculative & pending);

  // registers of the entries a trap kills, from the environment's own record of the window
  always_comb begin
    killed = '0;
    for (int w = 0; w < WIN; w++) begin
      if (u_env.younger[w] && u_env.entry_write_r[w]) begin
        killed = killed | group_mask(u_env.entry_regs_r[w], u_env.entry_count_r[w]);
      end
    end
  end

  // state one cycle back
  logic   live_r;
  logic   kill_r;
  pmask_t pool_after_kill_r;
  pmask_t drained_r;
  pmask_t alloc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      kill_r <= 1'b0;
      pool_after_kill_r <= '0;
      drained_r <= '0;
      alloc_r <= '0;
    end else begin
      live_r <= 1'b1;
      kill_r <= u_env.cmt_kill;
      pool_after_kill_r <= pool | u_env.u_shadow.drain_mask | killed;
      drained_r <= drained;
      alloc_r <= rename_write ? alloc_group : '0;
    end
  end

`ifdef FORMAL
  // the depth must reach these
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_rollback : cover (u_env.cmt_kill && killed != '0);
    end
  end
`endif

  // immediate forms for the solver
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_owner_disjoint : assert (overlap == '0);
      f_owner_cover : assert ((pool | arch_r | held_r | speculative | pending) == '1);
      f_arch_is_cmt_map : assert (arch_r == cmt_members);
      f_cmt_map_distinct : assert ($countones(cmt_members) == NARCH);
      f_spec_map_owned : assert ((spec_members & ~(arch_r | speculative)) == '0);
      f_idle_exact :
      assert (!idle || (held_r == '0 && speculative == '0 && (pool | arch_r | pending) == '1));
      f_alloc_free : assert (!rename_write || (alloc_group & ~pool) == '0);
      f_alloc_count :
      assert (!rename_write || $countones(alloc_group) == int'(u_env.ren_uop.u.nreg_vd));
      f_release_once : assert ((release_regs & (pool | pending)) == '0);
      f_release_held : assert ((release_regs & ~(held_r | cand_old)) == '0);
      f_killed_not_free : assert (!u_env.cmt_kill || (killed & pool) == '0);
      if (live_r) begin
        f_rollback_exact : assert (!kill_r || pool == pool_after_kill_r);
        f_drain_next : assert ((drained_r & ~pool) == '0);
        f_alloc_leaves_pool : assert ((alloc_r & pool) == '0);
      end
    end
  end

`ifndef SYNTHESIS

  // concurrent forms for simulation, which the yosys front end does not read
  a_owner_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overlap == '0);
  a_owner_cover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pool | arch_r | held_r | speculative | pending) == '1);
  a_arch_is_cmt_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arch_r == cmt_members);
  a_cmt_map_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(cmt_members) == NARCH);
  a_spec_map_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (spec_members & ~(arch_r | speculative)) == '0);
  a_idle_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      idle |-> held_r == '0 && speculative == '0 && (pool | arch_r | pending) == '1);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rename_write |-> (alloc_group & ~pool) == '0);
  a_alloc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rename_write |-> $countones(
      alloc_group
  ) == int'(u_env.ren_uop.u.nreg_vd));
  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_regs & (pool | pending)) == '0);
  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (release_regs & ~(held_r | cand_old)) == '0);
  a_killed_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_env.cmt_kill |-> (killed & pool) == '0);
  a_rollback_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_env.cmt_kill |=> pool == $past(
      pool | u_env.u_shadow.drain_mask | killed
  ));
  a_drain_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |drained |=> ($past(
      drained
  ) & ~pool) == '0);
  a_alloc_leaves_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rename_write |=> ($past(
      alloc_group
  ) & pool) == '0);

`endif

endmodule
