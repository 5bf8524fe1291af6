`include "scp_formal.svh"

module scp_window_proof
  import scp_pkg::*;
  import scp_formal_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input choice_t i_choice
);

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

  tag_t reads_done;
  idx_t commit_idx;
  pmask_t pool;
  pmask_t speculative;
  pmask_t pending;
  pmask_t arch;
  pmask_t held;
  pmask_t fresh;
  pmask_t overlap;
  pmask_t alloc_regs;
  pmask_t killed;
  pmask_t kept;
  pmask_t release_regs;
  pmask_t commit_old;
  logic [WIN-1:0] group_distinct;
  logic [WIN-1:0] writing;
  logic [WIN-1:0] reading;
  logic maps_match;
  logic unfinished_kept;
  logic read_written;
  logic commit_known;
  logic commit_trap;

  assign reads_done = u_env.u_seq.rd_tag_r;
  assign commit_idx = u_env.commit_r[IDX_W-1:0];
  assign pool = u_env.u_shadow.pool_r;
  assign speculative = u_env.u_shadow.speculative_r;
  assign pending = u_env.u_shadow.pending_r;
  assign arch = map_members(u_env.arch_map_r);
  assign alloc_regs = u_env.alloc ? group_mask(u_env.ren_uop.pvd, u_env.ren_uop.u.nreg_vd) : '0;
  assign release_regs = u_env.u_shadow.release_mask;
  assign commit_old = (u_env.cmt_fire && u_env.entry_write_r[commit_idx]) ? group_mask(
      u_env.entry_old_r[commit_idx], u_env.entry_count_r[commit_idx]
  ) : '0;
  assign commit_known = u_env.in_window_r[commit_idx] && !u_env.committed_r[commit_idx] &&
      (!u_env.entry_status_r[commit_idx] || u_env.st_r[commit_idx]);
  assign commit_trap = u_env.entry_ltrap_r[commit_idx] ||
      u_env.st_r[commit_idx] && u_env.st_trap_r[commit_idx];

  // registers of uncommitted entries, superseded registers not yet released, and the registers
  // a kill returns
  always_comb begin
    fresh = '0;
    held = '0;
    killed = '0;
    for (int w = 0; w < WIN; w++) begin
      pmask_t regs;
      pmask_t old;
      writing[w] = u_env.in_window_r[w] && u_env.entry_write_r[w];
      reading[w] = u_env.in_window_r[w] && u_env.entry_unit_r[w] != UNIT_NONE && !u_env.rdone_r[w] &&
          !(u_env.entry_quiet_r[w] && u_env.st_r[w] && !u_env.st_trap_r[w]);
      regs = group_mask(u_env.entry_regs_r[w], u_env.entry_count_r[w]);
      old = group_mask(u_env.entry_old_r[w], u_env.entry_count_r[w]);
      group_distinct[w] = 1'b1;
      for (int k = 0; k < MAX_GRP; k++) begin
        for (int j = k + 1; j < MAX_GRP; j++) begin
          if (writing[w] && j < int'(u_env.entry_count_r[w]) &&
              (u_env.entry_regs_r[w][k] == u_env.entry_regs_r[w][j] ||
               u_env.entry_old_r[w][k] == u_env.entry_old_r[w][j])) begin
            group_distinct[w] = 1'b0;
          end
        end
      end
      if (writing[w] && !u_env.committed_r[w]) begin
        fresh = fresh | regs;
      end
      if (writing[w] && u_env.committed_r[w] && !tag_older(u_env.entry_tag_r[w], reads_done)) begin
        held = held | old;
      end
      if (writing[w] && u_env.younger[w]) killed = killed | regs;
    end
  end

  assign overlap = (pool & arch) | (pool & held) | (pool & speculative) | (pool & pending) |
      (arch & held) | (arch & speculative) | (arch & pending) | (held & speculative) |
      (held & pending) | (speculative & pending);

  // the speculative map and every uncommitted entry's superseded registers follow from the
  // committed map and the uncommitted entries in program order
  always_comb begin
    preg_t [NARCH-1:0] map;
    map = u_env.arch_map_r;
    maps_match = 1'b1;
    for (int n = 0; n < WIN; n++) begin
      idx_t w;
      w = commit_idx + idx_t'(n);
      if (tag_t'(n) < tag_t'(u_env.tail_r - u_env.commit_r) && u_env.entry_write_r[w]) begin
        for (int k = 0; k < MAX_GRP; k++) begin
          if (k < int'(u_env.entry_count_r[w])) begin
            if (u_env.entry_old_r[w][k] != map[u_env.entry_vd_r[w]+AREG_W'(k)]) maps_match = 1'b0;
            map[u_env.entry_vd_r[w]+AREG_W'(k)] = u_env.entry_regs_r[w][k];
          end
        end
      end
    end
    if (u_env.u_shadow.spec_map_r != map) maps_match = 1'b0;
  end

  // a register whose writer has not written all of it stays with that writer, and only older
  // entries that finished it earlier name it too
  always_comb begin
    unfinished_kept = 1'b1;
    for (int w = 0; w < WIN; w++) begin
      for (int k = 0; k < MAX_GRP; k++) begin
        preg_t p;
        p = u_env.entry_regs_r[w][k];
        if (writing[w] && k < int'(u_env.entry_count_r[w]) && u_env.entry_written_r[w][k] != '1) begin
          if (pool[p] || u_env.written_r[p*EG_PER_REG+:EG_PER_REG] != u_env.entry_written_r[w][k]) begin
            unfinished_kept = 1'b0;
          end
          for (int v = 0; v < WIN; v++) begin
            for (int j = 0; j < MAX_GRP; j++) begin
              if (v != w && writing[v] && j < int'(u_env.entry_count_r[v]) &&
                  u_env.entry_regs_r[v][j] == p && (u_env.entry_written_r[v][j] != '1 ||
                  tag_older(u_env.entry_tag_r[w], u_env.entry_tag_r[v]))) begin
                unfinished_kept = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // a register an entry may still read is neither free nor waiting to be freed, and its ready bits
  // are exactly the EGs its writer has written
  pmask_t [WIN-1:0] entry_new;
  pmask_t [WIN-1:0] entry_old;
  pmask_t [WIN-1:0] entry_kept;
  logic read_unique;

  always_comb begin
    kept = '0;
    for (int w = 0; w < WIN; w++) begin
      entry_new[w] = writing[w] ? group_mask(u_env.entry_regs_r[w], u_env.entry_count_r[w]) : '0;
      entry_old[w] = writing[w] ? group_mask(u_env.entry_old_r[w], u_env.entry_count_r[w]) : '0;
      entry_kept[w] = '0;
      if (reading[w]) begin
        entry_kept[w] = group_mask(u_env.entry_src_r[w], u_env.entry_count_r[w]) | entry_old[w];
      end
      kept = kept | entry_kept[w];
    end
    read_written = 1'b1;
    for (int p = 0; p < NPHYS; p++) begin
      if (kept[p] && u_env.eg_ready[p*EG_PER_REG+:EG_PER_REG] !=
          (u_env.eg_ready[p*EG_PER_REG+:EG_PER_REG] & u_env.written_r[p*EG_PER_REG+:EG_PER_REG])) begin
        read_written = 1'b0;
      end
    end
  end

  // what an entry reads is given to no younger entry and superseded by no older one that has not
  // released it
  always_comb begin
    read_unique = 1'b1;
    for (int w = 0; w < WIN; w++) begin
      for (int v = 0; v < WIN; v++) begin
        if (v != w && u_env.in_window_r[v]) begin
          if (tag_older(u_env.entry_tag_r[w], u_env.entry_tag_r[v]) &&
              (entry_kept[w] & entry_new[v]) != '0) begin
            read_unique = 1'b0;
          end
          if (tag_older(u_env.entry_tag_r[v], u_env.entry_tag_r[w]) &&
              !(u_env.committed_r[v] && tag_older(u_env.entry_tag_r[v], reads_done)) &&
              (entry_kept[w] & entry_old[v]) != '0) begin
            read_unique = 1'b0;
          end
        end
      end
    end
  end

  // groups of different uncommitted entries, and superseded groups not yet released, are disjoint,
  // and the committed map names distinct registers
  logic groups_apart;
  logic arch_distinct;

  always_comb begin
    groups_apart = 1'b1;
    for (int w = 0; w < WIN; w++) begin
      for (int v = w + 1; v < WIN; v++) begin
        if (!u_env.committed_r[w] && !u_env.committed_r[v] && (entry_new[w] & entry_new[v]) != '0) begin
          groups_apart = 1'b0;
        end
        if (u_env.committed_r[w] && u_env.committed_r[v] &&
            !tag_older(u_env.entry_tag_r[w], reads_done) && !tag_older(u_env.entry_tag_r[v], reads_done) &&
            (entry_old[w] & entry_old[v]) != '0) begin
          groups_apart = 1'b0;
        end
      end
    end
    for (int w = 0; w < WIN; w++) begin
      for (int k = 0; k < MAX_GRP; k++) begin
        if (u_env.in_window_r[w] && k < int'(u_env.entry_count_r[w]) &&
            (writing[w] && int'(u_env.entry_regs_r[w][k]) >= NPHYS ||
             int'(u_env.entry_old_r[w][k]) >= NPHYS || int'(u_env.entry_src_r[w][k]) >= NPHYS)) begin
          groups_apart = 1'b0;
        end
      end
    end
    arch_distinct = 1'b1;
    for (int r = 0; r < NARCH; r++) begin
      if (int'(u_env.arch_map_r[r]) >= NPHYS) arch_distinct = 1'b0;
      for (int q = r + 1; q < NARCH; q++) begin
        if (u_env.arch_map_r[r] == u_env.arch_map_r[q]) arch_distinct = 1'b0;
      end
    end
  end

  // free-register preselection: the lowest registers of its set, in order
  logic pick_ordered;
  pmask_t pick_mask;
  pmask_t pick_below;

  always_comb begin
    int count;
    count = int'(u_env.u_shadow.pick_cnt_r);
    pick_mask = group_mask(u_env.u_shadow.pick_r, 4'(count));
    pick_below = '0;
    pick_ordered = count <= MAX_GRP;
    for (int k = 0; k < MAX_GRP; k++) begin
      if (k < count) begin
        if (int'(u_env.u_shadow.pick_r[k]) >= NPHYS || !u_env.u_shadow.pick_pool_r[u_env.u_shadow.pick_r[k]]) begin
          pick_ordered = 1'b0;
        end
        if (k > 0 && u_env.u_shadow.pick_r[k-1] >= u_env.u_shadow.pick_r[k]) pick_ordered = 1'b0;
        pick_below = (pmask_t'(1) << u_env.u_shadow.pick_r[k]) - pmask_t'(1);
      end
    end
    if ((u_env.u_shadow.pick_pool_r & pick_below & ~pick_mask) != '0) pick_ordered = 1'b0;
    if (count < MAX_GRP && pick_mask != u_env.u_shadow.pick_pool_r) pick_ordered = 1'b0;
  end

  // the previous cycle
  logic live_r;
  logic kill_r;
  pmask_t pool_after_kill_r;
  pmask_t alloc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      kill_r <= 1'b0;
      pool_after_kill_r <= '0;
      alloc_r <= '0;
    end else begin
      live_r <= 1'b1;
      kill_r <= u_env.cmt_kill;
      pool_after_kill_r <= pool | u_env.u_shadow.drain_mask | killed;
      alloc_r <= alloc_regs;
    end
  end

  logic wide_offer;

  assign wide_offer = i_choice.dec_valid && i_choice.dec_write && !i_choice.dec_none &&
      u_env.dec_uop.nreg_vd == 4'd8;

  // no group becomes architectural while an older instruction may still trap
  `SCP_IMPLY(commit_known, u_env.cmt_fire, commit_known && u_env.cand_uop.tag == u_env.commit_r)
  `SCP_IMPLY(commit_trap, u_env.cmt_fire, u_env.cmt_kill == commit_trap)
  `SCP_ALWAYS(arch_map, u_env.u_shadow.cmt_map_r == u_env.arch_map_r)
  `SCP_IMPLY(response_ready, commit_known, u_env.cmt.valid || u_env.cmt_fire)

  // the ownership properties take tasks of their own, which leaves them out of the induction of the
  // order properties
`ifndef SCP_ORDER_ONLY

  // one owner per register, freed once, nothing lost or duplicated
  `SCP_CORE(0, arch_distinct, arch_distinct)
  `SCP_CORE(1, owner_disjoint, overlap == '0)
  `SCP_CORE(2, owner_cover, (pool | arch | held | speculative | pending) == '1)
  `SCP_CORE(3, speculative_exact, speculative == fresh && groups_apart)
  `SCP_CORE(4, group_distinct, group_distinct == '1)
  `SCP_CORE(5, maps, maps_match)
  `SCP_CORE(6, unfinished_kept, unfinished_kept)
  `SCP_STEP(2, release_once, 1'b1, (release_regs & ~(held | commit_old)) == '0)
  `SCP_STEP(3, alloc_free, 1'b1, (alloc_regs & ~pool) == '0)
  `SCP_CORE(7, pick_free, (u_env.u_shadow.pick_pool_r & ~pool) == '0)
  `SCP_CORE(10, pick_ordered, pick_ordered)
  `SCP_STEP(4, rollback_exact, live_r && kill_r, pool == pool_after_kill_r)
  `SCP_STEP(5, alloc_leaves_pool, live_r, (alloc_r & pool) == '0)

  // no chained consumer reads an EG before it is written
  `SCP_STEP(1, scoreboard, 1'b1, u_env.eg_ready == u_env.written_r)
  `SCP_CORE(8, read_kept, (kept & (pool | pending)) == '0 && read_written && read_unique)

  // a register that is not free is written, or has a writer in the window that has not finished it
  logic writer_known;

  always_comb begin
    writer_known = 1'b1;
    for (int p = 0; p < NPHYS; p++) begin
      logic owner;
      owner = u_env.written_r[p*EG_PER_REG+:EG_PER_REG] == '1;
      for (int w = 0; w < WIN; w++) begin
        for (int k = 0; k < MAX_GRP; k++) begin
          if (writing[w] && k < int'(u_env.entry_count_r[w]) && u_env.entry_regs_r[w][k] == preg_t'(p) &&
              u_env.entry_written_r[w][k] != '1) begin
            owner = 1'b1;
          end
        end
      end
      if (!pool[p] && !owner) writer_known = 1'b0;
    end
  end

  // progress steps, each within a cycle
  logic rename_free;
  logic idle;
  pmask_t drained_r;
  pmask_t pool_r;
  logic rename_r;

  assign rename_free = u_env.ren_ready && !u_env.u_shadow.trap_pending && !u_env.u_shadow.kill_r;
  assign idle = !u_env.seq_busy && pending == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_r <= '0;
      pool_r <= '0;
      rename_r <= 1'b0;
    end else begin
      drained_r <= pending & u_env.reg_written;
      pool_r <= pool;
      rename_r <= u_env.ren_valid;
    end
  end

  `SCP_CORE(9, writer_known, writer_known)
  `SCP_STEP(6, drain_next, live_r, (drained_r & ~pool) == '0)
  `SCP_STEP(7, pick_follows_pool, live_r && !rename_r, u_env.u_shadow.pick_pool_r == pool_r)
  `SCP_STEP(8, pick_complete, live_r && !rename_r && int'(u_env.u_shadow.pick_cnt_r) < MAX_GRP,
            pick_mask == pool_r)
  `SCP_STEP(9, wide_renamed, wide_offer && rename_free && int'(u_env.u_shadow.pick_cnt_r) == MAX_GRP,
            u_env.ren_valid)
  `SCP_STEP(10, idle_pool, idle, pool == ~arch)
`endif

  // deep cases the proof claims
  logic [NPHYS-1:0] released_r;
  logic [NPHYS-1:0] reused_r;
  logic chained_kill;
  logic reuse_kill;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '0;
      reused_r <= '0;
    end else begin
      released_r <= released_r | release_regs;
      reused_r <= reused_r | (alloc_regs & released_r);
    end
  end

  // a kill whose dispatched consumer reads a register that was released, given out again to the
  // trapping instruction and partly written by it
  always_comb begin
    chained_kill = 1'b0;
    reuse_kill = 1'b0;
    for (int w = 0; w < WIN; w++) begin
      pmask_t chained;
      chained = group_mask(u_env.entry_src_r[w], u_env.entry_count_r[w]) &
          group_mask(u_env.entry_regs_r[commit_idx], u_env.entry_count_r[commit_idx]) &
          {NPHYS{u_env.entry_write_r[commit_idx]}};
      if (u_env.cmt_kill && u_env.younger[w] && u_env.dispatched_r[w] && chained != '0) begin
        chained_kill = 1'b1;
        for (int p = 0; p < NPHYS; p++) begin
          if (chained[p] && reused_r[p] && u_env.written_r[p*EG_PER_REG+:EG_PER_REG] != '0) begin
            reuse_kill = 1'b1;
          end
        end
      end
    end
  end

  logic wide_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wide_wait_r <= 1'b0;
    else if (u_env.ren_valid) wide_wait_r <= 1'b0;
    else if (wide_offer && pool == '0) wide_wait_r <= 1'b1;
  end

  `SCP_COVER(reallocated, (alloc_regs & released_r) != '0)
  `SCP_COVER(chained_kill, chained_kill)

  // the longest case is searched only with groups of one register, and the widest case needs more
`ifdef SCP_LMUL_MAX
  `SCP_COVER(reuse_kill, reuse_kill)
`else
  `SCP_COVER(wide_after_full, wide_wait_r && u_env.ren_valid && u_env.ren_uop.u.nreg_vd == 4'd8)
`endif

  tag_t head;
  tag_t commit;
  tag_t tail;
  idx_t head_idx;
  idx_t reads_done_idx;
  logic [WIN-1:0] read_over;
  logic [WIN-1:0] passed;
  logic [NUNIT-1:0] disp_out_of_order;
  logic retire_ready;
  logic pointer_ready;
  pmask_t pointer_old;

  assign head = u_env.head_r;
  assign commit = u_env.commit_r;
  assign tail = u_env.tail_r;
  assign head_idx = head[IDX_W-1:0];
  assign reads_done_idx = reads_done[IDX_W-1:0];
  assign retire_ready = u_env.seq_busy && u_env.committed_r[head_idx] &&
      u_env.rdone_r[head_idx] && u_env.done_r[head_idx] && tag_older(head, reads_done);
  assign pointer_ready = reads_done != tail && read_over[reads_done_idx];
  assign pointer_old = u_env.entry_write_r[reads_done_idx] ? group_mask(
      u_env.entry_old_r[reads_done_idx], u_env.entry_count_r[reads_done_idx]
  ) : '0;

  // a quiet load reads nothing, so its clear status counts as its last read
  always_comb begin
    for (int w = 0; w < WIN; w++) begin
      read_over[w] = u_env.rdone_r[w] ||
          (u_env.entry_quiet_r[w] && u_env.st_r[w] && !u_env.st_trap_r[w]);
      passed[w] = u_env.in_window_r[w] && tag_older(u_env.entry_tag_r[w], reads_done);
    end
  end

  // a dispatch that leaves an older undispatched entry of the same unit behind
  always_comb begin
    for (int u = 0; u < NUNIT; u++) begin
      disp_out_of_order[u] = 1'b0;
      for (int w = 0; w < WIN; w++) begin
        if (u_env.disp_valid[u] && u_env.in_window_r[w] && !u_env.dispatched_r[w] &&
            u_env.entry_unit_r[w] == unit_e'(u) &&
            tag_older(
                u_env.entry_tag_r[w], u_env.disp_uop[u].tag
            )) begin
          disp_out_of_order[u] = 1'b1;
        end
      end
    end
  end

  // the previous cycle, for the window
  logic retire_ready_r;
  logic pointer_ready_r;
  tag_t commit_r;
  tag_t reads_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_ready_r <= 1'b0;
      pointer_ready_r <= 1'b0;
      commit_r <= '0;
      reads_done_r <= '0;
    end else begin
      retire_ready_r <= retire_ready && !u_env.ret_valid;
      pointer_ready_r <= pointer_ready && !u_env.cmt_kill;
      commit_r <= commit;
      reads_done_r <= reads_done;
    end
  end

  // reads-done pointer
  `SCP_ALWAYS(reads_done_inside, tag_t'(reads_done - head) <= tag_t'(tail - head))
  `SCP_ALWAYS(reads_done_reported, (passed & ~read_over) == '0)
  `SCP_IMPLY(reads_done_advances, live_r && pointer_ready_r, reads_done == reads_done_r + 1'b1)
  `SCP_IMPLY(release_at_pointer, u_env.release_regs != '0,
             pointer_ready && u_env.committed_r[reads_done_idx] && u_env.release_regs == pointer_old)

  // window order
  `SCP_ALWAYS(window_count, u_env.ren_ready == (tag_t'(tail - head) != tag_t'(WIN)))
  `SCP_IMPLY(rename_tag, u_env.ren_valid, u_env.ren_tag == tail)
  `SCP_ALWAYS(commit_pointer, u_env.cmt_tag == commit && u_env.cand_valid == (commit != tail))
  `SCP_IMPLY(retire_in_order, u_env.ret_valid, retire_ready)
  `SCP_IMPLY(retire_next, live_r && retire_ready_r, u_env.ret_valid || !retire_ready)
  `SCP_ALWAYS(dispatch_in_order, disp_out_of_order == '0)
  `SCP_ALWAYS(kill_follows, u_env.kill.valid == (live_r && kill_r))
  `SCP_IMPLY(kill_tag, u_env.kill.valid, u_env.kill.tag == commit_r)

  // deep cases the proof claims
  `SCP_COVER(quiet_pass, pointer_ready && !u_env.rdone_r[reads_done_idx])
  `SCP_COVER(pointer_back, live_r && kill_r && tag_older(reads_done, reads_done_r))
  `SCP_COVER(release_retire, u_env.release_regs != '0 && u_env.ret_valid)

endmodule
