module scp_seq_order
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

  tag_t head;
  tag_t commit;
  tag_t tail;
  tag_t reads_done;
  idx_t head_idx;
  idx_t reads_done_idx;
  logic [WIN-1:0] read_over;
  logic [WIN-1:0] rd_passed_unreported;
  logic [NUNIT-1:0] disp_out_of_order;
  logic [NBANK-1:0] rewrite;
  logic retire_ready;
  logic [NPHYS-1:0] alloc_group;
  logic rename_write;

  assign head = u_env.head_r;
  assign commit = u_env.commit_r;
  assign tail = u_env.tail_r;
  assign reads_done = u_env.u_seq.rd_tag_r;
  assign head_idx = head[IDX_W-1:0];
  assign reads_done_idx = reads_done[IDX_W-1:0];
  assign rename_write = u_env.ren_valid && u_env.ren_uop.u.wr_vd;
  assign alloc_group = group_mask(u_env.ren_uop.pvd, u_env.ren_uop.u.nreg_vd);
  assign retire_ready = u_env.seq_busy && u_env.committed_r[head_idx] &&
      u_env.rdone_r[head_idx] && u_env.done_r[head_idx];

  // entries behind the reads-done pointer that have not reported their last read, where a quiet
  // load with a clear status counts as having reported it
  always_comb begin
    for (int w = 0; w < WIN; w++) begin
      read_over[w] = u_env.rdone_r[w] ||
          (u_env.entry_quiet_r[w] && u_env.st_r[w] && !u_env.st_trap_r[w]);
      rd_passed_unreported[w] = u_env.in_window_r[w] &&
          tag_older(u_env.entry_tag_r[w], reads_done) && !read_over[w];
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

  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      rewrite[b] = u_env.wbus[b].valid && u_env.eg_ready[{u_env.wbus[b].preg, u_env.wbus[b].eg}];
    end
  end

  // state one cycle back, and the cycles a retirable head has waited
  logic live_r;
  logic kill_r;
  tag_t commit_r;
  logic [NPHYS-1:0] alloc_r;
  logic [1:0] retire_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      kill_r <= 1'b0;
      commit_r <= '0;
      alloc_r <= '0;
      retire_wait_r <= '0;
    end else begin
      live_r <= 1'b1;
      kill_r <= u_env.cmt_kill;
      commit_r <= commit;
      alloc_r <= rename_write ? alloc_group : '0;
      retire_wait_r <= (retire_ready && !u_env.ret_valid) ?
          retire_wait_r + (retire_wait_r != '1 ? 2'd1 : 2'd0) : '0;
    end
  end

  logic alloc_unready;

  always_comb begin
    alloc_unready = 1'b0;
    for (int p = 0; p < NPHYS; p++) begin
      if (alloc_r[p] && u_env.eg_ready[p*EG_PER_REG+:EG_PER_REG] != '0) alloc_unready = 1'b1;
    end
  end

`ifdef FORMAL
  // the depth must reach these
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_retire : cover (u_env.ret_valid);
      c_release : cover (u_env.release_regs != '0);
      c_kill : cover (u_env.seq_kill.valid);
      c_quiet_pass : cover (u_env.u_seq.rd_advance && !u_env.rdone_r[reads_done_idx]);
    end
  end
`endif

  // immediate forms for the solver
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_window_count : assert (u_env.ren_ready == (tag_t'(tail - head) != tag_t'(WIN)));
      f_rename_tag : assert (!u_env.ren_valid || u_env.ren_tag == tail);
      f_commit_pointer : assert (u_env.cmt_tag == commit && u_env.cand_valid == (commit != tail));
      f_commit_in_order : assert (!u_env.cand_valid || u_env.cand_uop.tag == commit);
      f_retire_in_order :
      assert (!u_env.ret_valid || (u_env.in_window_r[head_idx] && u_env.committed_r[head_idx] &&
          u_env.rdone_r[head_idx] && u_env.done_r[head_idx] && head != commit));
      f_reads_done_inside : assert (tag_t'(reads_done - head) <= tag_t'(tail - head));
      f_reads_done_reported : assert (rd_passed_unreported == '0);
      f_release_at_pointer :
      assert (u_env.release_regs == '0 || (u_env.in_window_r[reads_done_idx] &&
          u_env.committed_r[reads_done_idx] && read_over[reads_done_idx]));
      f_dispatch_in_order : assert (disp_out_of_order == '0);
      f_write_once : assert (rewrite == '0);
      f_retire_bound : assert (retire_wait_r < 2'd2);
      if (live_r) begin
        f_kill_tag : assert (!u_env.seq_kill.valid || u_env.seq_kill.tag == commit_r);
        f_kill_follows : assert (u_env.seq_kill.valid == kill_r);
        f_alloc_unwritten : assert (!alloc_unready);
      end
    end
  end

`ifndef SYNTHESIS

  // concurrent forms for simulation, which the yosys front end does not read
  a_window_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_env.ren_ready == (tag_t'(tail - head) != tag_t'(WIN)));
  a_rename_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_env.ren_valid |-> u_env.ren_tag == tail);
  a_commit_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_env.cmt_tag == commit && u_env.cand_valid == (commit != tail));
  a_commit_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_env.cand_valid |-> u_env.cand_uop.tag == commit);
  a_retire_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_env.ret_valid |-> u_env.in_window_r[head_idx] && u_env.committed_r[head_idx] &&
      u_env.rdone_r[head_idx] && u_env.done_r[head_idx] && head != commit);
  a_reads_done_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_t'(reads_done - head) <= tag_t'(tail - head));
  a_reads_done_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_passed_unreported == '0);
  a_release_at_pointer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_env.release_regs != '0 |-> u_env.in_window_r[reads_done_idx] &&
      u_env.committed_r[reads_done_idx] && read_over[reads_done_idx]);
  a_dispatch_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) disp_out_of_order == '0);
  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rewrite == '0);
  a_retire_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_ready && !u_env.ret_valid |=> u_env.ret_valid || !retire_ready);
  a_kill_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_env.cmt_kill |=> u_env.seq_kill.valid && u_env.seq_kill.tag == $past(
      commit
  ));
  a_kill_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !u_env.cmt_kill |=> !u_env.seq_kill.valid);
  a_alloc_unwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rename_write |=> !alloc_unready);

`endif

endmodule
