`timescale 1ns / 1ps

module tb_vrf_idle_x;

  localparam integer NBANK = 4;
  localparam integer NUNIT = 6;
  localparam integer NRREQ = 24;
  localparam integer NPHYS = 48;
  localparam integer DLEN = 256;

  // field offsets of vrf_rreq_t, vrf_wr_t and kill_t in scp_pkg
  localparam integer RREQ_W = 15;
  localparam integer WRITE_W = 271;
  localparam integer W_VALID = 270;
  localparam integer W_PREG = 264;
  localparam integer W_EG = 262;
  localparam integer W_TAG = 256;

  reg                        clk;
  reg                        rst_n;
  reg  [    NRREQ*RREQ_W-1:0] rreq;
  wire [           NRREQ-1:0] rgnt;
  wire [           NRREQ-1:0] rvalid;
  wire [      NRREQ*DLEN-1:0] rdata;
  reg  [   NUNIT*WRITE_W-1:0] wreq;
  wire [           NUNIT-1:0] wgnt;
  wire [   NBANK*WRITE_W-1:0] wbus;
  reg  [         NPHYS*4-1:0] eg_ready;
  reg  [                 6:0] kill;

  scp_vrf u_vrf (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_rreq    (rreq),
      .o_rgnt    (rgnt),
      .o_rvalid  (rvalid),
      .o_rdata   (rdata),
      .i_wreq    (wreq),
      .o_wgnt    (wgnt),
      .o_wbus    (wbus),
      .i_eg_ready(eg_ready),
      .i_kill    (kill)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // a older than b, for tags less than 32 apart
  function older(input [5:0] a, input [5:0] b);
    reg [5:0] difference;
    begin
      difference = a - b;
      older = difference[5];
    end
  endfunction

  // stimulus, with X on every field of an idle request and of an idle kill
  reg [5:0] base;
  integer   i;
  integer   u;

  task drive;
    reg [5:0] preg;
    begin
      for (u = 0; u < NUNIT; u = u + 1) begin
        if ($urandom % 2) begin
          preg = $urandom % NPHYS;
          wreq[u*WRITE_W+:WRITE_W] = {1'b1, preg, 2'($urandom), 6'(base + $urandom % 16),
                                      {8{$urandom}}};
        end else begin
          wreq[u*WRITE_W+:WRITE_W] = {1'b0, {(WRITE_W - 1) {1'bx}}};
        end
      end
      for (i = 0; i < NRREQ; i = i + 1) begin
        if ($urandom % 3 == 0) begin
          preg = $urandom % NPHYS;
          rreq[i*RREQ_W+:RREQ_W] = {1'b1, preg, 2'($urandom), 6'(base + $urandom % 16)};
        end else begin
          rreq[i*RREQ_W+:RREQ_W] = {1'b0, {(RREQ_W - 1) {1'bx}}};
        end
      end
      eg_ready = {6{$urandom}};
      kill = ($urandom % 16 == 0) ? {1'b1, 6'(base + $urandom % 16)} : {1'b0, 6'bx};
      if ($urandom % 4 == 0) base = base + 1;
    end
  endtask

  // expected grants, oldest tag first and the lower index between equal tags
  reg [NUNIT-1:0] expect_wgnt;
  reg [NBANK-1:0] expect_wvalid;
  reg [NRREQ-1:0] expect_rgnt;

  function [1:0] bank_of(input [5:0] preg, input [1:0] eg);
    bank_of = preg[1:0] + eg;
  endfunction

  task expect_grants;
    integer v;
    integer j;
    integer rivals;
    reg [WRITE_W-1:0] a;
    reg [WRITE_W-1:0] b;
    reg [RREQ_W-1:0] ra;
    reg [RREQ_W-1:0] rb;
    reg win;
    begin
      expect_wgnt   = 0;
      expect_wvalid = 0;
      for (u = 0; u < NUNIT; u = u + 1) begin
        a   = wreq[u*WRITE_W+:WRITE_W];
        win = a[W_VALID];
        for (v = 0; v < NUNIT; v = v + 1) begin
          b = wreq[v*WRITE_W+:WRITE_W];
          if (v != u && b[W_VALID] && a[W_VALID] &&
              bank_of(b[W_PREG+:6], b[W_EG+:2]) == bank_of(a[W_PREG+:6], a[W_EG+:2]) &&
              (older(b[W_TAG+:6], a[W_TAG+:6]) || (b[W_TAG+:6] == a[W_TAG+:6] && v < u)))
            win = 1'b0;
        end
        if (win && !(kill[6] && older(kill[5:0], a[W_TAG+:6]))) begin
          expect_wgnt[u] = 1'b1;
          expect_wvalid[bank_of(a[W_PREG+:6], a[W_EG+:2])] = 1'b1;
        end
      end
      expect_rgnt = 0;
      for (i = 0; i < NRREQ; i = i + 1) begin
        ra = rreq[i*RREQ_W+:RREQ_W];
        if (ra[14] && eg_ready[ra[13:6]]) begin
          rivals = 0;
          for (j = 0; j < NRREQ; j = j + 1) begin
            rb = rreq[j*RREQ_W+:RREQ_W];
            if (j != i && rb[14] && eg_ready[rb[13:6]] &&
                bank_of(rb[13:8], rb[7:6]) == bank_of(ra[13:8], ra[7:6]) &&
                (older(rb[5:0], ra[5:0]) || (rb[5:0] == ra[5:0] && j < i)))
              rivals = rivals + 1;
          end
          expect_rgnt[i] = rivals < 2;
        end
      end
    end
  endtask

  // register contents written so far, and the data each granted read must return
  reg     [DLEN-1:0] contents [NPHYS*4];
  reg     [NPHYS*4-1:0] written;
  reg     [DLEN-1:0] expect_rdata[NRREQ];
  reg     [NRREQ-1:0] expect_rcheck;

  integer x_cycles;
  integer errors;
  integer cycle;
  integer cycles;
  integer bank;
  reg     [NBANK-1:0] bus_valid;
  reg     [NRREQ-1:0] last_rgnt;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 1000;
    x_cycles = 0;
    errors = 0;
    written = 0;
    expect_rcheck = 0;
    last_rgnt = 0;
    base = 0;
    rst_n = 1'b0;
    drive;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;

    for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
      #0.4 drive;
      expect_grants;
      #0.4;
      for (i = 0; i < NBANK; i = i + 1) bus_valid[i] = wbus[i*WRITE_W+W_VALID];

      if (^{bus_valid, wgnt, rgnt, rvalid} === 1'bx) begin
        if (x_cycles < 5)
          $display("cycle %0d: X on a valid or grant: wbus valid %b wgnt %b rgnt %b rvalid %b", cycle,
                   bus_valid, wgnt, rgnt, rvalid);
        x_cycles = x_cycles + 1;
      end else begin
        if (wgnt !== expect_wgnt || bus_valid !== expect_wvalid || rgnt !== expect_rgnt) begin
          if (errors < 5)
            $display("cycle %0d: grants wgnt %b rgnt %h wbus valid %b, expected %b %h %b", cycle, wgnt,
                     rgnt, bus_valid, expect_wgnt, expect_rgnt, expect_wvalid);
          errors = errors + 1;
        end
        for (u = 0; u < NUNIT; u = u + 1) begin
          bank = bank_of(wreq[u*WRITE_W+W_PREG+:6], wreq[u*WRITE_W+W_EG+:2]);
          if (expect_wgnt[u] && wbus[bank*WRITE_W+:WRITE_W] !== wreq[u*WRITE_W+:WRITE_W]) begin
            if (errors < 5) $display("cycle %0d: bank %0d does not carry unit %0d", cycle, bank, u);
            errors = errors + 1;
          end
        end
        if (rvalid !== last_rgnt) begin
          if (errors < 5) $display("cycle %0d: rvalid %h after grants %h", cycle, rvalid, last_rgnt);
          errors = errors + 1;
        end
        for (i = 0; i < NRREQ; i = i + 1) begin
          if (expect_rcheck[i] && rdata[i*DLEN+:DLEN] !== expect_rdata[i]) begin
            if (errors < 5) $display("cycle %0d: read %0d returned wrong data", cycle, i);
            errors = errors + 1;
          end
        end
      end

      // reads granted now see the contents before this cycle's writes
      last_rgnt = rgnt;
      for (i = 0; i < NRREQ; i = i + 1) begin
        expect_rcheck[i] = rgnt[i] === 1'b1 && written[rreq[i*RREQ_W+6+:8]];
        expect_rdata[i]  = contents[rreq[i*RREQ_W+6+:8]];
      end
      for (i = 0; i < NBANK; i = i + 1) begin
        if (bus_valid[i] === 1'b1) begin
          contents[wbus[i*WRITE_W+W_EG+:8]] = wbus[i*WRITE_W+:DLEN];
          written[wbus[i*WRITE_W+W_EG+:8]]  = 1'b1;
        end
      end
      if (cycle % 100 == 99) begin
        $display("cycle %0d", cycle + 1);
        $fflush;
      end
      @(posedge clk);
    end

    $display("%0d cycles, %0d with X on a valid or grant, %0d mismatches", cycles, x_cycles, errors);
    if (x_cycles != 0 || errors != 0) $fatal(1, "fail");
    $display("pass");
    $finish;
  end

endmodule
