module scp_lsu_wbuf
  import scp_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  kill_t   i_kill,
    input  vrf_wr_t i_wreq,
    output logic    o_wgnt,
    output vrf_wr_t o_wreq,
    input  logic    i_wgnt,
    output logic    o_out_valid,
    output tag_t    o_out_tag,
    output logic    o_skid_valid,
    output tag_t    o_skid_tag
);

  vrf_wr_t out_r;
  vrf_wr_t skid_r;
  logic    in_killed;
  logic    out_killed;
  logic    skid_killed;
  logic    out_free;

  assign in_killed = i_kill.valid && tag_older(i_kill.tag, i_wreq.tag);
  assign out_killed = i_kill.valid && tag_older(i_kill.tag, out_r.tag);
  assign skid_killed = i_kill.valid && tag_older(i_kill.tag, skid_r.tag);

  // Never grant a killed write, just as the register file does not, because the drain and the
  // engine drop their killed writes on their own.
  assign o_wgnt = i_wreq.valid && !skid_r.valid && !in_killed;
  assign out_free = !out_r.valid || i_wgnt || out_killed;

  assign o_wreq = out_r;
  assign o_out_valid = out_r.valid;
  assign o_out_tag = out_r.tag;
  assign o_skid_valid = skid_r.valid;
  assign o_skid_tag = skid_r.tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r  <= '0;
      skid_r <= '0;
    end else begin
      if (out_free) begin
        if (skid_r.valid) begin
          out_r <= skid_r;
          out_r.valid <= !skid_killed;
        end else begin
          out_r <= i_wreq;
          out_r.valid <= o_wgnt;
        end
        skid_r.valid <= 1'b0;
      end else if (o_wgnt) begin
        skid_r <= i_wreq;
      end else if (skid_killed) begin
        skid_r.valid <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  out_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wreq.valid && !i_wgnt && !i_kill.valid |=> o_wreq.valid && $stable(
      o_wreq
  ));

  skid_behind_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_r.valid |-> out_r.valid);

  killed_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_killed && out_r.valid && skid_r.valid |->
      skid_killed);

  granted_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wgnt |-> o_wreq.valid && !out_killed);
`endif

endmodule
