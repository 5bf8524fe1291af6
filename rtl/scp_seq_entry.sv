module scp_seq_entry
  import scp_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_write,
    input  logic  [$clog2(ENTRIES)-1:0] i_index,
    input  ruop_t                       i_uop,
    output ruop_t [        ENTRIES-1:0] o_entry
);

  // window payload, written at rename only
  ruop_t [ENTRIES-1:0] entry_r;

  // an entry that goes to no unit keeps its response data in the scalar field, which only units read,
  // so the window holds no separate response word
  function automatic ruop_t fold(ruop_t entry);
    ruop_t folded;
    folded = entry;
    if (entry.u.unit == UNIT_NONE) folded.u.scalar = entry.u.ldata;
    folded.u.ldata = '0;
    return folded;
  endfunction

  assign o_entry = entry_r;

  // the payload has no reset because every use of it is qualified by valid_r or the window pointers
  always_ff @(posedge i_clk) begin
    if (i_write) entry_r[i_index] <= fold(i_uop);
  end

`ifndef SYNTHESIS

  a_push_unit_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write && i_uop.u.unit != UNIT_NONE |-> i_uop.u.ldata == '0);

`endif

endmodule
