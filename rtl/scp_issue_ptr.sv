module scp_issue_ptr #(
    parameter int unsigned DEPTH = 4
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_clear,
    input  logic                     i_push,
    input  logic                     i_pop,
    output logic [$clog2(DEPTH)-1:0] o_head,
    output logic [$clog2(DEPTH)-1:0] o_tail,
    output logic                     o_empty,
    output logic                     o_full
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [  PTR_W-1:0] head_r;
  logic [  PTR_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) tail_r <= tail_r + 1'b1;
      if (i_pop) head_r <= head_r + 1'b1;
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  assign o_head  = head_r;
  assign o_tail  = tail_r;
  assign o_empty = count_r == '0;
  assign o_full  = count_r == COUNT_W'(DEPTH);

`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));
  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r - head_r == count_r[PTR_W-1:0]);
`endif

endmodule
