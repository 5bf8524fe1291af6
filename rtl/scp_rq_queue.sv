module scp_rq_queue
  import scp_pkg::*;
  import scp_rq_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_push,
    input  rq_step_t                                   i_push_step,
    input  logic      [             NRP-1:0]           i_push_need,
    input  preg_t     [             NRP-1:0]           i_push_preg,
    input  logic      [             NRP-1:0][EG_W-1:0] i_push_eg,
    input  logic                                       i_pop,
    input  logic      [        RQ_SLOTS-1:0]           i_slot_killed,
    input  tag_t      [        RQ_SLOTS-1:0]           i_slot_tag,
    input  vrf_wr_t   [           NBANK-1:0]           i_wbus,
    input  logic      [NPHYS*EG_PER_REG-1:0]           i_eg_ready,
    output vrf_rreq_t [             NRP-1:0]           o_rreq,
    input  logic      [             NRP-1:0]           i_rgnt,
    input  eg_data_t  [             NRP-1:0]           i_rdata,
    output logic                                       o_full,
    output logic                                       o_head_ready,
    output rq_step_t                                   o_head_step,
    output eg_data_t  [             NRP-1:0]           o_head_data
);

  localparam operand_state_e [RQ_QUEUE_DEPTH-1:0][NRP-1:0] ALL_FULL =
      {(RQ_QUEUE_DEPTH * NRP) {OPERAND_FULL}};

  typedef logic [QUEUE_PTR_W-1:0] position_t;
  typedef logic [QUEUE_COUNT_W-1:0] count_t;

  position_t head_r;
  position_t head_nxt;
  count_t count_r;
  count_t count_nxt;
  count_t count_kept;
  position_t push_entry;

  rq_step_t [RQ_QUEUE_DEPTH-1:0] step_r;
  rq_step_t [RQ_QUEUE_DEPTH-1:0] step_nxt;
  operand_state_e [RQ_QUEUE_DEPTH-1:0][NRP-1:0] state_r;
  operand_state_e [RQ_QUEUE_DEPTH-1:0][NRP-1:0] state_nxt;
  preg_t [RQ_QUEUE_DEPTH-1:0][NRP-1:0] preg_r;
  preg_t [RQ_QUEUE_DEPTH-1:0][NRP-1:0] preg_nxt;
  logic [RQ_QUEUE_DEPTH-1:0][NRP-1:0][EG_W-1:0] eg_r;
  logic [RQ_QUEUE_DEPTH-1:0][NRP-1:0][EG_W-1:0] eg_nxt;
  eg_data_t [RQ_QUEUE_DEPTH-1:0][NRP-1:0] data_r;
  eg_data_t [RQ_QUEUE_DEPTH-1:0][NRP-1:0] data_nxt;
  logic [RQ_QUEUE_DEPTH-1:0] entry_valid;
  logic [RQ_QUEUE_DEPTH-1:0] entry_killed;
  logic [RQ_QUEUE_DEPTH-1:0] valid_nxt;

  vrf_rreq_t [NRP-1:0] rreq_r;
  vrf_rreq_t [NRP-1:0] rreq_nxt;
  position_t [NRP-1:0] rreq_entry_r;
  position_t [NRP-1:0] rreq_entry_nxt;

  // position of the entry that is ahead of the head by the given distance
  function automatic position_t ahead(position_t head, count_t distance);
    logic [QUEUE_PTR_W:0] sum;
    sum = {1'b0, head} + (QUEUE_PTR_W + 1)'(distance);
    if (sum >= (QUEUE_PTR_W + 1)'(RQ_QUEUE_DEPTH)) sum = sum - (QUEUE_PTR_W + 1)'(RQ_QUEUE_DEPTH);
    return position_t'(sum);
  endfunction

  // how far an entry is behind the head
  function automatic count_t behind(position_t head, position_t entry);
    logic [QUEUE_PTR_W:0] distance;
    distance = {1'b0, entry} - {1'b0, head};
    if (entry < head) distance = distance + (QUEUE_PTR_W + 1)'(RQ_QUEUE_DEPTH);
    return count_t'(distance);
  endfunction

  function automatic logic on_bus(preg_t preg, logic [EG_W-1:0] eg);
    logic [1:0] bank;
    bank = vrf_bank(preg, eg);
    return i_wbus[bank].valid && i_wbus[bank].preg == preg && i_wbus[bank].eg == eg;
  endfunction

  // entries left after a kill; the entries of a killed slot are always the youngest
  always_comb begin
    count_kept = '0;
    for (int e = 0; e < RQ_QUEUE_DEPTH; e++) begin
      entry_valid[e]  = behind(head_r, position_t'(e)) < count_r;
      entry_killed[e] = entry_valid[e] && i_slot_killed[step_r[e].slot];
      if (entry_valid[e] && !entry_killed[e]) count_kept = count_kept + 1'b1;
    end
  end

  assign push_entry = ahead(head_r, count_kept);

  always_comb begin
    head_nxt  = i_pop ? ahead(head_r, count_t'(1)) : head_r;
    count_nxt = count_kept - count_t'(i_pop) + count_t'(i_push);
  end

  // operand states
  always_comb begin
    step_nxt = step_r;
    state_nxt = state_r;
    preg_nxt = preg_r;
    eg_nxt = eg_r;
    data_nxt = data_r;

    for (int e = 0; e < RQ_QUEUE_DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        case (state_r[e][p])
          OPERAND_WAIT: begin
            if (on_bus(preg_r[e][p], eg_r[e][p])) begin
              state_nxt[e][p] = OPERAND_FULL;
              data_nxt[e][p]  = i_wbus[vrf_bank(preg_r[e][p], eg_r[e][p])].data;
            end
          end
          OPERAND_REQ: begin
            if (rreq_r[p].valid && i_rgnt[p] && rreq_entry_r[p] == position_t'(e)) begin
              state_nxt[e][p] = OPERAND_INFLIGHT;
            end
          end
          OPERAND_INFLIGHT: begin
            state_nxt[e][p] = OPERAND_FULL;
            data_nxt[e][p]  = i_rdata[p];
          end
          default: state_nxt[e][p] = OPERAND_FULL;
        endcase
        if (entry_killed[e] || !entry_valid[e]) state_nxt[e][p] = OPERAND_FULL;
      end
    end

    if (i_push) begin
      step_nxt[push_entry] = i_push_step;
      for (int p = 0; p < NRP; p++) begin
        preg_nxt[push_entry][p] = i_push_preg[p];
        eg_nxt[push_entry][p]   = i_push_eg[p];
        if (!i_push_need[p]) begin
          state_nxt[push_entry][p] = OPERAND_FULL;
        end else if (i_eg_ready[{i_push_preg[p], i_push_eg[p]}]) begin
          state_nxt[push_entry][p] = OPERAND_REQ;
        end else if (on_bus(i_push_preg[p], i_push_eg[p])) begin
          state_nxt[push_entry][p] = OPERAND_FULL;
          data_nxt[push_entry][p]  = i_wbus[vrf_bank(i_push_preg[p], i_push_eg[p])].data;
        end else begin
          state_nxt[push_entry][p] = OPERAND_WAIT;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= '0;
      state_r <= ALL_FULL;
    end else begin
      head_r  <= head_nxt;
      count_r <= count_nxt;
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    step_r <= step_nxt;
    preg_r <= preg_nxt;
    eg_r   <= eg_nxt;
    data_r <= data_nxt;
  end

  // head towards stage a
  always_comb begin
    o_head_ready = count_r != '0 && !entry_killed[head_r];
    for (int p = 0; p < NRP; p++) begin
      o_head_ready = o_head_ready &&
          (state_r[head_r][p] == OPERAND_FULL || state_r[head_r][p] == OPERAND_INFLIGHT);
      o_head_data[p] = state_r[head_r][p] == OPERAND_INFLIGHT ? i_rdata[p] : data_r[head_r][p];
    end
  end

  assign o_head_step = step_r[head_r];
  assign o_full = count_r == count_t'(RQ_QUEUE_DEPTH);

  // read requests for the next cycle, older entry first
  always_comb begin
    for (int e = 0; e < RQ_QUEUE_DEPTH; e++) begin
      valid_nxt[e] = behind(head_nxt, position_t'(e)) < count_nxt;
    end
    for (int p = 0; p < NRP; p++) begin
      rreq_nxt[p] = '0;
      rreq_entry_nxt[p] = head_nxt;
      for (int o = RQ_QUEUE_DEPTH - 1; o >= 0; o--) begin
        position_t e;
        e = ahead(head_nxt, count_t'(o));
        if (valid_nxt[e] && state_nxt[e][p] == OPERAND_REQ) begin
          rreq_nxt[p].valid = 1'b1;
          rreq_entry_nxt[p] = e;
        end
      end
      rreq_nxt[p].preg = preg_nxt[rreq_entry_nxt[p]][p];
      rreq_nxt[p].eg   = eg_nxt[rreq_entry_nxt[p]][p];
      rreq_nxt[p].tag  = i_slot_tag[step_nxt[rreq_entry_nxt[p]].slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rreq_r <= '0;
      rreq_entry_r <= '0;
    end else begin
      rreq_r <= rreq_nxt;
      rreq_entry_r <= rreq_entry_nxt;
    end
  end

  assign o_rreq = rreq_r;

`ifndef SYNTHESIS
  for (genvar e = 0; e < RQ_QUEUE_DEPTH; e++) begin : g_entry_check
    for (genvar p = 0; p < NRP; p++) begin : g_operand_check
      // a waiting operand whose eg became ready has missed its capture and would never fill
      a_wait_not_ready :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_valid[e] &&
          state_r[e][p] == OPERAND_WAIT |-> !i_eg_ready[{
        preg_r[e][p], eg_r[e][p]
      }]);
    end
  end
  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_ready);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |->
      count_kept != count_t'(RQ_QUEUE_DEPTH) || i_pop);
  a_head_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r < position_t'(RQ_QUEUE_DEPTH));
  a_killed_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_killed[head_r] |->
      count_kept == '0);
`endif

endmodule
