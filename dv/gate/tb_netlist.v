`timescale 1ns / 1ps

module tb_netlist (
    input clk,
    input rst_n,

    input         issue_valid,
    output        issue_ready,
    input  [31:0] issue_insn,
    input  [31:0] issue_opa,
    input  [31:0] issue_opb,

    output        resp_valid,
    input         resp_ready,
    output        resp_trap,
    output [ 4:0] resp_cause,
    output [31:0] resp_data,

    output        axi_arvalid,
    input         axi_arready,
    output [ 3:0] axi_arid,
    output [31:0] axi_araddr,
    output [ 7:0] axi_arlen,
    output [ 2:0] axi_arsize,
    output [ 1:0] axi_arburst,
    output        axi_arlock,
    output [ 3:0] axi_arcache,
    output [ 2:0] axi_arprot,

    input          axi_rvalid,
    output         axi_rready,
    input  [  3:0] axi_rid,
    input  [255:0] axi_rdata,
    input  [  1:0] axi_rresp,
    input          axi_rlast,

    output        axi_awvalid,
    input         axi_awready,
    output [ 3:0] axi_awid,
    output [31:0] axi_awaddr,
    output [ 7:0] axi_awlen,
    output [ 2:0] axi_awsize,
    output [ 1:0] axi_awburst,
    output        axi_awlock,
    output [ 3:0] axi_awcache,
    output [ 2:0] axi_awprot,

    output         axi_wvalid,
    input          axi_wready,
    output [255:0] axi_wdata,
    output [ 31:0] axi_wstrb,
    output         axi_wlast,

    input        axi_bvalid,
    output       axi_bready,
    input  [3:0] axi_bid,
    input  [1:0] axi_bresp,

    output irq_buserr,
    output idle
);

  assign axi_arlock  = 1'b0;
  assign axi_arcache = 4'b0011;
  assign axi_arprot  = 3'b000;
  assign axi_awlock  = 1'b0;
  assign axi_awcache = 4'b0011;
  assign axi_awprot  = 3'b000;

  // as in tb_top, the unit stays in reset until the testbench first drives reset low
  reg  reset_seen;
  wire unit_rst_n;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign unit_rst_n = rst_n & reset_seen;

  // write-bus, kill and rename probes taken from the unit ports of scp_vrf and scp_seq, which synthesis
  // keeps. The offsets follow vrf_wr_t and kill_t of scp_pkg. The fields of an idle bank are forced to
  // zero because they may hold X, which the testbench cannot read as a number.
  localparam integer NBANK = 4;
  localparam integer PREG_W = 6;
  localparam integer EG_W = 2;
  localparam integer TAG_W = 6;
  localparam integer DLEN = 256;
  localparam integer WRITE_W = 1 + PREG_W + EG_W + TAG_W + DLEN;
  localparam integer TAG_AT = DLEN;
  localparam integer EG_AT = TAG_AT + TAG_W;
  localparam integer PREG_AT = EG_AT + EG_W;
  localparam integer VALID_AT = PREG_AT + PREG_W;

  wire [NBANK*WRITE_W-1:0] write_bus;
  wire [          TAG_W:0] kill;

  wire [        NBANK-1:0] probe_write_valid;
  wire [  NBANK*TAG_W-1:0] probe_write_tag;
  wire [   NBANK*EG_W-1:0] probe_write_eg;
  wire [ NBANK*PREG_W-1:0] probe_write_preg;
  wire [   NBANK*DLEN-1:0] probe_write_data;
  wire                     probe_kill_valid;
  wire [        TAG_W-1:0] probe_kill_tag;
  wire                     probe_ren_valid;
  wire [        TAG_W-1:0] probe_ren_tag;

  assign write_bus = u_vpu.u_vrf.o_wbus;
  assign kill      = u_vpu.u_seq.o_kill;

  genvar bank;
  generate
    for (bank = 0; bank < NBANK; bank = bank + 1) begin : g_probe
      wire valid = write_bus[bank*WRITE_W+VALID_AT];

      assign probe_write_valid[bank] = valid;
      assign probe_write_tag[bank*TAG_W+:TAG_W] = valid ? write_bus[bank*WRITE_W+TAG_AT+:TAG_W] : {TAG_W{1'b0}};
      assign probe_write_eg[bank*EG_W+:EG_W] = valid ? write_bus[bank*WRITE_W+EG_AT+:EG_W] : {EG_W{1'b0}};
      assign probe_write_preg[bank*PREG_W+:PREG_W] = valid ? write_bus[bank*WRITE_W+PREG_AT+:PREG_W] : {PREG_W{1'b0}};
      assign probe_write_data[bank*DLEN+:DLEN] = valid ? write_bus[bank*WRITE_W+:DLEN] : {DLEN{1'b0}};
    end
  endgenerate

  assign probe_kill_valid = kill[TAG_W];
  assign probe_kill_tag   = probe_kill_valid ? kill[TAG_W-1:0] : {TAG_W{1'b0}};

  // window entries as the sequencer takes them, each with the tag it gives
  assign probe_ren_valid  = u_vpu.u_seq.i_ren_valid & u_vpu.u_seq.o_ren_ready;
  assign probe_ren_tag    = probe_ren_valid ? u_vpu.u_seq.o_ren_tag : {TAG_W{1'b0}};

  scp_vpu u_vpu (
      .i_clk        (clk),
      .i_rst_n      (unit_rst_n),
      .i_issue_valid(issue_valid),
      .o_issue_ready(issue_ready),
      .i_issue_insn (issue_insn),
      .i_issue_opa  (issue_opa),
      .i_issue_opb  (issue_opb),
      .o_resp_valid (resp_valid),
      .i_resp_ready (resp_ready),
      .o_resp_trap  (resp_trap),
      .o_resp_cause (resp_cause),
      .o_resp_data  (resp_data),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .o_axi_arid   (axi_arid),
      .o_axi_araddr (axi_araddr),
      .o_axi_arlen  (axi_arlen),
      .o_axi_arsize (axi_arsize),
      .o_axi_arburst(axi_arburst),
      .i_axi_rvalid (axi_rvalid),
      .o_axi_rready (axi_rready),
      .i_axi_rid    (axi_rid),
      .i_axi_rdata  (axi_rdata),
      .i_axi_rresp  (axi_rresp),
      .i_axi_rlast  (axi_rlast),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_awid   (axi_awid),
      .o_axi_awaddr (axi_awaddr),
      .o_axi_awlen  (axi_awlen),
      .o_axi_awsize (axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_wvalid (axi_wvalid),
      .i_axi_wready (axi_wready),
      .o_axi_wdata  (axi_wdata),
      .o_axi_wstrb  (axi_wstrb),
      .o_axi_wlast  (axi_wlast),
      .i_axi_bvalid (axi_bvalid),
      .o_axi_bready (axi_bready),
      .i_axi_bid    (axi_bid),
      .i_axi_bresp  (axi_bresp),
      .o_irq_buserr (irq_buserr),
      .o_idle       (idle)
  );

endmodule
