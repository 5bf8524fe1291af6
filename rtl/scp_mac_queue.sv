module scp_mac_queue
  import scp_pkg::*;
  import scp_mac_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_push,
    input  mac_entry_t                                      i_push_entry,
    input  preg_t          [             NRP-1:0]           i_push_preg,
    input  logic           [             NRP-1:0][EG_W-1:0] i_push_eg,
    input  logic           [             NRP-1:0]           i_push_need,
    input  logic                                            i_pop,
    input  logic           [       MAC_INSNS-1:0]           i_insn_killed,
    input  tag_t           [       MAC_INSNS-1:0]           i_insn_tag,
    input  vrf_wr_t        [           NBANK-1:0]           i_wbus,
    input  logic           [NPHYS*EG_PER_REG-1:0]           i_eg_ready,
    input  logic           [             NRP-1:0]           i_rgnt,
    input  logic           [             NRP-1:0]           i_rvalid,
    input  eg_data_t       [             NRP-1:0]           i_rdata,
    output vrf_rreq_t      [             NRP-1:0]           o_rreq,
    output logic                                            o_full,
    output logic           [         QUEUE_W-1:0]           o_head,
    output logic           [     QUEUE_DEPTH-1:0]           o_valid,
    output logic           [     QUEUE_DEPTH-1:0]           o_killed,
    output mac_entry_t     [     QUEUE_DEPTH-1:0]           o_queue,
    output operand_state_e [     QUEUE_DEPTH-1:0][ NRP-1:0] o_state,
    output eg_data_t       [     QUEUE_DEPTH-1:0][ NRP-1:0] o_data,
    output logic           [     QUEUE_DEPTH-1:0]           o_reading,
    output mac_entry_t     [     QUEUE_DEPTH-1:0]           o_entry
);

  typedef logic [QUEUE_W-1:0] queue_idx_t;

  logic           [QUEUE_DEPTH-1:0]                    queue_valid_r;
  logic           [QUEUE_DEPTH-1:0]                    queue_valid_nxt;
  mac_entry_t     [QUEUE_DEPTH-1:0]                    queue_r;
  mac_entry_t     [QUEUE_DEPTH-1:0]                    queue_nxt;
  operand_state_e [QUEUE_DEPTH-1:0][NRP-1:0]           state_r;
  operand_state_e [QUEUE_DEPTH-1:0][NRP-1:0]           state_nxt;
  preg_t          [QUEUE_DEPTH-1:0][NRP-1:0]           preg_r;
  preg_t          [QUEUE_DEPTH-1:0][NRP-1:0]           preg_nxt;
  logic           [QUEUE_DEPTH-1:0][NRP-1:0][EG_W-1:0] eg_r;
  logic           [QUEUE_DEPTH-1:0][NRP-1:0][EG_W-1:0] eg_nxt;
  eg_data_t       [QUEUE_DEPTH-1:0][NRP-1:0]           data_r;
  eg_data_t       [QUEUE_DEPTH-1:0][NRP-1:0]           data_nxt;
  queue_idx_t                                          queue_head_r;
  queue_idx_t                                          queue_tail;
  logic           [QUEUE_DEPTH-1:0]                    queue_killed;
  logic           [QUEUE_DEPTH-1:0][NRP-1:0]           req_nxt;

  vrf_rreq_t      [        NRP-1:0]                    rreq_r;
  vrf_rreq_t      [        NRP-1:0]                    rreq_nxt;
  queue_idx_t     [        NRP-1:0]                    rreq_entry_r;
  queue_idx_t     [        NRP-1:0]                    rreq_entry_nxt;

  function automatic logic on_bus(preg_t preg, logic [EG_W-1:0] eg);
    logic [1:0] bank;
    bank = vrf_bank(preg, eg);
    return i_wbus[bank].valid && i_wbus[bank].preg == preg && i_wbus[bank].eg == eg;
  endfunction

  // operand queue
  always_comb begin
    queue_tail = queue_head_r;
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (queue_valid_r[e]) queue_tail = queue_tail + 1'b1;
      queue_killed[e] = queue_valid_r[e] && i_insn_killed[queue_r[e].insn];
    end
  end

  always_comb begin
    queue_valid_nxt = queue_valid_r & ~queue_killed;
    queue_nxt = queue_r;
    state_nxt = state_r;
    preg_nxt = preg_r;
    eg_nxt = eg_r;
    data_nxt = data_r;

    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        case (state_r[e][p])
          OPERAND_WAIT: begin
            if (on_bus(preg_r[e][p], eg_r[e][p])) begin
              state_nxt[e][p] = OPERAND_FULL;
              data_nxt[e][p]  = i_wbus[vrf_bank(preg_r[e][p], eg_r[e][p])].data;
            end
          end
          OPERAND_REQ: begin
            if (rreq_r[p].valid && i_rgnt[p] && rreq_entry_r[p] == QUEUE_W'(e))
              state_nxt[e][p] = OPERAND_INFLIGHT;
          end
          OPERAND_INFLIGHT: begin
            state_nxt[e][p] = OPERAND_FULL;
            data_nxt[e][p]  = i_rdata[p];
          end
          default: ;
        endcase
      end
    end

    if (i_pop) queue_valid_nxt[queue_head_r] = 1'b0;

    if (i_push) begin
      queue_valid_nxt[queue_tail] = 1'b1;
      queue_nxt[queue_tail] = i_push_entry;
      for (int p = 0; p < NRP; p++) begin
        preg_nxt[queue_tail][p] = i_push_preg[p];
        eg_nxt[queue_tail][p]   = i_push_eg[p];
        if (!i_push_need[p]) begin
          state_nxt[queue_tail][p] = OPERAND_FULL;
        end else if (i_eg_ready[{i_push_preg[p], i_push_eg[p]}]) begin
          state_nxt[queue_tail][p] = OPERAND_REQ;
        end else if (on_bus(i_push_preg[p], i_push_eg[p])) begin
          state_nxt[queue_tail][p] = OPERAND_FULL;
          data_nxt[queue_tail][p]  = i_wbus[vrf_bank(i_push_preg[p], i_push_eg[p])].data;
        end else begin
          state_nxt[queue_tail][p] = OPERAND_WAIT;
        end
      end
    end

    // a dropped entry asks for nothing
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (!queue_valid_nxt[e]) state_nxt[e] = {NRP{OPERAND_FULL}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_head_r <= '0;
      state_r <= {(QUEUE_DEPTH * NRP) {OPERAND_FULL}};
    end else begin
      queue_valid_r <= queue_valid_nxt;
      queue_head_r <= queue_head_r + QUEUE_W'(i_pop);
      state_r <= state_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
    preg_r  <= preg_nxt;
    eg_r    <= eg_nxt;
    data_r  <= data_nxt;
  end

  // operands that ask for a read next cycle. a capture never leads to a request, so the write bus
  // is kept out of this cone.
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        req_nxt[e][p] = state_r[e][p] == OPERAND_REQ &&
            !(rreq_r[p].valid && i_rgnt[p] && rreq_entry_r[p] == QUEUE_W'(e));
        if (i_push && queue_idx_t'(e) == queue_tail) begin
          req_nxt[e][p] = i_push_need[p] && i_eg_ready[{i_push_preg[p], i_push_eg[p]}];
        end
        req_nxt[e][p] = req_nxt[e][p] && queue_valid_nxt[e];
      end
    end
  end

  // read requests, oldest entry first on each port
  always_comb begin
    for (int p = 0; p < NRP; p++) begin
      rreq_nxt[p] = '0;
      rreq_entry_nxt[p] = '0;
      for (int i = QUEUE_DEPTH - 1; i >= 0; i--) begin
        queue_idx_t e;
        e = queue_head_r + QUEUE_W'(i_pop) + QUEUE_W'(i);
        if (req_nxt[e][p]) begin
          rreq_nxt[p].valid = 1'b1;
          rreq_nxt[p].preg = preg_nxt[e][p];
          rreq_nxt[p].eg = eg_nxt[e][p];
          rreq_nxt[p].tag = i_insn_tag[queue_nxt[e].insn];
          rreq_entry_nxt[p] = e;
        end
      end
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

  assign o_rreq   = rreq_r;

  // the head is picked beside the multipliers, so that the pick and the multiply are mapped together
  assign o_head   = queue_head_r;
  assign o_valid  = queue_valid_r;
  assign o_killed = queue_killed;
  assign o_queue  = queue_r;
  assign o_state  = state_r;
  assign o_data   = data_r;

  assign o_full   = &queue_valid_r;

  // entries that will still ask for a read
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      o_reading[e] = 1'b0;
      for (int p = 0; p < NRP; p++) begin
        if (req_nxt[e][p]) o_reading[e] = 1'b1;
      end
    end
  end

  assign o_entry = queue_nxt;

`ifndef SYNTHESIS
  for (genvar p = 0; p < NRP; p++) begin : g_read_check
    a_read_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rreq_r[p].valid && i_rgnt[p] |=>
        i_rvalid[p]);
  end
  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry_check
    for (genvar p = 0; p < NRP; p++) begin : g_operand_check
      // a waiting operand whose eg became ready has missed its capture and would never fill
      a_wait_not_ready :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_valid_r[e] &&
          state_r[e][p] == OPERAND_WAIT |-> !i_eg_ready[{
        preg_r[e][p], eg_r[e][p]
      }]);
    end
  end
  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !queue_valid_r[queue_tail] ||
      i_pop && queue_tail == queue_head_r);
  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_request_check
    for (genvar p = 0; p < NRP; p++) begin : g_port_check
      a_request_state :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) req_nxt[e][p] ==
          (queue_valid_nxt[e] && state_nxt[e][p] == OPERAND_REQ));
    end
  end
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |->
      queue_valid_r[queue_head_r] && !queue_killed[queue_head_r]);
`endif

endmodule
