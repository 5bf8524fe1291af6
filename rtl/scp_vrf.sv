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

  // read grants by bank
  logic [NBANK-1:0][NRREQ-1:0] bank_read_grant;
  preg_t [NRREQ-1:0] rd_preg;

  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      for (int i = 0; i < NRREQ; i++) begin
        bank_read_grant[b][i] = rd_gnt[i] && (rd_bank[i] == BANK_W'(b));
      end
    end
    for (int i = 0; i < NRREQ; i++) rd_preg[i] = i_rreq[i].preg;
  end

  // write requests by bank, with the age order and kill that every bank shares
  // The bank decode is qualified with the request valid. Units do not reset the register number and
  // tag of a request, so they are X while it is idle at gate level, and a netlist that restructures
  // the bus select must not carry that X into a valid bit.
  logic [NBANK-1:0][NUNIT-1:0] bank_write_request;
  logic [NUNIT-1:0][NUNIT-1:0] wr_beats;
  logic [NUNIT-1:0] wr_live;

  always_comb begin
    for (int u = 0; u < NUNIT; u++) begin
      for (int b = 0; b < NBANK; b++) begin
        bank_write_request[b][u] = i_wreq[u].valid &&
            (vrf_bank(i_wreq[u].preg, i_wreq[u].eg) == BANK_W'(b));
      end
      for (int v = 0; v < NUNIT; v++) begin
        wr_beats[u][v] = (v != u) && (tag_older(i_wreq[v].tag, i_wreq[u].tag) ||
                                      ((i_wreq[v].tag == i_wreq[u].tag) && (v < u)));
      end
      wr_live[u] = !(i_kill.valid && tag_older(i_kill.tag, i_wreq[u].tag));
    end
  end

  // banks
  logic [NBANK-1:0][NVRF_RD-1:0] bank_read_enable;
  logic [NBANK-1:0][NVRF_RD-1:0][DLEN-1:0] bank_read_data;
  logic [NBANK-1:0][NUNIT-1:0] bank_write_grant;

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    scp_vrf_bank u_bank (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_read_grant   (bank_read_grant[b]),
        .i_read_port    (rd_port),
        .i_read_preg    (rd_preg),
        .o_read_enable  (bank_read_enable[b]),
        .o_read_data    (bank_read_data[b]),
        .i_write_request(bank_write_request[b]),
        .i_write_beats  (wr_beats),
        .i_write_live   (wr_live),
        .i_wreq         (i_wreq),
        .o_write_grant  (bank_write_grant[b]),
        .o_wbus         (o_wbus[b])
    );
  end

  always_comb begin
    o_wgnt = '0;
    for (int b = 0; b < NBANK; b++) o_wgnt = o_wgnt | bank_write_grant[b];
  end

  // read return select, registered at the grant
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

  assign o_rvalid = rvalid_r;

  // read crossbar, one per unit
  for (genvar n = 0; n < NUNIT; n++) begin : g_return
    scp_vrf_return u_return (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_bank_read(bank_read_enable),
        .i_bank_data(bank_read_data),
        .i_valid    (rvalid_r[n*NRP+:NRP]),
        .i_bank     (rbank_r[n*NRP+:NRP]),
        .i_port     (rport_r[n*NRP+:NRP]),
        .o_data     (o_rdata[n*NRP+:NRP])
    );
  end

`ifndef SYNTHESIS
  // at most two reads and one write per bank
  for (genvar b = 0; b < NBANK; b++) begin : g_bank_assert
    a_bank_reads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
        bank_read_grant[b]
    ) <= NVRF_RD);
    a_bank_writes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(bank_write_grant[b]) <= 1);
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
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wgnt[u] |-> !i_eg_ready[{
      i_wreq[u].preg, i_wreq[u].eg
    }]);
    a_write_not_killed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wgnt[u] |-> !(i_kill.valid && tag_older(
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
