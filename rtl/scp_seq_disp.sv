module scp_seq_disp
  import scp_pkg::*;
#(
    parameter int unsigned UNIT = 0
) (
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

  localparam int unsigned IDX_W = $clog2(WIN);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [WIN-1:0] wmask_t;

  wmask_t from_head;
  wmask_t cand;

  function automatic wmask_t first_one(wmask_t vector);
    wmask_t onehot;
    logic   seen;
    onehot = '0;
    seen   = 1'b0;
    for (int i = 0; i < WIN; i++) begin
      onehot[i] = vector[i] && !seen;
      seen = seen || vector[i];
    end
    return onehot;
  endfunction

  // age order: entries from the head index up are older than those below it
  always_comb begin
    for (int i = 0; i < WIN; i++) from_head[i] = idx_t'(i) >= i_head_idx;
  end

  // nothing younger than a known trap at the commit point is dispatched, since it is about to be killed
  always_comb begin
    for (int i = 0; i < WIN; i++) begin
      cand[i] = i_valid[i] && !i_dispatched[i] && i_entry[i].u.unit == unit_e'(UNIT);
    end
    o_sel   = (|(cand & from_head)) ? first_one(cand & from_head) : first_one(cand);
    o_valid = |cand && !i_trap_seen;
    o_uop   = '0;
    for (int i = 0; i < WIN; i++) begin
      if (o_sel[i]) o_uop = o_uop | i_entry[i];
    end
  end

`ifndef SYNTHESIS

  // no older undispatched entry of the same unit is left behind
  function automatic logic oldest_of_unit(wmask_t select, wmask_t valid, wmask_t dispatched,
                                          ruop_t [WIN-1:0] entries, unit_e unit);
    logic ok;
    ok = 1'b1;
    for (int s = 0; s < WIN; s++) begin
      for (int i = 0; i < WIN; i++) begin
        if (select[s] && valid[i] && !dispatched[i] && entries[i].u.unit == unit && tag_older(
                entries[i].tag, entries[s].tag
            )) begin
          ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  logic sel_onehot;
  logic sel_oldest;

  assign sel_onehot = $onehot(o_sel);
  assign sel_oldest = oldest_of_unit(o_sel, i_valid, i_dispatched, i_entry, unit_e'(UNIT));

  // dispatch in order, to this unit only
  a_disp_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> sel_onehot);
  a_disp_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> sel_oldest);
  a_disp_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_uop.u.unit == unit_e'(UNIT));

`endif

endmodule
