module scp_seq_board
  import scp_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_ren_valid,
    // only the destination group of the renamed instruction is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ruop_t                          i_ren_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  vrf_wr_t [           NBANK-1:0] i_wbus,
    output logic    [NPHYS*EG_PER_REG-1:0] o_eg_ready,
    output logic    [           NPHYS-1:0] o_reg_written
);

  localparam int unsigned NEG = NPHYS * EG_PER_REG;

  logic [NEG-1:0] eg_ready_r;
  logic [NEG-1:0] eg_ready_nxt;

  assign o_eg_ready = eg_ready_r;

  always_comb begin
    for (int p = 0; p < NPHYS; p++) o_reg_written[p] = &eg_ready_r[p*EG_PER_REG+:EG_PER_REG];
  end

  // set by a granted write, cleared by allocation
  always_comb begin
    eg_ready_nxt = eg_ready_r;
    for (int b = 0; b < NBANK; b++) begin
      if (i_wbus[b].valid) eg_ready_nxt[{i_wbus[b].preg, i_wbus[b].eg}] = 1'b1;
    end
    if (i_ren_valid && i_ren_uop.u.wr_vd) begin
      for (int k = 0; k < MAX_GRP; k++) begin
        if (k < int'(i_ren_uop.u.nreg_vd)) begin
          eg_ready_nxt[{i_ren_uop.pvd[k], EG_W'(0)}+:EG_PER_REG] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) eg_ready_r <= {{(NSLOT * EG_PER_REG) {1'b0}}, {(NARCH * EG_PER_REG) {1'b1}}};
    else eg_ready_r <= eg_ready_nxt;
  end

`ifndef SYNTHESIS

  // every eg is written once per allocation
  for (genvar b = 0; b < NBANK; b++) begin : g_assert_bank
    logic written_before;
    assign written_before = eg_ready_r[{i_wbus[b].preg, i_wbus[b].eg}];

    a_write_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wbus[b].valid |-> !written_before);
  end

`endif

endmodule
