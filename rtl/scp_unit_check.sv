`ifndef SYNTHESIS
module scp_unit_check
  import scp_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_accept,
    input tag_t                            i_accept_tag,
    input logic                            i_accept_wr_vd,
    input logic  [        3:0]             i_accept_nreg,
    input logic  [MAX_GRP-1:0][PREG_W-1:0] i_accept_pvd,
    input logic                            i_write,
    input preg_t                           i_write_preg,
    input logic  [   EG_W-1:0]             i_write_eg,
    input logic                            i_done_valid,
    input tag_t                            i_done_tag
);

  // destination egs written by each instruction
  typedef struct packed {
    logic                           wr_vd;
    logic [3:0]                     nreg;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd;
  } group_t;

  group_t [2**TAG_W-1:0] issued_r;
  logic [NPHYS*EG_PER_REG-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      issued_r[i_accept_tag] <= '{wr_vd: i_accept_wr_vd, nreg: i_accept_nreg, pvd: i_accept_pvd};
      for (int r = 0; r < MAX_GRP; r++) begin
        if (r < int'(i_accept_nreg) && i_accept_wr_vd) begin
          for (int e = 0; e < EG_PER_REG; e++) written_r[{i_accept_pvd[r], EG_W'(e)}] <= 1'b0;
        end
      end
    end
    if (i_write) written_r[{i_write_preg, i_write_eg}] <= 1'b1;
  end

  function automatic logic group_written(group_t group);
    logic complete;
    complete = 1'b1;
    for (int r = 0; r < MAX_GRP; r++) begin
      if (r < int'(group.nreg) && group.wr_vd) begin
        for (int e = 0; e < EG_PER_REG; e++) begin
          complete = complete && written_r[{group.pvd[r], EG_W'(e)}];
        end
      end
    end
    return complete;
  endfunction

  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !written_r[{
    i_write_preg, i_write_eg
  }]);
  a_done_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> group_written(
      issued_r[i_done_tag]
  ));

endmodule
`endif
