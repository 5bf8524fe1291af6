module scp_vrf_bank
  import scp_pkg::*;
#(
    localparam int unsigned RPORT_W = $clog2(NVRF_RD)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic    [  NRREQ-1:0]              i_read_grant,
    input  logic    [  NRREQ-1:0][RPORT_W-1:0] i_read_port,
    input  preg_t   [  NRREQ-1:0]              i_read_preg,
    output logic    [NVRF_RD-1:0]              o_read_enable,
    output logic    [NVRF_RD-1:0][   DLEN-1:0] o_read_data,
    input  logic    [  NUNIT-1:0]              i_write_request,
    input  logic    [  NUNIT-1:0][  NUNIT-1:0] i_write_beats,
    input  logic    [  NUNIT-1:0]              i_write_live,
    input  vrf_wr_t [  NUNIT-1:0]              i_wreq,
    output logic    [  NUNIT-1:0]              o_write_grant,
    output vrf_wr_t                            o_wbus
);

  // write winner, oldest first
  // The winner is chosen without the kill, and the kill clears only the valid bit of the bus, so the
  // kill compare stays off the select of the 256-bit data. A request older than a live one is live as
  // well, so exactly the oldest live request is granted.
  logic [NUNIT-1:0] write_win;

  always_comb begin
    for (int u = 0; u < NUNIT; u++) begin
      write_win[u] = i_write_request[u] && !(|(i_write_request & i_write_beats[u]));
      o_write_grant[u] = write_win[u] && i_write_live[u];
    end
  end

  // write bus, one-hot select of the winner
  always_comb begin
    o_wbus = '0;
    for (int u = 0; u < NUNIT; u++) begin
      o_wbus = o_wbus | (write_win[u] ? i_wreq[u] : '0);
    end
    o_wbus.valid = |o_write_grant;
  end

  // bank write, one cycle after the grant
  // The bank is written from a register so that the write bus does not also drive the macro pins. A
  // read granted in the cycle of that write would get the old word, so it takes the data from a bypass
  // register instead.
  logic     write_valid_r;
  preg_t    write_preg_r;
  eg_data_t write_data_r;
  eg_data_t bypass_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= o_wbus.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_wbus.valid) begin
      write_preg_r <= o_wbus.preg;
      write_data_r <= o_wbus.data;
    end
    if (write_valid_r) bypass_data_r <= write_data_r;
  end

  // read ports, one-hot select of the granted request
  logic  [NVRF_RD-1:0]            read_enable;
  preg_t [NVRF_RD-1:0]            read_addr;
  logic  [NVRF_RD-1:0][NRREQ-1:0] port_grant;

  always_comb begin
    read_addr = '0;
    for (int p = 0; p < NVRF_RD; p++) begin
      for (int i = 0; i < NRREQ; i++) begin
        port_grant[p][i] = i_read_grant[i] && (i_read_port[i] == RPORT_W'(p));
        read_addr[p] = read_addr[p] | (port_grant[p][i] ? i_read_preg[i] : '0);
      end
      read_enable[p] = |port_grant[p];
    end
  end

  assign o_read_enable = read_enable;

  // one copy of the bank per read port, written together
  logic [NVRF_RD-1:0][DLEN-1:0] ram_data;
  logic [NVRF_RD-1:0] bypass_r;

  for (genvar p = 0; p < NVRF_RD; p++) begin : g_port
    scp_ram_1r1w #(
        .DEPTH      (64),
        .WIDTH      (DLEN),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_read_enable (read_enable[p]),
        .i_read_addr   (read_addr[p]),
        .o_read_data   (ram_data[p]),
        .i_write_enable(write_valid_r),
        .i_write_addr  (write_preg_r),
        .i_write_data  (write_data_r),
        .i_write_mask  ({DLEN{1'b1}})
    );

    always_ff @(posedge i_clk) begin
      if (read_enable[p]) begin
        bypass_r[p] <= write_valid_r && (write_preg_r == read_addr[p]);
      end
    end

    assign o_read_data[p] = bypass_r[p] ? bypass_data_r : ram_data[p];
  end

`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_win));
  a_grant_from_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wbus.valid |-> $onehot(o_write_grant));

  for (genvar p = 0; p < NVRF_RD; p++) begin : g_port_assert
    a_one_reader :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(port_grant[p]));
  end
`endif

endmodule
