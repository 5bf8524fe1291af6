module scp_vrf
  import scp_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  vrf_rreq_t [           NRREQ-1:0] i_rreq,
    output logic      [           NRREQ-1:0] o_rgnt,
    output logic      [           NRREQ-1:0] o_rvalid,
    output eg_data_t  [           NRREQ-1:0] o_rdata,
    input  vrf_wr_t   [           NUNIT-1:0] i_wreq,
    output logic      [           NUNIT-1:0] o_wgnt,
    output vrf_wr_t   [           NBANK-1:0] o_wbus,
    input  logic      [NPHYS*EG_PER_REG-1:0] i_eg_ready,
    input  kill_t                            i_kill
);

  localparam int unsigned BANK_W = $clog2(NBANK);
  localparam int unsigned RPORT_W = $clog2(NVRF_RD);

  // read eligibility
  logic [NRREQ-1:0] rd_elig;
  logic [NRREQ-1:0][BANK_W-1:0] rd_bank;

  always_comb begin
    for (int i = 0; i < NRREQ; i++) begin
      rd_bank[i] = vrf_bank(i_rreq[i].preg, i_rreq[i].eg);
      rd_elig[i] = i_rreq[i].valid && i_eg_ready[{i_rreq[i].preg, i_rreq[i].eg}];
    end
  end

  // pairwise age order: rd_beats[i][j] when request j wins over request i on i's bank
  logic [NRREQ-1:0][NRREQ-1:0] rd_beats;

  always_comb begin
    for (int i = 0; i < NRREQ; i++) begin
      for (int j = 0; j < NRREQ; j++) begin
        if (j == i) begin
          rd_beats[i][j] = 1'b0;
        end else begin
          rd_beats[i][j] = rd_elig[j] && (rd_bank[j] == rd_bank[i]) &&
              (tag_older(i_rreq[j].tag, i_rreq[i].tag) ||
               ((i_rreq[j].tag == i_rreq[i].tag) && (j < i)));
        end
      end
    end
  end

  // a request wins port 0 with no older rival, port 1 with exactly one
  logic [NRREQ-1:0] rd_none_older;
  logic [NRREQ-1:0] rd_one_older;

  always_comb begin
    for (int i = 0; i < NRREQ; i++) begin
      rd_none_older[i] = ~|rd_beats[i];
      rd_one_older[i]  = (|rd_beats[i]) && ((rd_beats[i] & (rd_beats[i] - 1'b1)) == '0);
    end
  end

  logic [NRREQ-1:0] rd_gnt;
  logic [NRREQ-1:0][RPORT_W-1:0] rd_port;

  always_comb begin
    for (int i = 0; i < NRREQ; i++) begin
      rd_gnt[i]  = rd_elig[i] && (rd_none_older[i] || rd_one_older[i]);
      rd_port[i] = rd_one_older[i] ? RPORT_W'(1) : RPORT_W'(0);
    end
  end

  assign o_rgnt = rd_gnt;

  // bank read ports
  logic [NBANK-1:0][NVRF_RD-1:0] bank_ren;
  logic [NBANK-1:0][NVRF_RD-1:0][PREG_W-1:0] bank_raddr;

  always_comb begin
    bank_ren   = '0;
    bank_raddr = '0;
    for (int i = 0; i < NRREQ; i++) begin
      if (rd_gnt[i]) begin
        bank_ren[rd_bank[i]][rd_port[i]]   = 1'b1;
        bank_raddr[rd_bank[i]][rd_port[i]] = i_rreq[i].preg;
      end
    end
  end

  // write arbitration, oldest first per bank
  // The winner of a bank is chosen without the kill, and the kill clears only the valid bit of the bus.
  // A request older than a live one is live as well, so this grants exactly the oldest live request, and
  // the kill compare stays off the select of the 256-bit data.
  logic [NUNIT-1:0] wr_valid;
  logic [NUNIT-1:0][BANK_W-1:0] wr_bank;
  logic [NUNIT-1:0] wr_win;
  logic [NUNIT-1:0] wr_gnt;

  always_comb begin
    for (int u = 0; u < NUNIT; u++) begin
      wr_bank[u]  = vrf_bank(i_wreq[u].preg, i_wreq[u].eg);
      wr_valid[u] = i_wreq[u].valid;
    end
    for (int u = 0; u < NUNIT; u++) begin
      wr_win[u] = wr_valid[u];
      for (int v = 0; v < NUNIT; v++) begin
        if (v != u && wr_valid[v] && (wr_bank[v] == wr_bank[u]) && (tag_older(
                i_wreq[v].tag, i_wreq[u].tag
            ) || ((i_wreq[v].tag == i_wreq[u].tag) && (v < u)))) begin
          wr_win[u] = 1'b0;
        end
      end
      wr_gnt[u] = wr_win[u] && !(i_kill.valid && tag_older(i_kill.tag, i_wreq[u].tag));
    end
  end

  assign o_wgnt = wr_gnt;

  always_comb begin
    o_wbus = '0;
    for (int u = 0; u < NUNIT; u++) begin
      if (wr_win[u]) begin
        o_wbus[wr_bank[u]] = i_wreq[u];
        o_wbus[wr_bank[u]].valid = wr_gnt[u];
      end
    end
  end

  // bank writes, one cycle after the grant
  // The banks are written from a register so that the write bus does not also drive the macro pins. A
  // read granted in the cycle of that write would get the old word, so it takes the data from a bypass
  // register instead.
  logic     [NBANK-1:0] write_valid_r;
  preg_t    [NBANK-1:0] write_preg_r;
  eg_data_t [NBANK-1:0] write_data_r;
  eg_data_t [NBANK-1:0] bypass_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= '0;
    end else begin
      for (int b = 0; b < NBANK; b++) write_valid_r[b] <= o_wbus[b].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NBANK; b++) begin
      if (o_wbus[b].valid) begin
        write_preg_r[b] <= o_wbus[b].preg;
        write_data_r[b] <= o_wbus[b].data;
      end
      if (write_valid_r[b]) bypass_data_r[b] <= write_data_r[b];
    end
  end

  // banks: each read port has its own copy, written together
  logic [NBANK-1:0][NVRF_RD-1:0][DLEN-1:0] bank_rdata;
  logic [NBANK-1:0][NVRF_RD-1:0][DLEN-1:0] bank_read;
  logic [NBANK-1:0][NVRF_RD-1:0] bypass_r;

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    for (genvar p = 0; p < NVRF_RD; p++) begin : g_port
      scp_ram_1r1w #(
          .DEPTH      (64),
          .WIDTH      (DLEN),
          .FORCE_MACRO(1'b1)
      ) u_ram (
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_read_enable (bank_ren[b][p]),
          .i_read_addr   (bank_raddr[b][p]),
          .o_read_data   (bank_rdata[b][p]),
          .i_write_enable(write_valid_r[b]),
          .i_write_addr  (write_preg_r[b]),
          .i_write_data  (write_data_r[b]),
          .i_write_mask  ({DLEN{1'b1}})
      );

      always_ff @(posedge i_clk) begin
        if (bank_ren[b][p]) begin
          bypass_r[b][p] <= write_valid_r[b] && (write_preg_r[b] == bank_raddr[b][p]);
        end
      end

      assign bank_read[b][p] = bypass_r[b][p] ? bypass_data_r[b] : bank_rdata[b][p];
    end
  end

  // read crossbar, one cycle after the grant
  logic [NRREQ-1:0] rvalid_r;
  logic [NRREQ-1:0][BANK_W-1:0] rbank_r;
  logic [NRREQ-1:0][RPORT_W-1:0] rport_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= '0;
    end else begin
      rvalid_r <= rd_gnt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NRREQ; i++) begin
      if (rd_gnt[i]) begin
        rbank_r[i] <= rd_bank[i];
        rport_r[i] <= rd_port[i];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NRREQ; i++) begin
      o_rvalid[i] = rvalid_r[i];
      o_rdata[i]  = bank_read[rbank_r[i]][rport_r[i]];
    end
  end

`ifndef SYNTHESIS
  // at most two reads and one write per bank
  for (genvar b = 0; b < NBANK; b++) begin : g_bank_assert
    logic [NRREQ-1:0] bank_reads;
    logic [NUNIT-1:0] bank_writes;
    always_comb begin
      for (int i = 0; i < NRREQ; i++) begin
        bank_reads[i] = rd_gnt[i] && (rd_bank[i] == BANK_W'(b));
      end
      for (int u = 0; u < NUNIT; u++) begin
        bank_writes[u] = wr_gnt[u] && (wr_bank[u] == BANK_W'(b));
      end
    end
    a_bank_reads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(bank_reads) <= NVRF_RD);
    a_bank_writes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(bank_writes) <= 1);
  end

  for (genvar i = 0; i < NRREQ; i++) begin : g_rd_assert
    // no read is granted before its element group is written
    a_read_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_gnt[i] |-> i_eg_ready[{
      i_rreq[i].preg, i_rreq[i].eg
    }]);
    a_rvalid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_gnt[i] |=> o_rvalid[i]);
  end

  for (genvar u = 0; u < NUNIT; u++) begin : g_wr_assert
    // every element group is written once per allocation
    a_write_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_gnt[u] |-> !i_eg_ready[{
      i_wreq[u].preg, i_wreq[u].eg
    }]);
    a_write_not_killed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_gnt[u] |-> !(i_kill.valid && tag_older(
        i_kill.tag, i_wreq[u].tag
    )));
    a_write_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_wreq[u].valid |-> (i_wreq[u].preg < PREG_W'(NPHYS)));
  end

  for (genvar i = 0; i < NRREQ; i++) begin : g_rrange_assert
    a_read_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rreq[i].valid |-> (i_rreq[i].preg < PREG_W'(NPHYS)));
  end
`endif

endmodule
