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
    output logic           [     QUEUE_DEPTH-1:0][ NRP-1:0] o_spare,
    output logic           [     QUEUE_DEPTH-1:0]           o_reading,
    output mac_entry_t     [     QUEUE_DEPTH-1:0]           o_entry
);

  typedef logic [QUEUE_W-1:0] queue_idx_t;

  logic       [QUEUE_DEPTH-1:0]          queue_valid_r;
  logic       [QUEUE_DEPTH-1:0]          queue_valid_nxt;
  mac_entry_t [QUEUE_DEPTH-1:0]          queue_r;
  mac_entry_t [QUEUE_DEPTH-1:0]          queue_nxt;
  queue_idx_t                            queue_head_r;
  queue_idx_t                            queue_tail;
  logic       [QUEUE_DEPTH-1:0]          queue_killed;
  queue_idx_t [QUEUE_DEPTH-1:0]          order;
  tag_t       [QUEUE_DEPTH-1:0]          entry_tag;
  logic       [QUEUE_DEPTH-1:0][NRP-1:0] requesting;
  logic       [QUEUE_DEPTH-1:0][NRP-1:0] waiting;
  logic       [QUEUE_DEPTH-1:0][NRP-1:0] inflight;
  logic       [QUEUE_DEPTH-1:0][NRP-1:0] full;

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
    if (i_pop) queue_valid_nxt[queue_head_r] = 1'b0;
    if (i_push) begin
      queue_valid_nxt[queue_tail] = 1'b1;
      queue_nxt[queue_tail] = i_push_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_head_r  <= '0;
    end else begin
      queue_valid_r <= queue_valid_nxt;
      queue_head_r  <= queue_head_r + QUEUE_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  // request age order and tags of the next cycle
  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      order[i] = queue_head_r + QUEUE_W'(i_pop) + QUEUE_W'(i);
      entry_tag[i] = i_insn_tag[queue_nxt[i].insn];
    end
  end

  scp_unit_operands #(
      .DEPTH(QUEUE_DEPTH),
      .SPARE(1'b1)
  ) u_operands (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_push_entry(queue_tail),
      .i_push_preg (i_push_preg),
      .i_push_eg   (i_push_eg),
      .i_push_need (i_push_need),
      .i_drop      (~queue_valid_nxt),
      .i_order     (order),
      .i_tag       (entry_tag),
      .i_wbus      (i_wbus),
      .i_eg_ready  (i_eg_ready),
      .i_rgnt      (i_rgnt),
      .i_rdata     (i_rdata),
      .o_rreq      (o_rreq),
      .o_requesting(requesting),
      .o_waiting   (waiting),
      .o_inflight  (inflight),
      .o_spare     (o_spare),
      .o_full      (full),
      .o_data      (o_data)
  );

  // the head is picked beside the multipliers, so that the pick and the multiply are mapped together
  assign o_head   = queue_head_r;
  assign o_valid  = queue_valid_r;
  assign o_killed = queue_killed;
  assign o_queue  = queue_r;

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        if (full[e][p]) o_state[e][p] = OPERAND_FULL;
        else if (inflight[e][p]) o_state[e][p] = OPERAND_INFLIGHT;
        else if (waiting[e][p]) o_state[e][p] = OPERAND_WAIT;
        else o_state[e][p] = OPERAND_REQ;
      end
    end
  end

  assign o_full = &queue_valid_r;

  // entries that will still ask for a read
  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      o_reading[e] = |requesting[e];
    end
  end

  assign o_entry = queue_nxt;

`ifndef SYNTHESIS
  for (genvar p = 0; p < NRP; p++) begin : g_read_check
    a_read_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rreq[p].valid && i_rgnt[p] |=>
        i_rvalid[p]);
  end
  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !queue_valid_r[queue_tail] ||
      i_pop && queue_tail == queue_head_r);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |->
      queue_valid_r[queue_head_r] && !queue_killed[queue_head_r]);
  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry_check
    a_invalid_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !queue_valid_r[e] |-> &full[e]);
  end
`endif

endmodule
