  // both units on the clock and reset ports of the enclosing module
  logic clk;
  logic rst_n;

  assign clk = i_clk;
  assign rst_n = i_rst_n;

  `include "scp_window_link.svh"
  `include "scp_shadow_dut.svh"
  `include "scp_seq_dut.svh"
