module scp_perm_wbuf
  import scp_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_push,
    input  preg_t               i_preg,
    input  logic     [EG_W-1:0] i_eg,
    input  tag_t                i_tag,
    input  eg_data_t            i_data,
    input  logic                i_write,
    input  logic                i_last,
    output logic                o_room,
    output logic                o_empty,
    output vrf_wr_t             o_wreq,
    input  logic                i_wgnt,
    input  kill_t               i_kill,
    output logic                o_done_valid,
    output tag_t                o_done_tag
);

  localparam int unsigned DEPTH = 2;

  typedef struct packed {
    preg_t           preg;
    logic [EG_W-1:0] eg;
    tag_t            tag;
    eg_data_t        data;
    logic            write;
    logic            last;
  } entry_t;

  logic   [DEPTH-1:0] valid_r;
  logic   [DEPTH-1:0] valid_nxt;
  entry_t [DEPTH-1:0] entry_r;
  entry_t [DEPTH-1:0] entry_nxt;
  entry_t             incoming;
  logic               pop;
  logic   [DEPTH-1:0] entry_killed;

  function automatic logic killed(tag_t tag);
    return i_kill.valid && tag_older(i_kill.tag, tag);
  endfunction

  assign incoming = '{
          preg: i_preg,
          eg: i_eg,
          tag: i_tag,
          data: i_data,
          write: i_write,
          last: i_last
      };

  // two entries, the head at index 0
  always_comb begin
    pop = valid_r[0] && (!entry_r[0].write || i_wgnt);
    for (int i = 0; i < DEPTH; i++) begin
      entry_killed[i] = valid_r[i] && killed(entry_r[i].tag);
    end

    valid_nxt = '0;
    entry_nxt = entry_r;
    if (valid_r[0] && !pop && !entry_killed[0]) begin
      valid_nxt[0] = 1'b1;
      if (valid_r[1] && !entry_killed[1]) begin
        valid_nxt[1] = 1'b1;
      end else if (i_push) begin
        valid_nxt[1] = 1'b1;
        entry_nxt[1] = incoming;
      end
    end else if (valid_r[1] && !entry_killed[1]) begin
      valid_nxt[0] = 1'b1;
      entry_nxt[0] = entry_r[1];
      if (i_push) begin
        valid_nxt[1] = 1'b1;
        entry_nxt[1] = incoming;
      end
    end else if (i_push) begin
      valid_nxt[0] = 1'b1;
      entry_nxt[0] = incoming;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  assign o_room = !valid_r[1];
  assign o_empty = valid_r == '0;

  assign o_wreq.valid = valid_r[0] && entry_r[0].write;
  assign o_wreq.preg = entry_r[0].preg;
  assign o_wreq.eg = entry_r[0].eg;
  assign o_wreq.tag = entry_r[0].tag;
  assign o_wreq.data = entry_r[0].data;

  assign o_done_valid = pop && entry_r[0].last && !entry_killed[0];
  assign o_done_tag = entry_r[0].tag;

`ifndef SYNTHESIS
  logic                         waiting;
  logic [TAG_W+PREG_W+EG_W-1:0] target;
  assign waiting = o_wreq.valid && !i_wgnt && !killed(o_wreq.tag);
  assign target  = {o_wreq.tag, o_wreq.preg, o_wreq.eg};

  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> valid_r[0]);
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room);
  a_push_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !killed(i_tag));
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiting |=> o_wreq.valid && $stable(
      target
  ));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wgnt |-> o_wreq.valid);
`endif

endmodule
