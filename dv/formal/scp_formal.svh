`ifndef SCP_FORMAL_SVH
`define SCP_FORMAL_SVH

// Yosys reads only immediate assertions, so every property is an immediate assertion for the
// solver and a concurrent one for Verilator, both from the same expression. The solver's copy is
// combinational, so that an induction step assumes the properties on the state it checks.
//
// The ownership properties are either core invariants or steps. The step tasks prove the steps by
// induction with the core invariants and the order properties assumed, so their result holds on
// every run on which the core invariants hold. Each task proves a few steps and assumes the lower
// ones in the same cycle and the higher ones a cycle late, which is sound by induction over time
// because every step is proved by some task.
//
// The core tasks prove selected core invariants the same way, with the order properties assumed and
// the steps a cycle late. SCP_USE and SCP_STEP_USE drop the other properties from the assumptions,
// which keeps the induction small and leaves a proof that depends only on what it still assumes.
`ifdef FORMAL
`ifdef SCP_OWNER_STEPS
`define SCP_ALWAYS(name, expr) \
  always_comb if (i_rst_n) h_``name : assume (expr);
`define SCP_IMPLY(name, cond, expr) \
  always_comb if (i_rst_n) h_``name : assume (!(cond) || (expr));
`define SCP_CORE(index, name, expr) \
  always_comb if (i_rst_n) h_``name : assume (expr);
`define SCP_STEP(index, name, cond, expr) \
  `SCP_SPLIT(index, name, cond, expr)
`elsif SCP_OWNER_CORE
`define SCP_ALWAYS(name, expr) \
  always_comb if (i_rst_n) h_``name : assume (expr);
`define SCP_IMPLY(name, cond, expr) \
  always_comb if (i_rst_n) h_``name : assume (!(cond) || (expr));
`define SCP_CORE(index, name, expr) \
  `SCP_SPLIT(index, name, 1'b1, expr)
`define SCP_STEP(index, name, cond, expr) \
  if (`SCP_STEP_USE & (1 << index)) \
    `SCP_LATE(name, cond, expr)
`else
`define SCP_ALWAYS(name, expr) \
  always_comb if (i_rst_n) f_``name : assert (expr);
`define SCP_IMPLY(name, cond, expr) \
  always_comb if (i_rst_n) f_``name : assert (!(cond) || (expr));
`define SCP_CORE(index, name, expr) \
  always_comb if (i_rst_n) f_``name : assert (expr);
`define SCP_STEP(index, name, cond, expr) \
  always_comb if (i_rst_n) f_``name : assert (!(cond) || (expr));
`endif
`define SCP_LATE(name, cond, expr) \
  if (1) begin : g_``name \
    logic proved_r; \
    always_ff @(posedge i_clk) proved_r <= !i_rst_n || !(cond) || (expr); \
    always_comb if (i_rst_n) h_``name : assume (proved_r); \
  end
`define SCP_SPLIT(index, name, cond, expr) \
  if (`SCP_SELECT & (1 << index)) begin : g_``name \
    always_comb if (i_rst_n) f_``name : assert (!(cond) || (expr)); \
  end else if (!(`SCP_USE & (1 << index))) begin : g_``name \
  end else if (index < `SCP_LEVEL) begin : g_``name \
    always_comb if (i_rst_n) h_``name : assume (!(cond) || (expr)); \
  end else \
    `SCP_LATE(name, cond, expr)
`define SCP_COVER(name, expr) \
  always_comb if (i_rst_n) c_``name : cover (expr);
`else
`define SCP_ALWAYS(name, expr) \
  a_``name : assert property (@(posedge i_clk) disable iff (!i_rst_n) (expr));
`define SCP_IMPLY(name, cond, expr) \
  a_``name : assert property (@(posedge i_clk) disable iff (!i_rst_n) (cond) |-> (expr));
`define SCP_CORE(index, name, expr) \
  a_``name : assert property (@(posedge i_clk) disable iff (!i_rst_n) (expr));
`define SCP_STEP(index, name, cond, expr) \
  a_``name : assert property (@(posedge i_clk) disable iff (!i_rst_n) (cond) |-> (expr));
`define SCP_COVER(name, expr) \
  c_``name : cover property (@(posedge i_clk) disable iff (!i_rst_n) (expr));
`endif

`ifndef SCP_SELECT
`define SCP_SELECT (-1)
`endif
`ifndef SCP_LEVEL
`define SCP_LEVEL 0
`endif
`ifndef SCP_USE
`define SCP_USE (-1)
`endif
`ifndef SCP_STEP_USE
`define SCP_STEP_USE (-1)
`endif

`endif
