module scp_formal_sim
  import scp_pkg::*;
  import scp_formal_pkg::*;
;

  logic clk;
  logic rst_n;
  choice_t choice;
  int unsigned cycles;
  int unsigned renames;
  int unsigned commits;
  int unsigned kills;
  int unsigned retires;
  int unsigned releases;
  int unsigned quiet_passes;

  `HARNESS u_harness (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_choice(choice)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // random choices, with traps kept rare so the window fills
  function automatic choice_t draw();
    choice_t c;
    c = choice_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    c.dec_none = ($urandom_range(0, 31) == 0);
    c.st_trap = '0;
    for (int u = 0; u < NUNIT; u++) c.st_trap[u] = ($urandom_range(0, 63) == 0);
    c.cmt_ready   = ($urandom_range(0, 7) != 0);
    c.write_valid = '1;
    return c;
  endfunction

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    rst_n  = 1'b0;
    choice = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (cycles) begin
      choice = draw();
      @(negedge clk);
    end
    $display("renames %0d commits %0d kills %0d retires %0d releases %0d quiet passes %0d", renames,
             commits, kills, retires, releases, quiet_passes);
    if (renames == 0 || commits == 0 || kills == 0 || retires == 0 || releases == 0 ||
        quiet_passes == 0) begin
      $fatal(1, "stimulus left part of the window unexercised");
    end
    $display("scp_formal_sim passed");
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      renames  <= renames + 32'(u_harness.u_env.ren_valid);
      commits  <= commits + 32'(u_harness.u_env.cmt_fire);
      kills    <= kills + 32'(u_harness.u_env.cmt_kill);
      retires  <= retires + 32'(u_harness.u_env.ret_valid);
      releases <= releases + 32'(u_harness.u_env.release_regs != '0);
      quiet_passes <= quiet_passes + 32'(u_harness.u_env.u_seq.rd_advance &&
          !u_harness.u_env.rdone_r[u_harness.u_env.u_seq.rd_tag_r[IDX_W-1:0]]);
    end
  end

endmodule
