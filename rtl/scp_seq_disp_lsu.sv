module scp_seq_disp_lsu
  import scp_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  ruop_t [        WIN-1:0] i_entry,
    input  logic  [        WIN-1:0] i_valid,
    input  logic  [        WIN-1:0] i_dispatched,
    input  logic  [$clog2(WIN)-1:0] i_head_idx,
    input  logic                    i_trap_seen,
    output logic                    o_valid,
    output ruop_t                   o_uop,
    output logic  [        WIN-1:0] o_sel
);

  scp_seq_disp #(
      .UNIT(int'(UNIT_LSU))
  ) u_disp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_entry     (i_entry),
      .i_valid     (i_valid),
      .i_dispatched(i_dispatched),
      .i_head_idx  (i_head_idx),
      .i_trap_seen (i_trap_seen),
      .o_valid     (o_valid),
      .o_uop       (o_uop),
      .o_sel       (o_sel)
  );

endmodule
