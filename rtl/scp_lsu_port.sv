module scp_lsu_port
  import scp_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_el_own_old,
    input  logic                  i_el_own_st,
    input  logic                  i_rob_arvalid,
    output logic                  o_rob_arready,
    input  logic [  AXI_ID_W-1:0] i_rob_arid,
    input  logic [AXI_ADDR_W-1:0] i_rob_araddr,
    input  logic [           7:0] i_rob_arlen,
    input  logic [           2:0] i_rob_arsize,
    input  logic [           1:0] i_rob_arburst,
    output logic                  o_rob_rvalid,
    input  logic                  i_rob_rready,
    input  logic                  i_el_arvalid,
    output logic                  o_el_arready,
    input  logic [  AXI_ID_W-1:0] i_el_arid,
    input  logic [AXI_ADDR_W-1:0] i_el_araddr,
    input  logic [           2:0] i_el_arsize,
    output logic                  o_el_rvalid,
    input  logic                  i_el_rready,
    output logic [  AXI_ID_W-1:0] o_r_id,
    output logic [AXI_DATA_W-1:0] o_r_data,
    output logic [           1:0] o_r_resp,
    output logic                  o_r_last,
    input  logic                  i_st_awvalid,
    output logic                  o_st_awready,
    input  logic [  AXI_ID_W-1:0] i_st_awid,
    input  logic [AXI_ADDR_W-1:0] i_st_awaddr,
    input  logic [           7:0] i_st_awlen,
    input  logic [           2:0] i_st_awsize,
    input  logic [           1:0] i_st_awburst,
    input  logic                  i_st_wvalid,
    output logic                  o_st_wready,
    input  logic [AXI_DATA_W-1:0] i_st_wdata,
    input  logic [AXI_STRB_W-1:0] i_st_wstrb,
    input  logic                  i_st_wlast,
    output logic                  o_st_bvalid,
    input  logic                  i_st_bready,
    input  logic                  i_el_awvalid,
    output logic                  o_el_awready,
    input  logic [AXI_ADDR_W-1:0] i_el_awaddr,
    input  logic [           2:0] i_el_awsize,
    input  logic                  i_el_wvalid,
    output logic                  o_el_wready,
    input  logic [AXI_DATA_W-1:0] i_el_wdata,
    input  logic [AXI_STRB_W-1:0] i_el_wstrb,
    output logic                  o_el_bvalid,
    input  logic                  i_el_bready,
    output logic [  AXI_ID_W-1:0] o_b_id,
    output logic [           1:0] o_b_resp,
    output logic                  o_busy,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp
);

  localparam int unsigned AR_W = AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2;
  localparam int unsigned R_W = AXI_ID_W + AXI_DATA_W + 2 + 1;
  localparam int unsigned W_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam int unsigned B_W = AXI_ID_W + 2;

  // Every channel is registered both ways at the ports, so that no AXI input reaches a macro or
  // control state and no output leaves from logic. The engine owns the channels while it runs.
  logic            ar_valid;
  logic            ar_ready;
  logic [AR_W-1:0] ar_data;
  logic            r_valid;
  logic            r_ready;
  logic [ R_W-1:0] r_data;
  logic            aw_valid;
  logic            aw_ready;
  logic [AR_W-1:0] aw_data;
  logic            w_valid;
  logic            w_ready;
  logic [ W_W-1:0] w_data;
  logic            b_valid;
  logic            b_ready;
  logic [ B_W-1:0] b_data;

  // read address
  assign ar_valid = i_el_own_old ? i_el_arvalid : i_rob_arvalid;
  assign ar_data = i_el_own_old ? {i_el_arid, i_el_araddr, 8'd0, i_el_arsize, i_rob_arburst} :
      {i_rob_arid, i_rob_araddr, i_rob_arlen, i_rob_arsize, i_rob_arburst};
  assign o_rob_arready = !i_el_own_old && ar_ready;
  assign o_el_arready = i_el_own_old && ar_ready;

  scp_lsu_slice #(
      .WIDTH(AR_W)
  ) u_ar (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ar_valid),
      .o_ready(ar_ready),
      .i_data (ar_data),
      .o_valid(o_axi_arvalid),
      .i_ready(i_axi_arready),
      .o_data ({o_axi_arid, o_axi_araddr, o_axi_arlen, o_axi_arsize, o_axi_arburst})
  );

  // read data
  scp_lsu_slice #(
      .WIDTH(R_W)
  ) u_r (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_axi_rvalid),
      .o_ready(o_axi_rready),
      .i_data ({i_axi_rid, i_axi_rdata, i_axi_rresp, i_axi_rlast}),
      .o_valid(r_valid),
      .i_ready(r_ready),
      .o_data (r_data)
  );

  assign {o_r_id, o_r_data, o_r_resp, o_r_last} = r_data;
  assign o_rob_rvalid = !i_el_own_old && r_valid;
  assign o_el_rvalid = i_el_own_old && r_valid;
  assign r_ready = i_el_own_old ? i_el_rready : i_rob_rready;

  // write address
  assign aw_valid = i_el_own_st ? i_el_awvalid : i_st_awvalid;
  assign aw_data = i_el_own_st ? {i_st_awid, i_el_awaddr, 8'd0, i_el_awsize, i_st_awburst} :
      {i_st_awid, i_st_awaddr, i_st_awlen, i_st_awsize, i_st_awburst};
  assign o_st_awready = !i_el_own_st && aw_ready;
  assign o_el_awready = i_el_own_st && aw_ready;

  scp_lsu_slice #(
      .WIDTH(AR_W)
  ) u_aw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_valid),
      .o_ready(aw_ready),
      .i_data (aw_data),
      .o_valid(o_axi_awvalid),
      .i_ready(i_axi_awready),
      .o_data ({o_axi_awid, o_axi_awaddr, o_axi_awlen, o_axi_awsize, o_axi_awburst})
  );

  // write data
  assign w_valid = i_el_own_st ? i_el_wvalid : i_st_wvalid;
  assign w_data = i_el_own_st ? {i_el_wdata, i_el_wstrb, 1'b1} :
      {i_st_wdata, i_st_wstrb, i_st_wlast};
  assign o_st_wready = !i_el_own_st && w_ready;
  assign o_el_wready = i_el_own_st && w_ready;

  scp_lsu_slice #(
      .WIDTH(W_W)
  ) u_w (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_valid),
      .o_ready(w_ready),
      .i_data (w_data),
      .o_valid(o_axi_wvalid),
      .i_ready(i_axi_wready),
      .o_data ({o_axi_wdata, o_axi_wstrb, o_axi_wlast})
  );

  // write response
  scp_lsu_slice #(
      .WIDTH(B_W)
  ) u_b (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_axi_bvalid),
      .o_ready(o_axi_bready),
      .i_data ({i_axi_bid, i_axi_bresp}),
      .o_valid(b_valid),
      .i_ready(b_ready),
      .o_data (b_data)
  );

  assign {o_b_id, o_b_resp} = b_data;
  assign o_st_bvalid = !i_el_own_st && b_valid;
  assign o_el_bvalid = i_el_own_st && b_valid;
  assign b_ready = i_el_own_st ? i_el_bready : i_st_bready;

  assign o_busy = o_axi_arvalid || r_valid || o_axi_awvalid || o_axi_wvalid || b_valid;

`ifndef SYNTHESIS
  // R and B are never held, because every read has its reorder space and every write its count
  r_never_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid |-> r_ready);

  b_never_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid |-> b_ready);

  // the owner changes only while its channels are empty
  read_owner_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_el_own_old != $past(
      i_el_own_old
  ) |-> !r_valid);

  write_owner_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_el_own_st != $past(
      i_el_own_st
  ) |-> !b_valid);
`endif

endmodule
