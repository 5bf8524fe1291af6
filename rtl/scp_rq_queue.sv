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

  logic head_r;
  logic head_nxt;
  logic [1:0] count_r;
  logic [1:0] count_nxt;
  logic [1:0] count_kept;
  logic push_entry;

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
  logic [NRP-1:0] rreq_entry_r;
  logic [NRP-1:0] rreq_entry_nxt;

  function automatic logic on_bus(preg_t preg, logic [EG_W-1:0] eg);
    logic [1:0] bank;
    bank = vrf_bank(preg, eg);
    return i_wbus[bank].valid && i_wbus[bank].preg == preg && i_wbus[bank].eg == eg;
  endfunction

  // entries left after a kill; a killed head takes the younger entry with it
  always_comb begin
    for (int e = 0; e < RQ_QUEUE_DEPTH; e++) begin
      entry_valid[e]  = (1'(e) == head_r) ? count_r != '0 : count_r == 2'd2;
      entry_killed[e] = entry_valid[e] && i_slot_killed[step_r[e].slot];
    end
    if (entry_killed[head_r]) count_kept = '0;
    else if (entry_killed[!head_r]) count_kept = 2'd1;
    else count_kept = count_r;
  end

  assign push_entry = head_r ^ count_kept[0];

  always_comb begin
    head_nxt  = head_r ^ i_pop;
    count_nxt = count_kept - 2'(i_pop) + 2'(i_push);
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
            if (rreq_r[p].valid && i_rgnt[p] && rreq_entry_r[p] == 1'(e)) begin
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
      head_r  <= 1'b0;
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
  assign o_full = count_r == 2'd2;

  // read requests for the next cycle, older entry first
  always_comb begin
    for (int e = 0; e < RQ_QUEUE_DEPTH; e++) begin
      valid_nxt[e] = (1'(e) == head_nxt) ? count_nxt != '0 : count_nxt == 2'd2;
    end
    for (int p = 0; p < NRP; p++) begin
      logic first;
      first = head_nxt;
      rreq_nxt[p] = '0;
      rreq_entry_nxt[p] = first;
      if (valid_nxt[first] && state_nxt[first][p] == OPERAND_REQ) begin
        rreq_nxt[p].valid = 1'b1;
      end else if (valid_nxt[!first] && state_nxt[!first][p] == OPERAND_REQ) begin
        rreq_nxt[p].valid = 1'b1;
        rreq_entry_nxt[p] = !first;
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> count_kept != 2'd2 || i_pop);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'd2);
`endif

endmodule
