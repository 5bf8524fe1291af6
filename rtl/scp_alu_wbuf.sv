module scp_alu_wbuf
  import scp_pkg::*;
  import scp_alu_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  alu_write_t                 i_write,
    input  logic       [ALU_SLOTS-1:0] i_rdone_sent,
    input  logic       [ALU_SLOTS-1:0] i_rdone_next,
    input  logic                       i_wgnt,
    input  kill_t                      i_kill,
    output vrf_wr_t                    o_wreq,
    output vrf_wr_t                    o_own,
    output logic                       o_pop,
    output alu_write_t                 o_head,
    output logic                       o_head_killed,
    output logic                       o_second,
    output logic                       o_full
);

  localparam int unsigned WB_DEPTH = 2;

  logic       [WB_DEPTH-1:0] wb_valid_r;
  logic       [WB_DEPTH-1:0] wb_valid_nxt;
  alu_write_t [WB_DEPTH-1:0] wb_r;
  alu_write_t [WB_DEPTH-1:0] wb_nxt;
  logic                      wb_wait_rdone;
  logic                      wb_pop;
  logic                      wb_swap;
  logic       [WB_DEPTH-1:0] wb_killed;
  logic       [WB_DEPTH-1:0] wb_keep;
  logic                      wb_push_ahead;
  logic                      wb_second_ahead;
  logic                      wb_ahead;
  logic                      req_valid_r;
  logic                      req_valid_nxt;

  function automatic logic killed(tag_t tag);
    return i_kill.valid && tag_older(i_kill.tag, tag);
  endfunction

  // the last eg of an instruction is held until its rdone has been reported, so that done never
  // overtakes rdone when several slots finish their reads together. a chained eg moves ahead of an
  // eg of another slot, which may have lost its bank to an older unit, because two lost write ports
  // in a row would miss the chaining target. it moves ahead only if it writes and, when it is the
  // last, its rdone has been sent. one that writes nothing or waits for its rdone would withdraw the
  // request of the eg it passes and gain no write port. the execute stage pushes in the cycle the
  // buffer pops, so that a chained eg does not wait a cycle behind a full buffer.
  always_comb begin
    wb_wait_rdone = wb_r[0].last && !i_rdone_sent[wb_r[0].slot];
    wb_pop = wb_valid_r[0] && !wb_wait_rdone && (!wb_r[0].write || i_wgnt);
    for (int i = 0; i < WB_DEPTH; i++) begin
      wb_killed[i] = wb_valid_r[i] && killed(wb_r[i].tag);
    end
    wb_keep[0] = wb_valid_r[0] && !wb_killed[0] && !wb_pop;
    wb_keep[1] = wb_valid_r[1] && !wb_killed[1];
    wb_push_ahead = i_write.chained && i_write.write &&
        !(i_write.last && !i_rdone_sent[i_write.slot]);
    wb_second_ahead = wb_r[1].chained && wb_r[1].write &&
        !(wb_r[1].last && !i_rdone_sent[wb_r[1].slot]);

    wb_valid_nxt = '0;
    wb_nxt = wb_r;
    if (wb_keep[0]) begin
      wb_valid_nxt[0] = 1'b1;
      if (wb_keep[1]) begin
        wb_valid_nxt[1] = 1'b1;
      end else if (i_push) begin
        wb_valid_nxt[1] = 1'b1;
        wb_nxt[1] = i_write;
      end
    end else if (wb_keep[1]) begin
      wb_valid_nxt[0] = 1'b1;
      wb_nxt[0] = wb_r[1];
      if (i_push) begin
        wb_valid_nxt[1] = 1'b1;
        wb_nxt[1] = i_write;
      end
    end else if (i_push) begin
      wb_valid_nxt[0] = 1'b1;
      wb_nxt[0] = i_write;
    end

    wb_ahead = wb_keep[0] && wb_keep[1] ? wb_second_ahead : wb_push_ahead;
    wb_swap = wb_valid_nxt[1] && wb_ahead && !wb_nxt[0].chained && wb_nxt[1].slot != wb_nxt[0].slot;
    if (wb_swap) wb_nxt = {wb_nxt[0], wb_nxt[1]};

    // the port's request valid leaves from a flop of its own, loaded with the next head's valid,
    // write flag and read-done wait, i_rdone_next being the value that i_rdone_sent takes. the pop
    // and the slots' own-write captures decode the same condition from the head entry.
    req_valid_nxt = wb_valid_nxt[0] && wb_nxt[0].write &&
        !(wb_nxt[0].last && !i_rdone_next[wb_nxt[0].slot]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r  <= '0;
      req_valid_r <= 1'b0;
    end else begin
      wb_valid_r  <= wb_valid_nxt;
      req_valid_r <= req_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_r <= wb_nxt;
  end

  assign o_wreq.valid = req_valid_r;
  assign o_wreq.preg = wb_r[0].preg;
  assign o_wreq.eg = wb_r[0].eg;
  assign o_wreq.tag = wb_r[0].tag;
  assign o_wreq.data = wb_r[0].data;

  assign o_own.valid = wb_valid_r[0] && wb_r[0].write && !wb_wait_rdone;
  assign o_own.preg = wb_r[0].preg;
  assign o_own.eg = wb_r[0].eg;
  assign o_own.tag = wb_r[0].tag;
  assign o_own.data = wb_r[0].data;

  assign o_pop = wb_pop;
  assign o_head = wb_r[0];
  assign o_head_killed = wb_killed[0];
  assign o_second = wb_valid_r[1];
  assign o_full = wb_keep[0] && wb_keep[1];

`ifndef SYNTHESIS
  a_wb_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_valid_r[1] |-> wb_valid_r[0]);
  a_wb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !(wb_keep[0] && wb_keep[1]));
  a_wb_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_swap |->
      wb_nxt[0].slot != wb_nxt[1].slot);
  a_wreq_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wreq.valid == o_own.valid);
  a_wb_swap_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_swap |=> o_wreq.valid);

  logic wreq_waiting;
  logic [TAG_W+PREG_W+EG_W-1:0] wreq_target;
  assign wreq_waiting = o_wreq.valid && !i_wgnt && !killed(o_wreq.tag);
  assign wreq_target  = {o_wreq.tag, o_wreq.preg, o_wreq.eg};

  a_wreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wreq_waiting |=>
      o_wreq.valid && ($stable(
      wreq_target
  ) || wb_r[0].chained && !$past(
      wb_r[0].chained
  )));
`endif

endmodule
