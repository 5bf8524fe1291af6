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
    input  logic                             i_vxsat_clear,
    output logic                             o_sat_busy,
    output logic                             o_sat_pending,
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
  localparam int unsigned BANK = WIN / 2;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [WIN-1:0] wmask_t;

  // Registers of scp_seq_entry and scp_seq_window, kept here under their own names because the
  // proofs and the testbenches read them by hierarchical name.
  ruop_t [WIN-1:0] entry_r;
  wmask_t valid_r;
  wmask_t dispatched_r;
  wmask_t committed_r;
  wmask_t rdone_r;
  wmask_t quiet_r;
  // read only by the proofs
  /* verilator lint_off UNUSEDSIGNAL */
  wmask_t done_r;
  /* verilator lint_on UNUSEDSIGNAL */
  wmask_t st_valid_r;
  wmask_t st_trap_r;
  tag_t head_tag_r;
  tag_t cmt_tag_r;
  tag_t tail_tag_r;

  // in-order reads-done pointer: every entry older than it has made its last read
  tag_t rd_tag_r;
  tag_t rd_tag_nxt;

  // kill towards the units, one cycle after the trap response
  kill_t kill_r;

  idx_t cmt_idx;
  idx_t rd_idx;
  wmask_t read_over;
  logic rd_advance;
  logic trap_seen;
  wmask_t [NUNIT-1:0] disp_sel;

  function automatic logic [NPHYS-1:0] group_mask(logic [MAX_GRP-1:0][PREG_W-1:0] regs,
                                                  logic [3:0] count);
    logic [NPHYS-1:0] mask;
    mask = '0;
    for (int k = 0; k < MAX_GRP; k++) begin
      if (k < int'(count)) mask[regs[k]] = 1'b1;
    end
    return mask;
  endfunction

  // payload, in two banks of eight entries
  for (genvar bank = 0; bank < 2; bank++) begin : g_entry
    scp_seq_entry #(
        .ENTRIES(BANK)
    ) u_entry (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_write(i_ren_valid && tail_tag_r[IDX_W-1] == 1'(bank)),
        .i_index(tail_tag_r[IDX_W-2:0]),
        .i_uop  (i_ren_uop),
        .o_entry(entry_r[bank*BANK+:BANK])
    );
  end

  // window status and commit candidate
  scp_seq_window u_window (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ren_valid       (i_ren_valid),
      .i_ren_uop         (i_ren_uop),
      .o_ren_ready       (o_ren_ready),
      .o_ren_tag         (o_ren_tag),
      .i_disp_valid      (o_disp_valid),
      .i_disp_ready      (i_disp_ready),
      .i_disp_sel        (disp_sel),
      .i_rpt             (i_rpt),
      .i_cmt_fire        (i_cmt_fire),
      .i_cmt_kill        (i_cmt_kill),
      .i_kill            (kill_r),
      .i_rd_tag          (rd_tag_r),
      .i_entry           (entry_r),
      .o_valid           (valid_r),
      .o_dispatched      (dispatched_r),
      .o_committed       (committed_r),
      .o_rdone           (rdone_r),
      .o_quiet           (quiet_r),
      .o_done            (done_r),
      .o_st_valid        (st_valid_r),
      .o_st_trap         (st_trap_r),
      .o_head_tag        (head_tag_r),
      .o_cmt_tag         (cmt_tag_r),
      .o_tail_tag        (tail_tag_r),
      .o_unresp          (o_seq_unresp),
      .o_busy            (o_seq_busy),
      .o_trap_seen       (trap_seen),
      .o_cand_valid      (o_cand_valid),
      .o_cand_uop        (o_cand_uop),
      .o_cand_st_valid   (o_cand_st_valid),
      .o_cand_st_trap    (o_cand_st_trap),
      .o_cand_st_cause   (o_cand_st_cause),
      .o_cand_st_elem    (o_cand_st_elem),
      .o_cand_st_data    (o_cand_st_data),
      .o_cand_st_vl_valid(o_cand_st_vl_valid),
      .o_cand_st_vl      (o_cand_st_vl),
      .o_ret_valid       (o_ret_valid),
      .o_ret_vxsat       (o_ret_vxsat),
      .i_vxsat_clear     (i_vxsat_clear),
      .o_sat_busy        (o_sat_busy),
      .o_sat_pending     (o_sat_pending)
  );

  // dispatch, oldest first per unit
  // every unit has a dispatch module of its own, so a layout of the top can take each as a macro
  scp_seq_disp_alu u_disp_alu (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_entry     (entry_r),
      .i_valid     (valid_r),
      .i_dispatched(dispatched_r),
      .i_head_idx  (head_tag_r[IDX_W-1:0]),
      .i_trap_seen (trap_seen),
      .o_valid     (o_disp_valid[UNIT_ALU]),
      .o_uop       (o_disp_uop[UNIT_ALU]),
      .o_sel       (disp_sel[UNIT_ALU])
  );

  scp_seq_disp_mac u_disp_mac (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_entry     (entry_r),
      .i_valid     (valid_r),
      .i_dispatched(dispatched_r),
      .i_head_idx  (head_tag_r[IDX_W-1:0]),
      .i_trap_seen (trap_seen),
      .o_valid     (o_disp_valid[UNIT_MAC]),
      .o_uop       (o_disp_uop[UNIT_MAC]),
      .o_sel       (disp_sel[UNIT_MAC])
  );

  scp_seq_disp_rq u_disp_rq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_entry     (entry_r),
      .i_valid     (valid_r),
      .i_dispatched(dispatched_r),
      .i_head_idx  (head_tag_r[IDX_W-1:0]),
      .i_trap_seen (trap_seen),
      .o_valid     (o_disp_valid[UNIT_RQ]),
      .o_uop       (o_disp_uop[UNIT_RQ]),
      .o_sel       (disp_sel[UNIT_RQ])
  );

  scp_seq_disp_perm u_disp_perm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_entry     (entry_r),
      .i_valid     (valid_r),
      .i_dispatched(dispatched_r),
      .i_head_idx  (head_tag_r[IDX_W-1:0]),
      .i_trap_seen (trap_seen),
      .o_valid     (o_disp_valid[UNIT_PERM]),
      .o_uop       (o_disp_uop[UNIT_PERM]),
      .o_sel       (disp_sel[UNIT_PERM])
  );

  scp_seq_disp_mask u_disp_mask (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_entry     (entry_r),
      .i_valid     (valid_r),
      .i_dispatched(dispatched_r),
      .i_head_idx  (head_tag_r[IDX_W-1:0]),
      .i_trap_seen (trap_seen),
      .o_valid     (o_disp_valid[UNIT_MASK]),
      .o_uop       (o_disp_uop[UNIT_MASK]),
      .o_sel       (disp_sel[UNIT_MASK])
  );

  scp_seq_disp_lsu u_disp_lsu (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_entry     (entry_r),
      .i_valid     (valid_r),
      .i_dispatched(dispatched_r),
      .i_head_idx  (head_tag_r[IDX_W-1:0]),
      .i_trap_seen (trap_seen),
      .o_valid     (o_disp_valid[UNIT_LSU]),
      .o_uop       (o_disp_uop[UNIT_LSU]),
      .o_sel       (disp_sel[UNIT_LSU])
  );

  // scoreboard
  scp_seq_board u_board (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ren_valid  (i_ren_valid),
      .i_ren_uop    (i_ren_uop),
      .i_wbus       (i_wbus),
      .o_eg_ready   (o_eg_ready),
      .o_reg_written(o_reg_written)
  );

  assign o_cmt_tag = cmt_tag_r;
  assign o_kill = kill_r;
  assign cmt_idx = cmt_tag_r[IDX_W-1:0];
  assign rd_idx = rd_tag_r[IDX_W-1:0];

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
    rd_tag_nxt = rd_advance ? rd_tag_r + 1'b1 : rd_tag_r;
    // tags after T are given again, so a pointer past T moves back to T + 1
    if (i_cmt_kill) begin
      if (tag_older(cmt_tag_r + 1'b1, rd_tag_nxt)) rd_tag_nxt = cmt_tag_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_tag_r <= '0;
      kill_r   <= '0;
    end else begin
      rd_tag_r <= rd_tag_nxt;
      kill_r.valid <= i_cmt_kill;
      kill_r.tag <= cmt_tag_r;
    end
  end

`ifndef SYNTHESIS

  localparam int unsigned NEG = NPHYS * EG_PER_REG;

  tag_t occupancy;

  assign occupancy = tail_tag_r - head_tag_r;

  function automatic logic report_live(tag_t tag, logic kill, tag_t kill_tag, kill_t kill_late);
    return !(kill && tag_older(kill_tag, tag)) &&
        !(kill_late.valid && tag_older(kill_late.tag, tag));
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

  // tag of the last instruction each register was allocated to, and the ready bits at the end of
  // the cycle, for the check of done reports
  tag_t [NPHYS-1:0] owner_r;
  tag_t [NPHYS-1:0] owner_nxt;
  logic [  NEG-1:0] eg_ready_next;

  always_comb begin
    owner_nxt = owner_r;
    eg_ready_next = o_eg_ready;
    for (int b = 0; b < NBANK; b++) begin
      if (i_wbus[b].valid) eg_ready_next[{i_wbus[b].preg, i_wbus[b].eg}] = 1'b1;
    end
    if (i_ren_valid && i_ren_uop.u.wr_vd) begin
      for (int k = 0; k < MAX_GRP; k++) begin
        if (k < int'(i_ren_uop.u.nreg_vd)) begin
          owner_nxt[i_ren_uop.pvd[k]] = i_ren_uop.tag;
          eg_ready_next[{i_ren_uop.pvd[k], EG_W'(0)}+:EG_PER_REG] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) owner_r <= '0;
    else owner_r <= owner_nxt;
  end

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

  for (genvar u = 0; u < NUNIT; u++) begin : g_assert_unit
    logic sel_young;
    logic done_taken;
    logic group_written;
    idx_t done_idx;

    assign done_idx = i_rpt[u].done_tag[IDX_W-1:0];
    assign sel_young = tag_older(cmt_tag_r, o_disp_uop[u].tag);
    assign done_taken = report_live(i_rpt[u].done_tag, i_cmt_kill, cmt_tag_r, kill_r);
    assign group_written = group_ready(entry_r[done_idx], eg_ready_next, owner_nxt);

    // never dispatch a killed entry
    a_disp_not_killed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_disp_valid[u] && i_cmt_kill |-> !sel_young);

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

  // every eg is written by the instruction it is allocated to
  for (genvar b = 0; b < NBANK; b++) begin : g_assert_bank
    logic owner;
    assign owner = write_owned(i_wbus[b].tag, i_wbus[b].preg, valid_r, entry_r);

    // a killed write can still land in the trap-response cycle, never after its register is reused
    a_write_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wbus[b].valid |-> owner);
  end

`endif

endmodule
