module scp_alu
  import scp_pkg::*;
  import scp_alu_pkg::*;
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

  // slots
  logic       [ALU_SLOTS-1:0]                                         slot_valid;
  alu_slot_t  [ALU_SLOTS-1:0]                                         slot_info;
  logic       [ALU_SLOTS-1:0]                                         slot_full;
  logic       [ALU_SLOTS-1:0]                                         slot_ready;
  logic       [ALU_SLOTS-1:0]                                         slot_chained;
  logic       [ALU_SLOTS-1:0]                                         slot_own;
  alu_step_t  [ALU_SLOTS-1:0]                                         slot_step;
  eg_data_t   [ALU_SLOTS-1:0][       NRP-1:0]                         slot_data;
  eg_data_t   [ALU_SLOTS-1:0]                                         slot_held_vs1;
  eg_data_t   [ALU_SLOTS-1:0]                                         slot_held_vs2;
  logic       [ALU_SLOTS-1:0]                                         slot_reads_done;
  logic       [ALU_SLOTS-1:0]                                         slot_load;
  logic       [ALU_SLOTS-1:0]                                         slot_kill;
  logic       [ALU_SLOTS-1:0]                                         slot_free;
  logic       [ALU_SLOTS-1:0]                                         slot_pop;
  logic       [ALU_SLOTS-1:0][       NRP-1:0]                         slot_grant;
  logic       [ALU_SLOTS-1:0][       NRP-1:0]                         slot_held;
  logic       [ALU_SLOTS-1:0][ ALU_SLOTS-1:0]                         slot_older;
  logic       [ALU_SLOTS-1:0]                                         slot_move;
  logic       [ALU_SLOTS-1:0]                                         slot_first;
  logic       [ALU_SLOTS-1:0][ ALU_SLOTS-1:0]                         urgent_ahead;
  logic       [ALU_SLOTS-1:0]                                         slot_div_body;

  // read requests
  vrf_rreq_t  [      NRP-1:0]                                         rreq_r;
  vrf_rreq_t  [      NRP-1:0]                                         rreq_nxt;
  logic       [      NRP-1:0][    SLOT_W-1:0]                         rreq_slot_r;
  logic       [      NRP-1:0][    SLOT_W-1:0]                         rreq_slot_nxt;
  logic       [      NRP-1:0]                                         rreq_entry_r;
  logic       [      NRP-1:0]                                         rreq_entry_nxt;

  // next read requests for each outcome of the grant and the pop
  logic       [ALU_SLOTS-1:0][           1:0][          1:0][NRP-1:0] slot_req_valid;
  logic       [ALU_SLOTS-1:0][           1:0][          1:0][NRP-1:0] slot_req_entry;
  logic       [ALU_SLOTS-1:0][           1:0][          1:0][NRP-1:0] slot_req_chained;
  vrf_rreq_t  [ALU_SLOTS-1:0][           1:0][          1:0][NRP-1:0] slot_req;
  logic       [          1:0][       NRP-1:0][ALU_SLOTS-1:0]          offer_valid;
  logic       [          1:0][       NRP-1:0][ALU_SLOTS-1:0]          offer_chained;
  logic       [          1:0][       NRP-1:0][ALU_SLOTS-1:0]          offer_entry;
  vrf_rreq_t  [          1:0][       NRP-1:0][ALU_SLOTS-1:0]          offer;
  logic       [          1:0][       NRP-1:0][ALU_SLOTS-1:0]          offer_win;
  vrf_rreq_t  [          1:0][       NRP-1:0]                         rreq_pick;
  logic       [          1:0][       NRP-1:0][   SLOT_W-1:0]          rreq_slot_pick;
  logic       [          1:0][       NRP-1:0]                         rreq_entry_pick;

  // issue select
  logic       [ALU_SLOTS-1:0]                                         issuable;
  logic       [ALU_SLOTS-1:0]                                         urgent;
  logic       [ALU_SLOTS-1:0]                                         chosen;
  logic       [ALU_SLOTS-1:0]                                         live;
  logic       [   SLOT_W-1:0]                                         issue_slot;
  logic                                                               slot_issue;
  logic                                                               exec_free;
  // the select stage and the execute register take a few fields of the slot and step, and the
  // v0 operand holds only its mask window
  /* verilator lint_off UNUSEDSIGNAL */
  alu_slot_t                                                          issue_info;
  alu_step_t                                                          issue_step;
  eg_data_t   [      NRP-1:0]                                         issue_data;
  /* verilator lint_on UNUSEDSIGNAL */
  eg_data_t                                                           issue_src1;
  eg_data_t                                                           issue_src2;
  eg_data_t                                                           issue_a;
  eg_data_t                                                           issue_b;
  sew_e                                                               issue_width;
  logic       [   DLEN_B-1:0]                                         issue_v0_bits;
  logic       [    NLANE-1:0][LANE_ELEMS-1:0]                         issue_lane_v0;

  // execute stage
  logic                                                               exec_valid;
  alu_write_t                                                         exec_write;
  logic       [ALU_SLOTS-1:0]                                         vxsat;

  // vmv.x.s results
  logic       [ALU_SLOTS-1:0]                                         move_sent_r;
  logic       [ALU_SLOTS-1:0]                                         move_sent_nxt;
  logic       [ALU_SLOTS-1:0]                                         move_waiting;
  logic       [ALU_SLOTS-1:0]                                         move_pick;
  logic       [   SLOT_W-1:0]                                         move_slot;
  logic       [     XLEN-1:0]                                         move_element;
  logic       [     XLEN-1:0]                                         move_result;

  // divider
  logic       [ALU_SLOTS-1:0]                                         div_wanted;
  logic       [ALU_SLOTS-1:0]                                         div_pick;
  logic       [   SLOT_W-1:0]                                         div_pick_slot;
  logic                                                               div_start;
  logic                                                               div_take;
  logic                                                               div_busy;
  logic                                                               div_done;
  logic                                                               div_flush;
  eg_data_t                                                           div_divisor;
  eg_data_t                                                           div_result;
  logic       [   SLOT_W-1:0]                                         div_slot_r;

  // write buffer
  logic                                                               wb_push;
  vrf_wr_t                                                            wreq_own;
  logic                                                               wb_pop;
  // reports take the tag, slot and last flag of the head
  /* verilator lint_off UNUSEDSIGNAL */
  alu_write_t                                                         wb_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                               wb_head_killed;
  logic                                                               wb_second;
  logic                                                               wb_full;

  // reports
  logic       [ALU_SLOTS-1:0]                                         rdone_sent_r;
  logic       [ALU_SLOTS-1:0]                                         rdone_sent_nxt;
  logic       [ALU_SLOTS-1:0]                                         rdone_pending;
  unit_rpt_t                                                          rpt_nxt;
  unit_rpt_t                                                          rpt_r;

  function automatic logic killed(tag_t tag);
    return i_kill.valid && tag_older(i_kill.tag, tag);
  endfunction

  function automatic logic [ALU_SLOTS-1:0] oldest(logic [ALU_SLOTS-1:0] wanted,
                                                  logic [ALU_SLOTS-1:0][ALU_SLOTS-1:0] older);
    logic [ALU_SLOTS-1:0] pick;
    pick = wanted;
    for (int s = 0; s < ALU_SLOTS; s++) begin
      for (int t = 0; t < ALU_SLOTS; t++) begin
        if (t != s && wanted[t] && older[t][s]) pick[s] = 1'b0;
      end
    end
    return pick;
  endfunction

  function automatic logic [SLOT_W-1:0] slot_index(logic [ALU_SLOTS-1:0] pick);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (pick[s]) index = SLOT_W'(s);
    end
    return index;
  endfunction

  // widen part of an eg by 2 (shift 1) or 4 (shift 2) from element width sew
  function automatic eg_data_t extend(eg_data_t data, logic [1:0] part, sew_e sew,
                                      logic [1:0] shift, logic sign);
    eg_data_t out;
    out = '0;
    if (shift == 2'd2) begin
      for (int j = 0; j < 8; j++) begin
        logic [7:0] narrow;
        narrow = data[8*(8*part+j)+:8];
        out[32*j+:32] = {{24{sign & narrow[7]}}, narrow};
      end
    end else if (sew == SEW8) begin
      for (int j = 0; j < 16; j++) begin
        logic [7:0] narrow;
        narrow = data[8*(16*part[0]+j)+:8];
        out[16*j+:16] = {{8{sign & narrow[7]}}, narrow};
      end
    end else begin
      for (int j = 0; j < 8; j++) begin
        logic [15:0] narrow;
        narrow = data[16*(8*part[0]+j)+:16];
        out[32*j+:32] = {{16{sign & narrow[15]}}, narrow};
      end
    end
    return out;
  endfunction

  // slots
  always_comb begin
    slot_load = '0;
    for (int s = ALU_SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid[s]) slot_load = ALU_SLOTS'(1) << s;
    end
    if (!i_disp_valid) slot_load = '0;
    for (int s = 0; s < ALU_SLOTS; s++) begin
      slot_kill[s] = slot_valid[s] && killed(slot_info[s].tag);
      slot_div_body[s] = is_div(slot_info[s].op) && slot_step[s].body;
      for (int t = 0; t < ALU_SLOTS; t++) begin
        slot_older[s][t] = tag_older(slot_info[s].tag, slot_info[t].tag);
      end
      for (int p = 0; p < NRP; p++) begin
        slot_held[s][p]  = rreq_r[p].valid && rreq_slot_r[p] == SLOT_W'(s);
        slot_grant[s][p] = rreq_r[p].valid && i_rgnt[p] && rreq_slot_r[p] == SLOT_W'(s);
      end
    end
  end

  assign o_disp_ready = !(&slot_valid);

  for (genvar s = 0; s < ALU_SLOTS; s++) begin : g_slot
    scp_alu_slot u_slot (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_load        (slot_load[s]),
        .i_uop         (i_disp_uop),
        .i_kill        (slot_kill[s]),
        .i_free        (slot_free[s]),
        .i_pop         (slot_pop[s]),
        .i_wbus        (i_wbus),
        .i_own         (wreq_own),
        .i_own_grant   (i_wgnt),
        .i_eg_ready    (i_eg_ready),
        .i_grant       (slot_grant[s]),
        .i_held        (slot_held[s]),
        .i_grant_entry (rreq_entry_r),
        .i_rdata       (i_rdata),
        .o_valid       (slot_valid[s]),
        .o_info        (slot_info[s]),
        .o_head_full   (slot_full[s]),
        .o_head_ready  (slot_ready[s]),
        .o_head_chained(slot_chained[s]),
        .o_head_own    (slot_own[s]),
        .o_head_step   (slot_step[s]),
        .o_head_data   (slot_data[s]),
        .o_held_vs1    (slot_held_vs1[s]),
        .o_held_vs2    (slot_held_vs2[s]),
        .o_reads_done  (slot_reads_done[s]),
        .o_req_valid   (slot_req_valid[s]),
        .o_req_entry   (slot_req_entry[s]),
        .o_req_chained (slot_req_chained[s]),
        .o_req         (slot_req[s])
    );
  end

  // read request per port, oldest first, except that a chained entry goes ahead. it must hold its
  // other operands when the capture comes, or it loses its issue cycle. vmv.x.s goes ahead as well
  // because every younger response waits for its result. each slot offers its requests for a pop of
  // its head and for none, and the pop from issue select, which settles before the captures off the
  // write bus, picks one in front of the arbitration. the requests are arbitrated for the port's
  // registered request granted and not, and the grant picks one of the outcomes at the end.
  always_comb begin
    for (int g = 0; g < 2; g++) begin
      for (int p = 0; p < NRP; p++) begin
        for (int s = 0; s < ALU_SLOTS; s++) begin
          offer_valid[g][p][s] = slot_req_valid[s][g][slot_pop[s]][p];
          offer_chained[g][p][s] = slot_req_chained[s][g][slot_pop[s]][p];
          offer_entry[g][p][s] = slot_req_entry[s][g][slot_pop[s]][p];
          offer[g][p][s] = slot_req[s][g][slot_pop[s]][p];
        end
      end
    end
  end

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      for (int p = 0; p < NRP; p++) begin
        for (int s = 0; s < ALU_SLOTS; s++) begin
          logic beaten;
          beaten = 1'b0;
          for (int t = 0; t < ALU_SLOTS; t++) begin
            logic chained_first;
            logic same_rank;
            logic ahead;
            chained_first = offer_chained[g][p][t] && !offer_chained[g][p][s];
            same_rank = offer_chained[g][p][t] == offer_chained[g][p][s];
            ahead = chained_first || same_rank && slot_older[t][s];
            if (t != s && offer_valid[g][p][t] && ahead) beaten = 1'b1;
          end
          offer_win[g][p][s] = offer_valid[g][p][s] && !beaten;
        end

        // the winner is one-hot, so its request is or-ed in rather than chained through a
        // priority multiplexer
        rreq_pick[g][p] = '0;
        rreq_slot_pick[g][p] = '0;
        rreq_entry_pick[g][p] = 1'b0;
        for (int s = 0; s < ALU_SLOTS; s++) begin
          rreq_pick[g][p] = rreq_pick[g][p] |
              (offer[g][p][s] & {$bits(vrf_rreq_t) {offer_win[g][p][s]}});
          rreq_slot_pick[g][p] = rreq_slot_pick[g][p] | (SLOT_W'(s) & {SLOT_W{offer_win[g][p][s]}});
          rreq_entry_pick[g][p] = rreq_entry_pick[g][p] |
              (offer_entry[g][p][s] && offer_win[g][p][s]);
        end
      end
    end
    for (int p = 0; p < NRP; p++) begin
      rreq_nxt[p] = rreq_pick[i_rgnt[p]][p];
      rreq_slot_nxt[p] = rreq_slot_pick[i_rgnt[p]][p];
      rreq_entry_nxt[p] = rreq_entry_pick[i_rgnt[p]][p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rreq_r <= '0;
      rreq_slot_r <= '0;
      rreq_entry_r <= '0;
    end else begin
      rreq_r <= rreq_nxt;
      rreq_slot_r <= rreq_slot_nxt;
      rreq_entry_r <= rreq_entry_nxt;
    end
  end

  assign o_rreq = rreq_r;

  // issue select works on registered state only. a chained head at its first eg goes first, then a
  // chained head past its first eg, then the oldest. a chained head keeps its rank after its capture,
  // because the pipe may be held or another operand may still be on its way. the kill and the grant of
  // the own write request come late, so they only decide whether the chosen step goes on. vmv.x.s
  // reports its result straight from its slot and issues afterwards in age order, only to go through
  // the write buffer for its done.
  assign exec_free = !(exec_valid && wb_second);

  // the ranks are folded into orders built from slot fields only, to keep them off the path from
  // issuable to the pop
  always_comb begin
    for (int s = 0; s < ALU_SLOTS; s++) begin
      slot_move[s] = slot_info[s].kind == KIND_MVXS;
      slot_first[s] = slot_step[s].step == '0 ||
          slot_info[s].kind == KIND_NARROW && slot_step[s].step == step_idx_t'(1);
    end
    for (int s = 0; s < ALU_SLOTS; s++) begin
      for (int t = 0; t < ALU_SLOTS; t++) begin
        urgent_ahead[t][s] = slot_first[t] && !slot_first[s] ||
            slot_first[t] == slot_first[s] && slot_older[t][s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < ALU_SLOTS; s++) begin
      issuable[s] = slot_ready[s] && exec_free;
      live[s] = !slot_kill[s] && (!slot_own[s] || i_wgnt);
      if (slot_div_body[s]) issuable[s] = issuable[s] && div_done && div_slot_r == SLOT_W'(s);
      if (slot_move[s]) issuable[s] = issuable[s] && move_sent_r[s];
      urgent[s] = issuable[s] && slot_chained[s] && !slot_move[s];
    end
    for (int s = 0; s < ALU_SLOTS; s++) begin
      chosen[s] = issuable[s];
      for (int t = 0; t < ALU_SLOTS; t++) begin
        if (t != s && (|urgent ? urgent[t] && urgent_ahead[t][s] : issuable[t] && slot_older[t][s]))
          chosen[s] = 1'b0;
      end
      if (|urgent && !urgent[s]) chosen[s] = 1'b0;
    end
    issue_slot = '0;
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (chosen[s]) issue_slot = SLOT_W'(s);
    end
  end

  assign slot_pop   = chosen & live;
  assign slot_issue = |slot_pop;
  assign div_take   = |(slot_pop & slot_div_body);

  // operands of the chosen step
  always_comb begin
    issue_info = slot_info[issue_slot];
    issue_step = slot_step[issue_slot];
    issue_data = slot_data[issue_slot];
    issue_src1 = issue_info.src1_scalar ? replicate(issue_info.scalar, issue_info.sew) :
        issue_data[SRC_VS1];
    issue_src2 = |(chosen & slot_div_body) ? div_result : issue_data[SRC_VS2];
    issue_a = issue_src2;
    issue_b = issue_src1;
    issue_width = issue_info.sew;
    case (issue_info.kind)
      KIND_WIDE: begin
        issue_width = sew_e'(issue_info.sew + 1'b1);
        if (!issue_info.wide_vs2)
          issue_a = extend(
            issue_src2, {1'b0, issue_step.half}, issue_info.sew, 2'd1, issue_info.op_signed
          );
        issue_b =
            extend(issue_src1, {1'b0, issue_step.half}, issue_info.sew, 2'd1, issue_info.op_signed);
      end
      KIND_NARROW: begin
        issue_width = sew_e'(issue_info.sew + 1'b1);
        issue_b = extend(issue_src1, {1'b0, issue_step.half}, issue_info.sew, 2'd1, 1'b0);
      end
      KIND_EXT: begin
        issue_a = extend(
          issue_src2,
          issue_step.part,
          sew_e'(issue_info.sew - issue_info.ext_shift),
          issue_info.ext_shift,
          issue_info.op_signed
        );
      end
      default: ;
    endcase
  end

  // mask bits of the eg, out of the window
  always_comb begin
    case (issue_info.sew)
      SEW8: issue_v0_bits = issue_data[SRC_V0][V0_WINDOW-1:0];
      SEW16: issue_v0_bits = DLEN_B'(issue_data[SRC_V0][16*issue_step.v0_offset[4]+:16]);
      default: issue_v0_bits = DLEN_B'(issue_data[SRC_V0][8*issue_step.v0_offset[4:3]+:8]);
    endcase
    for (int l = 0; l < NLANE; l++) begin
      case (issue_info.sew)
        SEW8: issue_lane_v0[l] = issue_v0_bits[8*l+:8];
        SEW16: issue_lane_v0[l] = LANE_ELEMS'(issue_v0_bits[4*l+:4]);
        default: issue_lane_v0[l] = LANE_ELEMS'(issue_v0_bits[2*l+:2]);
      endcase
    end
  end

  // execute stage
  scp_alu_pipe u_pipe (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (|chosen),
      .i_issue    (slot_issue),
      .i_slot     (issue_slot),
      .i_chained  (slot_chained[issue_slot]),
      .i_step     (issue_step),
      .i_ctrl     (lane_ctrl(issue_info.op, issue_width, issue_info.vxrm, issue_info.vm)),
      .i_a        (issue_a),
      .i_b        (issue_b),
      .i_old      (issue_data[SRC_OLD]),
      .i_v0       (issue_data[SRC_V0][V0_WINDOW-1:0]),
      .i_lane_v0  (issue_lane_v0),
      .i_slot_info(slot_info),
      .i_slot_load(slot_load),
      .i_kill     (i_kill),
      .i_wb_full  (wb_full),
      .o_valid    (exec_valid),
      .o_push     (wb_push),
      .o_write    (exec_write),
      .o_vxsat    (vxsat)
  );

  // divider beside the pipe. a divide step stays at the head of its slot until its result is taken,
  // so its old value and mask are held in the operand queue meanwhile.
  always_comb begin
    for (int s = 0; s < ALU_SLOTS; s++) begin
      div_wanted[s] = slot_full[s] && slot_div_body[s];
    end
    div_pick = oldest(div_wanted, slot_older);
    div_pick_slot = slot_index(div_pick);
  end

  // the kill only holds back the start, to keep it off the operand select. a killed pick has no
  // older divide waiting, since every younger slot is killed with it.
  assign div_start = !div_busy && |(div_pick & ~slot_kill);
  assign div_flush = div_busy && killed(slot_info[div_slot_r].tag);
  assign div_divisor = slot_info[div_pick_slot].src1_scalar ? replicate(
      slot_info[div_pick_slot].scalar, slot_info[div_pick_slot].sew
  ) : slot_held_vs1[div_pick_slot];

  scp_alu_div u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (div_start),
      .i_op      (slot_info[div_pick_slot].op),
      .i_sew     (slot_info[div_pick_slot].sew),
      .i_dividend(slot_held_vs2[div_pick_slot]),
      .i_divisor (div_divisor),
      .i_flush   (div_flush),
      .i_take    (div_take),
      .o_busy    (div_busy),
      .o_done    (div_done),
      .o_result  (div_result)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_slot_r <= '0;
    end else if (div_start) begin
      div_slot_r <= div_pick_slot;
    end
  end

  // write buffer
  scp_alu_wbuf u_wbuf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (wb_push),
      .i_write      (exec_write),
      .i_rdone_sent (rdone_sent_r),
      .i_rdone_next (rdone_sent_nxt),
      .i_wgnt       (i_wgnt),
      .i_kill       (i_kill),
      .o_wreq       (o_wreq),
      .o_own        (wreq_own),
      .o_pop        (wb_pop),
      .o_head       (wb_head),
      .o_head_killed(wb_head_killed),
      .o_second     (wb_second),
      .o_full       (wb_full)
  );

  // vmv.x.s results, oldest first, from the registered head source once it is held, so that no other
  // step can hold them back. the kill only withholds the report, to keep it off the data select. a
  // killed pick has no older move waiting, since every younger slot is killed with it.
  always_comb begin
    for (int s = 0; s < ALU_SLOTS; s++) begin
      move_waiting[s] = slot_move[s] && slot_full[s] && !move_sent_r[s];
    end
    move_pick = oldest(move_waiting, slot_older);
    move_slot = slot_index(move_pick);
    move_element = slot_held_vs2[move_slot][XLEN-1:0];
    case (slot_info[move_slot].sew)
      SEW8: move_result = {{24{move_element[7]}}, move_element[7:0]};
      SEW16: move_result = {{16{move_element[15]}}, move_element[15:0]};
      default: move_result = move_element;
    endcase
    move_sent_nxt = (move_sent_r | move_pick) & ~slot_load;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_sent_r <= '0;
    end else begin
      move_sent_r <= move_sent_nxt;
    end
  end

  // rdone goes out as soon as a slot can make no further read, one slot per cycle
  always_comb begin
    rdone_pending = slot_reads_done & ~rdone_sent_r & ~slot_kill;
    rdone_sent_nxt = rdone_sent_r & ~slot_load;
    slot_free = '0;
    rpt_nxt = '0;
    for (int s = ALU_SLOTS - 1; s >= 0; s--) begin
      if (rdone_pending[s]) begin
        rpt_nxt.rdone_valid = 1'b1;
        rpt_nxt.rdone_tag   = slot_info[s].tag;
      end
    end
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (rdone_pending[s] && rpt_nxt.rdone_tag == slot_info[s].tag) rdone_sent_nxt[s] = 1'b1;
    end
    if (wb_pop && wb_head.last && !wb_head_killed) begin
      rpt_nxt.done_valid = 1'b1;
      rpt_nxt.done_tag = wb_head.tag;
      rpt_nxt.done_vxsat = vxsat[wb_head.slot];
      slot_free[wb_head.slot] = 1'b1;
    end
    if (|(move_pick & ~slot_kill)) begin
      rpt_nxt.st_valid = 1'b1;
      rpt_nxt.st_tag   = slot_info[move_slot].tag;
      rpt_nxt.st_data  = move_result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdone_sent_r <= '0;
      rpt_r <= '0;
    end else begin
      rdone_sent_r <= rdone_sent_nxt;
      rpt_r <= rpt_nxt;
    end
  end

  assign o_rpt = rpt_r;

`ifndef SYNTHESIS
  a_disp_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_valid && o_disp_ready |->
      alu_op_e'(i_disp_uop.u.op) inside {[ALU_ADD:ALU_MVXS]});
  for (genvar p = 0; p < NRP; p++) begin : g_read_return
    a_read_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rreq_r[p].valid && i_rgnt[p] |=>
        i_rvalid[p]);
  end
  // only the slot that holds a port's registered request sees that port's grant
  for (genvar s = 0; s < ALU_SLOTS; s++) begin : g_grant_outcome
    for (genvar p = 0; p < NRP; p++) begin : g_port
      a_grant_outcome :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_held[s][p] |->
          slot_req[s][0][0][p] == slot_req[s][1][0][p] &&
          slot_req[s][0][1][p] == slot_req[s][1][1][p] &&
          slot_req_entry[s][0][0][p] == slot_req_entry[s][1][0][p] &&
          slot_req_entry[s][0][1][p] == slot_req_entry[s][1][1][p] &&
          slot_req_chained[s][0][0][p] == slot_req_chained[s][1][0][p] &&
          slot_req_chained[s][0][1][p] == slot_req_chained[s][1][1][p]);
    end
  end
  for (genvar g = 0; g < 2; g++) begin : g_win_check
    for (genvar p = 0; p < NRP; p++) begin : g_port
      a_one_winner :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(offer_win[g][p]));
    end
  end
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(chosen));
  a_move_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |(move_waiting & ~slot_kill) |->
      rpt_nxt.st_valid);
  a_move_issue_after_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |(chosen & slot_move) |->
      |(chosen & move_sent_r));
  a_chained_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |(issuable & slot_chained & slot_first & ~slot_move) |->
      |(chosen & slot_chained & slot_first));
  a_issue_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_issue |-> !slot_kill[issue_slot]);
  a_exec_slot_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exec_valid |->
      slot_valid[exec_write.slot]);
  a_rdone_before_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_free[wb_head.slot] |->
      rdone_sent_r[wb_head.slot]);
  a_div_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_take |-> div_done && !div_flush);
`endif

endmodule
