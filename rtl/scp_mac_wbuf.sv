module scp_mac_wbuf
  import scp_pkg::*;
  import scp_mac_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_push,
    input  mac_write_t          i_write,
    input  logic                i_wgnt,
    input  kill_t               i_kill,
    output vrf_wr_t             o_wreq,
    output logic                o_pop,
    output mac_write_t          o_head,
    output logic       [WB_W:0] o_count
);

  logic       [WB_DEPTH-1:0] wb_valid_r;
  logic       [WB_DEPTH-1:0] wb_valid_nxt;
  mac_write_t [WB_DEPTH-1:0] wb_r;
  mac_write_t [WB_DEPTH-1:0] wb_nxt;
  logic       [WB_DEPTH-1:0] wb_killed;
  logic       [WB_DEPTH-1:0] wb_keep;
  logic                      wb_pop;

  // write buffer. entries shift towards entry 0, so that the write request leaves straight from a
  // register. killed entries are always the youngest, so the kept ones stay in front.
  always_comb begin
    wb_pop = wb_valid_r[0] && i_wgnt;
    for (int i = 0; i < WB_DEPTH; i++) begin
      wb_killed[i] = wb_valid_r[i] && i_kill.valid && tag_older(i_kill.tag, wb_r[i].tag);
      wb_keep[i]   = wb_valid_r[i] && !wb_killed[i];
    end

    wb_valid_nxt = '0;
    wb_nxt = wb_r;
    for (int i = 0; i < WB_DEPTH; i++) begin
      if (!wb_pop) begin
        wb_valid_nxt[i] = wb_keep[i];
      end else if (i + 1 < WB_DEPTH) begin
        wb_valid_nxt[i] = wb_keep[i+1];
        wb_nxt[i] = wb_r[i+1];
      end
    end

    // every free entry takes the new one, and the first of them becomes valid
    if (i_push) begin
      for (int i = 0; i < WB_DEPTH; i++) begin
        if (!wb_valid_nxt[i]) wb_nxt[i] = i_write;
      end
      wb_valid_nxt = {wb_valid_nxt[WB_DEPTH-2:0], 1'b1} | wb_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= '0;
    end else begin
      wb_valid_r <= wb_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_r <= wb_nxt;
  end

  assign o_wreq.valid = wb_valid_r[0];
  assign o_wreq.preg = wb_r[0].preg;
  assign o_wreq.eg = wb_r[0].eg;
  assign o_wreq.tag = wb_r[0].tag;
  assign o_wreq.data = wb_r[0].data;

  assign o_pop = wb_pop;
  assign o_head = wb_r[0];

  always_comb begin
    o_count = '0;
    for (int i = 0; i < WB_DEPTH; i++) begin
      o_count = o_count + (WB_W + 1)'(wb_valid_r[i]);
    end
  end

`ifndef SYNTHESIS
  a_wb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |->
      o_count < (WB_W + 1)'(WB_DEPTH) || wb_pop);
  a_wb_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((wb_valid_r >> 1) & ~wb_valid_r) == '0);
  a_wreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wreq.valid && !i_wgnt && !(
      i_kill.valid && tag_older(
      i_kill.tag, o_wreq.tag
  )) |=> o_wreq.valid && $stable(
      {o_wreq.tag, o_wreq.preg, o_wreq.eg}
  ));
`endif

endmodule
