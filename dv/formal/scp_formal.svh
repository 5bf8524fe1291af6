`ifndef SCP_FORMAL_SVH
`define SCP_FORMAL_SVH

// Yosys reads only immediate assertions, so every property is an immediate assertion for the
// solver and a concurrent one for Verilator, both from the same expression. The solver's copy is
// combinational, so that an induction step assumes the properties on the state it checks.
`ifdef FORMAL
`define SCP_ALWAYS(name, expr) \
  always_comb if (i_rst_n) f_``name : assert (expr);
`define SCP_IMPLY(name, cond, expr) \
  always_comb if (i_rst_n) f_``name : assert (!(cond) || (expr));
`define SCP_COVER(name, expr) \
  always_comb if (i_rst_n) c_``name : cover (expr);
`else
`define SCP_ALWAYS(name, expr) \
  a_``name : assert property (@(posedge i_clk) disable iff (!i_rst_n) (expr));
`define SCP_IMPLY(name, cond, expr) \
  a_``name : assert property (@(posedge i_clk) disable iff (!i_rst_n) (cond) |-> (expr));
`define SCP_COVER(name, expr) \
  c_``name : cover property (@(posedge i_clk) disable iff (!i_rst_n) (expr));
`endif

`endif
