module tb_scp_seq;
  import scp_pkg::*;

  localparam int RANDOM_CYCLES = 8000;
  localparam int NEG = NPHYS * EG_PER_REG;

  logic clk;
  logic rst_n;

  `include "scp_window_link.svh"
  `include "scp_seq_dut.svh"

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // instruction in flight, as the rest of the unit would see it
  typedef struct {
    int                 id;
    ruop_t              r;
    bit                 dispatched;
    bit                 committed;
    bit                 rdone;
    bit                 done;
    bit                 status_sent;
    int                 egs_written;
    int                 rdone_delay;
    int                 status_delay;
    int                 eg_delay;
    bit                 trap;
    logic [CAUSE_W-1:0] cause;
    vlen_t              elem;
    logic [XLEN-1:0]    data;
    bit                 vxsat;
  } entry_t;

  entry_t window           [    $];
  preg_t  spec_map         [NARCH];
  preg_t  commit_map       [NARCH];
  bit     owned            [NPHYS];
  bit     written          [  NEG];
  bit     tracked          [  NEG];
  tag_t   next_tag;
  int     next_id;

  // knobs
  bit     random_offers;
  bit     allow_traps;
  bit     hold_dispatch;
  int     ready_percent;

  // what was driven this cycle
  bit     offer_valid;
  bit     fire_now;
  bit     kill_now;
  int     kill_id;
  bit     kill_prev;
  tag_t   kill_prev_tag;
  entry_t killed_last      [    $];
  int     passed;
  bit     advance;
  int     stale_reports;
  int     reported_rdone   [NUNIT];
  int     reported_done    [NUNIT];
  int     reported_status  [NUNIT];
  int     written_id       [NBANK];
  bit     sat_busy_expected;
  bit     sat_pending_expected;
  int     store_only_cycles;

  int     errors;
  int     accepted;
  int     dispatched_count;
  int     committed_count;
  int     traps;
  int     retired;

  `include "scp_window_tasks.svh"

  // a contiguous, unmasked load from element 0 with an agnostic tail reads nothing once it is clear
  function automatic bit quiet(input uop_t u);
    bit contiguous;
    contiguous = (u.lsu_mode == LSU_UNIT && u.nf == 0 && u.vtype.vta) || u.lsu_mode == LSU_MASK ||
        u.lsu_mode == LSU_WHOLE;
    return u.unit == UNIT_LSU && u.op == OP_W'(LSU_LOAD) && u.wr_vd && u.vm && u.vstart == 0 &&
        contiguous;
  endfunction

  // an entry with no unit counts as done from rename
  function automatic bit finished(input entry_t entry);
    return entry.done || entry.r.u.unit == UNIT_NONE;
  endfunction

  function automatic bit is_store(input uop_t u);
    return u.unit == UNIT_LSU && u.op == OP_W'(LSU_STORE);
  endfunction

  function automatic bit never_saturates(input uop_t u);
    return is_store(u) || u.unit == UNIT_ALU && u.op == OP_W'(ALU_MVXS);
  endfunction

  function automatic bit read_over(input entry_t entry);
    return entry.rdone || (quiet(entry.r.u) && entry.status_sent && !entry.trap);
  endfunction

  function automatic int find(input int id);
    foreach (window[index]) if (window[index].id == id) return index;
    return -1;
  endfunction

  function automatic int first_uncommitted();
    foreach (window[index]) if (!window[index].committed) return index;
    return -1;
  endfunction

  function automatic bit needs_status(input uop_t uop);
    return uop.unit != UNIT_NONE && (uop.trappable || uop.result);
  endfunction

  function automatic logic [NPHYS-1:0] old_group(input entry_t entry);
    logic [NPHYS-1:0] mask;
    mask = '0;
    if (entry.r.u.wr_vd)
      for (int k = 0; k < int'(entry.r.u.nreg_vd); k++) mask[entry.r.pvd_old[k]] = 1'b1;
    return mask;
  endfunction

  function automatic int eg_count(input ruop_t r);
    return r.u.wr_vd ? int'(r.u.nreg_vd) * EG_PER_REG : 0;
  endfunction

  function automatic bit status_matches(input entry_t entry);
    if (cand_st_trap != entry.trap || cand_st_data != entry.data) return 1'b0;
    return !cand_st_trap || (cand_st_cause == entry.cause && cand_st_elem == entry.elem);
  endfunction

  function automatic bit reported_now(input int id);
    foreach (reported_status[unit]) if (reported_status[unit] == id) return 1'b1;
    return 1'b0;
  endfunction

  task automatic reset_reference();
    foreach (spec_map[reg_index]) begin
      spec_map[reg_index]   = preg_t'(reg_index);
      commit_map[reg_index] = preg_t'(reg_index);
    end
    foreach (owned[preg]) owned[preg] = preg < NARCH;
    foreach (written[index]) begin
      written[index] = index < NARCH * EG_PER_REG;
      tracked[index] = index < NARCH * EG_PER_REG;
    end
    window.delete();
    killed_last.delete();
    kill_prev = 1'b0;
    passed = 0;
    sat_busy_expected = 1'b0;
    sat_pending_expected = 1'b0;
    next_tag = '0;
  endtask

  function automatic int free_count();
    int count;
    count = 0;
    foreach (owned[preg]) if (!owned[preg]) count++;
    return count;
  endfunction

  // a renamed uop with fresh registers from the reference pool
  function automatic ruop_t random_ruop();
    ruop_t r;
    uop_t  uop;
    int    size;
    int    kind;
    int    found;
    r = '0;
    uop = '0;
    uop.vtype = '{vill: 1'b0, vma: 1'b1, vta: 1'b1, vsew: SEW32, vlmul: 3'd0};
    uop.vl = vlen_t'($urandom_range(1, 32));
    uop.evl = uop.vl;
    uop.vm = 1'b1;
    kind = $urandom_range(99);
    size = 1 << $urandom_range(3);
    if (kind < 10) begin
      uop.unit  = UNIT_NONE;
      uop.ltrap = 1'(allow_traps && chance(20));
      uop.ldata = $urandom;
    end else begin
      uop.unit = unit_e'($urandom_range(NUNIT - 1));
      uop.wr_vd = 1'(kind < 75);
      uop.result = 1'(kind >= 75 && kind < 85);
      uop.rd_vs3 = 1'(kind >= 85);
      uop.trappable = 1'(uop.unit == UNIT_LSU || chance(10));
      if (uop.unit == UNIT_LSU && uop.rd_vs3 && chance(75)) uop.op = OP_W'(LSU_STORE);
      if (uop.unit == UNIT_ALU && uop.result && chance(50)) uop.op = OP_W'(ALU_MVXS);
      if (uop.unit == UNIT_LSU) begin
        uop.vm = chance(75);
        uop.vtype.vta = chance(75);
      end
      if (uop.wr_vd && free_count() < size) size = 1;
      if (uop.wr_vd && free_count() < size) uop.wr_vd = 1'b0;
      uop.nreg_vd = 4'(size);
      uop.vd = AREG_W'($urandom_range(NARCH / size - 1) * size);
    end
    r.u = uop;
    for (int k = 0; k < size; k++) r.pvd_old[k] = spec_map[int'(uop.vd)+k];
    if (uop.wr_vd) begin
      for (int k = 0; k < size; k++) begin
        found = -1;
        for (int preg = $urandom_range(NPHYS - 1), step = 0; step < NPHYS; step++) begin
          if (!owned[(preg+step)%NPHYS]) begin
            found = (preg + step) % NPHYS;
            break;
          end
        end
        r.pvd[k] = preg_t'(found);
        owned[found] = 1'b1;
      end
      for (int k = 0; k < size; k++) owned[r.pvd[k]] = 1'b0;
    end
    return r;
  endfunction

  ruop_t offer;
  bit    offering;

  task automatic drive();
    int head;
    bit bank_busy[NBANK];
    int bank;
    int eg_index;
    int preg;

    // commit decision for the oldest instruction without a response
    fire_now = 1'b0;
    kill_now = 1'b0;
    kill_id  = -1;
    head     = first_uncommitted();
    if (head >= 0 && cand_valid && chance(ready_percent)) begin
      if (window[head].r.u.unit == UNIT_NONE) begin
        fire_now = 1'b1;
        kill_now = window[head].r.u.ltrap;
      end else if (!needs_status(window[head].r.u)) begin
        fire_now = 1'b1;
      end else if (cand_st_valid) begin
        fire_now = 1'b1;
        kill_now = cand_st_trap;
      end
    end
    if (kill_now) kill_id = window[head].id;
    cmt_fire = fire_now;
    cmt_kill = kill_now;

    // renamed instruction towards the window
    if (!offering && random_offers) begin
      offer = random_ruop();
      offering = 1'b1;
    end
    if (offering) offer.tag = next_tag;
    // scp_seq asserts that no rename is offered to a full window or in a kill cycle, so the offer
    // waits for ren_ready instead of being held valid against it
    offer_valid = offering && ren_ready && !kill_now && !kill_prev && chance(ready_percent);
    ren_valid = offer_valid;
    ren_uop = offer_valid ? offer : '0;

    // units: reports and element-group writes, none for an instruction killed this cycle
    foreach (disp_ready[unit]) disp_ready[unit] = !hold_dispatch && chance(ready_percent);
    rpt  = '0;
    wbus = '0;
    foreach (reported_rdone[unit]) begin
      reported_rdone[unit]  = -1;
      reported_done[unit]   = -1;
      reported_status[unit] = -1;
    end
    foreach (written_id[bank_index]) begin
      written_id[bank_index] = -1;
      bank_busy[bank_index]  = 1'b0;
    end

    // a unit sees the kill a cycle after the trap response, so it may still report a killed
    // instruction then; the window must ignore it
    foreach (killed_last[index]) begin
      automatic int unit = int'(killed_last[index].r.u.unit);
      if (!killed_last[index].dispatched || !chance(50)) continue;
      if (!killed_last[index].rdone && reported_rdone[unit] < 0) begin
        rpt[unit].rdone_valid = 1'b1;
        rpt[unit].rdone_tag   = killed_last[index].r.tag;
        reported_rdone[unit]  = -2;
        stale_reports++;
      end
      if (!killed_last[index].done && reported_done[unit] < 0) begin
        rpt[unit].done_valid = 1'b1;
        rpt[unit].done_tag   = killed_last[index].r.tag;
        reported_done[unit]  = -2;
      end
      if (needs_status(
              killed_last[index].r.u
          ) && !killed_last[index].status_sent && reported_status[unit] < 0) begin
        rpt[unit].st_valid = 1'b1;
        rpt[unit].st_tag = killed_last[index].r.tag;
        rpt[unit].st_trap = 1'b1;
        reported_status[unit] = -2;
      end
    end

    foreach (window[index]) begin
      automatic int unit = int'(window[index].r.u.unit);
      if (!window[index].dispatched) continue;
      if (!window[index].rdone && window[index].rdone_delay == 0 && reported_rdone[unit] < 0) begin
        rpt[unit].rdone_valid = 1'b1;
        rpt[unit].rdone_tag   = window[index].r.tag;
        reported_rdone[unit]  = window[index].id;
      end
      if (needs_status(
              window[index].r.u
          ) && !window[index].status_sent && window[index].status_delay == 0 &&
              reported_status[unit] < 0) begin
        rpt[unit].st_valid = 1'b1;
        rpt[unit].st_tag = window[index].r.tag;
        rpt[unit].st_trap = window[index].trap;
        rpt[unit].st_cause = window[index].cause;
        rpt[unit].st_elem = window[index].elem;
        rpt[unit].st_data = window[index].data;
        reported_status[unit] = window[index].id;
      end
      if (window[index].egs_written < eg_count(
              window[index].r
          ) && window[index].eg_delay == 0) begin
        eg_index = window[index].egs_written;
        preg = int'(window[index].r.pvd[eg_index/EG_PER_REG]);
        bank = int'(vrf_bank(preg_t'(preg), EG_W'(eg_index % EG_PER_REG)));
        if (!bank_busy[bank]) begin
          bank_busy[bank] = 1'b1;
          wbus[bank].valid = 1'b1;
          wbus[bank].preg = preg_t'(preg);
          wbus[bank].eg = EG_W'(eg_index % EG_PER_REG);
          wbus[bank].tag = window[index].r.tag;
          wbus[bank].data = {8{$urandom}};
          written_id[bank] = window[index].id;
        end
      end
      if (!window[index].done && window[index].rdone && window[index].egs_written == eg_count(
              window[index].r
          ) && (window[index].status_sent || !needs_status(
              window[index].r.u
          )) && reported_done[unit] < 0) begin
        rpt[unit].done_valid = 1'b1;
        rpt[unit].done_tag   = window[index].r.tag;
        rpt[unit].done_vxsat = window[index].vxsat;
        reported_done[unit]  = window[index].id;
      end
    end
  endtask

  task automatic check_outputs();
    int head;

    // candidate and its status
    head = first_uncommitted();
    if (head >= 0 && cand_valid) begin
      if (cand_uop != window[head].r)
        fail($sformatf("candidate is not the oldest unresponded instruction %0d", head));
      if (cand_st_valid && !(window[head].status_sent || reported_now(window[head].id)))
        fail("candidate status before the unit reported it");
      if (cand_st_valid && !status_matches(window[head]))
        fail("candidate status differs from the unit report");
    end
    if (head < 0 && cand_valid) fail("candidate with nothing unresponded");

    if (cmt_tag != (head >= 0 ? window[head].r.tag : next_tag))
      fail($sformatf("cmt_tag %0d, expected %0d", cmt_tag, head >= 0 ? window[head].r.tag : next_tag
           ));

    // kill follows the trap commit one cycle later
    if (kill.valid != kill_prev)
      fail($sformatf("kill valid %0b, trap commit in the previous cycle %0b", kill.valid, kill_prev
           ));
    if (kill_prev && kill.tag != kill_prev_tag) fail("kill carries the wrong tag");

    // release as the reads-done pointer passes a committed entry, or at commit once passed
    advance = passed < window.size() && read_over(window[passed]);
    if (release_regs != ((advance && window[passed].committed) ? old_group(window[passed]) : '0))
      fail($sformatf("release %012x wrong, pointer at entry %0d", release_regs, passed));
    if (cand_valid && head >= 0 &&
        cand_rdone != (head < passed || (head == passed && read_over(window[head]))))
      fail($sformatf(
           "cand_rdone %0b wrong, pointer at entry %0d, candidate %0d", cand_rdone, passed, head));
    for (int preg = 0; preg < NPHYS; preg++)
      if (tracked[preg*EG_PER_REG] && reg_written[preg] != (written[preg*EG_PER_REG] &&
          written[preg*EG_PER_REG+1] && written[preg*EG_PER_REG+2] && written[preg*EG_PER_REG+3]))
        fail($sformatf("reg_written of p%0d wrong", preg));

    if (first_uncommitted() >= 0 && !seq_unresp)
      fail("seq_unresp low with an unresponded instruction");
    if (window.size() != 0 && !seq_busy) fail("seq_busy low with an unretired instruction");

    // vxsat and vcsr accesses wait for every entry but a store or vmv.x.s, a cycle late
    if (sat_busy != sat_busy_expected)
      fail($sformatf("sat_busy %0b, expected %0b", sat_busy, sat_busy_expected));
    if (sat_pending != sat_pending_expected)
      fail($sformatf("sat_pending %0b, expected %0b", sat_pending, sat_pending_expected));
    sat_busy_expected = 1'b0;
    sat_pending_expected = 1'b0;
    foreach (window[index]) begin
      if (!never_saturates(window[index].r.u) && !finished(window[index])) sat_busy_expected = 1'b1;
      if (window[index].done && window[index].vxsat) sat_pending_expected = 1'b1;
    end
    foreach (window[index])
    if (!finished(window[index]) && !sat_busy_expected) begin
      store_only_cycles++;
      break;
    end

    // scoreboard of every element group still tracked
    foreach (tracked[index])
      if (tracked[index] && eg_ready[index] != written[index])
        fail($sformatf(
             "eg_ready of p%0d eg %0d is %0b, expected %0b",
             index / EG_PER_REG,
             index % EG_PER_REG,
             eg_ready[index],
             written[index]
             ));
  endtask

  task automatic check_dispatch();
    int index;
    int expected;
    foreach (disp_valid[unit]) begin
      if (!(disp_valid[unit] && disp_ready[unit])) continue;
      expected = -1;
      foreach (window[slot]) begin
        if (!window[slot].dispatched && int'(window[slot].r.u.unit) == unit) begin
          expected = slot;
          break;
        end
      end
      if (expected < 0) begin
        fail($sformatf("unit %0d dispatched with nothing waiting", unit));
        continue;
      end
      if (disp_uop[unit] != window[expected].r)
        fail($sformatf("unit %0d dispatched out of program order", unit));
      if (kill_now && window[expected].id > kill_id) fail("a killed instruction was dispatched");
      window[expected].dispatched = 1'b1;
      dispatched_count++;
    end
  endtask

  task automatic apply_reports();
    int index;
    foreach (reported_rdone[unit]) begin
      index = find(reported_rdone[unit]);
      if (index >= 0) window[index].rdone = 1'b1;
      index = find(reported_status[unit]);
      if (index >= 0) window[index].status_sent = 1'b1;
      index = find(reported_done[unit]);
      if (index >= 0) window[index].done = 1'b1;
    end
    foreach (written_id[bank]) begin
      index = find(written_id[bank]);
      if (index < 0) continue;
      written[int'(wbus[bank].preg)*EG_PER_REG+int'(wbus[bank].eg)] = 1'b1;
      window[index].egs_written++;
    end
  endtask

  task automatic check_retire();
    entry_t entry;
    if (!ret_valid) return;
    if (window.size() == 0) begin
      fail("retirement with an empty window");
      return;
    end
    entry = window[0];
    if (!entry.committed && !(fire_now && first_uncommitted() == 0))
      fail("retired before its commit");
    if (entry.r.u.unit != UNIT_NONE && !(entry.rdone && entry.done))
      fail("retired before rdone and done");
    if (passed == 0) fail("retired before the reads-done pointer passed it");
    if (entry.r.u.wr_vd)
      for (int k = 0; k < int'(entry.r.u.nreg_vd); k++) begin
        owned[entry.r.pvd_old[k]] = 1'b0;
        for (int eg = 0; eg < EG_PER_REG; eg++)
        tracked[int'(entry.r.pvd_old[k])*EG_PER_REG+eg] = 1'b0;
      end
    if (entry.r.u.unit != UNIT_NONE && ret_vxsat != entry.vxsat)
      fail("ret_vxsat differs from done_vxsat");
    void'(window.pop_front());
    passed--;
    retired++;
  endtask

  task automatic accept_rename();
    entry_t entry;
    if (!(offer_valid && ren_ready)) return;
    offer_valid = 1'b0;
    if (window.size() >= WIN) fail("rename accepted into a full window");
    if (ren_tag != next_tag) fail($sformatf("ren_tag %0d, expected %0d", ren_tag, next_tag));
    entry = '{default: 0};
    entry.id = next_id++;
    entry.r = offer;
    entry.rdone = offer.u.unit == UNIT_NONE;
    entry.rdone_delay = $urandom_range(4);
    entry.status_delay = $urandom_range(8);
    entry.eg_delay = $urandom_range(3);
    entry.trap = offer.u.trappable && allow_traps && chance(8);
    entry.cause = entry.trap ? CAUSE_LD_ACCESS : '0;
    entry.elem = entry.trap ? vlen_t'($urandom_range(int'(offer.u.vl) - 1)) : '0;
    entry.data = $urandom;
    entry.vxsat = !never_saturates(offer.u) && chance(20);
    if (offer.u.wr_vd)
      for (int k = 0; k < int'(offer.u.nreg_vd); k++) begin
        owned[offer.pvd[k]] = 1'b1;
        spec_map[int'(offer.u.vd)+k] = offer.pvd[k];
        for (int eg = 0; eg < EG_PER_REG; eg++) begin
          written[int'(offer.pvd[k])*EG_PER_REG+eg] = 1'b0;
          tracked[int'(offer.pvd[k])*EG_PER_REG+eg] = 1'b1;
        end
      end
    window.push_back(entry);
    next_tag++;
    offering = 1'b0;
    accepted++;
  endtask

  task automatic apply_commit();
    int     head;
    entry_t entry;
    if (!fire_now) return;
    head = first_uncommitted();
    window[head].committed = 1'b1;
    committed_count++;
    if (window[head].r.u.wr_vd)
      for (int k = 0; k < int'(window[head].r.u.nreg_vd); k++)
        commit_map[int'(window[head].r.u.vd)+k] = window[head].r.pvd[k];
    if (!kill_now) return;

    // discard everything younger, renames of this very cycle included
    traps++;
    while (window.size() > head + 1) begin
      entry = window.pop_back();
      killed_last.push_back(entry);
      if (entry.r.u.wr_vd)
        for (int k = 0; k < int'(entry.r.u.nreg_vd); k++) begin
          owned[entry.r.pvd[k]] = 1'b0;
          for (int eg = 0; eg < EG_PER_REG; eg++)
          tracked[int'(entry.r.pvd[k])*EG_PER_REG+eg] = 1'b0;
        end
    end
    foreach (spec_map[reg_index]) spec_map[reg_index] = commit_map[reg_index];
    next_tag = window[head].r.tag + 1'b1;
    offering = 1'b0;
    offer_valid = 1'b0;
    if (passed > head + 1) passed = head + 1;
  endtask

  task automatic sample ();
    check_outputs();
    check_dispatch();
    apply_reports();
    check_retire();
    if (advance) passed++;
    accept_rename();
    killed_last.delete();
    kill_prev = kill_now;
    if (kill_now) kill_prev_tag = window[first_uncommitted()].r.tag;
    apply_commit();
    foreach (window[index]) begin
      if (!window[index].dispatched) continue;
      if (window[index].rdone_delay > 0) window[index].rdone_delay--;
      if (window[index].status_delay > 0) window[index].status_delay--;
      if (window[index].eg_delay > 0) window[index].eg_delay--;
    end
  endtask

  task automatic drain();
    int guard;
    random_offers = 1'b0;
    guard = 0;
    while ((offering || window.size() != 0) && guard < 3000) begin
      cycle();
      guard++;
    end
    if (guard == 3000) fail($sformatf("window did not drain, %0d left", window.size()));
    run(4);
    if (seq_unresp || seq_busy || cand_valid) fail("window status still set after draining");
  endtask

  task automatic apply_reset();
    ren_valid = 1'b0;
    ren_uop = '0;
    cmt_fire = 1'b0;
    cmt_kill = 1'b0;
    disp_ready = '0;
    rpt = '0;
    wbus = '0;
    offering = 1'b0;
    offer_valid = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    reset_reference();
    rst_n = 1'b1;
  endtask

  initial begin
    errors = 0;
    accepted = 0;
    dispatched_count = 0;
    committed_count = 0;
    traps = 0;
    retired = 0;
    next_id = 0;
    kill_now = 1'b0;
    kill_prev = 1'b0;
    stale_reports = 0;
    store_only_cycles = 0;
    random_offers = 1'b0;
    allow_traps = 1'b0;
    hold_dispatch = 1'b0;
    ready_percent = 100;
    apply_reset();
    run(2);
    for (int index = 0; index < NARCH * EG_PER_REG; index++)
    if (!eg_ready[index]) fail($sformatf("architectural EG %0d not ready after reset", index));

    random_offers = 1'b1;
    ready_percent = 85;
    run(RANDOM_CYCLES / 2);
    allow_traps   = 1'b1;
    random_offers = 1'b1;
    run(RANDOM_CYCLES);
    drain();

    // full window: no rename is accepted past 16 entries
    random_offers = 1'b1;
    allow_traps   = 1'b0;
    ready_percent = 100;
    hold_dispatch = 1'b1;
    run(200);
    if (window.size() != WIN)
      fail($sformatf("window holds %0d entries with dispatch held", window.size()));
    hold_dispatch = 1'b0;
    drain();

    // reset in mid traffic
    random_offers = 1'b1;
    allow_traps   = 1'b1;
    ready_percent = 85;
    run(600);
    apply_reset();
    run(2);
    for (int index = 0; index < NARCH * EG_PER_REG; index++)
    if (!eg_ready[index])
      fail($sformatf("architectural EG %0d not ready after reset in traffic", index));
    random_offers = 1'b1;
    run(1500);
    drain();

    if (traps == 0 || committed_count < 1000 || stale_reports == 0)
      fail($sformatf("too little traffic: %0d commits, %0d traps", committed_count, traps));
    if (store_only_cycles == 0) fail("no cycle with only stores unfinished");
    $display("accepted %0d dispatched %0d committed %0d traps %0d retired %0d", accepted,
             dispatched_count, committed_count, traps, retired);
    if (errors == 0) $display("PASS");
    else $display("FAIL with %0d errors", errors);
    $finish;
  end

endmodule
