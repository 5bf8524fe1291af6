module scp_lsu_slice #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic [WIDTH-1:0] out_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             take;
  logic             out_free;

  // both sides leave from registers, the skid entry catches the beat taken while out is held
  assign o_ready  = !skid_valid_r && i_rst_n;
  assign o_valid  = out_valid_r && i_rst_n;
  assign o_data   = out_data_r;
  assign take     = i_valid && o_ready;
  assign out_free = !out_valid_r || i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_r  <= skid_valid_r || take;
        skid_valid_r <= 1'b0;
      end else if (take) begin
        skid_valid_r <= 1'b1;
      end
    end
  end

  // payload needs no reset
  always_ff @(posedge i_clk) begin
    if (out_free) begin
      out_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
    if (take && !out_free) begin
      skid_data_r <= i_data;
    end
  end

`ifndef SYNTHESIS
  out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  skid_only_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);

  in_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ));
`endif

endmodule
