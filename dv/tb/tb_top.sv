module tb_top
  import scp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        issue_valid,
    output logic        issue_ready,
    input  logic [31:0] issue_insn,
    input  logic [31:0] issue_opa,
    input  logic [31:0] issue_opb,

    output logic        resp_valid,
    input  logic        resp_ready,
    output logic        resp_trap,
    output logic [ 4:0] resp_cause,
    output logic [31:0] resp_data,

    output logic        axi_arvalid,
    input  logic        axi_arready,
    output logic [ 3:0] axi_arid,
    output logic [31:0] axi_araddr,
    output logic [ 7:0] axi_arlen,
    output logic [ 2:0] axi_arsize,
    output logic [ 1:0] axi_arburst,
    output logic        axi_arlock,
    output logic [ 3:0] axi_arcache,
    output logic [ 2:0] axi_arprot,

    input  logic         axi_rvalid,
    output logic         axi_rready,
    input  logic [  3:0] axi_rid,
    input  logic [255:0] axi_rdata,
    input  logic [  1:0] axi_rresp,
    input  logic         axi_rlast,

    output logic        axi_awvalid,
    input  logic        axi_awready,
    output logic [ 3:0] axi_awid,
    output logic [31:0] axi_awaddr,
    output logic [ 7:0] axi_awlen,
    output logic [ 2:0] axi_awsize,
    output logic [ 1:0] axi_awburst,
    output logic        axi_awlock,
    output logic [ 3:0] axi_awcache,
    output logic [ 2:0] axi_awprot,

    output logic         axi_wvalid,
    input  logic         axi_wready,
    output logic [255:0] axi_wdata,
    output logic [ 31:0] axi_wstrb,
    output logic         axi_wlast,

    input  logic       axi_bvalid,
    output logic       axi_bready,
    input  logic [3:0] axi_bid,
    input  logic [1:0] axi_bresp,

    output logic irq_buserr,
    output logic idle
);

  // attributes the unit has no port for
  assign axi_arlock  = 1'b0;
  assign axi_arcache = 4'b0011;
  assign axi_arprot  = 3'b000;
  assign axi_awlock  = 1'b0;
  assign axi_awcache = 4'b0011;
  assign axi_awprot  = 3'b000;

  // hold the unit in reset until the testbench first drives reset low, because Verilator can see a
  // clock edge at time 0 while the reset port still has its random initial value
  logic reset_seen;
  logic unit_rst_n;

  initial reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign unit_rst_n = rst_n & reset_seen;

  // timing probes on the bank write buses and the kill broadcast, read only by the cocotb testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NBANK-1:0]             probe_write_valid;
  logic [NBANK-1:0][ TAG_W-1:0] probe_write_tag;
  logic [NBANK-1:0][  EG_W-1:0] probe_write_eg;
  logic [NBANK-1:0][PREG_W-1:0] probe_write_preg;
  logic                         probe_kill_valid;
  logic [TAG_W-1:0]             probe_kill_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar bank = 0; bank < NBANK; bank++) begin : g_probe
    assign probe_write_valid[bank] = u_vpu.vrf_wbus[bank].valid;
    assign probe_write_tag[bank]   = u_vpu.vrf_wbus[bank].tag;
    assign probe_write_eg[bank]    = u_vpu.vrf_wbus[bank].eg;
    assign probe_write_preg[bank]  = u_vpu.vrf_wbus[bank].preg;
  end
  assign probe_kill_valid = u_vpu.seq_kill.valid;
  assign probe_kill_tag   = u_vpu.seq_kill.tag;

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
