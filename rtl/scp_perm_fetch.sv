module scp_perm_fetch
  import scp_pkg::*;
#(
    parameter int unsigned INFO_W = 8,
    parameter int unsigned DEPTH  = 4
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_push,
    input  logic      [             NRP-1:0]           i_need,
    input  preg_t     [             NRP-1:0]           i_preg,
    input  logic      [             NRP-1:0][EG_W-1:0] i_eg,
    input  tag_t                                       i_tag,
    input  logic      [          INFO_W-1:0]           i_info,
    output logic                                       o_room,
    input  logic                                       i_pop,
    output logic                                       o_head_valid,
    output logic                                       o_head_ready,
    output tag_t                                       o_head_tag,
    output logic      [          INFO_W-1:0]           o_head_info,
    output eg_data_t  [             NRP-1:0]           o_head_data,
    output logic                                       o_empty,
    input  kill_t                                      i_kill,
    output vrf_rreq_t [             NRP-1:0]           o_rreq,
    input  logic      [             NRP-1:0]           i_rgnt,
    input  eg_data_t  [             NRP-1:0]           i_rdata,
    input  logic      [NPHYS*EG_PER_REG-1:0]           i_eg_ready
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  typedef enum logic [1:0] {
    OPERAND_FULL,
    OPERAND_REQ,
    OPERAND_INFLIGHT
  } operand_state_e;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  ptr_t head_r, head_nxt;
  count_t count_r, count_nxt;
  tag_t [DEPTH-1:0] tag_r;
  logic [DEPTH-1:0][INFO_W-1:0] info_r;
  operand_state_e [DEPTH-1:0][NRP-1:0] state_r, state_nxt;
  preg_t [DEPTH-1:0][NRP-1:0] preg_r;
  logic [DEPTH-1:0][NRP-1:0][EG_W-1:0] eg_r;
  eg_data_t [DEPTH-1:0][NRP-1:0] data_r;

  vrf_rreq_t [NRP-1:0] rreq_r, rreq_nxt;
  ptr_t [NRP-1:0] rreq_entry_r, rreq_entry_nxt;

  logic [DEPTH-1:0] occupied;
  logic [DEPTH-1:0] entry_killed;
  count_t survivors;
  ptr_t tail;

  function automatic logic killed(tag_t tag);
    return i_kill.valid && tag_older(i_kill.tag, tag);
  endfunction

  // occupancy and kills; killed entries are always the youngest ones
  always_comb begin
    survivors = '0;
    for (int e = 0; e < DEPTH; e++) begin
      ptr_t offset;
      offset = ptr_t'(e) - head_r;
      occupied[e] = count_t'(offset) < count_r;
      entry_killed[e] = occupied[e] && killed(tag_r[e]);
      if (occupied[e] && !entry_killed[e]) survivors = survivors + 1'b1;
    end
  end

  assign tail = head_r + ptr_t'(count_r);
  assign o_room = count_r < count_t'(DEPTH);
  assign o_empty = count_r == '0;

  // operand states
  always_comb begin
    state_nxt = state_r;
    for (int e = 0; e < DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        if (state_r[e][p] == OPERAND_REQ && rreq_r[p].valid && i_rgnt[p] &&
            rreq_entry_r[p] == ptr_t'(e)) begin
          state_nxt[e][p] = OPERAND_INFLIGHT;
        end else if (state_r[e][p] == OPERAND_INFLIGHT) begin
          state_nxt[e][p] = OPERAND_FULL;
        end
      end
      if (entry_killed[e] || (i_pop && ptr_t'(e) == head_r)) begin
        state_nxt[e] = '{default: OPERAND_FULL};
      end
    end
    if (i_push) begin
      for (int p = 0; p < NRP; p++) begin
        state_nxt[tail][p] = i_need[p] ? OPERAND_REQ : OPERAND_FULL;
      end
    end
  end

  always_comb begin
    head_nxt  = head_r + ptr_t'(i_pop);
    count_nxt = survivors + count_t'(i_push) - count_t'(i_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= '0;
      state_r <= '{default: '{default: OPERAND_FULL}};
    end else begin
      head_r  <= head_nxt;
      count_r <= count_nxt;
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      tag_r[tail]  <= i_tag;
      info_r[tail] <= i_info;
      preg_r[tail] <= i_preg;
      eg_r[tail]   <= i_eg;
    end
    for (int e = 0; e < DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        if (state_r[e][p] == OPERAND_INFLIGHT) data_r[e][p] <= i_rdata[p];
      end
    end
  end

  // one request per port, oldest entry first
  always_comb begin
    for (int p = 0; p < NRP; p++) begin
      rreq_nxt[p] = '0;
      rreq_entry_nxt[p] = '0;
      for (int k = DEPTH - 1; k >= 0; k--) begin
        ptr_t e;
        e = head_nxt + ptr_t'(k);
        if (state_nxt[e][p] == OPERAND_REQ) begin
          rreq_nxt[p].valid = 1'b1;
          rreq_entry_nxt[p] = e;
        end
      end
      rreq_nxt[p].preg = i_push && rreq_entry_nxt[p] == tail ?
          i_preg[p] : preg_r[rreq_entry_nxt[p]][p];
      rreq_nxt[p].eg = i_push && rreq_entry_nxt[p] == tail ? i_eg[p] : eg_r[rreq_entry_nxt[p]][p];
      rreq_nxt[p].tag = i_push && rreq_entry_nxt[p] == tail ? i_tag : tag_r[rreq_entry_nxt[p]];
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

  // head entry
  always_comb begin
    o_head_valid = count_r != '0 && !entry_killed[head_r];
    o_head_ready = o_head_valid;
    for (int p = 0; p < NRP; p++) begin
      o_head_ready = o_head_ready && state_r[head_r][p] == OPERAND_FULL;
    end
  end

  assign o_head_tag  = tag_r[head_r];
  assign o_head_info = info_r[head_r];
  assign o_head_data = data_r[head_r];

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room);
  a_pop_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_ready);
  a_push_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !killed(i_tag));
  a_kill_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> entry_killed == '0);
  for (genvar p = 0; p < NRP; p++) begin : g_port_check
    a_grant_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rreq_r[p].valid && i_rgnt[p] |->
        i_eg_ready[{
      rreq_r[p].preg, rreq_r[p].eg
    }]);
    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rgnt[p] |-> rreq_r[p].valid);
  end
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= count_t'(DEPTH));
`endif

endmodule
