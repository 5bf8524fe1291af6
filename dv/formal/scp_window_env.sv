`include "scp_formal.svh"

module scp_window_env
  import scp_pkg::*;
  import scp_formal_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    input choice_t i_choice
);

  // decode sends to these units only, so the others never report
  localparam logic [NUNIT-1:0] ENV_UNITS = NUNIT'(1 << UNIT_ALU) | NUNIT'(1 << UNIT_LSU);

  // a task may cap the group size, which removes the wider groups from the logic altogether
`ifdef SCP_LMUL_MAX
  localparam logic [1:0] LMUL_MASK = 2'(`SCP_LMUL_MAX);
`else
  localparam logic [1:0] LMUL_MASK = 2'd3;
`endif

  `include "scp_window_pair.svh"

  assign dec_valid = i_choice.dec_valid;
  assign cmt_ready = i_choice.cmt_ready;
  assign disp_ready = i_choice.disp_ready;

  // the environment's record of each window entry, written at rename
  tag_t [WIN-1:0] entry_tag_r;
  unit_e [WIN-1:0] entry_unit_r;
  logic [WIN-1:0] entry_write_r;
  logic [WIN-1:0] entry_status_r;
  logic [WIN-1:0] entry_quiet_r;
  logic [WIN-1:0] entry_ltrap_r;
  logic [WIN-1:0][AREG_W-1:0] entry_vd_r;
  logic [WIN-1:0][3:0] entry_count_r;
  group_t [WIN-1:0] entry_regs_r;
  group_t [WIN-1:0] entry_old_r;
  group_t [WIN-1:0] entry_src_r;
  logic [WIN-1:0][MAX_GRP-1:0][EG_PER_REG-1:0] entry_written_r;

  // progress of each entry, from the events the environment makes or sees
  logic [WIN-1:0] in_window_r;
  logic [WIN-1:0] dispatched_r;
  logic [WIN-1:0] committed_r;
  logic [WIN-1:0] rdone_r;
  logic [WIN-1:0] done_r;
  logic [WIN-1:0] st_r;
  logic [WIN-1:0] st_trap_r;
  logic [WIN-1:0] report_ok_r;
  logic [WIN-1:0] write_ok_r;
  tag_t head_r;
  tag_t commit_r;
  tag_t tail_r;

  // committed map and the EGs written since each register was last allocated
  preg_t [NARCH-1:0] arch_map_r;
  logic [NEG-1:0] written_r;

  logic [WIN-1:0] younger;
  logic [WIN-1:0] group_written;
  logic [NUNIT-1:0] rdone_legal;
  logic [NUNIT-1:0] done_legal;
  logic [NUNIT-1:0] st_legal;
  logic [NBANK-1:0] write_legal;
  logic [NBANK-1:0][EG_W-1:0] write_eg;
  preg_t [NBANK-1:0] write_preg;
  idx_t commit_idx;
  logic alloc;
  pmask_t alloc_regs;

  // decoded instruction
  always_comb begin
    logic [3:0] count;
    count = 4'(1 << (i_choice.dec_lmul & LMUL_MASK));
    dec_uop = '0;
    dec_uop.unit = i_choice.dec_none ? UNIT_NONE : i_choice.dec_lsu ? UNIT_LSU : UNIT_ALU;
    dec_uop.vtype = VTYPE_RESET;
    dec_uop.vtype.vta = i_choice.dec_quiet;
    dec_uop.vm = i_choice.dec_quiet;
    dec_uop.vd = i_choice.dec_vd & ~AREG_W'(count - 4'd1);
    dec_uop.vs2 = i_choice.dec_vs2 & ~AREG_W'(count - 4'd1);
    dec_uop.rd_vs2 = 1'b1;
    dec_uop.wr_vd = !i_choice.dec_none && i_choice.dec_write;
    dec_uop.nreg_vd = count;
    dec_uop.nreg_vs1 = 4'd1;
    dec_uop.nreg_vs2 = count;
    dec_uop.trappable = !i_choice.dec_none && i_choice.dec_trappable;
    dec_uop.result = !i_choice.dec_none && i_choice.dec_result;
    // scp_issue hands on no entry with no unit, but the window path for one stays under proof as a trap
    dec_uop.ltrap = i_choice.dec_none;
    dec_uop.lcause = dec_uop.ltrap ? CAUSE_ILLEGAL : '0;
  end

  assign commit_idx = commit_r[IDX_W-1:0];
  assign alloc = ren_valid && ren_uop.u.wr_vd;
  assign alloc_regs = alloc ? group_mask(ren_uop.pvd, ren_uop.u.nreg_vd) : '0;

  always_comb begin
    for (int w = 0; w < WIN; w++) begin
      younger[w] = in_window_r[w] && tag_older(commit_r, entry_tag_r[w]);
      group_written[w] = 1'b1;
      for (int k = 0; k < MAX_GRP; k++) begin
        if (entry_write_r[w] && k < int'(entry_count_r[w]) &&
            entry_written_r[w][k] != '1) begin
          group_written[w] = 1'b0;
        end
      end
    end
  end

  // unit reports, each only when a unit could legally send it
  always_comb begin
    for (int u = 0; u < NUNIT; u++) begin
      idx_t rdone_index;
      idx_t done_index;
      idx_t st_index;
      rdone_index = i_choice.rdone_index[u];
      done_index = i_choice.done_index[u];
      st_index = i_choice.st_index[u];
      rdone_legal[u] = ENV_UNITS[u] && i_choice.rdone_valid[u] && report_ok_r[rdone_index] &&
          dispatched_r[rdone_index] && entry_unit_r[rdone_index] == unit_e'(u) &&
          !rdone_r[rdone_index];
      done_legal[u] = ENV_UNITS[u] && i_choice.done_valid[u] && report_ok_r[done_index] &&
          dispatched_r[done_index] && entry_unit_r[done_index] == unit_e'(u) &&
          !done_r[done_index] && group_written[done_index];
      st_legal[u] = ENV_UNITS[u] && i_choice.st_valid[u] && report_ok_r[st_index] &&
          dispatched_r[st_index] && entry_unit_r[st_index] == unit_e'(u) && !st_r[st_index] &&
          entry_status_r[st_index];

      rpt[u] = '0;
      rpt[u].rdone_valid = rdone_legal[u];
      rpt[u].rdone_tag = entry_tag_r[rdone_index];
      rpt[u].done_valid = done_legal[u];
      rpt[u].done_tag = entry_tag_r[done_index];
      rpt[u].st_valid = st_legal[u];
      rpt[u].st_tag = entry_tag_r[st_index];
      rpt[u].st_trap = i_choice.st_trap[u];
      rpt[u].st_cause = i_choice.st_trap[u] ? CAUSE_LD_ACCESS : '0;
    end
  end

  // register-file writes, with the EG chosen so that the bank matches the register
  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      idx_t index;
      int   k;
      index = i_choice.write_index[b];
      k = int'(i_choice.write_reg[b]);
      write_preg[b] = entry_regs_r[index][k];
      write_eg[b] = EG_W'(b) - write_preg[b][EG_W-1:0];
      write_legal[b] = i_choice.write_valid[b] && write_ok_r[index] && dispatched_r[index] &&
          entry_write_r[index] && k < int'(entry_count_r[index]) && !done_r[index] &&
          !entry_written_r[index][k][write_eg[b]];
      wbus[b] = '0;
      wbus[b].valid = write_legal[b];
      wbus[b].preg = write_preg[b];
      wbus[b].eg = write_eg[b];
      wbus[b].tag = entry_tag_r[index];
    end
  end

  // window bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_window_r <= '0;
      dispatched_r <= '0;
      committed_r <= '0;
      rdone_r <= '0;
      done_r <= '0;
      st_r <= '0;
      st_trap_r <= '0;
      report_ok_r <= '0;
      write_ok_r <= '0;
      head_r <= '0;
      commit_r <= '0;
      tail_r <= '0;
      for (int r = 0; r < NARCH; r++) arch_map_r[r] <= preg_t'(r);
      written_r <= {{(NSLOT * EG_PER_REG) {1'b0}}, {(NARCH * EG_PER_REG) {1'b1}}};
    end else begin
      for (int u = 0; u < NUNIT; u++) begin
        if (disp_valid[u] && i_choice.disp_ready[u]) begin
          dispatched_r[disp_uop[u].tag[IDX_W-1:0]] <= 1'b1;
        end
        if (rdone_legal[u]) rdone_r[i_choice.rdone_index[u]] <= 1'b1;
        if (done_legal[u]) done_r[i_choice.done_index[u]] <= 1'b1;
        if (st_legal[u]) begin
          st_r[i_choice.st_index[u]] <= 1'b1;
          st_trap_r[i_choice.st_index[u]] <= i_choice.st_trap[u];
        end
      end

      for (int b = 0; b < NBANK; b++) begin
        if (write_legal[b]) begin
          written_r[{write_preg[b], write_eg[b]}] <= 1'b1;
          entry_written_r[i_choice.write_index[b]][i_choice.write_reg[b]][write_eg[b]] <= 1'b1;
        end
      end
      for (int p = 0; p < NPHYS; p++) begin
        if (alloc_regs[p]) written_r[p*EG_PER_REG+:EG_PER_REG] <= '0;
      end

      if (cmt_fire) begin
        committed_r[commit_idx] <= 1'b1;
        commit_r <= commit_r + 1'b1;
        if (entry_write_r[commit_idx]) begin
          for (int k = 0; k < MAX_GRP; k++) begin
            if (k < int'(entry_count_r[commit_idx])) begin
              arch_map_r[entry_vd_r[commit_idx]+AREG_W'(k)] <= entry_regs_r[commit_idx][k];
            end
          end
        end
      end

      // a killed entry may still report until the units see the kill one cycle later, and may
      // still write only in the trap-response cycle
      if (cmt_kill) begin
        in_window_r <= in_window_r & ~younger;
        write_ok_r <= write_ok_r & ~younger;
        tail_r <= commit_r + 1'b1;
      end
      if (kill.valid) report_ok_r <= report_ok_r & in_window_r;

      if (ret_valid) begin
        in_window_r[head_r[IDX_W-1:0]] <= 1'b0;
        report_ok_r[head_r[IDX_W-1:0]] <= 1'b0;
        write_ok_r[head_r[IDX_W-1:0]] <= 1'b0;
        head_r <= head_r + 1'b1;
      end

      if (ren_valid) begin
        in_window_r[tail_r[IDX_W-1:0]] <= 1'b1;
        dispatched_r[tail_r[IDX_W-1:0]] <= 1'b0;
        committed_r[tail_r[IDX_W-1:0]] <= 1'b0;
        rdone_r[tail_r[IDX_W-1:0]] <= ren_uop.u.unit == UNIT_NONE;
        done_r[tail_r[IDX_W-1:0]] <= ren_uop.u.unit == UNIT_NONE;
        st_r[tail_r[IDX_W-1:0]] <= 1'b0;
        st_trap_r[tail_r[IDX_W-1:0]] <= 1'b0;
        report_ok_r[tail_r[IDX_W-1:0]] <= 1'b1;
        write_ok_r[tail_r[IDX_W-1:0]] <= 1'b1;
        entry_written_r[tail_r[IDX_W-1:0]] <= '0;
        tail_r <= tail_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ren_valid) begin
      entry_tag_r[tail_r[IDX_W-1:0]] <= ren_uop.tag;
      entry_unit_r[tail_r[IDX_W-1:0]] <= ren_uop.u.unit;
      entry_write_r[tail_r[IDX_W-1:0]] <= ren_uop.u.wr_vd;
      entry_status_r[tail_r[IDX_W-1:0]] <= ren_uop.u.trappable || ren_uop.u.result;
      entry_quiet_r[tail_r[IDX_W-1:0]] <= ren_uop.u.unit == UNIT_LSU && ren_uop.u.wr_vd &&
          ren_uop.u.vm && ren_uop.u.vtype.vta;
      entry_ltrap_r[tail_r[IDX_W-1:0]] <= ren_uop.u.ltrap;
      entry_vd_r[tail_r[IDX_W-1:0]] <= ren_uop.u.vd;
      entry_count_r[tail_r[IDX_W-1:0]] <= ren_uop.u.nreg_vd;
      entry_regs_r[tail_r[IDX_W-1:0]] <= ren_uop.pvd;
      entry_old_r[tail_r[IDX_W-1:0]] <= ren_uop.pvd_old;
      entry_src_r[tail_r[IDX_W-1:0]] <= ren_uop.pvs2;
    end
  end

  // the design's window agrees with the record
  logic [WIN-1:0] record_match;
  logic [WIN-1:0] status_match;
  logic [WIN-1:0] report_stale;
  logic [WIN-1:0] order_match;

  always_comb begin
    for (int w = 0; w < WIN; w++) begin
      ruop_t entry;
      idx_t  offset;
      entry = u_seq.entry_r[w];
      record_match[w] = entry.tag == entry_tag_r[w] && entry_tag_r[w][IDX_W-1:0] == idx_t'(w) &&
          entry.u.unit == entry_unit_r[w] && entry.u.wr_vd == entry_write_r[w] &&
          (entry.u.trappable || entry.u.result) == entry_status_r[w] &&
          entry.u.ltrap == entry_ltrap_r[w] && entry.u.vd == entry_vd_r[w] &&
          entry.u.nreg_vd == entry_count_r[w] && u_seq.quiet_r[w] == entry_quiet_r[w] &&
          entry_count_r[w] inside {4'd1, 4'd2, 4'd4, 4'd8} &&
          (entry_vd_r[w] & AREG_W'(entry_count_r[w] - 4'd1)) == '0 &&
          (entry_unit_r[w] inside {UNIT_ALU, UNIT_LSU} ||
           entry_unit_r[w] == UNIT_NONE && !entry_write_r[w] && !entry_status_r[w]) &&
          entry_ltrap_r[w] == (entry_unit_r[w] == UNIT_NONE) &&
          (!entry_quiet_r[w] || entry_unit_r[w] == UNIT_LSU && entry_write_r[w]);
      for (int k = 0; k < MAX_GRP; k++) begin
        if (k < int'(entry_count_r[w])) begin
          record_match[w] = record_match[w] && entry.pvd[k] == entry_regs_r[w][k] &&
              entry.pvd_old[k] == entry_old_r[w][k];
        end
      end
      status_match[w] = u_seq.dispatched_r[w] == dispatched_r[w] &&
          u_seq.committed_r[w] == committed_r[w] && u_seq.rdone_r[w] == rdone_r[w] &&
          u_seq.done_r[w] == done_r[w] && u_seq.st_valid_r[w] == st_r[w] &&
          (!st_r[w] || u_seq.st_trap_r[w] == st_trap_r[w]) && (!st_r[w] || entry_status_r[w]) &&
          (!rdone_r[w] || dispatched_r[w] || entry_unit_r[w] == UNIT_NONE) &&
          (!done_r[w] || dispatched_r[w] || entry_unit_r[w] == UNIT_NONE) &&
          (!st_r[w] || dispatched_r[w]) && (entry_unit_r[w] != UNIT_NONE || rdone_r[w] && done_r[w]) &&
          (!done_r[w] || group_written[w]) && report_ok_r[w] && write_ok_r[w];
      // the entry of slot w is the n-th from the head
      offset = idx_t'(w) - head_r[IDX_W-1:0];
      order_match[w] = in_window_r[w] == (tag_t'(offset) < tag_t'(tail_r - head_r)) &&
          (!in_window_r[w] || entry_tag_r[w] == head_r + tag_t'(offset) &&
           committed_r[w] == tag_older(entry_tag_r[w], commit_r));
      report_stale[w] = report_ok_r[w] && !in_window_r[w] &&
          !(kill.valid && tag_older(kill.tag, entry_tag_r[w]));
    end
  end

  `SCP_ALWAYS(env_pointers,
              u_seq.head_tag_r == head_r && u_seq.cmt_tag_r == commit_r && u_seq.tail_tag_r == tail_r
              && tag_t'(tail_r - head_r) <= tag_t'(WIN) && tag_t'(commit_r - head_r) <= tag_t'(tail_r - head_r))
  `SCP_ALWAYS(env_window, u_seq.valid_r == in_window_r)
  `SCP_ALWAYS(env_records, (in_window_r & ~record_match) == '0)
  `SCP_ALWAYS(env_status, (in_window_r & ~status_match) == '0)
  `SCP_ALWAYS(env_reports, report_stale == '0 && (write_ok_r & ~in_window_r) == '0)
  `SCP_ALWAYS(env_kill, u_shadow.kill_r == kill.valid &&
              (!kill.valid || kill.tag == commit_r - 1'b1 && tail_r == commit_r))
  `SCP_ALWAYS(env_arch_map, u_shadow.cmt_map_r == arch_map_r)
  `SCP_ALWAYS(env_order, order_match == '1)

endmodule
