module scp_perm_report
  import scp_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_accept,
    // the write check takes a few fields of the uop
    /* verilator lint_off UNUSEDSIGNAL */
    input  ruop_t                i_accept_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 i_rdone,
    input  tag_t                 i_rdone_tag,
    input  logic                 i_push,
    input  preg_t                i_preg,
    input  logic      [EG_W-1:0] i_eg,
    input  tag_t                 i_tag,
    input  eg_data_t             i_data,
    input  logic                 i_write,
    input  logic                 i_last,
    input  logic                 i_scalar,
    input  logic      [XLEN-1:0] i_scalar_data,
    output logic                 o_room,
    output vrf_wr_t              o_wreq,
    input  logic                 i_wgnt,
    input  kill_t                i_kill,
    output unit_rpt_t            o_rpt
);

  // write buffer
  logic done_valid;
  tag_t done_tag;
  logic empty;

  scp_perm_wbuf u_wbuf (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_preg      (i_preg),
      .i_eg        (i_eg),
      .i_tag       (i_tag),
      .i_data      (i_data),
      .i_write     (i_write),
      .i_last      (i_last),
      .o_room      (o_room),
      .o_empty     (empty),
      .o_wreq      (o_wreq),
      .i_wgnt      (i_wgnt),
      .i_kill      (i_kill),
      .o_done_valid(done_valid),
      .o_done_tag  (done_tag)
  );

  // reports
  unit_rpt_t rpt_nxt;
  unit_rpt_t rpt_r;

  always_comb begin
    rpt_nxt = '0;
    if (i_rdone) begin
      rpt_nxt.rdone_valid = 1'b1;
      rpt_nxt.rdone_tag   = i_rdone_tag;
    end
    if (done_valid) begin
      rpt_nxt.done_valid = 1'b1;
      rpt_nxt.done_tag   = done_tag;
    end
    if (i_scalar) begin
      rpt_nxt.st_valid = 1'b1;
      rpt_nxt.st_tag   = i_tag;
      rpt_nxt.st_data  = i_scalar_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rpt_r <= '0;
    end else begin
      rpt_r <= rpt_nxt;
    end
  end

  assign o_rpt = rpt_r;

`ifndef SYNTHESIS
  scp_unit_check u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_accept      (i_accept),
      .i_accept_tag  (i_accept_uop.tag),
      .i_accept_wr_vd(i_accept_uop.u.wr_vd),
      .i_accept_nreg (i_accept_uop.u.nreg_vd),
      .i_accept_pvd  (i_accept_uop.pvd),
      .i_write       (o_wreq.valid && i_wgnt),
      .i_write_preg  (o_wreq.preg),
      .i_write_eg    (o_wreq.eg),
      .i_done_valid  (rpt_r.done_valid),
      .i_done_tag    (rpt_r.done_tag)
  );

  a_wb_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty |-> !o_wreq.valid);
  a_scalar_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scalar |-> i_push && i_last);
`endif

endmodule
