module tb_scp_rq;
  import scp_pkg::*;

  localparam int MAX_INSNS = 8;
  localparam int BATCH_LIMIT = 3000;
  localparam int IDLE_CHECK = 6;

  logic                             clk;
  logic                             rst_n;
  logic                             disp_valid;
  logic                             disp_ready;
  ruop_t                            disp_uop;
  vrf_rreq_t [             NRP-1:0] rreq;
  logic      [             NRP-1:0] rgnt;
  logic      [             NRP-1:0] rvalid;
  eg_data_t  [             NRP-1:0] rdata;
  vrf_wr_t                          wreq;
  logic                             wgnt;
  vrf_wr_t   [           NBANK-1:0] wbus;
  logic      [NPHYS*EG_PER_REG-1:0] eg_ready;
  kill_t                            kill;
  unit_rpt_t                        rpt;

  scp_rq u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_disp_valid(disp_valid),
      .o_disp_ready(disp_ready),
      .i_disp_uop  (disp_uop),
      .o_rreq      (rreq),
      .i_rgnt      (rgnt),
      .i_rvalid    (rvalid),
      .i_rdata     (rdata),
      .o_wreq      (wreq),
      .i_wgnt      (wgnt),
      .i_wbus      (wbus),
      .i_eg_ready  (eg_ready),
      .i_kill      (kill),
      .o_rpt       (rpt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  typedef struct {
    ruop_t r;
    int    delay;
    bit    dispatched;
    bit    killed;
    bit    rdone;
    bit    done;
    bit    st;
    bit    st_trap;
    int    st_elem;
    bit    vxsat;
    int    dispatch_cycle;
    int    rdone_cycle;
    int    first_write_cycle;
    int    done_cycle;
    int    chain_cycle;
    bit    [MAX_GRP*EG_PER_REG-1:0] written;
  } insn_t;

  // register file model
  eg_data_t           vrf              [NPHYS*EG_PER_REG];
  insn_t              insns            [       MAX_INSNS];
  int                 insn_count;
  int                 produce_index    [               $];
  int                 cycle;
  int                 errors;
  int                 batches;
  int                 fd;

  // batch knobs
  int                 write_percent;
  int                 read_percent;
  int                 produce_percent;
  int                 produce_delay;
  int                 kill_delay;
  int                 kill_tag;
  int                 trap_kill_delay;
  int                 reset_delay;
  bit                 after_reset;
  int                 kill_at;
  tag_t               kill_pending_tag;
  bit                 kill_pending;
  int                 kill_cycle;

  // reads granted in the previous cycle
  logic     [NRP-1:0] grant_prev;
  eg_data_t [NRP-1:0] grant_data;
  // writes of the current cycle, applied at its end
  int                 write_index      [               $];
  eg_data_t           write_data       [               $];

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d batch %0d: %s", cycle, batches, message);
  endtask

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int find(input tag_t tag);
    for (int i = 0; i < insn_count; i++) begin
      if (insns[i].dispatched && insns[i].r.tag == tag) return i;
    end
    return -1;
  endfunction

  function automatic bit gone(input int i);
    return insns[i].killed && kill_cycle < cycle;
  endfunction

  function automatic int eg_count(input int i);
    return 4 * int'(insns[i].r.u.nreg_vd);
  endfunction

  // stimulus
  task automatic read_insn();
    int tag, delay, evl, vstart, nreg_src, nreg_vd, vm, vta, vma, vxrm, trappable, rd_vd;
    int pv0, code;
    logic [XLEN-1:0] zero_point;
    int numbers[2+2+3*MAX_GRP];
    ruop_t r;
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %d %d %d %d %h %d",
        tag,
        delay,
        evl,
        vstart,
        nreg_src,
        nreg_vd,
        vm,
        vta,
        vma,
        vxrm,
        trappable,
        rd_vd,
        zero_point,
        pv0
    );
    if (code != 14) $fatal(1, "bad insn line");
    foreach (numbers[k]) begin
      code = $fscanf(fd, "%d", numbers[k]);
      if (code != 1) $fatal(1, "bad register list");
    end
    r = '0;
    r.u.unit = UNIT_RQ;
    r.u.op = OP_W'(RQ_REQUANT);
    r.u.vtype.vma = vma[0];
    r.u.vtype.vta = vta[0];
    r.u.vtype.vsew = SEW32;
    r.u.vtype.vlmul = 3'($clog2(nreg_src));
    r.u.vl = vlen_t'(evl);
    r.u.evl = vlen_t'(evl);
    r.u.vstart = vlen_t'(vstart);
    r.u.vxrm = vxrm_e'(vxrm);
    r.u.rqsat_en = trappable[0];
    r.u.vm = vm[0];
    r.u.src1_scalar = 1'b1;
    r.u.scalar = zero_point;
    r.u.rd_vs1 = 1'b1;
    r.u.rd_vs2 = 1'b1;
    r.u.rd_vd = rd_vd[0];
    r.u.wr_vd = 1'b1;
    r.u.nreg_vd = 4'(nreg_vd);
    r.u.nreg_vs1 = 4'(nreg_src);
    r.u.nreg_vs2 = 4'(nreg_src);
    r.u.eew_vd = SEW8;
    r.u.eew_vs1 = SEW32;
    r.u.eew_vs2 = SEW32;
    r.u.trappable = trappable[0];
    r.tag = tag_t'(tag);
    r.pv0 = preg_t'(pv0);
    for (int k = 0; k < 2; k++) begin
      r.pvd[k] = PREG_W'(numbers[k]);
      r.pvd_old[k] = PREG_W'(numbers[2+k]);
    end
    for (int k = 0; k < MAX_GRP; k++) begin
      r.pvs1[k] = PREG_W'(numbers[4+k]);
      r.pvs2[k] = PREG_W'(numbers[4+MAX_GRP+k]);
      r.pvs3[k] = PREG_W'(numbers[4+2*MAX_GRP+k]);
    end
    insns[insn_count] = '{
        r: r,
        delay: delay,
        st_elem: -1,
        rdone_cycle: -1,
        first_write_cycle: -1,
        done_cycle: -1,
        chain_cycle: -1,
        dispatch_cycle: -1,
        default: '0
    };
    insn_count++;
  endtask

  task automatic read_batch(output bit finished);
    string word;
    int code, preg, ready_bits, eg;
    eg_data_t data;
    finished   = 1'b0;
    insn_count = 0;
    produce_index.delete();
    eg_ready = '1;
    forever begin
      code = $fscanf(fd, "%s", word);
      if (code != 1 || word == "end") begin
        finished = 1'b1;
        return;
      end
      case (word)
        "batch": begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d %d",
              write_percent,
              read_percent,
              produce_percent,
              produce_delay,
              kill_delay,
              kill_tag,
              trap_kill_delay,
              reset_delay
          );
          if (code != 8) $fatal(1, "bad batch line");
        end
        "reg": begin
          code = $fscanf(fd, "%d %d", preg, ready_bits);
          for (int k = 0; k < EG_PER_REG; k++) begin
            code = $fscanf(fd, "%h", data);
            vrf[preg*EG_PER_REG+k] = data;
            eg_ready[preg*EG_PER_REG+k] = ready_bits[k];
          end
        end
        "insn":  read_insn();
        "produce": begin
          code = $fscanf(fd, "%d %d", preg, eg);
          produce_index.push_back(preg * EG_PER_REG + eg);
        end
        "run":   return;
        default: $fatal(1, "unknown stimulus word %s", word);
      endcase
    end
  endtask

  // reports of this cycle
  task automatic check_reports();
    int i;
    if (rpt.rdone_valid) begin
      i = find(rpt.rdone_tag);
      if (i < 0) fail($sformatf("rdone for unknown tag %0d", rpt.rdone_tag));
      else if (gone(i)) fail($sformatf("rdone for killed tag %0d", rpt.rdone_tag));
      else if (insns[i].rdone) fail($sformatf("second rdone for tag %0d", rpt.rdone_tag));
      else begin
        insns[i].rdone = 1'b1;
        insns[i].rdone_cycle = cycle;
      end
    end
    if (rpt.done_valid) begin
      i = find(rpt.done_tag);
      if (i < 0) fail($sformatf("done for unknown tag %0d", rpt.done_tag));
      else if (gone(i)) fail($sformatf("done for killed tag %0d", rpt.done_tag));
      else if (insns[i].done) fail($sformatf("second done for tag %0d", rpt.done_tag));
      else begin
        if (insns[i].written != (MAX_GRP * EG_PER_REG)'((1 << eg_count(i)) - 1))
          fail($sformatf("done for tag %0d with egs %b written", rpt.done_tag, insns[i].written));
        if (insns[i].r.u.trappable && !insns[i].st)
          fail($sformatf("done before status for tag %0d", rpt.done_tag));
        insns[i].done = 1'b1;
        insns[i].done_cycle = cycle;
        insns[i].vxsat = rpt.done_vxsat;
      end
    end
    if (rpt.st_valid) begin
      i = find(rpt.st_tag);
      if (i < 0) fail($sformatf("status for unknown tag %0d", rpt.st_tag));
      else if (gone(i)) fail($sformatf("status for killed tag %0d", rpt.st_tag));
      else if (!insns[i].r.u.trappable) fail($sformatf("status for tag %0d", rpt.st_tag));
      else if (insns[i].st) fail($sformatf("second status for tag %0d", rpt.st_tag));
      else begin
        insns[i].st = 1'b1;
        insns[i].st_trap = rpt.st_trap;
        insns[i].st_elem = rpt.st_trap ? int'(rpt.st_elem) : -1;
        if (rpt.st_trap && rpt.st_cause != CAUSE_RQ_SAT) fail("trap cause is not 24");
        if (rpt.st_data != '0) fail("trap tval is not 0");
        if (rpt.st_vl_valid) fail("status trims vl");
        // the window kills everything younger once the trap reaches the commit point
        if (rpt.st_trap && !kill_pending) begin
          kill_pending = 1'b1;
          kill_pending_tag = rpt.st_tag;
          kill_at = cycle + trap_kill_delay;
        end
      end
    end
  endtask

  // read requests of this cycle
  task automatic check_requests();
    int i;
    for (int p = 0; p < NRP; p++) begin
      if (!rreq[p].valid) continue;
      i = find(rreq[p].tag);
      if (i < 0) fail($sformatf("read for unknown tag %0d", rreq[p].tag));
      else if (gone(i)) fail($sformatf("read for killed tag %0d", rreq[p].tag));
      else if (insns[i].rdone && insns[i].rdone_cycle < cycle)
        fail($sformatf("read on port %0d after rdone of tag %0d", p, rreq[p].tag));
    end
  endtask

  function automatic bit batch_complete();
    for (int i = 0; i < insn_count; i++) begin
      if (insns[i].killed) continue;
      if (!insns[i].dispatched || !insns[i].rdone || !insns[i].done) return 1'b0;
      if (insns[i].r.u.trappable && !insns[i].st) return 1'b0;
    end
    return !kill_pending;
  endfunction

  task automatic apply_kill(input tag_t tag);
    kill.valid = 1'b1;
    kill.tag   = tag;
    kill_cycle = cycle;
    for (int i = 0; i < insn_count; i++) begin
      if (tag_older(tag, insns[i].r.tag)) insns[i].killed = 1'b1;
    end
  endtask

  // one cycle: drive inputs from the outputs, then apply the effects at the clock edge
  task automatic step(input bit idle_check);
    int producer_bank;
    int i;
    int next;
    @(negedge clk);
    rvalid = grant_prev;
    rdata = grant_data;
    kill = '0;
    rgnt = '0;
    wgnt = 1'b0;
    wbus = '0;
    disp_valid = 1'b0;
    disp_uop = '0;

    if (after_reset && !disp_ready) fail("dispatch not ready in the first cycle after reset");
    after_reset = 1'b0;
    check_reports();
    check_requests();
    if (idle_check && (|{rreq[0].valid, rreq[1].valid, rreq[2].valid, rreq[3].valid} ||
                       wreq.valid || rpt.rdone_valid || rpt.done_valid || rpt.st_valid))
      fail("activity after the batch completed");

    if (kill_pending && cycle >= kill_at) begin
      apply_kill(kill_pending_tag);
      kill_pending = 1'b0;
    end

    // producer of source egs
    producer_bank = -1;
    if (produce_index.size() != 0 && cycle >= produce_delay && chance(produce_percent)) begin
      next = produce_index.pop_front();
      producer_bank = int'(vrf_bank(preg_t'(next / EG_PER_REG), (EG_W)'(next % EG_PER_REG)));
      wbus[producer_bank] = '{
          valid: 1'b1,
          preg: preg_t'(next / EG_PER_REG),
          eg: (EG_W)'(next % EG_PER_REG),
          tag: '0,
          data: vrf[next]
      };
      write_index.push_back(next);
      write_data.push_back(vrf[next]);
      for (int k = 0; k < insn_count; k++) begin
        if (next == int'(insns[k].r.pvs2[0]) * EG_PER_REG) insns[k].chain_cycle = cycle;
      end
    end

    // unit write port
    if (wreq.valid && !(kill.valid && tag_older(
            kill.tag, wreq.tag
        )) && int'(vrf_bank(
            wreq.preg, wreq.eg
        )) != producer_bank && chance(
            write_percent
        )) begin
      wgnt = 1'b1;
      wbus[vrf_bank(wreq.preg, wreq.eg)] = wreq;
      i = find(wreq.tag);
      if (i < 0 || gone(i) || insns[i].done) begin
        fail($sformatf("write of tag %0d that is not running", wreq.tag));
      end else begin
        int position;
        position = -1;
        for (int k = 0; k < int'(insns[i].r.u.nreg_vd); k++) begin
          if (insns[i].r.pvd[k] == wreq.preg) position = k * EG_PER_REG + int'(wreq.eg);
        end
        if (position < 0) fail($sformatf("tag %0d writes p%0d", wreq.tag, wreq.preg));
        else if (insns[i].written[position])
          fail($sformatf("tag %0d writes eg %0d twice", wreq.tag, position));
        else begin
          insns[i].written[position] = 1'b1;
          if (insns[i].first_write_cycle < 0) insns[i].first_write_cycle = cycle;
        end
        write_index.push_back(int'(wreq.preg) * EG_PER_REG + int'(wreq.eg));
        write_data.push_back(wreq.data);
      end
    end

    // read ports
    for (int p = 0; p < NRP; p++) begin
      rgnt[p] = rreq[p].valid && eg_ready[{rreq[p].preg, rreq[p].eg}] && chance(read_percent);
      grant_data[p] = vrf[{rreq[p].preg, rreq[p].eg}];
    end
    grant_prev = rgnt;

    // dispatch in order
    next = -1;
    for (int k = 0; k < insn_count; k++) begin
      if (!insns[k].dispatched && !insns[k].killed) begin
        next = k;
        break;
      end
    end
    if (next >= 0) begin
      int previous;
      previous = (next == 0) ? 0 : insns[next-1].dispatch_cycle;
      if (previous < 0) previous = cycle;
      if (cycle >= previous + insns[next].delay) begin
        disp_valid = 1'b1;
        disp_uop   = insns[next].r;
        if (disp_ready) begin
          insns[next].dispatched = 1'b1;
          insns[next].dispatch_cycle = cycle;
        end
      end
    end

    @(posedge clk);
    #1;
    while (write_index.size() != 0) begin
      next = write_index.pop_front();
      vrf[next] = write_data.pop_front();
      eg_ready[next] = 1'b1;
    end
    cycle++;
  endtask

  // reset in mid-batch abandons every instruction, and the next batch starts in the first cycle after
  task automatic reset_unit();
    @(negedge clk);
    rst_n = 1'b0;
    disp_valid = 1'b0;
    rgnt = '0;
    rvalid = '0;
    wgnt = 1'b0;
    wbus = '0;
    kill = '0;
    grant_prev = '0;
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    cycle += 2;
    kill_cycle   = cycle - 1;
    kill_pending = 1'b0;
    for (int i = 0; i < insn_count; i++) insns[i].killed = 1'b1;
    after_reset = 1'b1;
  endtask

  task automatic run_batch();
    int start;
    start = cycle;
    kill_pending = 1'b0;
    kill_cycle = 1 << 30;
    if (kill_delay >= 0) begin
      kill_pending = 1'b1;
      kill_pending_tag = tag_t'(kill_tag);
      kill_at = cycle + kill_delay;
    end
    produce_delay += cycle;
    while (!batch_complete() || reset_delay >= 0) begin
      if (cycle - start > BATCH_LIMIT) begin
        fail("batch did not complete");
        break;
      end
      if (reset_delay >= 0 && cycle - start == reset_delay) begin
        reset_unit();
        return;
      end
      step(1'b0);
    end
    for (int k = 0; k < IDLE_CHECK; k++) step(1'b1);
    if (!disp_ready) fail("dispatch not ready after the batch");
  endtask

  task automatic report_batch();
    for (int i = 0; i < insn_count; i++) begin
      $display("result %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", batches,
               insns[i].r.tag, insns[i].killed, insns[i].rdone, insns[i].done, insns[i].vxsat,
               insns[i].st, insns[i].st_trap, insns[i].st_elem, insns[i].chain_cycle,
               insns[i].dispatch_cycle, insns[i].first_write_cycle, insns[i].done_cycle);
      if (insns[i].killed) continue;
      for (int k = 0; k < int'(insns[i].r.u.nreg_vd); k++) begin
        for (int eg = 0; eg < EG_PER_REG; eg++) begin
          $display("dest %0d %0d %0d %0d %064h", batches, insns[i].r.tag, k, eg,
                   vrf[int'(insns[i].r.pvd[k])*EG_PER_REG+eg]);
        end
      end
    end
  endtask

  initial begin
    string path;
    bit finished;
    errors = 0;
    batches = 0;
    cycle = 0;
    after_reset = 1'b0;
    grant_prev = '0;
    grant_data = '0;
    rvalid = '0;
    rdata = '0;
    rgnt = '0;
    wgnt = 1'b0;
    wbus = '0;
    kill = '0;
    disp_valid = 1'b0;
    disp_uop = '0;
    eg_ready = '1;
    if (!$value$plusargs("stimulus=%s", path)) $fatal(1, "no +stimulus=");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    forever begin
      read_batch(finished);
      if (finished) break;
      run_batch();
      report_batch();
      batches++;
    end
    $fclose(fd);
    if (errors == 0) $display("PASS %0d batches", batches);
    else $display("FAIL %0d errors", errors);
    $finish;
  end

endmodule
