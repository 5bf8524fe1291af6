module scp_unit_store
  import scp_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input  logic                                     i_clk,
    input  logic [NBANK-1:0][LANE_W-1:0]             i_bus_data,
    input  logic [  NRP-1:0][LANE_W-1:0]             i_read_data,
    input  logic [DEPTH-1:0][   NRP-1:0][ NBANK-1:0] i_take_bus,
    input  logic [DEPTH-1:0][   NRP-1:0]             i_take_read,
    input  logic [DEPTH-1:0][   NRP-1:0]             i_take_spare,
    output logic [DEPTH-1:0][   NRP-1:0][LANE_W-1:0] o_data
);

  logic [DEPTH-1:0][NRP-1:0][LANE_W-1:0] data_r;
  logic [DEPTH-1:0][NRP-1:0][LANE_W-1:0] data_nxt;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      for (int p = 0; p < NRP; p++) begin
        logic [LANE_W-1:0] captured;
        captured = '0;
        for (int b = 0; b < NBANK; b++) begin
          captured = captured | ({LANE_W{i_take_bus[e][p][b]}} & i_bus_data[b]);
        end
        if (i_take_read[e][p]) begin
          data_nxt[e][p] = i_read_data[p];
        end else if (i_take_spare[e][p]) begin
          data_nxt[e][p] = i_read_data[NRP-1];
        end else if (i_take_bus[e][p] != '0) begin
          data_nxt[e][p] = captured;
        end else begin
          data_nxt[e][p] = data_r[e][p];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= data_nxt;
  end

  assign o_data = data_r;

`ifndef SYNTHESIS
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry_check
    for (genvar p = 0; p < NRP; p++) begin : g_operand_check
      a_one_source :
      assert property (@(posedge i_clk) $onehot0(
          {i_take_bus[e][p], i_take_read[e][p], i_take_spare[e][p]}
      ));
    end
  end
`endif

endmodule
