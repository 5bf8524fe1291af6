Scarp-VPU design review
=======================

The architecture plan was reviewed before any RTL was written, from the requirements and the plan
alone, and four later changes (the amended release rule, the accumulator bound rule, the out-of-order
drain of plain loads, and the answers at decode with the multiply unit's v0 reuse) were reviewed the
same way. Only faults shown by a concrete case are
listed. Findings 1 to 8 come from the review of the plan, 9 to 13 from the review of the revised plan,
14 to 16 from the amended release rule, 17 to 21 from the accumulator bound rule, 22 to 27 from the
out-of-order drain and 32 to 36 from the answers given at decode without a window entry and the v0 reuse
of the multiply unit. Findings 37 and 38 come from top-level tests of the answers given at decode,
illegal instructions included, written from the specification, and 39 from a top-level test of a
``vmv.x.s`` behind chained narrowing instructions. Test names are cases of
``dv/tb/test_top.py::test_case`` unless a unit testbench or a make target is named.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - No.
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covering test or run
   * - 1
     - A superseded register is freed while an older instruction still reads it. At e32 m1,
       ``vdivu.vv v10, v9, v8`` reads v8 for about 100 cycles, ``vadd.vv v11, v8, v8`` follows and
       ``vmv.v.i v8, 0`` supersedes v8. Freed when the last-reader tag (the vadd) finishes, the register
       goes to the next writer and the divide reads its data. A killed younger reader that overwrote the
       tag loses the older one, and a store stalled on W backpressure reads the new owner's data.
     - High
     - W's superseded registers are released only when W has committed and every instruction up to and
       including W has made its last register read (in-order reads-done pointer). Findings 9 and 15
       complete the rule.
     - ``release_after_readers``, ``release_store_backpressure``, ``release_trap_kills_reader``.
       Assertions ``a_owner_disjoint``, ``a_owner_cover`` and ``a_release_once`` of ``scp_shadow``.
       Model ``scp_commit_pipe``.
   * - 2
     - CSR writes take effect at decode and survive a rollback. ``scp.vqdot.vx`` with the overflow trap
       enabled overflows at element 40, and a younger ``csrw`` clearing the enable completes first, so the
       resumed instruction wraps silently. A younger vxrm write behind a trapping ``scp.vrq`` changes its
       rounding the same way, and a write-one-to-clear of the bus-error status cannot be undone.
     - High
     - A CSR write other than ``vset{i}vl{i}`` waits in decode until every older instruction has
       received its response.
     - ``csr_order``, ``dot_overflow_trap``, ``requantize_saturation_trap``
   * - 3
     - CSR accesses overtake older instructions. A ``vsadd.vv`` at m8 saturates 35 cycles after
       ``csrwi vxsat, 0`` executes at decode, and ``csrr vxsat`` returns 1. A ``vle32.v`` at m8 followed
       by a write that removes region 0's read permission faults on the beats checked after the write.
     - High
     - As 2. Reads and writes of vxsat and vcsr also wait until every older instruction other than a
       store has completed (finding 38).
     - ``csr_order``, ``vxsat_order``
   * - 4
     - The 3-cycle ALU chaining target is missed. With the reset map, in ``vadd.vv v1, v5, v9`` then
       ``vadd.vv v2, v1, v6`` the producer's EG3 reads take both read ports of bank 0 in c1 and the
       consumer writes in c4. A consumer whose register is the producer's plus 3 loses the write port in
       c3. With two alternating ALU pipes an independent instruction in between sends the consumer to
       the busy pipe (c4, or c32 at LMUL 8).
     - High
     - Operand queues capture a waiting EG from the bank write bus. Every ALU operation but divide fits
       one stage. One ALU pipe holds four instructions and issues one EG per cycle, an EG made ready by
       capture first. Divide has its own iterative divider. A simple consumer writes in c2.
     - ``alu_chain_timing``, ``alu_chain_timing_units``. ``alu_chain_timing_three_groups`` and
       ``chain_random`` fail and are known issues: at LMUL 8 three groups in flight need 24 registers
       against 16 shadow slots.
   * - 5
     - Reductions and ``vmv.s.x`` write only EG0 of a renamed destination. At e32 m1
       ``vredsum.vs v4, v8, v12`` then ``vadd.vv v5, v4, v4`` waits forever for EGs 1 to 3, which under
       tu would hold the previous owner's data. At vl = 0 agnostic tails are written as ones, though no
       element may change.
     - High
     - An instruction that updates no element (vl = 0, or vstart at or past vl) takes no register and
       writes nothing. Every other one writes each destination EG exactly once: reductions and
       ``vmv.s.x`` write EGs 1 to 3 first and EG0 last, mask producers each mask EG when complete.
     - ``reduction_and_vl_zero``, ``perm_cover_e8``, ``perm_cover_e16``, ``perm_cover_e32``. Assertion
       ``a_done_ready`` of ``scp_seq``.
   * - 6
     - The throughput budget fails. With each ``vle32.v`` just before its ``scp.vqdot``, 44 to 51 cycles
       of load lead need 20 slots of 16, an 8-entry window is full in steady state, and loads checked one
       beat per cycle clear 17 cycles after dispatch while the scalar core waits on each response. The
       loop reaches 76 to 81%.
     - High
     - A unit-stride access checks its whole range against the regions in one cycle and clears 3 cycles
       after dispatch, and a strided one checks its bounding range and clears 6 cycles after dispatch.
       The window holds 16. The reference loop
       clears its accumulators per pixel and places each ``vle32.v`` three quads ahead of its
       ``scp.vqdot``, needing at most 16 slots and about 8 window entries for about 64 cycles of lead.
     - ``conv_throughput`` (trap enables clear, the target), ``conv_throughput_traps`` (set, reported)
   * - 7
     - A trap-enabled ``scp.vqdot`` at LMUL 1 behind a ``vle32.v`` at LMUL 8 checked one beat per cycle
       responds about 25 cycles after its last EG.
     - Medium
     - Fast address checks as in 6, and indexed accesses check one index EG per cycle by minimum and
       maximum address. Responses stay in order, so the 12-cycle bound counts from the later of the
       instruction's own last EG and the previous response.
     - ``trap_timing_older_load``, ``response_bound_window_full``
   * - 8
     - ``scp_rq`` stage B as planned (high 17 x 17 partial products, a 64-bit carry-propagate add and
       vxrm rounding) needs about 3.2 ns of a 2.5 ns cycle.
     - High
     - All four partial products in stage A (about 2.0 ns). Stage B is a 4:2 compressor and a compound
       adder picking the rounded sum (about 1.8 ns). The requantize chain writes in c7 against 9.
     - ``make synth UNIT=scp_rq`` and ``make sta UNIT=scp_rq`` (426.1 ps of slack). ``rq_chain_timing``
       (8 cycles). Batches ``chain_lmul1``, ``chain_lmul4``, ``chain_lmul8`` and
       ``chain_bank_conflict`` of ``dv/unit/rq``.
   * - 9
     - A superseded register is released before its own writer has finished. ``vdivu.vv v1, v2, v3``
       has made its last read but still writes when ``vmv.v.i v1, 0`` supersedes v1 and commits, and the
       divide's late writes land in the register's next owner.
     - High
     - A released register also waits until its writer has set all four of its ready bits, in a 48-bit
       pending bitmap, so release does not wait for in-order retirement.
     - ``release_writer_late``, ``release_after_readers``. Model ``scp_commit_pipe``.
   * - 10
     - Scalar and vector memory accesses are unordered. A ``vse32.v`` responds clear after its address
       check, before its W beats reach AXI, and a younger scalar ``lw`` of the same address reads old
       data. A scalar ``sw`` can likewise change what an older vector load reads.
     - High
     - None in the unit: ordering against scalar accesses is the core's job. The core holds a scalar
       load that may overlap an unfinished vector store, and a scalar store that may overlap any
       unfinished vector access, until ``o_idle`` is high. The testbench core waits for ``o_idle``
       before every scalar access.
     - ``memory_order_scalar``, ``memory_same_bytes``
   * - 11
     - An instruction offered but not accepted when a trap response is taken stays offered under the
       valid-stability rule and is accepted as if it were the first handler instruction.
     - High
     - The core drops ``i_issue_valid`` in the cycle after it takes a trap response, an exception to
       valid stability, and ``o_issue_ready`` is low from the trap response through that cycle.
     - The port checker in every trap test (for example ``trap_first_element``,
       ``random_stream_traps``). Model ``scp_issue_msg``.
   * - 12
     - At e32 m4 ``scp.vrq v9, v8, v16, a0`` with the saturation trap enabled traps at element 40 after
       writing bytes 0 to 39 of v9, which hold vs2 elements 32 to 41, so the resumed instruction reads two
       corrupted accumulators. A masked custom instruction whose vd overlaps v0 changes its own mask the
       same way.
     - Medium
     - ``scp.vrq`` is illegal when vd overlaps the vs2 group unless vd equals vs2 (the narrowing rule of
       the vector specification, section 5.2). Both custom instructions are illegal when masked with vd
       overlapping v0.
     - ``custom_legality``
   * - 13
     - The fast address check clears an access whose range lies in one region but whose elements are
       misaligned: ``vle32.v`` at base 0x1002 inside region 0 responds clear instead of cause 4.
     - High
     - The fast check clears an access only when every active element is also aligned. Otherwise the
       elements are stepped to find the first fault.
     - ``trap_misaligned_masked``
   * - 14
     - A load reports its last read at dispatch but reads its old destination later. At e32 m1, vl 32,
       tu, ``vle32ff.v v8`` supersedes p8, reports at dispatch, faults at element 16, trims vl to 16 and
       commits. p8 goes to ``vadd.vv v1``, and the drain copies tail EGs 2 and 3 from it. The same holds
       for cut EGs of a trapping load, masked loads under mu, index reads, the drain's v0 read and a cut
       found by ``scp.vrq``.
     - High
     - A unit reports ``rdone`` only when it can make no further read of any kind. A load reports at
       dispatch only if unmasked, not indexed, not fault-only-first, with vstart 0 and no tu tail. A
       trapping instruction reports after its cut-EG reads.
     - ``release_ff_tail``, ``release_rollback_same_cycle``
   * - 15
     - The reads-done pointer stays ahead of reused tags after a kill. ``vle32.v v8`` (tag t) and
       ``vle32.v v12`` (t + 1) report at dispatch and the pointer reaches t + 2. The first traps at
       element 16, the second is killed, and the first resumes at vstart 16 with tag t + 1, superseding q.
       q is freed when the resumed load commits and is reallocated while the load still copies EGs 0
       and 1 from it.
     - High
     - On a kill at T the pointer moves back to T + 1 if it is younger.
     - ``release_resume_prestart``, ``kill_reallocate_earliest``, ``release_kill_pointer``. Model
       ``scp_commit_pipe``.
   * - 16
     - A long reader holds the in-order pointer. ``vdivu.vv v16, v24, v8`` at e32 m8 reads for about
       1,000 cycles, three younger ``vadd.vv v0, v0, v4`` at m4 empty the pool, and the third waits
       about 1,000 cycles for registers nobody reads.
     - Medium (performance)
     - None. It never deadlocks, because the reader only waits for older instructions. Divides and
       ``vrgather`` are not on the inference path, and a pin mask per long reader would cost 48 bits
       each. Stated as a limitation, and chaining is measured with a load at the window head.
     - ``release_long_divide``, ``slots_full_divide_load100``
   * - 17
     - A splat under tu keeps its tail. ``vmv.v.x v5, s3`` (0x7fffffff), ``vmv.v.i v5, 0`` at vl 31
       under tu, then ``scp.vqdotu.vx v5`` at vl 32 with the trap enabled: element 31 overflows.
     - High
     - A splat gives a bound only under ta.
     - ``dot_overflow_trap``
   * - 18
     - ``vmv.v.x v8, 0x7fff`` at e16 m2 leaves 0x7fff7fff in every word, and a dot product at e32 m4
       overflows at element 0.
     - High
     - A splat gives a bound only at SEW 32.
     - ``dot_bounded_response``
   * - 19
     - ``vmv.v.x v8, s3``, ``csrwi vstart, 3``, ``vmv.v.i v8, 0`` leaves 0x7fffffff in elements 0 to 2.
     - High
     - A splat gives a bound only with vstart 0.
     - ``dot_bounded_response``
   * - 20
     - ``vmerge.vxm v8, v12, x0, v0`` with v12 large and v0 zero copies v12.
     - High
     - Only the unmasked form (vm set) counts as a splat.
     - ``dot_bounded_response``
   * - 21
     - A bound kept per architectural register survives a rollback: a splat of v8 younger than a
       trapping load is killed, but v8 still counts as small when the handler resumes.
     - High
     - The bound belongs to the physical register and is written at allocation.
     - No directed test exists. The assertion ``a_bounded_dot`` of ``scp_mac`` checks, in every test,
       that a dot product run without its overflow check does not overflow.
   * - 22
     - Both sequencers start the same load: the in-order drain reaches L2 in the cycle the out-of-order
       sequencer starts it from a copy taken a cycle earlier, so L2 is written and its slots freed twice.
     - High
     - Both start conditions compare the live drain pointer with the live out-of-order pointer.
     - Assertion ``one_sequencer_per_load`` of ``scp_lsu_drain``. ``lsu_cover_latency_100``,
       ``random_stream_memory``.
   * - 23
     - A kill in the cycle the out-of-order copy of a load is taken: the copy's writes land after the
       killed load's registers are given out again.
     - High
     - The copy is taken only of an entry not killed in that cycle, and a loaded copy is checked against
       the kill with its own tag before it advances.
     - Assertion ``ahead_copy_live`` of ``scp_lsu_table``. ``kill_ahead_sweep_issue``,
       ``kill_ahead_sweep_burst``, ``kill_ahead_sweep_drain``, ``kill_ahead_random_a`` to
       ``kill_ahead_random_d``.
   * - 24
     - A stale drained-ahead or started mark after a kill, a slot reuse or a reset lets a reused slot
       leave without a read (a hang), or frees a slot twice.
     - High
     - The marks are reset and cleared at dispatch of their entry or allocation of their slot, and a slot
       is freed through one path only.
     - Assertions ``ahead_mark_once``, ``marks_clear_ahead`` (``scp_lsu_table``), ``slot_freed_once``,
       ``drained_mark_complete`` (``scp_lsu_rob``). ``random_stream_memory``, ``reset_mid_traffic``.
   * - 25
     - The drain stage changes owner while a beat is in the read and merge stages, and the beat takes
       the new owner's rotation, old value or tail.
     - Medium
     - Every beat carries its sequencer, tag and load context through the merge stage, and the owner
       selects only the next reorder-buffer read.
     - Assertion ``stage_keeps_load`` of ``scp_lsu_drain``. ``load_stream_rate``.
   * - 26
     - A strided or indexed load meets the plain-load rule but has no bursts, and the out-of-order
       sequencer reads unrelated slots for it.
     - Medium
     - Only unit-stride loads with bursts drain ahead, and the out-of-order pointer passes over element
       accesses.
     - Assertion ``ahead_unit_stride`` of ``scp_lsu_table``. ``random_stream_memory_forms_full``.
   * - 27
     - The first bus error depends on whether errors are captured on arrival or at the drain.
     - Low
     - An error is captured in the cycle its R beat is taken, whichever sequencer drains it.
     - Assertion ``read_errors_apart`` of ``scp_lsu_report``. ``bus_error``, ``bus_error_data``.
   * - 28
     - A dot product traps while the write buffer of the load drain holds killed EGs of a younger plain
       load that drained ahead of an older load, and the older load pushes its last EG in the kill
       cycle. The buffer dropped killed entries by shrinking its count from the tail, which cut off
       the older load's EG and revived a killed write after the kill. The unit then never went idle
       (kill program 0x7fbe0010, late handler, interleaving memory).
     - High (hang, write to a register the load no longer owns)
     - Killed entries of the drain write buffer are marked dead in place and dropped at the head, one
       per cycle, without a register-file grant.
     - ``soak_kill_late_hang``. Assertions ``wb_kill_complete`` and ``wb_dead_not_granted`` of
       ``scp_lsu_drain``.
   * - 29
     - Region 4 is disabled. Behind a long ``vlse32.v`` on a 40-cycle memory, ``vsse16.v v16, (0x50000)``
       (stride 0x2A, vl 40, unmasked, vstart 0) is answered at once with cause 7 and tval 0x50000, and the
       handler opens region 4. When the element engine reached the store, it checked it again against
       the new regions and wrote its body. Segment stores were exposed the same way.
     - High (memory written by a trapped store)
     - The address check writes the answered trap of the first active element into the table entry,
       and the element engine repeats it as its own report and accesses no element.
     - ``store_fault_reopen_strided``, ``store_fault_reopen_segment``, ``store_fault_reopen_unit_segment``,
       ``store_fault_reopen_masked``. Assertions ``early_trap_agrees`` of ``scp_lsu_report``,
       ``early_marks_entry`` of ``scp_lsu_check`` and ``kept_trap_holds`` of ``scp_lsu_elem``.
   * - 30
     - ``vsetvli e8, m8`` (AVL 1024), ``vlse8.v`` with stride 5 on a 20-cycle memory, then 24
       ``vsetvli`` with AVL 0, ``vadd.vi`` at vl 0 or ``csrr vtype``. Each answer from decode took a window
       tag and waited for room behind the load, up to 1,751 cycles after acceptance against 12.
     - High
     - Instructions answered from decode go only to the local queue and take no decode register, tag or
       window entry. The count of older unanswered window instructions keeps their responses in order,
       and a trap flushes the queue and restores vtype and vl.
     - ``window_full_vsetvli_avl_zero``, ``window_full_vadd_vl_zero``, ``window_full_csr_read``.
       ``make formal``. Assertions ``a_dec_window_only`` and ``a_local_one_path`` of ``scp_issue`` and
       ``a_none_traps`` of ``scp_shadow``.
   * - 31
     - At e8 m4, back-to-back masked ``vmul.vv`` read v0 for every destination EG and, under mu, the old
       destination too. A port that lost a three-way bank tie stayed behind, so each instruction of 16
       EGs took 19 cycles, and 39 per 32 EGs at m8.
     - Medium (rate)
     - Each v0 EG is read once and held for the destination EGs it covers. The v0 port reads for the
       oldest operand that another port passed over when no entry needs v0, and the head of an
       instruction still being fetched issues only from a full queue.
     - ``masked_rate_vmul_e8_m4``, ``masked_rate_vmadd_e8``, ``masked_rate_vwmacc_e8``,
       ``masked_rate_vmul_e8_m8``, ``mac_rate``.
   * - 32
     - A CSR write, or an access to vxsat or vcsr, is decoded while an older instruction waits in the
       decode register for room in the window. A write of ``scprperm0`` would then remove the permission
       of an older load, a ``vxrm`` write would survive the older load's trap, and a vxsat read would miss
       an older saturation.
     - High
     - None needed in the RTL, since the wait of ``scp_issue`` already counts the decode register. The
       microarchitecture now states it.
     - ``csr_write_behind_decode_region``, ``csr_write_behind_decode_discarded``,
       ``csr_write_behind_decode_vxsat``.
   * - 33
     - An illegal instruction accepted behind a full window still takes a window entry, so its trap
       response waits for room, though its reference event is its acceptance.
     - Medium (response bound)
     - The illegal instruction is answered from decode through the local queue and takes no window
       entry. The issue queue is flushed as it is decoded and issue stays blocked until its trap response
       is taken, so nothing younger is handed on and no kill is needed.
     - ``window_full_illegal``, ``illegal_behind_fault``. Assertions ``a_illegal_local``,
       ``a_illegal_stops_decode``, ``a_illegal_last`` and ``a_illegal_state`` of ``scp_issue``.
   * - 34
     - With a response held by ``i_resp_ready``, the local queue no longer shares the window, so up to 29
       instructions are accepted, not 25.
     - Low (specification figure)
     - The interface specification gives 29.
     - Not measured.
   * - 35
     - The full-queue hold of the multiply unit applied while any instruction was being fetched. An
       ``scp.vqdot.vv`` at LMUL 1 whose last EG was queued when a younger multiply started fetching waited
       for the queue to fill, which delays its last write and a chained ``scp.vrq``.
     - Medium (chaining target)
     - The head is held only while its own instruction still has EGs to fetch.
     - ``rq_chain_after_short_dot``.
   * - 36
     - A store that waits only for older window instructions could write while an older instruction
       answered from decode still waits in the local queue, which disagreed with the interface text.
     - Low (wording, no data harm because such an instruction cannot trap)
     - The interface specification says that a store waits for every older instruction that can trap.
     - None, since no result can differ.
   * - 37
     - At e32 m2 and vl 32 on a 40-cycle memory, ``vdivu.vv v12, v10, v14``, then ``vle32ff.v v24``
       whose element 12 is the first in a closed region, so vl is trimmed to 12, then
       ``vadd.vv v10, v12, v14``, ``vaadd.vv v14, v10, v12``, ``vadd.vv v10, v12, v14`` and
       ``vmv.x.s a7, v10``. The move reads EG 0 of its source at cycle 286 and its response rises at 300,
       14 cycles later against 12. No illegal instruction takes part.
     - Low (response bound, 2 cycles)
     - The adds stay chained while the divide has EGs left to write, but at vl 12 their tail steps do
       not wait for it, so the averaging add and the last add issue seven steps each as chained heads
       ahead of the younger move. An issuable ``vmv.x.s`` goes ahead of every chained head past its
       first EG in the ALU select, and only a chained head at its first EG goes ahead of it, so that the
       chaining target holds (assertions ``a_move_first`` and ``a_chained_first``). The move answers 5
       cycles after its read. ``vcpop.m`` and ``vfirst.m`` run in program order in the mask unit and
       never meet this wait.
     - ``move_after_trimmed_vl``, ``illegal_random_stream`` (seed 0x111e0002), and
       ``scalar_results_behind_trim``, whose ``vmv.x.s`` behind an add chained at e16 m4 answered 18
       cycles after its source EG before the fix.
   * - 38
     - At e16 m1 and vl 12 on a 40-cycle memory with channel pauses, ``vle32.v``, then
       ``vsse32.v v8`` with stride 4 over the 48 bytes below a closed region, ``vredsum.vs`` and
       ``csrr a7, vxsat``. The store's last source read is at cycle 362 and its 12 single-transfer
       writes get their last B response at 411. The read of vxsat rises at 417, so it waits for the
       store's writes, and 55 cycles after the reference event that the interface specification gives
       (the last register-file write or read of every older instruction). A ``vcsr`` read misses by 53
       cycles in the same way, and random streams of illegal words on a 100-cycle memory, run outside
       the suite, gave vxsat accesses up to 116 cycles late. No illegal instruction takes part in the
       reduced case.
     - Medium (response bound)
     - The window marks stores at rename and leaves them out of ``sat_busy``, so the access no longer
       waits for the writes of an older store (*Scarp-VPU microarchitecture*, section Window status
       towards decode). A store cannot saturate (assertion ``a_vxsat_never_sat``).
     - ``vxsat_behind_strided_store`` and ``vxsat_behind_late_b`` (every B response 40 cycles after its
       W beat), each with a vxsat read, a vxsat write, a vcsr read and a vxsat read behind a saturating
       add chained to the load. Both fail on the bound before the fix (57 and 48 cycles late). The
       ``scp_seq`` unit bench compares ``sat_busy`` and ``sat_pending`` with its own window.
       ``vxsat_behind_held_stores`` repeats the accesses behind unit-stride, strided, indexed, segment and
       masked stores whose B responses are held 100 cycles, and failed before the fix by up to 155 cycles.
   * - 39
     - At e16 m1 and vl 16 on a memory 11 cycles away, ``vadd.vi v24, v16, 1``, ``vadd.vi v28, v18, 1``,
       ``vmul.vv v24, v16, v24`` at m8, ``vle32.v v14``, ``vmv.x.s x5, v14``, ``vnclipu.wi v5, v14, 0``,
       ``vnsrl.wi v3, v14, 6``, ``vnsrl.wi v6, v14, 7`` and ``vadd.vi v4, v15, 1``. The move takes EG 0
       of v14 off the write bus in cycle W and answers at W+13 against 12. No illegal instruction takes
       part.
     - Low (response bound, 1 cycle)
     - The ALU select ranked every chained head at its first EG ahead of the move (the fix of finding
       37), so five first steps of the younger narrowing instructions issued first, and two cycles in
       which the execute stage was held behind a full write buffer came on top. A ``vmv.x.s`` now
       reports its result straight from its slot once its source is held, and issues afterwards in age
       order only for its ``done``, so no other step and no held execute stage can delay the answer
       (assertions ``a_move_reported`` and ``a_move_issue_after_report``). The window leaves moves out
       of ``sat_busy``, since their ``done`` can now come long after their answer. The move answers 4
       cycles after the write of its source and 5 after the grant of its read.
     - ``move_behind_chained_narrowing`` (the case above, with two free-pool states set by register
       copies, 13 cycles at 11 and at 29 cycles before the fix), ``moves_behind_chained_mixes`` (ten
       seeds of mixed chained instructions, six of them at 13 before the fix), ``vxsat_behind_late_move``
       (13 before the fix) and ``vxsat_behind_move_of_multiply``. The ``scp_seq`` unit bench offers
       moves and checks ``sat_busy`` without them.

Findings 22 to 27 are cases that the description of the out-of-order drain left open. The RTL already
handled each of them, and each rule is stated in the load-store section of the microarchitecture.
Finding 28 was found later, by a seed soak, and findings 29 to 31 by tests of the specification. Their
fixes are in the RTL.
That review also found that the out-of-order sequencer gives the stage back at each missing beat of its
own load when R interleaves two IDs, costing a cycle per switch, which is a performance limit only.

No fault was shown in the 8-cycle handler acceptance, the single-stage ALU path (about 1.9 ns), the MAC
stages, requantize stage S (about 2.3 ns), the 8-register progress guarantee once 14 is fixed, a trap in
the cycle a pending register is freed, a trapping instruction's own new registers, a load or divide
still writing when W commits, chained readers that capture from the write bus, the ``scp.vqdot`` cut,
stores held by W backpressure, killed writers' registers, the write order of reductions, ``vmv.s.x`` and
mask producers, the three source groups of ``scp.vrq``, supersession across LMUL changes, a dot product
that traps or reaches bound 30, masked or tail-agnostic dot products, loads and stores on the same
bytes, fault-only-first loads, a load that traps after a younger load drained ahead, a full reorder
buffer or load table, and the 12-cycle response bound. Instructions with no unit must be read-done when
they enter the window, which the window does.

The top-level tests of the answers given at decode showed no fault with an illegal instruction behind a
CSR write, a ``vstart`` write, a ``vxsat`` read or write or a saturating add, at a vstart of 5 or past
vl, at vl 0, right behind a ``vsetvli`` that makes it legal or illegal, behind an add that clears vstart
while it waits in the decode register, as a write of a read-only CSR or a reserved ``vsetvl`` (vl,
vtype and vstart kept), as the first instruction of a handler, at the vstart restored by a load fault,
back to back with a second one and with instructions already offered, with its trap response held, and
under reset. Behind a load, store, dot-product or fault-only-first trap the older trap discarded it
whether it was decoded, still in the issue queue, or decoded two cycles before the kill, and a trimming
fault-only-first load held its decode until the load was answered. The tests are those of
``dv/tb/top_tests_illegal.py``, listed under Top-level tests in *Scarp-VPU verification*.

Model checking
--------------

The trap, commit, release and rollback protocol, the answers from decode and the load-store ordering
are model-checked in Murphi with Rumur (``make model``). The message model and the two pipeline models
are cycle by cycle. The commit pipeline model picks the register-file grants and trap verdict of a cycle
in one step and runs the cycle in the next. Each rule that a model covers is shown to be needed by a
counterexample, found with a copy of a pipeline model under ``build/`` from which the rule is removed, or
with a constant of the other two models.

.. list-table:: Models
   :header-rows: 1
   :widths: 18 42 40

   * - Model
     - Contents
     - Checks
   * - ``dv/murphi/scp_issue_msg.m``
     - The core and the unit exchanging instructions, clear and trap responses and the withdrawal, with
       3 instructions in the unit, any response backpressure, and ``o_issue_ready`` low for 1 to 7
       cycles after the trap handshake.
     - Every response matches the oldest outstanding instruction (an unexpected response is an error).
       Core and unit agree on the outstanding instructions. No instruction offered before a trap is
       accepted after it or in the trap handshake cycle. The first handler instruction is accepted by
       t+8. Every instruction is answered.
   * - ``dv/murphi/scp_issue_pipe.m``
     - The core and ``scp_issue`` with an issue queue of 2, the decode register, a local queue of 2
       whose entries carry the count of older unanswered window instructions, a window of 2 and a
       response queue of 2. The core offers window instructions, ``vset{i}vl{i}``, CSR writes and
       illegal instructions in any mix, takes responses with any backpressure and withdraws its offer in
       t+1. The window takes the decode register when it has room and rename is not stalled, commits its
       oldest unanswered entry with a clear or trap verdict at any time, and retires committed entries
       at any later time. A ``vset{i}vl{i}`` changes vl at decode and a CSR write changes one CSR at
       decode, and both are answered from the local queue. An illegal instruction enters the local queue
       with its trap, flushes the issue queue as it is decoded and holds issue
       (``ILLEGAL_FROM_DECODE``). A trap of a window instruction flushes the issue queue, decode
       register and local queue, restores T's vl, sets the next tag to T + 1 and holds issue. Issue
       resumes in the cycle after the trap response is taken.
     - Responses leave in program order, and the unit holds every outstanding instruction exactly once,
       none of them after a queued trap response or an illegal instruction in the local queue. Tags
       number the window instructions only, in program order, and the trap of an illegal instruction
       leaves the next tag unchanged. A local answer is presented at most 3 cycles after the later of
       its acceptance and the taking of the previous response, however full the window is. Decode sees
       the vl of program order, a window instruction sees the CSR value of program order at its
       response, and a drained unit holds the core's vl, CSR and next tag. The first handler instruction
       is accepted by t+8, and every instruction is answered.
   * - ``dv/murphi/scp_commit_pipe.m``
     - Speculative and committed maps, free pool, pending bitmap, ready bits and register contents, a
       window of 3 whose slots are given again after a kill, the reads-done pointer, and writers with or
       without a merge, some trap-capable. Per cycle: one register read (with capture from the write
       bus), one write, one rename, in-order commit, the pointer moving at most one entry, release of
       committed entries it has passed, in-order retirement, and rollback as bulk operations. The kill
       reaches the units one cycle late, and nothing is renamed in the trap-response cycle or the next.
     - Every register is exactly one of free, pending, committed, speculative or awaiting release. No
       write goes to a free register or one owned by another instruction. No register is released
       before its superseder has made its reads. Every read sees its program-order producer's value and
       no EG is read before it is written. Responses are in order. A drained machine holds the committed
       program state, and every pending register has a writer that finishes. The window always drains.
   * - ``dv/murphi/scp_lsu_order.m``
     - The table of ``scp_lsu`` with 2 loads and stores to 2 addresses, the address check, in-order
       responses, traps of an entry or of an outside instruction at any time, reads on 2 IDs with one
       reorder slot each, the AR register, one outstanding write, and an AXI slave that reads, writes
       and responds in any order across IDs, with one bus error.
     - A load that is not killed returns the youngest older store to its address. A read samples memory
       after every older overlapping store and before every younger one, and a store reaches memory
       only after every older overlapping load has read and every older store has written. No ARID is
       sent while a read with it is outstanding, and a response for a free or filled slot is an error.
       No killed load writes a register, and every bus error is recorded. Without new work the machine
       drains, and memory holds the youngest surviving store to each address.

.. list-table:: Results of ``make model JOBS=2`` on this tree, at a load average of about 14
   :header-rows: 1

   * - Model
     - Size
     - States
     - Time
     - Result
   * - ``scp_issue_msg``
     - 3 instructions in flight
     - 496
     - under 1 s
     - No error
   * - ``scp_issue_pipe``
     - Issue, local and response queues of 2, window of 2
     - 99,241
     - 53 s
     - No error
   * - ``scp_commit_pipe``
     - 2 architectural registers, 2 shadow slots, window of 3, no stores
     - 511,440
     - 27 s
     - No error
   * - ``scp_lsu_order``
     - 2 addresses, 2 table entries, 2 read IDs, 1 write outstanding
     - 209,540
     - 5 s
     - No error

The times are Rumur's own, and the whole target took 104 s.

.. list-table:: Counterexamples
   :header-rows: 1
   :widths: 26 44 30

   * - Rule switched off
     - Counterexample
     - Test
   * - Writer condition (a released register enters the pool at once)
     - I0 writes v0 and commits at once. I1, a younger writer of v0, commits. Both read before I0
       writes, so I0's register is released and freed, and I0's write lands in a free register. At the
       top level: e32 m1 ``vdivu.vv v1, v2, v3`` (writing its EGs over about 140 cycles),
       ``vmv.v.i v1, 0``, then ``vadd.vv v4, v5, v6`` with every other shadow slot held, so that it takes
       the divide's register.
     - ``release_writer_late``, which stops on ``a_write_once`` of ``scp_vrf``
   * - Pointer moved back on a kill (the pointer stays)
     - T writes v0 merging its old value and may trap, Y writes v0 again, and the pointer passes both.
       T traps and retires, Y is killed, and the next instruction takes Y's slot, which the pointer
       still counts as passed. It commits and its old destination is freed under its merge. At the top
       level this is finding 15.
     - ``release_kill_pointer``, which stops on ``a_rd_inside`` of ``scp_seq``
   * - No rename in the trap-response cycle
     - An instruction renamed in the trap cycle takes a register, but the bulk restore returns only the
       registers of instructions already in the window, so the register is lost.
     - Assertions ``a_no_rename_on_kill``, ``a_no_rename_after_kill`` and ``a_owner_cover`` of
       ``scp_shadow`` in every test, and ``dv/unit/shadow``
   * - Ready bits cleared at allocation
     - A register returned to the pool keeps its ready state, and a reader of its next owner finds it
       ready before the new owner has written it.
     - Assertions ``a_write_once`` of ``scp_seq_board`` and ``scp_vrf`` in every test, and
       ``dv/unit/seq``
   * - Core withdraws in t+1 (``CORE_WITHDRAWS``)
     - An instruction offered when the trap response is taken is accepted at t+2, after the trap, though
       it is younger than T (finding 11).
     - The port checker in every trap test, for example ``trap_first_element``, ``random_stream_traps``
   * - Ready low from the trap response (``READY_LOW_AT_TRAP``)
     - An instruction accepted in the trap handshake cycle is younger than T but not discarded.
     - The port checker in every trap test
   * - Unit discards younger instructions (``UNIT_DISCARDS``)
     - The unit answers an instruction that the core has already discarded.
     - The kill check in every trap test, for example ``random_stream_traps``
   * - Load waits for older overlapping stores (``LOAD_WAITS_FOR_STORE``)
     - A store and a younger load of the same address are both checked. The store waits for its
       response, the load sends its AR at once, and the slave returns the old value.
     - ``memory_same_bytes``
   * - Store waits for older overlapping loads (``STORE_WAITS_FOR_LOAD``)
     - A load is checked and responds but has not yet sent its AR. A younger store to the same address
       reaches memory before the load reads it.
     - ``memory_same_bytes``
   * - Killed load keeps its slot (``KILLED_LOAD_KEEPS_SLOT``)
     - A load sends its AR and is killed by an older trap. Its slot is freed at once and the response of
       the killed burst arrives for a free slot. If such a response were ignored instead, a younger load
       would take the slot and send the same ARID while the killed burst is outstanding.
     - Assertions ``r_id_owned`` and ``drain_slot_live`` of ``scp_lsu_rob`` in every test, and
       ``random_stream_traps``
   * - Decode register counted in the local count (copy)
     - A window instruction waits in the decode register while rename is stalled. A ``vsetvli`` behind
       it enters the local queue with a count of 0, and its response is queued ahead of the older
       instruction.
     - ``decode_answer_behind_decode_register``, ``decode_answer_discarded_by_trap``
   * - CSR write waits for older responses (copy)
     - A window instruction waits in the decode register, and a CSR write behind it is applied at decode.
       The older instruction then sees the new value at its response (finding 32).
     - ``csr_write_behind_decode_region``, ``csr_write_behind_decode_discarded``
   * - Local answers go around the window (copy, in which they wait for room at rename)
     - A ``vsetvli`` accepted into an empty unit waits while rename is stalled and is not presented by
       the third cycle (finding 30).
     - ``window_full_vsetvli_avl_zero``, ``window_full_vadd_vl_zero``, ``window_full_csr_read``
   * - Local answers take no tag (copy, in which a ``vsetvli`` advances the tag)
     - The drained unit's next tag is one past the core's count, so every later window instruction
       carries the wrong tag.
     - Assertions ``a_local_one_path`` and ``a_dec_window_only`` of ``scp_issue`` in every test, which
       keep local answers out of the decode register and so out of rename
   * - vl restored on a trap (copy)
     - A ``vsetvli`` behind T is applied at decode, T traps, and the drained unit keeps the vl of the
       discarded ``vsetvli``.
     - ``decode_answer_discarded_by_trap``
   * - Local queue flushed on a trap (copy)
     - A ``vsetvli`` behind T waits in the local queue when T traps, so the unit still holds an
       instruction behind the queued trap response.
     - ``decode_answer_discarded_by_trap``
   * - Issue queue flushed at the decode of an illegal instruction (copy)
     - Two ``vsetvli`` fill the local queue behind a window instruction, and an illegal instruction is
       accepted behind them. An instruction accepted before the illegal one is decoded stays in the issue
       queue behind its trap.
     - ``window_full_illegal``, which stops on assertion ``a_illegal_stops_decode`` of ``scp_issue``
   * - Issue held from the decode of an illegal instruction (copy)
     - An instruction accepted after the illegal one has been decoded, while its trap response waits,
       is kept in the issue queue.
     - ``window_full_illegal``, which stops on assertion ``a_illegal_stops_decode`` of ``scp_issue``

Decisions taken while writing the models:

* A trap-capable writer always reads its old destination, because the elements from the trap point on
  keep their old values. Other writers read it only when they merge.
* A store's response can be sent before it reads its data, since its address check does not depend on
  the data. The reads-done pointer passes the store only after the read.
* A register released in one cycle can be allocated from the next cycle on. Neither the model nor the
  architecture has a bypass from release to allocation.
* A released register whose writer has not written it waits, and one whose writer has written it before
  the cycle starts goes to the pool at once. The writer is older than the superseder, so it is never
  killed while its register waits.
* Rename stalls in the trap-response cycle and the next. ``o_issue_ready`` is low then in any case, and
  the second cycle keeps reused tags out of the window until every unit has dropped the killed ones.
* Holding ``o_issue_ready`` low in t+1 is not needed by the message protocol once the core withdraws its
  offer. The unit uses that cycle for the rollback.
* In the decode-answer model, a window instruction uses the CSR up to its response, since regions are
  read at the address check, so the CSR value is checked when it commits. Each instruction's label is
  its position in the core's list of outstanding instructions, tags are counted from the oldest tag still
  needed, and vl and the CSR are kept relative to the core's values, which keeps the state space small.
  The class of an offered instruction is chosen when it is accepted, since nothing sees it earlier.
* A local answer's bound is counted from the later of its acceptance and the taking of the previous
  response, as in the timing bounds. It is presented in the third cycle at the latest, and a copy that
  demands the second cycle fails.
* In the load-store model, a load younger than a faulted entry is left out of the data check, because the
  trap kills it and its write goes to a discarded shadow copy. A store starts only after its own response
  (the unit may start it when it is the oldest instruction without a response, when nothing can kill
  it). An entry leaves the table once it is done and has responded (the unit retires a written load
  without waiting for its response, which changes no order). A faulted load or store is empty, and a
  store removed by a trap takes its data out of the program-order memory again. Data values are
  renumbered in order of appearance after every step.
* In the load-store model the slave reads memory at any point between the AR handshake and the read
  response and writes it between the write and the B response. In the ``quiet`` state the model takes
  no new instruction, fault or outside trap, and every step moves something forward, so Rumur's deadlock
  check proves that it drains.

What the models leave out:

* Element groups and register groups. Each register is one EG, so chaining within a register, the trap
  cut inside a register, LMUL above 1 and the widening instruction that needs all 16 slots are not
  modelled.
* Bank conflicts and more than one read or write per cycle, which change timing but not ownership.
* The functional units' own pipelines. The model assumes that a killed instruction can still write in
  the trap-response cycle and leaves every unit in the next one.
* More than one read per instruction, so an early ``rdone`` report (finding 14) is not modelled.
* vl, vtype and vstart restore, CSR ordering, fault-only-first and AXI in the commit pipeline model. The
  message model checks only the protocol's own bound, not the response and handler bounds of the RTL.
* In the decode-answer model: vtype and vstart (vl stands for the state that ``vset{i}vl{i}`` sets),
  CSR reads and instructions that update no element (answered from decode like ``vset{i}vl{i}`` but
  changing nothing), the wait of a ``vxsat`` or ``vcsr`` access for ``sat_busy``, the decode stall behind
  a fault-only-first load and its vl update at commit, the rename stall in the two cycles after a trap
  (nothing reaches rename then, because issue is held and decode is flushed), the unit pipelines behind
  the window, and reset. The queues hold 2 entries each and the window 2, against 4, 4, 4 and 16 in the
  RTL. With ``ILLEGAL_FROM_DECODE`` cleared, an illegal instruction is a window instruction that traps,
  which the window instructions already cover.
* Stores in the commit pipeline model, which with them reached 2,593,952 states and took 169 s on an idle
  machine and 315 s at a load average of 17, past the five-minute limit. A store's read and trap are
  still modelled by the trap-capable writers, but no entry commits without a write, so the window is
  full only while the pool can give every speculative writer a register. The store case of finding 1 is
  covered by ``release_store_backpressure``.
* A third architectural register in the commit pipeline model. Two are enough for every collision of
  findings 1, 9 and 15 (a producer, a reader of its register and a younger writer that supersedes it).
* The RTL's one-entry-per-cycle pointer and start-of-cycle ready bits. In the model the pointer passes
  every entry that has read, including reads of the same cycle, and a released register enters the pool
  in the cycle its last EG is written. Both release no later than the RTL.
* A third load-store table entry. With three the model had 3,426,540 states and took 66 s on a shared machine
  but more than 252 s at a load average of 24. Each of its three counterexamples needs only two entries and is still found. Orderings
  that need three entries in flight, such as a store between two loads of one address, are left to
  ``memory_same_bytes`` and the random memory streams.
* In the load-store model: bursts of more than one beat, faults inside an access, partly overlapping or
  wrapping ranges, the interleaving of beats within R, more than one write outstanding, W apart from AW,
  the order of B responses, cycles, the old-value fetch, the v0 reads, the drain write buffer, port
  conflicts, the 256-row reorder buffer (each ID has one slot), fault-only-first loads, scalar accesses
  and reset.
