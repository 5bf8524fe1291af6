module scp_lsu_fetch
  import scp_pkg::*;
#(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned MARK_W = 3
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_push,
    output logic                 o_push_ready,
    input  logic                 i_push_skip,
    input  logic                 i_push_owner,
    input  logic                 i_push_last,
    input  logic    [MARK_W-1:0] i_push_mark,
    input  preg_t                i_push_preg,
    input  logic      [EG_W-1:0] i_push_eg,
    input  tag_t                 i_push_tag,
    output vrf_rreq_t            o_rreq,
    input  logic                 i_rgnt,
    input  logic                 i_rvalid,
    input  eg_data_t             i_rdata,
    output logic                 o_valid,
    output logic                 o_owner,
    output eg_data_t             o_data,
    input  logic                 i_pop,
    input  kill_t                i_kill,
    output logic                 o_empty,
    output logic                 o_last_valid,
    output logic    [MARK_W-1:0] o_last_mark
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = IDX_W + 1;

  typedef logic [IDX_W-1:0] idx_t;

  // entry state
  logic     [DEPTH-1:0] valid_r;
  logic     [DEPTH-1:0] dead_r;
  logic     [DEPTH-1:0] granted_r;
  logic     [DEPTH-1:0] filled_r;
  logic     [DEPTH-1:0] owner_r;
  logic     [DEPTH-1:0] last_r;
  logic     [MARK_W-1:0] mark_r        [DEPTH];
  tag_t                 tag_r          [DEPTH];
  preg_t                preg_r         [DEPTH];
  logic     [ EG_W-1:0] eg_r           [DEPTH];
  eg_data_t             data_r         [DEPTH];

  idx_t                 head_r;
  idx_t                 tail_r;
  idx_t                 next_r;
  logic     [CNT_W-1:0] count_r;
  logic                 inflight_r;
  idx_t                 inflight_idx_r;

  logic                 head_drop;
  logic                 head_take;
  logic                 next_skip;
  logic                 next_req;
  logic     [DEPTH-1:0] killed;

  assign o_push_ready = count_r != CNT_W'(DEPTH);
  assign o_empty = count_r == '0;

  // request of the oldest entry not yet granted
  assign next_req = valid_r[next_r] && !granted_r[next_r] && !dead_r[next_r] && !filled_r[next_r];
  assign next_skip = valid_r[next_r] && !granted_r[next_r] && (dead_r[next_r] || filled_r[next_r]);

  always_comb begin
    o_rreq = '0;
    o_rreq.valid = next_req;
    o_rreq.preg = preg_r[next_r];
    o_rreq.eg = eg_r[next_r];
    o_rreq.tag = tag_r[next_r];
  end

  // head of the queue
  assign o_valid = valid_r[head_r] && !dead_r[head_r] && filled_r[head_r];
  assign o_owner = owner_r[head_r];
  assign o_data = data_r[head_r];
  assign head_take = o_valid && i_pop;
  assign head_drop = valid_r[head_r] && dead_r[head_r] && (filled_r[head_r] ||
      (!granted_r[head_r] && next_r != head_r));

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      killed[i] = i_kill.valid && valid_r[i] && tag_older(i_kill.tag, tag_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      dead_r <= '0;
      granted_r <= '0;
      filled_r <= '0;
      owner_r <= '0;
      last_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      next_r <= '0;
      count_r <= '0;
      inflight_r <= 1'b0;
      inflight_idx_r <= '0;
    end else begin
      dead_r <= dead_r | killed;

      // request side
      inflight_r <= 1'b0;
      if (next_req && i_rgnt) begin
        granted_r[next_r] <= 1'b1;
        inflight_r <= 1'b1;
        inflight_idx_r <= next_r;
        next_r <= next_r + 1'b1;
      end else if (next_skip || ((head_take || head_drop) && next_r == head_r)) begin
        next_r <= next_r + 1'b1;
      end

      // read data
      if (inflight_r && i_rvalid) begin
        filled_r[inflight_idx_r] <= 1'b1;
      end

      // pop
      if (head_take || head_drop) begin
        valid_r[head_r] <= 1'b0;
        head_r <= head_r + 1'b1;
      end

      // push
      if (i_push && o_push_ready) begin
        valid_r[tail_r] <= 1'b1;
        dead_r[tail_r] <= i_kill.valid && tag_older(i_kill.tag, i_push_tag);
        granted_r[tail_r] <= 1'b0;
        filled_r[tail_r] <= i_push_skip;
        owner_r[tail_r] <= i_push_owner;
        last_r[tail_r] <= i_push_last;
        tail_r <= tail_r + 1'b1;
      end

      count_r <= count_r + CNT_W'(i_push && o_push_ready) - CNT_W'(head_take || head_drop);
    end
  end

  // payload needs no reset
  always_ff @(posedge i_clk) begin
    if (i_push && o_push_ready) begin
      tag_r[tail_r]  <= i_push_tag;
      preg_r[tail_r] <= i_push_preg;
      eg_r[tail_r]   <= i_push_eg;
      mark_r[tail_r] <= i_push_mark;
      if (i_push_skip) begin
        data_r[tail_r] <= '0;
      end
    end
    if (inflight_r && i_rvalid) begin
      data_r[inflight_idx_r] <= i_rdata;
    end
  end

  // the read of an entry marked last has returned
  assign o_last_valid = inflight_r && i_rvalid && last_r[inflight_idx_r] && !dead_r[inflight_idx_r];
  assign o_last_mark  = mark_r[inflight_idx_r];

`ifndef SYNTHESIS
  data_follows_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> inflight_r);

  count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH));

  pop_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  push_only_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_push_ready);
`endif

endmodule
