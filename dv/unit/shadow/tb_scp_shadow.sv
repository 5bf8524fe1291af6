module tb_scp_shadow;
  import scp_pkg::*;

  localparam int RANDOM_CYCLES = 6000;
  localparam int WAIT_LIMIT = 60;

  logic clk;
  logic rst_n;

  `include "scp_window_link.svh"
  `include "scp_shadow_dut.svh"

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // window entry as the sequencer would hold it
  typedef struct {
    ruop_t              r;
    bit                 responded;
    bit                 released;
    int                 status_delay;
    int                 rdone_delay;
    int                 retire_delay;
    bit                 trap;
    logic [CAUSE_W-1:0] cause;
    vlen_t              elem;
    logic [XLEN-1:0]    data;
    bit                 vxsat;
  } entry_t;

  // reference rename state
  preg_t  spec_map       [NARCH];
  preg_t  commit_map     [NARCH];
  bit     owned          [NPHYS];
  bit     waiting        [NPHYS];
  bit     written        [NPHYS];
  int     passed;
  bit     advance;
  bit     kill_seen;
  entry_t window         [    $];
  uop_t   pending        [    $];
  uop_t   script         [    $];
  uop_t   offer;
  bit     offering;
  tag_t   next_tag;

  // knobs
  bit     random_offers;
  bit     allow_traps;
  bit     hold_release;
  int     release_budget;
  int     ready_percent;

  // statistics and results
  int     errors;
  int     renamed;
  int     committed;
  int     traps;
  int     retired;
  int     vxsat_expected;
  int     vxsat_seen;

  `include "scp_window_tasks.svh"

  function automatic int group_size();
    case ($urandom_range(
        6
    ))
      0, 1, 2: return 1;
      3, 4: return 2;
      5: return 4;
      default: return 8;
    endcase
  endfunction

  function automatic logic [AREG_W-1:0] aligned_register(input int size);
    return AREG_W'($urandom_range(NARCH / size - 1) * size);
  endfunction

  function automatic uop_t base_uop();
    uop_t uop;
    uop = '0;
    uop.vtype = '{
        vill: 1'b0,
        vma: 1'($urandom),
        vta: 1'($urandom),
        vsew: sew_e'($urandom_range(2)),
        vlmul: 3'($urandom_range(3))
    };
    uop.vl = vlen_t'($urandom_range(1, 64));
    uop.evl = uop.vl;
    uop.vstart = vlen_t'($urandom_range(3) == 0 ? $urandom_range(20) : 0);
    uop.vxrm = vxrm_e'($urandom_range(3));
    uop.vm = 1'($urandom);
    uop.scalar = $urandom;
    uop.opb = $urandom;
    return uop;
  endfunction

  function automatic uop_t writer(input logic [AREG_W-1:0] vd, input int size);
    uop_t uop;
    uop = base_uop();
    uop.unit = UNIT_ALU;
    uop.vm = 1'b1;
    uop.wr_vd = 1'b1;
    uop.vd = vd;
    uop.nreg_vd = 4'(size);
    uop.rd_vs2 = 1'b1;
    uop.vs2 = aligned_register(1);
    uop.nreg_vs2 = 4'd1;
    return uop;
  endfunction

  function automatic uop_t random_uop();
    uop_t uop;
    int   kind;
    int   size;
    uop  = base_uop();
    kind = $urandom_range(99);
    size = group_size();
    // decode answers every instruction with no unit itself unless it is illegal
    if (allow_traps && kind < 3) begin
      uop.unit   = UNIT_NONE;
      uop.ltrap  = 1'b1;
      uop.lcause = CAUSE_ILLEGAL;
      uop.ldata  = $urandom;
    end else if (kind < 65) begin
      uop.unit = UNIT_ALU;
      uop.wr_vd = 1'b1;
      uop.nreg_vd = 4'(size < 8 && chance(30) ? 2 * size : size);
      uop.vd = aligned_register(int'(uop.nreg_vd));
      uop.rd_vd = 1'(chance(40));
      uop.rd_vs2 = 1'b1;
      uop.nreg_vs2 = 4'(size);
      uop.vs2 = aligned_register(size);
      uop.rd_vs1 = 1'(chance(60));
      uop.nreg_vs1 = 4'(size);
      uop.vs1 = aligned_register(size);
    end else if (kind < 75) begin
      uop.unit = UNIT_ALU;
      uop.result = 1'b1;
      uop.rd_vs2 = 1'b1;
      uop.nreg_vs2 = 4'd1;
      uop.vs2 = aligned_register(1);
    end else begin
      uop.unit = UNIT_LSU;
      uop.trappable = 1'b1;
      uop.nreg_vd = 4'(size);
      uop.vd = aligned_register(size);
      if (kind < 90) begin
        uop.wr_vd = 1'b1;
        uop.rd_vd = 1'(chance(50));
      end else begin
        uop.rd_vs3 = 1'b1;
      end
    end
    if (!uop.vm && uop.wr_vd && uop.vd == 0) uop.vm = 1'b1;
    return uop;
  endfunction

  function automatic bit needs_status(input uop_t uop);
    return uop.unit != UNIT_NONE && (uop.trappable || uop.result);
  endfunction

  function automatic int first_unresponded();
    foreach (window[index]) if (!window[index].responded) return index;
    return -1;
  endfunction

  task automatic reset_reference();
    foreach (spec_map[reg_index]) begin
      spec_map[reg_index]   = preg_t'(reg_index);
      commit_map[reg_index] = preg_t'(reg_index);
    end
    foreach (owned[preg]) owned[preg] = preg < NARCH;
    foreach (waiting[preg]) waiting[preg] = 1'b0;
    foreach (written[preg]) written[preg] = preg < NARCH;
    passed = 0;
    advance = 1'b0;
    kill_seen = 1'b0;
    window.delete();
    pending.delete();
    offering = 1'b0;
    next_tag = '0;
  endtask

  task automatic drive_idle();
    dec_valid = 1'b0;
    dec_uop = '0;
    cmt_ready = 1'b0;
    ren_ready = 1'b0;
    ren_tag = '0;
    cand_valid = 1'b0;
    cand_uop = '0;
    cand_st_valid = 1'b0;
    cand_st_trap = 1'b0;
    cand_st_cause = '0;
    cand_st_elem = '0;
    cand_st_data = '0;
    cand_st_vl_valid = 1'b0;
    cand_st_vl = '0;
    cand_rdone = 1'b0;
    release_regs = '0;
    reg_written = '0;
    ret_valid = 1'b0;
    ret_vxsat = 1'b0;
    seq_unresp = 1'b0;
    seq_busy = 1'b0;
  endtask

  function automatic logic [NPHYS-1:0] old_group(input entry_t entry);
    logic [NPHYS-1:0] mask;
    mask = '0;
    if (entry.r.u.wr_vd)
      for (int k = 0; k < int'(entry.r.u.nreg_vd); k++) mask[entry.r.pvd_old[k]] = 1'b1;
    return mask;
  endfunction

  // inputs for the coming edge, from the reference state only
  task automatic drive();
    int head;
    if (!offering && script.size() != 0) begin
      offer = script.pop_front();
      offering = 1'b1;
    end else if (!offering && random_offers) begin
      offer = random_uop();
      offering = 1'b1;
    end
    dec_valid = offering;
    dec_uop = offering ? offer : '0;

    ren_ready = window.size() < WIN && chance(ready_percent);
    ren_tag = next_tag;
    cmt_ready = chance(ready_percent);

    head = first_unresponded();
    cand_valid = head >= 0;
    cand_uop = head >= 0 ? window[head].r : '0;
    cand_st_valid = 1'b0;
    cand_st_trap = 1'b0;
    cand_st_cause = '0;
    cand_st_elem = '0;
    cand_st_data = '0;
    if (head >= 0 && needs_status(window[head].r.u) && window[head].status_delay == 0) begin
      cand_st_valid = 1'b1;
      cand_st_trap  = window[head].trap;
      cand_st_cause = window[head].cause;
      cand_st_elem  = window[head].elem;
      cand_st_data  = window[head].data;
    end

    // reads-done pointer: one entry per cycle, releasing a committed entry as it passes
    advance = passed < window.size() && window[passed].rdone_delay == 0 && !hold_release &&
        release_budget != 0;
    release_regs = '0;
    if (advance && window[passed].responded) release_regs = old_group(window[passed]);
    cand_rdone = head >= 0 && (head < passed || (head == passed && advance));
    foreach (written[preg]) reg_written[preg] = written[preg];

    ret_valid = 1'b0;
    ret_vxsat = 1'b0;
    if (window.size() != 0 && window[0].released && passed > 0 && window[0].retire_delay == 0) begin
      ret_valid = 1'b1;
      ret_vxsat = window[0].vxsat;
    end
    seq_unresp = head >= 0;
    seq_busy   = window.size() != 0;
  endtask

  task automatic check_rename();
    uop_t   expected;
    entry_t entry;
    bit     taken    [NPHYS];
    if (pending.size() == 0) begin
      fail("rename without an accepted decode");
      return;
    end
    expected = pending.pop_front();
    if (ren_uop.u != expected)
      fail($sformatf("renamed uop differs from the decoded one (vd %0d)", expected.vd));
    if (ren_uop.tag != ren_tag)
      fail($sformatf("rename tag %0d, expected %0d", ren_uop.tag, ren_tag));
    if (expected.rd_vs1)
      for (int k = 0; k < int'(expected.nreg_vs1); k++)
        if (ren_uop.pvs1[k] != spec_map[int'(expected.vs1)+k])
          fail($sformatf(
               "pvs1[%0d] = %0d, map holds %0d", k, ren_uop.pvs1[k], spec_map[int'(expected.vs1)+k]
               ));
    if (expected.rd_vs2)
      for (int k = 0; k < int'(expected.nreg_vs2); k++)
        if (ren_uop.pvs2[k] != spec_map[int'(expected.vs2)+k])
          fail($sformatf(
               "pvs2[%0d] = %0d, map holds %0d", k, ren_uop.pvs2[k], spec_map[int'(expected.vs2)+k]
               ));
    if (!expected.vm && ren_uop.pv0 != spec_map[0])
      fail($sformatf("pv0 = %0d, map holds %0d", ren_uop.pv0, spec_map[0]));
    if (expected.wr_vd || expected.rd_vs3 || expected.rd_vd)
      for (int k = 0; k < int'(expected.nreg_vd); k++)
        if (ren_uop.pvd_old[k] != spec_map[int'(expected.vd)+k])
          fail($sformatf(
               "pvd_old[%0d] = %0d, map holds %0d",
               k,
               ren_uop.pvd_old[k],
               spec_map[int'(expected.vd)+k]
               ));

    // every new register must come from the pool, once
    if (expected.wr_vd) begin
      foreach (taken[preg]) taken[preg] = 1'b0;
      for (int k = 0; k < int'(expected.nreg_vd); k++) begin
        if (int'(ren_uop.pvd[k]) >= NPHYS)
          fail($sformatf("pvd[%0d] = %0d out of range", k, ren_uop.pvd[k]));
        else if (owned[ren_uop.pvd[k]] || taken[ren_uop.pvd[k]])
          fail($sformatf("pvd[%0d] = %0d is still owned", k, ren_uop.pvd[k]));
        else taken[ren_uop.pvd[k]] = 1'b1;
      end
      for (int k = 0; k < int'(expected.nreg_vd); k++) begin
        owned[ren_uop.pvd[k]] = 1'b1;
        written[ren_uop.pvd[k]] = 1'b0;
        spec_map[int'(expected.vd)+k] = ren_uop.pvd[k];
      end
    end
    renamed++;

    entry.r = ren_uop;
    entry.responded = 1'b0;
    entry.released = 1'b0;
    entry.rdone_delay = $urandom_range(3) == 0 ? $urandom_range(12) : $urandom_range(2);
    entry.status_delay = $urandom_range(6);
    entry.retire_delay = $urandom_range(8);
    entry.trap = needs_status(expected) && expected.trappable && allow_traps && chance(8);
    entry.cause = entry.trap ? CAUSE_LD_ACCESS : '0;
    entry.elem = entry.trap ? vlen_t'($urandom_range(int'(expected.vl) - 1)) : '0;
    entry.data = entry.trap || expected.result ? $urandom : '0;
    entry.vxsat = 1'(chance(20));
    window.push_back(entry);
    next_tag++;
  endtask

  task automatic check_commit(output bit killed);
    int            head;
    entry_t        entry;
    bit            trap;
    logic   [31:0] data;
    vlen_t         vstart;
    killed = 1'b0;
    head   = first_unresponded();
    if (head < 0 || !cand_valid) begin
      fail("commit with no candidate");
      return;
    end
    entry = window[head];
    if (!cmt_ready) fail("commit while the response queue is not ready");
    if (entry.r.u.unit == UNIT_NONE) begin
      trap = entry.r.u.ltrap;
      data = entry.r.u.ldata;
    end else if (needs_status(entry.r.u)) begin
      if (!cand_st_valid) fail("trappable instruction committed before its status");
      trap = entry.trap;
      data = entry.data;
    end else begin
      trap = 1'b0;
      data = '0;
    end
    if (!cmt.valid || cmt.trap != trap || cmt.data != data)
      fail($sformatf(
           "response valid %0b trap %0b data %08x, expected trap %0b data %08x",
           cmt.valid,
           cmt.trap,
           cmt.data,
           trap,
           data
           ));
    if (trap && cmt.cause != (entry.r.u.unit == UNIT_NONE ? entry.r.u.lcause : entry.cause))
      fail($sformatf("trap cause %0d", cmt.cause));
    committed++;

    window[head].responded = 1'b1;
    if (entry.r.u.wr_vd)
      for (int k = 0; k < int'(entry.r.u.nreg_vd); k++)
        commit_map[int'(entry.r.u.vd)+k] = entry.r.pvd[k];
    if (cand_rdone) release_group(head);

    if (!trap) begin
      if (cmt_kill || rollback.valid) fail("kill or rollback without a trap");
      return;
    end

    // trap: everything younger goes, the map returns to the committed one
    traps++;
    killed = 1'b1;
    vstart = entry.r.u.unit == UNIT_NONE ? entry.r.u.vstart : entry.elem;
    if (!cmt_kill) fail("trap response without kill");
    if (!rollback.valid || rollback.vtype != entry.r.u.vtype || rollback.vl != entry.r.u.vl ||
        rollback.vstart != vstart)
      fail($sformatf(
           "rollback valid %0b vl %0d vstart %0d, expected vl %0d vstart %0d",
           rollback.valid,
           rollback.vl,
           rollback.vstart,
           entry.r.u.vl,
           vstart
           ));
    while (window.size() > head + 1) begin
      entry = window.pop_back();
      if (entry.r.u.wr_vd)
        for (int k = 0; k < int'(entry.r.u.nreg_vd); k++) owned[entry.r.pvd[k]] = 1'b0;
    end
    pending.delete();
    offering = 1'b0;
    foreach (spec_map[reg_index]) spec_map[reg_index] = commit_map[reg_index];
    next_tag = window[head].r.tag + 1'b1;
    if (passed > head + 1) passed = head + 1;
  endtask

  // a released register returns to the pool once its own writer has written it
  task automatic release_group(input int index);
    preg_t preg;
    if (window[index].released) fail("entry released twice");
    window[index].released = 1'b1;
    if (!window[index].r.u.wr_vd) return;
    for (int k = 0; k < int'(window[index].r.u.nreg_vd); k++) begin
      preg = window[index].r.pvd_old[k];
      if (!owned[preg] || waiting[preg]) fail($sformatf("released p%0d twice", preg));
      if (reg_written[preg]) owned[preg] = 1'b0;
      else waiting[preg] = 1'b1;
    end
  endtask

  task automatic sample ();
    bit killed;
    bit rename_fire;

    // releases first, in case the pool hands a register out in the cycle it returns
    foreach (waiting[preg]) begin
      if (waiting[preg] && reg_written[preg]) begin
        waiting[preg] = 1'b0;
        owned[preg]   = 1'b0;
      end
    end
    if (advance) begin
      if (window[passed].responded) release_group(passed);
      passed++;
      if (release_budget > 0) release_budget--;
    end
    if (ret_valid) begin
      vxsat_expected += int'(window[0].vxsat);
      void'(window.pop_front());
      passed--;
      retired++;
    end

    if (dec_valid && dec_ready) begin
      pending.push_back(offer);
      offering = 1'b0;
    end

    // a rename in the kill cycle is younger than the trap, so the kill removes it again
    killed = 1'b0;
    rename_fire = ren_valid && ren_ready;
    if (rename_fire && kill_seen) fail("rename in the cycle after a kill, before the units see it");
    if (rename_fire) check_rename();
    if (cmt_fire) check_commit(killed);
    else if (cmt_kill || rollback.valid) fail("kill or rollback without a commit");
    if (rename_fire && killed) fail("rename in a kill cycle, which scp_seq does not accept");
    kill_seen = killed;

    // writers finish at random
    foreach (written[preg]) if (owned[preg] && !written[preg] && chance(30)) written[preg] = 1'b1;

    if (vxsat_set) vxsat_seen++;
    if (seq_unresp && !win_unresp)
      fail("win_unresp low while the window holds an unresponded instruction");
    if (seq_busy && !win_busy) fail("win_busy low while the window holds an unretired instruction");

    foreach (window[index]) begin
      if (window[index].status_delay > 0) window[index].status_delay--;
      if (window[index].rdone_delay > 0) window[index].rdone_delay--;
      if (window[index].responded && window[index].retire_delay > 0) window[index].retire_delay--;
    end
  endtask

  function automatic bit in_flight();
    return offering || pending.size() != 0 || window.size() != 0 || script.size() != 0;
  endfunction

  task automatic drain();
    int guard;
    random_offers = 1'b0;
    guard = 0;
    while (in_flight() && guard < 2000) begin
      cycle();
      guard++;
    end
    if (guard == 2000) fail("window did not drain");
    run(4);
    if (win_unresp || win_busy) fail("window status still set after draining");
  endtask

  task automatic apply_reset();
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    reset_reference();
    vxsat_expected = 0;
    vxsat_seen = 0;
    rst_n = 1'b1;
  endtask

  // wait until a scripted offer is renamed; returns the cycles taken or -1
  task automatic wait_renamed(input int count, input int limit, output int cycles);
    int target;
    target = renamed + count;
    cycles = 0;
    while (renamed < target && cycles < limit) begin
      cycle();
      cycles++;
    end
    if (renamed < target) cycles = -1;
  endtask

  // pool accounting: with nothing in flight exactly 16 registers are free
  task automatic check_pool_full(input string phase);
    int cycles;
    logic [AREG_W-1:0] first, second;
    hold_release = 1'b1;
    first = aligned_register(8);
    second = first ^ AREG_W'(8);
    script.push_back(writer(first, 8));
    script.push_back(writer(second, 8));
    wait_renamed(2, WAIT_LIMIT, cycles);
    if (cycles < 0) fail({phase, ": two 8-register writers did not fit in an empty pool"});
    script.push_back(writer(aligned_register(1), 1));
    wait_renamed(1, WAIT_LIMIT, cycles);
    if (cycles >= 0) fail({phase, ": a seventeenth register was handed out"});
    hold_release = 1'b0;
    drain();
  endtask

  // 16 slots held, then a widening writer that needs 8 of them
  task automatic check_slots_full_widening();
    int cycles;
    hold_release = 1'b1;
    for (int index = 0; index < 16; index++) script.push_back(writer(AREG_W'(index), 1));
    wait_renamed(16, 200, cycles);
    if (cycles < 0) fail("16 single writers did not rename");
    script.push_back(writer(AREG_W'(16), 8));
    wait_renamed(1, WAIT_LIMIT, cycles);
    if (cycles >= 0) fail("the 8-register writer renamed with no free slot");

    // seven releases are not enough, the eighth is
    hold_release   = 1'b0;
    release_budget = 7;
    wait_renamed(1, WAIT_LIMIT, cycles);
    if (cycles >= 0) fail("the 8-register writer renamed with 7 free slots");
    release_budget = 1;
    wait_renamed(1, WAIT_LIMIT, cycles);
    if (cycles < 0) fail("the 8-register writer did not proceed once 8 slots were free");
    release_budget = -1;
    drain();
  endtask

  initial begin
    errors = 0;
    renamed = 0;
    committed = 0;
    traps = 0;
    retired = 0;
    vxsat_expected = 0;
    vxsat_seen = 0;
    random_offers = 1'b0;
    allow_traps = 1'b0;
    hold_release = 1'b0;
    release_budget = -1;
    ready_percent = 100;
    apply_reset();

    // pool after reset
    check_pool_full("after reset");

    // random traffic without traps, then with them
    random_offers = 1'b1;
    ready_percent = 80;
    run(RANDOM_CYCLES / 2);
    allow_traps   = 1'b1;
    random_offers = 1'b1;
    run(RANDOM_CYCLES);
    drain();
    ready_percent = 100;
    check_pool_full("after random traffic");

    check_slots_full_widening();
    check_pool_full("after the widening case");

    // reset in mid traffic
    random_offers = 1'b1;
    ready_percent = 80;
    run(500);
    apply_reset();
    ready_percent = 100;
    check_pool_full("after reset in traffic");
    random_offers = 1'b1;
    ready_percent = 80;
    run(1000);
    drain();

    if (vxsat_seen != vxsat_expected)
      fail($sformatf(
           "vxsat_set pulsed %0d times for %0d saturating retirements", vxsat_seen, vxsat_expected
           ));
    if (traps == 0 || committed < 1000)
      fail($sformatf("too little traffic: %0d commits, %0d traps", committed, traps));

    $display("renamed %0d committed %0d traps %0d retired %0d", renamed, committed, traps, retired);
    if (errors == 0) $display("PASS");
    else $display("FAIL with %0d errors", errors);
    $finish;
  end

endmodule
