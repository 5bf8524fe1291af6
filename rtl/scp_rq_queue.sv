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

  typedef logic [QUEUE_PTR_W-1:0] position_t;
  typedef logic [QUEUE_COUNT_W-1:0] count_t;

  position_t                               head_r;
  position_t                               head_nxt;
  count_t                                  count_r;
  count_t                                  count_nxt;
  count_t                                  count_kept;
  position_t                               push_entry;

  rq_step_t  [RQ_QUEUE_DEPTH-1:0]          step_r;
  rq_step_t  [RQ_QUEUE_DEPTH-1:0]          step_nxt;
  logic      [RQ_QUEUE_DEPTH-1:0]          entry_valid;
  logic      [RQ_QUEUE_DEPTH-1:0]          entry_killed;
  position_t [RQ_QUEUE_DEPTH-1:0]          order;
  tag_t      [RQ_QUEUE_DEPTH-1:0]          entry_tag;
  logic      [RQ_QUEUE_DEPTH-1:0][NRP-1:0] inflight;
  // every port reads for its own operand
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [RQ_QUEUE_DEPTH-1:0][NRP-1:0] spare;
  /* verilator lint_on UNUSEDSIGNAL */
  // rdone is reported from the popped steps, and a step is taken only once it is held
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [RQ_QUEUE_DEPTH-1:0][NRP-1:0] requesting;
  logic      [RQ_QUEUE_DEPTH-1:0][NRP-1:0] waiting;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [RQ_QUEUE_DEPTH-1:0][NRP-1:0] full;
  eg_data_t  [RQ_QUEUE_DEPTH-1:0][NRP-1:0] data;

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

  always_comb begin
    step_nxt = step_r;
    if (i_push) step_nxt[push_entry] = i_push_step;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    step_r <= step_nxt;
  end

  // request age order and tags of the next cycle
  always_comb begin
    for (int o = 0; o < RQ_QUEUE_DEPTH; o++) begin
      order[o] = ahead(head_nxt, count_t'(o));
      entry_tag[o] = i_slot_tag[step_nxt[o].slot];
    end
  end

  scp_unit_operands #(
      .DEPTH(RQ_QUEUE_DEPTH)
  ) u_operands (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_push_entry(push_entry),
      .i_push_preg (i_push_preg),
      .i_push_eg   (i_push_eg),
      .i_push_need (i_push_need),
      .i_drop      (entry_killed | ~entry_valid),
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
      .o_spare     (spare),
      .o_full      (full),
      .o_data      (data)
  );

  // head towards stage a
  always_comb begin
    o_head_ready = count_r != '0 && !entry_killed[head_r];
    for (int p = 0; p < NRP; p++) begin
      o_head_ready   = o_head_ready && (full[head_r][p] || inflight[head_r][p]);
      o_head_data[p] = inflight[head_r][p] ? i_rdata[p] : data[head_r][p];
    end
  end

  assign o_head_step = step_r[head_r];
  assign o_full = count_r == count_t'(RQ_QUEUE_DEPTH);

`ifndef SYNTHESIS
  for (genvar e = 0; e < RQ_QUEUE_DEPTH; e++) begin : g_entry_check
    a_invalid_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !entry_valid[e] |-> &full[e]);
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
