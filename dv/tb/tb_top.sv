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

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign unit_rst_n = rst_n & reset_seen;

  // timing probes on the bank write buses, the kill broadcast and the granted register-file reads of
  // every unit, read only by the cocotb testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NBANK-1:0]             probe_write_valid;
  logic [NBANK-1:0][ TAG_W-1:0] probe_write_tag;
  logic [NBANK-1:0][  EG_W-1:0] probe_write_eg;
  logic [NBANK-1:0][PREG_W-1:0] probe_write_preg;
  logic [NBANK-1:0][  DLEN-1:0] probe_write_data;
  logic                         probe_kill_valid;
  logic [TAG_W-1:0]             probe_kill_tag;
  logic [NRREQ-1:0]             probe_read_valid;
  logic [NRREQ-1:0][ TAG_W-1:0] probe_read_tag;
  logic [NRREQ-1:0][  EG_W-1:0] probe_read_eg;
  logic [NRREQ-1:0][PREG_W-1:0] probe_read_preg;
  logic                         probe_dec_valid;
  logic                         probe_dec_local;
  logic                         probe_ren_valid;
  logic [TAG_W-1:0]             probe_ren_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar bank = 0; bank < NBANK; bank++) begin : g_probe
    assign probe_write_valid[bank] = u_vpu.vrf_wbus[bank].valid;
    assign probe_write_tag[bank]   = u_vpu.vrf_wbus[bank].tag;
    assign probe_write_eg[bank]    = u_vpu.vrf_wbus[bank].eg;
    assign probe_write_preg[bank]  = u_vpu.vrf_wbus[bank].preg;
    assign probe_write_data[bank]  = u_vpu.vrf_wbus[bank].data;
  end
  assign probe_kill_valid = u_vpu.seq_kill.valid;
  assign probe_kill_tag   = u_vpu.seq_kill.tag;

  // decode in program order, and whether the instruction is answered there without a window tag
  assign probe_dec_valid  = u_vpu.u_issue.dec_load;
  assign probe_dec_local  = u_vpu.u_issue.local_resp;

  // window entries as the netlist harness sees them, so that its decode rule is checked here
  assign probe_ren_valid  = u_vpu.u_seq.i_ren_valid && u_vpu.u_seq.o_ren_ready;
  assign probe_ren_tag    = u_vpu.u_seq.o_ren_tag;

  for (genvar port = 0; port < NRREQ; port++) begin : g_probe_read
    assign probe_read_valid[port] = u_vpu.vrf_rreq[port].valid && u_vpu.vrf_rgnt[port];
    assign probe_read_tag[port]   = u_vpu.vrf_rreq[port].tag;
    assign probe_read_eg[port]    = u_vpu.vrf_rreq[port].eg;
    assign probe_read_preg[port]  = u_vpu.vrf_rreq[port].preg;
  end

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

  // cover points of the test plan, on the ports and probes only
  localparam int unsigned NREAD_ID = 1 << AXI_ID_W;

  logic issue_fire;
  logic resp_fire;
  logic trap_fire;
  logic ar_fire;
  logic r_fire;
  logic r_last_fire;
  logic aw_fire;
  logic b_fire;

  assign issue_fire  = issue_valid && issue_ready;
  assign resp_fire   = resp_valid && resp_ready;
  assign trap_fire   = resp_fire && resp_trap;
  assign ar_fire     = axi_arvalid && axi_arready;
  assign r_fire      = axi_rvalid && axi_rready;
  assign r_last_fire = r_fire && axi_rlast;
  assign aw_fire     = axi_awvalid && axi_awready;
  assign b_fire      = axi_bvalid && axi_bready;

  // the counters are random until the first reset edge, so covers that sample them in reset also
  // require reset_seen
  logic in_reset_r;

  always_ff @(posedge clk) in_reset_r <= !unit_rst_n;

  // outstanding transactions and instructions
  logic [  $clog2(AXI_MAX_RD+2)-1:0] reads_outstanding;
  logic [  $clog2(AXI_MAX_WR+2)-1:0] writes_outstanding;
  logic [$clog2(WIN+IQ_DEPTH+2)-1:0] insns_in_unit;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      reads_outstanding  <= '0;
      writes_outstanding <= '0;
      insns_in_unit      <= '0;
    end else begin
      reads_outstanding  <= reads_outstanding + ar_fire - r_last_fire;
      writes_outstanding <= writes_outstanding + aw_fire - b_fire;
      if (trap_fire) insns_in_unit <= '0;
      else insns_in_unit <= insns_in_unit + issue_fire - resp_fire;
    end
  end

  // read age order by id
  logic [NREAD_ID-1:0]               read_pending;
  logic [NREAD_ID-1:0][NREAD_ID-1:0] read_older;
  logic                              read_out_of_order;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      read_pending <= '0;
      read_older   <= '0;
    end else begin
      if (r_last_fire) read_pending[axi_rid] <= 1'b0;
      // a new burst is younger than every pending one, so its id leaves the older sets of the others
      if (ar_fire) begin
        for (int id = 0; id < NREAD_ID; id++) read_older[id][axi_arid] <= 1'b0;
        read_pending[axi_arid] <= 1'b1;
        read_older[axi_arid]   <= read_pending;
      end
    end
  end

  assign read_out_of_order = r_fire && |(read_older[axi_rid] & read_pending);

  // end address of each burst
  logic [11:0] ar_end;
  logic [11:0] aw_end;

  assign ar_end = 12'((axi_araddr & ~((32'd1 << axi_arsize) - 32'd1)) + ((32'(axi_arlen) + 32'd1) << axi_arsize));
  assign aw_end = 12'((axi_awaddr & ~((32'd1 << axi_awsize) - 32'd1)) + ((32'(axi_awlen) + 32'd1) << axi_awsize));

  // a stall with the unit holding a full issue queue that ends in acceptance, so not in a trap, because
  // a trap always ends the stall with a withdrawal
  logic stall_full_r;

  always_ff @(posedge clk) begin
    if (!unit_rst_n || !issue_valid || issue_ready || trap_fire) stall_full_r <= 1'b0;
    else if (!(resp_valid && resp_trap) && 32'(insns_in_unit) >= IQ_DEPTH) stall_full_r <= 1'b1;
  end

  // delayed port values
  logic trap_held_r;
  logic irq_buserr_r;
  logic idle_r;

  always_ff @(posedge clk) begin
    trap_held_r  <= resp_valid && resp_trap && !resp_ready;
    irq_buserr_r <= irq_buserr;
    idle_r       <= idle;
  end

  // responses
  cover_trap_cause_illegal :
  cover property (@(posedge clk) trap_fire && resp_cause == CAUSE_ILLEGAL);
  cover_trap_cause_load_misaligned :
  cover property (@(posedge clk) trap_fire && resp_cause == CAUSE_LD_MISALIGN);
  cover_trap_cause_load_access :
  cover property (@(posedge clk) trap_fire && resp_cause == CAUSE_LD_ACCESS);
  cover_trap_cause_store_misaligned :
  cover property (@(posedge clk) trap_fire && resp_cause == CAUSE_ST_MISALIGN);
  cover_trap_cause_store_access :
  cover property (@(posedge clk) trap_fire && resp_cause == CAUSE_ST_ACCESS);
  cover_trap_cause_requantize_saturation :
  cover property (@(posedge clk) trap_fire && resp_cause == CAUSE_RQ_SAT);
  cover_trap_cause_dot_overflow :
  cover property (@(posedge clk) trap_fire && resp_cause == CAUSE_DOT_OVF);
  cover_trap_with_issue_offered :
  cover property (@(posedge clk) trap_fire && issue_valid);
  cover_trap_after_response_held :
  cover property (@(posedge clk) trap_fire && trap_held_r);

  // issue port
  cover_issue_stall_queue_full :
  cover property (@(posedge clk) issue_fire && stall_full_r);
  cover_issue_first_cycle_after_reset :
  cover property (@(posedge clk) reset_seen && in_reset_r && issue_fire);

  // register file and kill
  cover_kill_with_write :
  cover property (@(posedge clk) unit_rst_n && probe_kill_valid && |probe_write_valid);
  cover_write_all_banks :
  cover property (@(posedge clk) unit_rst_n && &probe_write_valid);

  // axi
  cover_read_burst_8_beats :
  cover property (@(posedge clk) ar_fire && axi_arlen == 8'(AXI_MAX_BEATS - 1));
  cover_read_burst_ends_at_4k :
  cover property (@(posedge clk) ar_fire && ar_end == 12'd0);
  cover_write_burst_ends_at_4k :
  cover property (@(posedge clk) aw_fire && aw_end == 12'd0);
  cover_reads_outstanding_16 :
  cover property (@(posedge clk) unit_rst_n && 32'(reads_outstanding) == AXI_MAX_RD);
  cover_writes_outstanding_8 :
  cover property (@(posedge clk) unit_rst_n && 32'(writes_outstanding) == AXI_MAX_WR);
  cover_read_slverr :
  cover property (@(posedge clk) r_fire && axi_rresp == 2'b10);
  cover_read_decerr :
  cover property (@(posedge clk) r_fire && axi_rresp == 2'b11);
  cover_write_response_error :
  cover property (@(posedge clk) b_fire && axi_bresp[1]);
  cover_read_out_of_order :
  cover property (@(posedge clk) unit_rst_n && read_out_of_order);

  // reset and status
  cover_reset_with_read_outstanding :
  cover property (@(posedge clk) reset_seen && !unit_rst_n && reads_outstanding != 0);
  cover_irq_buserr_rise :
  cover property (@(posedge clk) unit_rst_n && !in_reset_r && irq_buserr && !irq_buserr_r);
  cover_idle_fall :
  cover property (@(posedge clk) unit_rst_n && !in_reset_r && !idle && idle_r);
  cover_idle_rise :
  cover property (@(posedge clk) unit_rst_n && !in_reset_r && idle && !idle_r);

endmodule
