module scp_vrf_return
  import scp_pkg::*;
#(
    localparam int unsigned BANK_W  = $clog2(NBANK),
    localparam int unsigned RPORT_W = $clog2(NVRF_RD)
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic     [NBANK-1:0][NVRF_RD-1:0]           i_bank_read,
    input  logic     [NBANK-1:0][NVRF_RD-1:0][DLEN-1:0] i_bank_data,
    input  logic     [  NRP-1:0]                        i_valid,
    input  logic     [  NRP-1:0][ BANK_W-1:0]           i_bank,
    input  logic     [  NRP-1:0][RPORT_W-1:0]           i_port,
    output eg_data_t [  NRP-1:0]                        o_data
);

  always_comb begin
    for (int r = 0; r < NRP; r++) begin
      o_data[r] = i_bank_data[i_bank[r]][i_port[r]];
    end
  end

`ifndef SYNTHESIS
  // bank ports read in the cycle before
  logic [NBANK-1:0][NVRF_RD-1:0] read_r;

  always_ff @(posedge i_clk) begin
    read_r <= i_bank_read;
  end

  for (genvar r = 0; r < NRP; r++) begin : g_assert
    a_port_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid[r] |-> read_r[i_bank[r]][i_port[r]]);

    for (genvar s = r + 1; s < NRP; s++) begin : g_pair
      a_port_distinct :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_valid[r] && i_valid[s] |-> {i_bank[r], i_port[r]} != {i_bank[s], i_port[s]});
    end
  end
`endif

endmodule
