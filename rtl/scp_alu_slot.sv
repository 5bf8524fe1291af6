module scp_alu_slot
  import scp_pkg::*;
  import scp_alu_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_load,
    input  ruop_t                                          i_uop,
    input  logic                                           i_kill,
    input  logic                                           i_free,
    input  logic                                           i_pop,
    input  vrf_wr_t   [           NBANK-1:0]               i_wbus,
    // the own write request needs no tag, since a killed request is never granted
    /* verilator lint_off UNUSEDSIGNAL */
    input  vrf_wr_t                                        i_own,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           i_own_grant,
    input  logic      [NPHYS*EG_PER_REG-1:0]               i_eg_ready,
    input  logic      [             NRP-1:0]               i_grant,
    input  logic      [             NRP-1:0]               i_held,
    input  logic      [             NRP-1:0]               i_grant_entry,
    input  eg_data_t  [             NRP-1:0]               i_rdata,
    output logic                                           o_valid,
    output alu_slot_t                                      o_info,
    output logic                                           o_head_full,
    output logic                                           o_head_ready,
    output logic                                           o_head_chained,
    output logic                                           o_head_own,
    output alu_step_t                                      o_head_step,
    output eg_data_t  [             NRP-1:0]               o_head_data,
    output eg_data_t                                       o_held_vs1,
    output eg_data_t                                       o_held_vs2,
    output logic                                           o_reads_done,
    output logic      [                 1:0][1:0][NRP-1:0] o_req_valid,
    output logic      [                 1:0][1:0][NRP-1:0] o_req_entry,
    output logic      [                 1:0][1:0][NRP-1:0] o_req_chained,
    output vrf_rreq_t [                 1:0][1:0][NRP-1:0] o_req
);

  localparam operand_state_e [QUEUE_DEPTH-1:0][NRP-1:0] ALL_FULL =
      {(QUEUE_DEPTH * NRP) {OPERAND_FULL}};

  logic valid_r;
  alu_slot_t info_r;
  step_idx_t fetch_r, fetch_nxt;
  logic head_r, head_nxt;
  logic [1:0] count_r, count_nxt;

  alu_step_t [QUEUE_DEPTH-1:0] step_r, step_nxt;
  operand_state_e [QUEUE_DEPTH-1:0][NRP-1:0] state_r, state_nxt;
  preg_t [QUEUE_DEPTH-1:0][NRP-1:0] preg_r, preg_nxt;
  logic [QUEUE_DEPTH-1:0][NRP-1:0][EG_W-1:0] eg_r, eg_nxt;
  eg_data_t [QUEUE_DEPTH-1:0][NRP-1:0] data_r, data_nxt;
  eg_data_t [QUEUE_DEPTH-1:0][NRP-1:0] entry_data;
  logic [QUEUE_DEPTH-1:0] chained_r, chained_nxt;

  alu_step_t fetch_step;
  logic push;
  logic push_entry;
  logic push_chained;
  logic source_open;
  preg_t [NRP-1:0] fetch_preg;
  logic [NRP-1:0][EG_W-1:0] fetch_eg;
  operand_state_e [QUEUE_DEPTH-1:0][NRP-1:0] state_base;
  operand_state_e [1:0][QUEUE_DEPTH-1:0][NRP-1:0] grant_state;
  operand_state_e [NRP-1:0] push_state;
  logic [QUEUE_DEPTH-1:0][NRP-1:0] hit;
  logic [NRP-1:0] push_hit;

  // own write request
  logic [NRP-1:0] own_hit;

  // capture path, one per port
  logic [QUEUE_DEPTH-1:0][NRP-1:0] take;
  logic [NRP-1:0] push_take;
  logic [NRP-1:0] port_waiting;
  preg_t [NRP-1:0] capture_preg;
  logic [NRP-1:0][EG_W-1:0] capture_eg;
  logic [NRP-1:0][2:0] capture_window;
  eg_data_t [NRP-1:0] capture_data;

  operand_state_e [1:0][1:0][QUEUE_DEPTH-1:0][NRP-1:0] scenario_state;
  preg_t [1:0][QUEUE_DEPTH-1:0][NRP-1:0] scenario_preg;
  logic [1:0][QUEUE_DEPTH-1:0][NRP-1:0][EG_W-1:0] scenario_eg;
  logic [1:0][QUEUE_DEPTH-1:0] scenario_chained;
  logic [1:0] scenario_push;
  logic [1:0] scenario_head;
  logic [1:0][1:0] scenario_count;

  // the v0 operand keeps only the 32 mask bits around the step's first element
  function automatic eg_data_t operand(eg_data_t data, int port, logic [2:0] window);
    if (port == SRC_V0) return eg_data_t'(data[V0_WINDOW*window+:V0_WINDOW]);
    return data;
  endfunction

  // the eg is being written this cycle
  function automatic logic on_bus(preg_t preg, logic [EG_W-1:0] eg);
    logic [1:0] bank;
    bank = vrf_bank(preg, eg);
    return i_wbus[bank].valid && i_wbus[bank].preg == preg && i_wbus[bank].eg == eg;
  endfunction

  // the eg is at the head of this unit's own write buffer
  function automatic logic on_own(preg_t preg, logic [EG_W-1:0] eg);
    return i_own.valid && i_own.preg == preg && i_own.eg == eg;
  endfunction

  // registers behind each operand of the step being fetched
  always_comb begin
    fetch_step = plan(info_r, fetch_r);
    fetch_preg[SRC_VS1] = info_r.pvs1[fetch_step.index[SRC_VS1][GEG_W-1:EG_W]];
    fetch_preg[SRC_VS2] = info_r.pvs2[fetch_step.index[SRC_VS2][GEG_W-1:EG_W]];
    fetch_preg[SRC_OLD] = info_r.pvd_old[fetch_step.index[SRC_OLD][GEG_W-1:EG_W]];
    fetch_preg[SRC_V0] = info_r.pv0;
    for (int p = 0; p < NRP; p++) begin
      fetch_eg[p] = fetch_step.index[p][EG_W-1:0];
    end
  end

  assign push = valid_r && !i_kill && (fetch_r != info_r.step_count) && (count_r != 2'd2 || i_pop);
  assign push_entry = head_r ^ count_r[0];

  // a source group whose last eg is not yet written still has its producer running
  assign source_open = valid_r && (
      info_r.rd_vs1 && !info_r.src1_scalar && !i_eg_ready[{info_r.vs1_last, 2'd3}] ||
      info_r.rd_vs2 && !i_eg_ready[{info_r.vs2_last, 2'd3}]);

  // capture select. each port captures for one entry per cycle, the head entry before the other
  // and both before a push, and the bank is chosen from registered state alone to keep the compare
  // off the data path. the old destination is never captured. an operand that is written without
  // being captured is read from its bank instead, which costs two cycles.
  always_comb begin
    for (int p = 0; p < NRP; p++) begin
      port_waiting[p] = 1'b0;
      capture_preg[p] = fetch_preg[p];
      capture_eg[p] = fetch_eg[p];
      capture_window[p] = fetch_step.v0_offset[7:5];
      for (int e = QUEUE_DEPTH - 1; e >= 0; e--) begin
        logic entry;
        entry = head_r ^ 1'(e);
        if (state_r[entry][p] == OPERAND_WAIT) begin
          port_waiting[p] = 1'b1;
          capture_preg[p] = preg_r[entry][p];
          capture_eg[p] = eg_r[entry][p];
          capture_window[p] = step_r[entry].v0_offset[7:5];
        end
      end
      capture_data[p] =
          operand(i_wbus[vrf_bank(capture_preg[p], capture_eg[p])].data, p, capture_window[p]);
    end
  end

  always_comb begin
    for (int p = 0; p < NRP; p++) begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        hit[e][p] = state_r[e][p] == OPERAND_WAIT && on_bus(preg_r[e][p], eg_r[e][p]);
        take[e][p] = hit[e][p] && p != SRC_OLD &&
            (1'(e) == head_r || state_r[head_r][p] != OPERAND_WAIT);
      end
      push_hit[p]  = on_bus(fetch_preg[p], fetch_eg[p]);
      push_take[p] = push_hit[p] && p != SRC_OLD && !port_waiting[p];
    end
  end

  // state of each entry at the end of the cycle, before a push, for the port's registered request
  // not granted and granted. the grant comes late, so the next requests are worked out for both.
  always_comb begin
    for (int g = 0; g < 2; g++) begin
      for (int e = 0; e < QUEUE_DEPTH; e++) begin
        for (int p = 0; p < NRP; p++) begin
          case (state_r[e][p])
            OPERAND_WAIT: begin
              grant_state[g][e][p] = take[e][p] ? OPERAND_FULL :
                  hit[e][p] ? OPERAND_REQ : OPERAND_WAIT;
            end
            OPERAND_REQ: begin
              grant_state[g][e][p] = g == 1 && i_held[p] && i_grant_entry[p] == 1'(e) ?
                  OPERAND_INFLIGHT : OPERAND_REQ;
            end
            default: grant_state[g][e][p] = OPERAND_FULL;
          endcase
        end
      end
    end
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        state_base[e][p] = grant_state[i_grant[p]][e][p];
      end
    end

    push_chained = source_open;
    for (int p = 0; p < NRP; p++) begin
      if (!fetch_step.need[p]) begin
        push_state[p] = OPERAND_FULL;
      end else if (i_eg_ready[{fetch_preg[p], fetch_eg[p]}]) begin
        push_state[p] = OPERAND_REQ;
      end else if (push_take[p]) begin
        push_state[p] = OPERAND_FULL;
      end else if (push_hit[p]) begin
        push_state[p] = OPERAND_REQ;
      end else begin
        push_state[p] = OPERAND_WAIT;
      end
      if (p != SRC_OLD && fetch_step.need[p] && !i_eg_ready[{fetch_preg[p], fetch_eg[p]}]) begin
        push_chained = 1'b1;
      end
    end
  end

  // operand data at the end of the cycle, before a push
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        if (take[e][p]) begin
          entry_data[e][p] = capture_data[p];
        end else if (state_r[e][p] == OPERAND_INFLIGHT) begin
          entry_data[e][p] = operand(i_rdata[p], p, step_r[e].v0_offset[7:5]);
        end else begin
          entry_data[e][p] = operand(data_r[e][p], p, '0);
        end
      end
    end
  end

  // operand queue entries
  always_comb begin
    step_nxt = step_r;
    state_nxt = state_base;
    preg_nxt = preg_r;
    eg_nxt = eg_r;
    chained_nxt = chained_r;
    data_nxt = entry_data;
    if (push) begin
      step_nxt[push_entry] = fetch_step;
      chained_nxt[push_entry] = push_chained;
      for (int p = 0; p < NRP; p++) begin
        state_nxt[push_entry][p] = push_state[p];
        preg_nxt[push_entry][p] = fetch_preg[p];
        eg_nxt[push_entry][p] = fetch_eg[p];
        if (p != SRC_OLD) data_nxt[push_entry][p] = capture_data[p];
      end
    end
  end

  // queue pointers
  always_comb begin
    fetch_nxt = fetch_r + step_idx_t'(push);
    head_nxt  = head_r ^ i_pop;
    count_nxt = count_r + 2'(push) - 2'(i_pop);
    if (i_load) begin
      fetch_nxt = '0;
      head_nxt  = 1'b0;
      count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      fetch_r <= '0;
      head_r <= 1'b0;
      count_r <= '0;
      state_r <= ALL_FULL;
      chained_r <= '0;
    end else begin
      if (i_load) begin
        valid_r <= 1'b1;
      end else if (i_kill || i_free) begin
        valid_r <= 1'b0;
      end
      fetch_r <= fetch_nxt;
      head_r <= head_nxt;
      count_r <= (i_kill && !i_load) ? '0 : count_nxt;
      state_r <= (i_kill || i_load) ? ALL_FULL : state_nxt;
      chained_r <= (i_kill || i_load) ? '0 : chained_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) info_r <= slot_of(i_uop);
    step_r <= step_nxt;
    preg_r <= preg_nxt;
    eg_r   <= eg_nxt;
    data_r <= data_nxt;
  end

  // head entry towards the pipe. an operand captured off the write bus counts from the next cycle,
  // which keeps the bus compare off issue select. an operand that waits for the own write request
  // counts at once, and the pipe drops the step when that request is not granted. when it is granted
  // the head also captures it off the bus, since its port serves the head first.
  always_comb begin
    for (int p = 0; p < NRP; p++) begin
      own_hit[p] = state_r[head_r][p] == OPERAND_WAIT && p != SRC_OLD &&
          on_own(preg_r[head_r][p], eg_r[head_r][p]);
    end

    o_head_full  = valid_r && count_r != '0;
    o_head_ready = valid_r && count_r != '0;
    o_head_own   = 1'b0;
    for (int p = 0; p < NRP; p++) begin
      o_head_full = o_head_full && state_r[head_r][p] == OPERAND_FULL;
      o_head_ready = o_head_ready && (own_hit[p] || state_r[head_r][p] == OPERAND_FULL ||
          state_r[head_r][p] == OPERAND_INFLIGHT);
      o_head_own = o_head_own || own_hit[p];
      if (own_hit[p]) begin
        o_head_data[p] = operand(i_own.data, p, step_r[head_r].v0_offset[7:5]);
      end else if (state_r[head_r][p] == OPERAND_INFLIGHT) begin
        o_head_data[p] = operand(i_rdata[p], p, step_r[head_r].v0_offset[7:5]);
      end else begin
        o_head_data[p] = operand(data_r[head_r][p], p, '0);
      end
    end
    o_head_chained = chained_r[head_r] || source_open;
  end

  // reads are over once every step is fetched and every request granted. a source operand still
  // waiting is captured off the write bus, which is no register-file read, and its register cannot
  // be released before that write. an old value still waiting will be read.
  always_comb begin
    o_reads_done = valid_r && fetch_r == info_r.step_count;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        if (state_r[e][p] == OPERAND_REQ) o_reads_done = 1'b0;
        if (p == SRC_OLD && state_r[e][p] == OPERAND_WAIT) o_reads_done = 1'b0;
      end
    end
  end

  // registered head sources for the divider, which starts only on a full head
  assign o_held_vs1 = data_r[head_r][SRC_VS1];
  assign o_held_vs2 = data_r[head_r][SRC_VS2];

  assign o_head_step = step_r[head_r];
  assign o_valid = valid_r;
  assign o_info = info_r;

  // read requests for the next cycle, older entry first. they are worked out both for a pop of the
  // head in this cycle and for none, because the pop comes late from issue select, and for each
  // outcome of the grant.
  for (genvar k = 0; k < 2; k++) begin : g_scenario
    always_comb begin
      scenario_push[k] = valid_r && !i_kill && fetch_r != info_r.step_count &&
          (count_r != 2'd2 || k == 1);
      scenario_head[k] = head_r ^ 1'(k);
      scenario_count[k] = count_r + 2'(scenario_push[k]) - 2'(k);
      scenario_preg[k] = preg_r;
      scenario_eg[k] = eg_r;
      scenario_chained[k] = chained_r;
      for (int g = 0; g < 2; g++) begin
        scenario_state[g][k] = grant_state[g];
        if (scenario_push[k]) scenario_state[g][k][push_entry] = push_state;
      end
      if (scenario_push[k]) begin
        scenario_preg[k][push_entry] = fetch_preg;
        scenario_eg[k][push_entry] = fetch_eg;
        scenario_chained[k][push_entry] = push_chained;
      end
    end

    for (genvar g = 0; g < 2; g++) begin : g_grant
      always_comb begin
        for (int p = 0; p < NRP; p++) begin
          o_req_valid[g][k][p] = 1'b0;
          o_req_entry[g][k][p] = scenario_head[k];
          if (scenario_state[g][k][scenario_head[k]][p] == OPERAND_REQ &&
              scenario_count[k] != '0) begin
            o_req_valid[g][k][p] = 1'b1;
          end else if (scenario_state[g][k][!scenario_head[k]][p] == OPERAND_REQ &&
                       scenario_count[k] == 2'd2) begin
            o_req_valid[g][k][p] = 1'b1;
            o_req_entry[g][k][p] = !scenario_head[k];
          end
          o_req_valid[g][k][p] = o_req_valid[g][k][p] && valid_r && !i_kill && !i_free;
          o_req_chained[g][k][p] = info_r.kind == KIND_MVXS ||
              scenario_chained[k][o_req_entry[g][k][p]];
          o_req[g][k][p].valid = o_req_valid[g][k][p];
          o_req[g][k][p].preg = scenario_preg[k][o_req_entry[g][k][p]][p];
          o_req[g][k][p].eg = scenario_eg[k][o_req_entry[g][k][p]][p];
          o_req[g][k][p].tag = info_r.tag;
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry_check
    for (genvar p = 0; p < NRP; p++) begin : g_operand_check
      // a waiting entry whose eg became ready has missed its capture and would never fill
      a_wait_not_ready :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r &&
          state_r[e][p] == OPERAND_WAIT |-> !i_eg_ready[{
        preg_r[e][p], eg_r[e][p]
      }]);
      a_request_ready :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r &&
          state_r[e][p] == OPERAND_REQ |-> i_eg_ready[{
        preg_r[e][p], eg_r[e][p]
      }]);
      a_take_waiting :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) take[e][p] |->
          state_r[e][p] == OPERAND_WAIT && p != SRC_OLD);

    end
  end
  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_ready);
  a_pop_own_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && o_head_own |-> i_own_grant);
  for (genvar p = 0; p < NRP; p++) begin : g_own_check
    // a granted own write is on the write bus, where the head takes it
    a_own_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) own_hit[p] && i_own_grant |->
        take[head_r][p]);
  end
  // a grant only reaches the slot whose request is registered at the port
  for (genvar p = 0; p < NRP; p++) begin : g_grant_check
    a_grant_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant[p] |-> i_held[p]);
  end
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'd2);
  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !valid_r || i_free);
  for (genvar p = 0; p < NRP; p++) begin : g_port_check
    a_one_capture :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {take[0][p], take[1][p], push && push_take[p]}
    ));
  end
`endif

endmodule
