module scp_lsu_fetch_entry
  import scp_pkg::*;
  import scp_lsu_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_push,
    output logic                 o_push_ready,
    input  logic                 i_push_skip,
    input  logic                 i_push_owner,
    input  logic                 i_push_last,
    input  lsu_idx_t             i_push_mark,
    input  preg_t                i_push_preg,
    input  logic      [EG_W-1:0] i_push_eg,
    input  tag_t                 i_push_tag,
    output vrf_rreq_t            o_rreq,
    input  logic                 i_rgnt,
    input  logic                 i_rvalid,
    input  eg_data_t             i_rdata,
    output logic                 o_valid,
    output logic                 o_owner,
    output eg_data_t             o_data,
    input  logic                 i_pop,
    input  kill_t                i_kill,
    output logic                 o_empty,
    output logic                 o_last_valid,
    output lsu_idx_t             o_last_mark
);

  scp_lsu_fetch #(
      .MARK_W(LSU_IDX_W)
  ) u_fetch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .o_push_ready(o_push_ready),
      .i_push_skip (i_push_skip),
      .i_push_owner(i_push_owner),
      .i_push_last (i_push_last),
      .i_push_mark (i_push_mark),
      .i_push_preg (i_push_preg),
      .i_push_eg   (i_push_eg),
      .i_push_tag  (i_push_tag),
      .o_rreq      (o_rreq),
      .i_rgnt      (i_rgnt),
      .i_rvalid    (i_rvalid),
      .i_rdata     (i_rdata),
      .o_valid     (o_valid),
      .o_owner     (o_owner),
      .o_data      (o_data),
      .i_pop       (i_pop),
      .i_kill      (i_kill),
      .o_empty     (o_empty),
      .o_last_valid(o_last_valid),
      .o_last_mark (o_last_mark)
  );

endmodule
