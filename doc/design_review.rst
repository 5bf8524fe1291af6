Scarp-VPU design review
=======================

The architecture plan was reviewed before any RTL was written, from the requirements and the plan
alone. Concrete cases were worked through it, and only faults that a case could demonstrate were
reported. A second review of the revised plan found five more cases. Each finding was fixed in the
architecture before the affected unit was designed, and the fixes are part of the interface
specification or of the microarchitecture. The table gives each failing case, its severity, the fix and the test or run that
covers it. The last column names the top-level tests, each a case of
``dv/tb/test_top.py::test_case``.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 16 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Test
   * - 1
     - A superseded register is freed while an older instruction still reads it. At e32 m1,
       ``vdivu.vv v10, v9, v8`` reads v8 for about 100 cycles, ``vadd.vv v11, v8, v8`` follows,
       then ``vmv.v.i v8, 0`` supersedes v8. Freed when the last-reader tag (the vadd) finishes, the
       register is handed to the next writer and the divide reads its data. A killed younger reader
       that overwrote the tag loses the older reader as well, and a store stalled on W reads the new
       owner's data.
     - High
     - The superseded registers of W are released only when W has committed and every instruction up
       to and including W has made its last register read (in-order reads-done pointer). Finding 9
       added the writer condition, and finding 15 the pointer's move back on a kill.
     - Top-level tests of the sequence, of a store held by W backpressure while its data register is
       superseded, and of a trap that kills a younger reader. Pool ownership assertion. Pipeline model.
     - ``release_after_readers``,
       ``release_store_backpressure``,
       ``release_trap_kills_reader``
   * - 2
     - CSR writes took effect at decode and survived a rollback. A ``scp.vqdot.vx`` with the overflow
       trap enabled overflows at element 40, and a younger ``csrw`` clearing the enable completes
       first. The handler resumes at vstart 40 with the trap disabled and a later overflow wraps
       silently. A younger vxrm write behind a trapping ``scp.vrq`` does the same to rounding, and a
       write-one-to-clear of the bus-error status cannot be undone at all.
     - High
     - A CSR write other than ``vset{i}vl{i}`` waits in decode until every older instruction has
       received its response.
     - Top-level tests of a trap followed by a younger trap-enable write, and of a trapping
       ``scp.vrq`` followed by a vxrm write, resumed and compared with the unfused sequence.
     - ``csr_order``,
       ``dot_overflow_trap``,
       ``requantize_saturation_trap``
   * - 3
     - CSR writes overtook older instructions. A ``vsadd.vv`` at m8 saturates and completes 35 cycles
       later, ``csrwi vxsat, 0`` executes at decode before that, and ``csrr vxsat`` returns 1. A
       ``vle32.v`` at m8 followed by a write that removes the read permission of region 0 faults on
       the beats checked after the write, though the load was legal in program order.
     - High
     - As in 2. Reads and writes of vxsat and vcsr also wait until every older instruction has
       completed.
     - Top-level tests of both sequences.
     - ``csr_order``,
       ``vxsat_order``
   * - 4
     - The 3-cycle ALU chaining target was missed. With the reset map, ``vadd.vv v1, v5, v9`` then
       ``vadd.vv v2, v1, v6``: the producer's EG3 reads of v5 and v9 take both read ports of bank 0 in
       c1, the consumer's EG0 read loses and it writes in c4. A consumer whose register is congruent
       to the producer's plus 3 loses the write port in c3. With two alternating ALU pipes, an
       independent instruction in between sends the consumer to the busy pipe (c4, or c32 at LMUL 8).
     - High
     - Operand queues capture a waiting EG from the bank write bus, so a chained operand needs no bank
       read. Every ALU operation except divide fits one compute stage. One ALU pipe holds four
       instructions and issues one EG per cycle, an EG made ready by capture first, otherwise the
       oldest ready. Divide has its own iterative divider. A simple consumer now writes in c2.
     - Chaining test with a producer on every unit and a dependent ALU instruction, LMUL 1 to 8,
       random register allocation, with and without an independent ALU instruction in between, and a
       three-deep ALU chain.
     - ``alu_chain_timing``, ``alu_chain_timing_three_groups`` and ``chain_random`` (the last two are
       known issues at LMUL 8, where three groups in flight need 24 registers against 16 shadow slots)
   * - 5
     - Reductions and ``vmv.s.x`` wrote only EG0 of a renamed four-EG destination. At e32 m1,
       ``vredsum.vs v4, v8, v12`` then ``vadd.vv v5, v4, v4`` waits forever for EGs 1 to 3, and under
       tu those EGs would hold the previous owner's data. With vl = 0 agnostic tails were written as
       ones, though no element may change then.
     - High
     - An instruction that updates no element (vl = 0, or vstart at or past vl) takes no register and
       writes nothing. Otherwise every destination EG is written exactly once: reductions and
       ``vmv.s.x`` write EGs 1 to 3 first and EG0 last, and mask producers write each mask EG when it
       is complete.
     - Top-level tests of a reduction and of ``vmv.s.x`` under tu and ta followed by a consumer, and of
       vl = 0. Assertion that every allocated EG is written before its instruction completes.
     - ``reduction_and_vl_zero``, ``perm_cover_e8``, ``perm_cover_e16``, ``perm_cover_e32``
   * - 6
     - The throughput budget did not hold. With each ``vle32.v`` just before its ``scp.vqdot``, the 44
       to 51 cycles of load lead need four live accumulator versions (12 slots) and two loads (8), 20
       slots of 16. An 8-entry window is full in steady state. Loads checked one beat per cycle clear
       17 cycles after dispatch, and the scalar core stalls on each response. The loop reaches 76 to
       81%.
     - High
     - A unit-stride access checks its whole range against the eight regions in one cycle (a strided
       one its bounding range) and clears within 3 cycles of dispatch. The window holds 16. The
       reference loop clears its accumulators per pixel and places each ``vle32.v`` three quads ahead
       of its ``scp.vqdot``. Recounted, the loop needs at most 16 slots, about 8 window entries and
       gives about 64 cycles of lead.
     - The throughput test, with both trap enables clear (target) and set (reported).
     - ``conv_throughput``
   * - 7
     - With responses in order, a trap-enabled ``scp.vqdot`` at LMUL 1 behind a ``vle32.v`` at LMUL 8
       checked one beat per cycle responds about 25 cycles after its last EG.
     - Medium
     - Fast address checks as in 6. Indexed accesses check one index EG per cycle by minimum and
       maximum address. Responses stay in order, so the 12-cycle bound counts from the later of the
       instruction's own last EG and the previous response, because a precise trap cannot be declared
       while an older instruction may still trap.
     - Trap-timing test with an older load and an older trap-enabled instruction in flight, measuring
       both bounds.
     - ``trap_timing_older_load``,
       ``response_bound_window_full``
   * - 8
     - At 400 MHz, ``scp_rq`` stage B as planned (the high 17x17 partial products, a 64-bit
       carry-propagate add and vxrm rounding) needs about 3.2 ns of a 2.5 ns cycle.
     - High
     - All four 17x17 partial products are formed in stage A (about 2.0 ns). Stage B is a 4:2
       compressor and a 64-bit compound adder that picks sum or sum + 1 at bit 31 by vxrm (about
       1.8 ns). The requantize chain then writes in c7 against a target of 9.
     - ``make synth`` timing report for ``scp_rq``, requantize chaining test.
     - ``make synth UNIT=scp_rq`` and ``make sta UNIT=scp_rq`` (+234 ps), ``rq_chain_timing`` (8
       cycles), the ``chain_*`` batches of ``dv/unit/rq``
   * - 9
     - A superseded register was released before its own writer had finished. ``vdivu.vv v1, v2, v3``
       has made its last read but still writes its EGs when ``vmv.v.i v1, 0`` supersedes v1 and
       commits. The register returns to the pool, the next writer takes it, and the divide's late
       writes overwrite the new owner's data.
     - High
     - A released register also waits until its own writer has set all four of its ready bits, in a
       48-bit pending bitmap. This first came as release at in-order retirement, which starved the
       pool behind every load at the window head, and was replaced by the pending bitmap after the
       review of the amended rule below.
     - Top-level test of the sequence with a third instruction that takes the freed register.
       Pipeline model (ownership and data), which finds the case when the writer condition is removed.
     - ``release_after_readers``
   * - 10
     - Scalar and vector memory accesses were unordered. A ``vse32.v`` responds clear after its address
       check, before its W beats reach AXI, and a younger scalar ``lw`` of the same address reads the
       old data. A scalar ``sw`` behind a vector load can likewise change the data the load reads.
     - High
     - Ordering against scalar accesses is the core's job. It holds a scalar load that may overlap an
       unfinished vector store, and a scalar store that may overlap any unfinished vector access,
       until ``o_idle`` is high. The testbench core waits for ``o_idle`` before every scalar access.
     - Top-level tests of both orders with AXI write latency.
     - ``memory_order_scalar``,
       ``memory_same_bytes``
   * - 11
     - An instruction offered but not accepted when a trap response is taken stays offered under the
       valid-stability rule. When ``o_issue_ready`` returns, it is accepted as if it were the first
       handler instruction, though it was younger than the trap.
     - High
     - The core drops ``i_issue_valid`` in the cycle after it takes a trap response, an exception to
       valid stability. ``o_issue_ready`` is low from the trap response through that cycle.
     - Top-level test with an instruction offered in the cycle of the trap handshake. Message model.
     - The port checker in every trap test, for example ``trap_first_element``,
       ``random_stream_traps``
   * - 12
     - Overlaps that break resumption. At e32 m4, ``scp.vrq v9, v8, v16, a0`` with the saturation trap
       enabled traps at element 40 after writing bytes 0 to 39 of v9, which hold vs2 elements 32 to 41.
       The resumed instruction reads two corrupted accumulators. A masked custom instruction whose vd
       overlaps v0 changes its own mask before the resume in the same way.
     - Medium
     - ``scp.vrq`` is illegal when vd overlaps the vs2 group unless vd equals vs2, the narrowing rule
       of the vector specification's section 5.2. Both custom instructions are illegal when masked with
       vd overlapping v0.
     - Decode tests of every overlap position at each LMUL.
     - ``custom_legality``
   * - 13
     - The fast address check cleared an access whose whole range lay in one region but whose
       elements were misaligned. ``vle32.v`` at base 0x1002 inside region 0 responded clear instead
       of trapping with cause 4.
     - High
     - The fast check clears an access only when every active element is also aligned (base and
       stride low bits, or each active index). Otherwise the elements are stepped to find the first
       fault.
     - Top-level tests of misaligned unit-stride accesses inside a permitted region, masked and
       unmasked.
     - ``trap_misaligned_masked``

Findings 1 to 8 come from the first review and 9 to 13 from the second. The first review checked the
8-cycle handler acceptance, the single-stage ALU path (about 1.9 ns), the MAC stages and requantize stage
S (about 2.3 ns) and found no fault in them.

Review of the amended release rule
----------------------------------

Release at in-order retirement starved the pool, because a load or divide at the window head held every
register superseded behind it. The rule was amended so that release waits only for the superseder's
commit, the reads-done pointer and the register's own writer, with a pending bitmap for registers whose
writer is still writing. The amended rule was reviewed once more from the requirements and the plan.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 16 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Test
   * - 14
     - A load reports its last read at dispatch but reads its old destination later. At e32 m1, vl 32
       and tu, ``vle32ff.v v8`` supersedes p8, reports at dispatch, faults at element 16, trims vl to
       16 and commits. p8 is freed and given to ``vadd.vv v1``, and the drain copies tail EGs 2 and 3
       from p8, which now holds the vadd's data. The same holds for the cut EGs of a trapping load,
       masked loads under mu, index reads, the v0 read of the drain and a cut found by ``scp.vrq``.
     - High
     - A unit reports ``rdone`` only when it can make no further read of any kind: sources, v0,
       indices, and old-destination EGs for tail, prestart, inactive and cut elements. A load reports
       at dispatch only if unmasked, not indexed, not fault-only-first, with vstart 0 and no tu tail.
       A trapping instruction reports after its cut-EG reads.
     - Top-level tests of the fault-only-first load with a younger allocation and a read of the tail,
       and of a masked mu load whose old destination is superseded behind it.
     - ``release_ff_tail``,
       ``release_rollback_same_cycle``
   * - 15
     - The reads-done pointer stays ahead of reused tags after a kill. ``vle32.v v8`` (tag t) and
       ``vle32.v v12`` (t + 1) report at dispatch and the pointer reaches t + 2. The first load traps
       at element 16, the second is killed and the next tag is t + 1 again. The handler opens the
       region and the load resumes at vstart 16 with tag t + 1, superseding q. q is freed as soon as
       the resumed load commits and is reallocated while the load still copies EGs 0 and 1 from it,
       so the elements below vstart are lost.
     - High
     - On a kill at T the pointer moves back to T + 1 if it is younger.
     - Top-level test of the sequence with the prestart merge and an allocation racing it. Pipeline
       model with tag reuse, which finds the case when the move back is removed.
     - ``release_resume_prestart``,
       ``kill_reallocate_earliest``,
       ``release_kill_pointer``
   * - 16
     - A long reader holds the in-order pointer. ``vdivu.vv v16, v24, v8`` at e32 m8 reads its sources
       for about 1,000 cycles. Three younger ``vadd.vv v0, v0, v4`` at m4 empty the pool, and the third
       waits about 1,000 cycles for registers nobody reads.
     - Medium (performance)
     - Accepted and documented as a limitation. Divides and ``vrgather`` are not on the inference path,
       and a pin mask per long reader would cost 48 bits each. The reader only waits for older
       instructions, so this never deadlocks. Chaining is measured with a load at the window head.
     - Directed test that measures the wait and checks the result. Load stream with 100-cycle memory
       and every slot held.
     - ``release_long_divide``,
       ``slots_full_divide_load100``

The review found no fault in the 8-register progress guarantee once finding 14 is fixed, a trap in the
cycle a pending register is freed, a trapping instruction's own new registers, a load or divide still
writing when W commits, chained readers that capture from the write bus, the ``scp.vqdot`` cut, stores
held by W backpressure, killed writers' registers, the write order of reductions, ``vmv.s.x`` and mask
producers, the three source groups of ``scp.vrq``, and supersession across LMUL changes. It noted that
instructions with no unit must be read-done when they enter the window, which the window does.

Accumulator bound rule
~~~~~~~~~~~~~~~~~~~~~~

The rule that renames a dot product without its overflow check when the bounds of its accumulator
registers rule out an overflow changes the response rule, so it was taken through the same review.
The cases below were worked through the rule. Each would have let a dot product that overflows respond
clear under a looser form of the rule, and each is now a case of a top-level test, which compares the
trap with the reference model.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 16 16

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Test
   * - 17
     - A splat under tu keeps its tail. ``vmv.v.x v5, s3`` (0x7fffffff), then ``vmv.v.i v5, 0`` at vl 31
       under tu, then ``scp.vqdotu.vx v5`` at vl 32 with the trap enabled. Element 31 still holds
       0x7fffffff and overflows.
     - High
     - A splat gives a bound only under ta, where the tail is written as all ones.
     - Directed trap at the last element.
     - ``dot_overflow_trap``
   * - 18
     - A splat at SEW 16 is read at SEW 32. ``vmv.v.x v8, 0x7fff`` at e16 m2 leaves 0x7fff7fff in every
       word, and a dot product at e32 m4 overflows at element 0.
     - High
     - A splat gives a bound only at SEW 32.
     - Directed trap after the splat.
     - ``dot_bounded_response``
   * - 19
     - Prestart elements keep their old values. ``vmv.v.x v8, s3``, ``csrwi vstart, 3``,
       ``vmv.v.i v8, 0``: elements 0 to 2 still hold 0x7fffffff.
     - High
     - A splat gives a bound only with vstart 0.
     - Directed trap after the splat.
     - ``dot_bounded_response``
   * - 20
     - A merge with a scalar takes vs2 where the mask is clear. ``vmerge.vxm v8, v12, x0, v0`` with v12
       large and v0 zero copies v12.
     - High
     - Only the unmasked form (vm set) counts as a splat.
     - Directed trap after the merge.
     - ``dot_bounded_response``
   * - 21
     - A bound kept per architectural register survives a rollback. A splat of v8 younger than a
       trapping load is killed, but the table still says v8 is small when the handler resumes.
     - High
     - The bound belongs to the physical register and is written at allocation, so the killed splat's
       registers return to the pool with it and the committed registers keep their writers' bounds.
     - No directed test. The assertion ``a_bounded_dot`` of ``scp_mac`` checks every dot product run
       without its overflow check, in every test.
     - none

No fault was found in a dot product that traps (it was trappable, so its registers get bound 31), in a
masked or tail-agnostic dot product (its kept elements lie inside the old bound, and agnostic ones are
-1), in a chain that reaches bound 30 (the next dot product is trappable again), or in release and
chaining, which the rule does not touch.

Out-of-order drain of plain loads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The load drain of the architecture writes the reorder slots to the register file in program order. It
now also lets one plain load (unmasked, vstart 0, not cut, no undisturbed tail) that is younger than the
in-order drain and has requested all its bursts drain ahead of an older load that waits for a burst.
The change was reviewed from the requirements, the architecture and the description of the drain
alone. The review showed no fault, but found six cases that the description left open, four of which
corrupt data or hang under a literal reading. Each was then checked against the RTL, which handles it,
and each rule is now stated in the load-store section of the microarchitecture and held by a concurrent
assertion that runs in every test.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 27 16 16

   * - No.
     - Open case
     - Severity
     - Rule
     - Covered by
     - Test
   * - 22
     - Both sequencers start the same load. The in-order drain reaches load L2 in the cycle the
       out-of-order sequencer starts L2 from a copy taken a cycle earlier, so L2's EGs are written
       twice and its slots freed twice.
     - High
     - Both start conditions compare the live drain pointer with the live out-of-order pointer, never
       with the copy, so exactly one sequencer starts a load.
     - Assertion ``one_sequencer_per_load`` of ``scp_lsu_drain``, which fired on a planted copy that
       drops the compare.
     - ``lsu_cover_latency_100``, ``random_stream_memory``
   * - 23
     - A kill in the cycle the out-of-order copy of a load is taken. The copy is not yet a sequencer
       load, and its writes land after the killed load's registers are given out again.
     - High
     - The copy is taken only of an entry that is not killed in that cycle, and a loaded copy is
       checked against the kill with its own tag before it advances.
     - Assertion ``ahead_copy_live`` of ``scp_lsu_table``, which fires on a planted copy without the
       kill term.
     - ``kill_ahead_sweep_issue``, ``kill_ahead_sweep_burst``, ``kill_ahead_sweep_drain``,
       ``kill_ahead_random_a`` to ``kill_ahead_random_d``
   * - 24
     - A stale drained-ahead or started mark after a kill, a slot reuse or a reset lets a reused slot
       leave without a read (a hang), or frees a slot twice.
     - High
     - The marks are reset and cleared at dispatch of their entry or allocation of their slot, and a
       slot is freed through one path only.
     - Assertions ``ahead_mark_once``, ``marks_clear_ahead``, ``slot_freed_once`` and
       ``drained_mark_complete``, the last of which fired on a planted copy.
     - ``random_stream_memory``, ``reset_mid_traffic``
   * - 25
     - The drain stage changes owner while a beat is still in the read and merge stages, and the beat
       takes the new owner's rotation, old value or tail.
     - Medium
     - Every beat carries its sequencer, tag and load context through the merge stage. The owner
       selects only the next reorder-buffer read.
     - Assertion ``stage_keeps_load`` of ``scp_lsu_drain``.
     - ``load_stream_rate``
   * - 26
     - A strided or indexed load meets the plain-load rule but has no bursts, and the out-of-order
       sequencer reads unrelated slots for it.
     - Medium
     - Only unit-stride loads with bursts can drain ahead, and the out-of-order pointer passes over
       element accesses.
     - Assertion ``ahead_unit_stride``.
     - ``random_stream_memory_forms_full``
   * - 27
     - The first bus error depends on whether errors are captured on arrival or at the drain.
     - Low
     - An error is captured in the cycle its R beat is taken, whichever sequencer drains the beat later.
     - Assertion ``read_errors_apart`` of ``scp_lsu_report``.
     - ``bus_error``, ``bus_error_data``

The review also found that the out-of-order sequencer gives the stage back at each missing beat of
its own load when R interleaves two IDs, which costs a cycle per switch. That is a performance limit
only. It found no fault in loads and stores on the same bytes, fault-only-first loads, a load that
traps after a younger plain load drained ahead, kills outside the copy cycle, the release rule, chaining
from a drained-ahead load, tag reuse, a full reorder buffer or load table, the 12-cycle response and
8-cycle handler bounds, or the three invariants.

Model checking
--------------

The trap, commit, release and rollback protocol and the load-store ordering are model-checked in
Murphi with Rumur, and ``make model`` runs the three models. The message model and the pipeline model
are cycle by cycle. The pipeline model picks the register-file grants and trap verdict of a cycle in one
step and runs the cycle in the next. Each rule of the architecture that a model covers is shown to be
needed by a counterexample: the pipeline model's rules are removed in modified copies under ``build/``,
and the other two models have a constant per rule for the same purpose.

.. list-table:: Models
   :header-rows: 1
   :widths: 18 42 40

   * - Model
     - Contents
     - Checks
   * - ``dv/murphi/scp_issue_msg.m``
     - The core and the unit exchanging instructions, clear and trap responses and the withdrawal,
       with 3 instructions in the unit, any response backpressure, and ``o_issue_ready`` held low for
       1 to 7 cycles after the trap handshake.
     - A response always matches the oldest outstanding instruction (a response the core does not
       expect is an error). Core and unit agree on the outstanding instructions. No instruction
       offered before a trap is accepted after it, and none is accepted in the trap handshake cycle.
       The first handler instruction is accepted by t+8. Every instruction is eventually answered.
   * - ``dv/murphi/scp_commit_pipe.m``
     - Speculative and committed maps, the free-pool bitmap, the pending bitmap, the ready bits and
       register contents, a window of 3 whose slots are given again after a kill, the reads-done
       pointer, and instructions that write a register with or without a merge of the old value, some
       of them trap-capable. Each cycle has one register read (with capture from the write
       bus), one register write, one rename, in-order commit, the pointer moving by at most one entry,
       release of committed entries it has passed (into the pending bitmap while the writer has not
       written the register), in-order retirement, and rollback as bulk operations. The kill reaches
       the units one cycle late, so a killed write still lands in the trap-response cycle and nothing
       is renamed in that cycle or the next.
     - Every physical register is exactly one of free, pending, committed, speculative or awaiting
       release. No write goes to a free register or to one owned by another instruction. No register
       is released before its superseder has made its reads. Every read sees the value of its
       program-order producer, and no element group is read before it is written. Responses are in
       program order. A drained machine holds the committed program state, and a pending register
       always has a writer that finishes. The window always drains again.
   * - ``dv/murphi/scp_lsu_order.m``
     - The instruction table of ``scp_lsu`` with 2 loads and stores to 2 addresses, the address check,
       in-order responses, traps of an entry or of an instruction outside the unit at any time, reads
       on 2 IDs with one reorder slot each, the AR register, one outstanding write, and an AXI slave
       that reads, writes and responds in any order across IDs, with one bus error.
     - A load that is not killed returns the value of the youngest older store to its address in
       program order. A read samples memory after every older overlapping store and before every
       younger one has reached it, and a store reaches memory only after every older overlapping load
       has read memory and every older store has written. No ARID is sent while a read with that ID is
       outstanding, and a read response for a free or filled slot is an error. No killed load writes
       a register, and every bus error is recorded. A machine that takes no new work drains, and memory
       then holds the youngest surviving store to each address.

.. list-table:: Results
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
   * - ``scp_commit_pipe``
     - 2 architectural registers, 2 shadow slots, window of 3, no stores
     - 511,440
     - 139 s at a load average of 24
     - No error
   * - ``scp_lsu_order``
     - 2 addresses, 2 table entries, 2 read IDs, 1 write outstanding
     - 209,540
     - 21 s at a load average of about 30
     - No error

The times were measured in ``make model`` with two threads on a shared machine. The pipeline model runs
with two architectural registers, which are enough for every collision in findings 1, 9 and 15 (a
producer, a reader of its register, and a younger writer that supersedes it). It leaves out stores,
because with them it reached 2,593,952 states and took 169 s on an idle machine and 315 s at a load
average of 17, past the five-minute limit. A store is a trap-capable instruction that reads a register
and holds a window entry without a destination. Its read and its trap are still modeled by the
trap-capable writers, but in the model every window entry holds a new register, so the window is full
only while the pool can give a register to each speculative writer, and no entry commits without a
write. The store case of finding 1 is covered by ``release_store_backpressure``. A version with three
registers and without stores, run before the release rule was amended, took 577 s and is not part of
``make model``. The pointer in the model passes every entry that has read, including reads of the same
cycle, and a released register enters the pool in the cycle its last EG is written. Both release no
later than the RTL, which moves the pointer one entry per cycle on earlier reports and looks at the
ready bits from the start of a cycle.

.. list-table:: Counterexamples
   :header-rows: 1
   :widths: 28 40 32

   * - Rule switched off
     - Counterexample
     - Test
   * - Writer condition (copy in which a released register enters the pool at once)
     - I0 writes v0 and commits at once, as a non-trappable instruction does. I1, a younger writer of
       v0, follows and commits. Both make their reads before I0 writes, so the pointer passes I1 and
       I0's register is released and freed. I0's write then lands in a free register. At the top level: e32 m1 ``vdivu.vv v1, v2, v3`` (commits at once and
       writes its EGs over about 140 cycles), ``vmv.v.i v1, 0``, then ``vadd.vv v4, v5, v6`` with every
       other shadow slot held, so that it takes the divide's register, and a check of v1 and v4.
     - ``release_writer_late``, which stops on ``a_write_once`` of ``scp_vrf``
   * - Pointer moved back on a kill (copy in which the pointer stays where it is)
     - T writes v0 merging its old value and may trap. Y writes v0 again. Both make their reads and the
       pointer passes both. T traps, Y is killed, and T retires. The next instruction takes Y's window
       slot, which the pointer still counts as passed, commits and is released before it has read.
       When it merges its old destination, as a resumed load does for its prestart elements, that
       register is freed under the read. At the top level this is
       finding 15: two ``vle32.v`` loads that report at dispatch, a fault at element 16 of the first,
       the handler opening the region, the resumed load's prestart merge of elements 0 to 15 and a
       younger writer that takes the freed register.
     - ``release_kill_pointer``, which stops on ``a_rd_inside`` of ``scp_seq`` at the kill
   * - No rename in the trap-response cycle (copy that renames in it)
     - An instruction renamed in the cycle of a trap takes a register from the pool, but the bulk
       restore returns only the registers of instructions already in the window, so the register is
       lost.
     - Assertions ``a_no_rename_on_kill``, ``a_no_rename_after_kill`` and ``a_owner_cover`` of
       ``scp_shadow`` in every test, and ``dv/unit/shadow``
   * - Ready bits cleared at allocation (copy that keeps them)
     - A register returned to the pool keeps its ready state, and a reader of its next owner finds it
       ready before the new owner has written it.
     - Assertions ``a_write_once`` of ``scp_seq`` and ``scp_vrf`` in every test, and ``dv/unit/seq``
   * - Core withdraws in t+1 (``CORE_WITHDRAWS``)
     - An instruction offered when the trap response is taken is accepted at t+2, after the trap,
       though it is younger than T. This is finding 11.
     - The port checker in every trap test, for example ``trap_first_element``,
       ``random_stream_traps``
   * - Ready low from the trap response (``READY_LOW_AT_TRAP``)
     - An instruction accepted in the trap handshake cycle is younger than T but not discarded.
     - The port checker in every trap test
   * - Unit discards younger instructions (``UNIT_DISCARDS``)
     - The unit answers an instruction that the core has already discarded.
     - The kill check in every trap test, for example ``random_stream_traps``
   * - Load waits for older overlapping stores (``LOAD_WAITS_FOR_STORE``)
     - A store and a younger load of the same address are both checked. The store still waits for its
       response, the load sends its AR at once, and the slave returns the old value.
     - ``memory_same_bytes``
   * - Store waits for older overlapping loads (``STORE_WAITS_FOR_LOAD``)
     - A load is checked and responds but has not yet sent its AR. A younger store to the same address
       responds, is sent and reaches memory before the load reads it.
     - ``memory_same_bytes``
   * - Killed load keeps its slot (``KILLED_LOAD_KEEPS_SLOT``)
     - A load sends its AR and is then killed by an older trap. Its slot is freed at once, and the read
       response of the killed burst arrives for a free slot. When the response for a free slot is
       ignored instead, a younger load takes the slot and sends the same ARID while the killed burst is
       still outstanding.
     - Assertions ``r_slot_owned`` and ``drain_slot_live`` of ``scp_lsu_rob`` in every test, and
       ``random_stream_traps``

Decisions taken while writing the models:

* A trap-capable writer always reads its old destination, because the elements from the trap point on
  keep their old values. Other writers read it only when they merge.
* A store's response can be sent before it reads its data, since its address check does not depend on
  the data. The reads-done pointer passes the store only after the read, so the register it reads
  cannot be released first.
* A register released in one cycle can be allocated from the next cycle on. The model has no bypass from
  release to allocation, and the architecture states none.
* A released register whose writer has not written it waits, and one whose writer has written it
  before the cycle starts goes to the pool at once. The writer is always older than the superseder, so
  it is never killed while its register waits.
* Rename stalls in the trap-response cycle and the next. ``o_issue_ready`` is low then in any case, so
  an instruction already past the issue port is flushed and takes no register. The second cycle keeps
  reused tags out of the window until every unit has dropped the killed ones.
* Holding ``o_issue_ready`` low in t+1 is not needed by the message protocol once the core
  withdraws its offer. The unit uses that cycle for the rollback.

What the models leave out:

* Element groups and register groups. Each register is one element group, so chaining within a register,
  the trap cut inside a register, LMUL above 1 and the widening instruction that needs all 16 slots are
  not modelled.
* Bank conflicts and more than one read or write per cycle, which change timing but not ownership.
* The functional units' own pipelines. A killed instruction can still write in the trap-response cycle
  and leaves every unit in the next one, which the model assumes.
* More than one read per instruction. An instruction reports its last read with its only read, so an
  early ``rdone`` report (finding 14) is not modelled.
* vl, vtype and vstart restore, CSR ordering, fault-only-first, and AXI, which the load-store ordering
  model below covers in part.
* The response and handler bounds of the RTL. The message model checks only the protocol's own bound.

Load-store ordering model
~~~~~~~~~~~~~~~~~~~~~~~~~

The load-store ordering model is a message model. Each rule is one step of the unit or one transfer on
AXI, so the steps of different entries and IDs interleave in every order. The slave reads memory at any
point between the AR handshake and the read response, and writes it at any point between the write and
the B response. In the ``quiet`` state the model takes no new instruction, fault or outside trap. Every
step it can take moves an entry or a transaction forward, so the model has no cycle in that state and the
Rumur deadlock check proves that it drains.

Decisions taken while writing the model:

* A load that is younger than a faulted entry is left out of the data check. The trap of that entry
  kills it, and its register write goes to a shadow copy that the rollback discards.
* A store starts only after its own response. The unit may start it one response earlier, when it is
  the oldest instruction without a response, and nothing can kill it then.
* An entry leaves the table once it is done and has responded. The unit retires a written load without
  waiting for its response, which frees the entry sooner and changes no order, because a written load
  holds back nothing.
* A faulted load or store is empty and trapped. A store removed by a trap takes its data out of the
  program-order memory again.
* Data values are only compared, so they are renumbered in order of appearance after every step.

What the load-store model leaves out:

* A third table entry. With three entries the model has 3,426,540 states and took 66 s on a shared
  machine but more than 252 s at a load average of 24, so it was cut to two. Each of its three
  counterexamples needs only two entries (a store and a load of one address, or a faulting entry and a
  killed load) and is still found with two: the load that reads memory before an older store reaches
  it, the store that reaches memory before an older load has read it, and the read response for a
  freed slot. Orderings that need three entries in flight, such as a store between two loads of the
  same address, are left to ``memory_same_bytes`` and the random memory streams.
* Bursts of more than one beat, faults inside an access, partly overlapping byte ranges and ranges
  that wrap. Every access is one beat at one of 2 addresses, and the interleaving of beats within R
  responses is not modelled.
* More than one write outstanding, W beats apart from AW, and the order of B responses. With one
  write outstanding, two stores cannot reach memory out of order.
* Cycles, the old-value fetch, the v0 reads, the drain write buffer and register-file port conflicts.
* The 128-row reorder buffer. Each ID has one slot.
* Fault-only-first loads, scalar accesses and reset.
