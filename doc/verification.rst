Scarp-VPU verification
======================

Scarp-VPU is verified in simulation at the top level, with unit testbenches for the units whose
behaviour is hardest to reach from the ports, and by static checks of the RTL. Every expected value
comes from the transaction-level reference model (``dv/model``), from an independent implementation
(QEMU, NumPy) or from a golden array in the testbench, never from the design.

Environment
-----------

The top-level testbench drives ``scp_vpu`` from cocotb 2.1 on Verilator. A scalar-core model runs RV32
test programs built with ``riscv64-unknown-elf-gcc`` and sends their vector instructions over the issue
port. The reference model checks every response and the final register and memory state. Memory is an
AXI4 slave built on cocotbext-axi with configurable latency, reordering, backpressure and error
responses. Simulations start from random initial state with assertions enabled.

.. list-table:: Make targets
   :header-rows: 1
   :widths: 14 56 30

   * - Target
     - Checks
     - Run in
   * - ``lint``
     - Verilator ``-Wall`` and slang ``-Wextra`` on the synthesis and simulation file lists, Verible
       lint, and the Verible format check of ``rtl/``.
     - CI
   * - ``test``
     - ``python3 -m pytest -q -n JOBS dv``: model self-tests, unit testbenches and top-level tests, in
       parallel on one shared build of the top-level simulator, then ``dv/tb/test_top_cover.py``, which
       collects the cover points of every top-level case. A run that collects no test fails.
     - CI
   * - ``elab``
     - slang data-flow checks (inferred latch, never-assigned variable, unconnected input port), then
       Yosys elaboration of ``scp_vpu`` with the macros as black boxes, failing on any latch, logic loop,
       undriven or multiply driven net, and on any inferred memory over 4,096 bits, which the flow
       would refuse.
     - CI
   * - ``coverage``
     - Line and branch coverage of ``rtl/`` and the test plan's cover points, from the data that
       ``make test`` leaves, against 90%.
     - CI, after ``test``
   * - ``formal``
     - SymbiYosys bounded proofs and reachability covers of the harnesses in ``dv/formal``, then a
       Verilator run of each harness with its concurrent assertions.
     - CI
   * - ``model``
     - The Murphi models in ``dv/murphi`` with Rumur, each stopped after five minutes.
     - outside CI
   * - ``mutants``
     - Every row of ``dv/mutants.tsv`` applied to its own copy of the RTL and run against its test,
       or proved equivalent with eqy.
     - CI
   * - ``synth``, ``sta``, ``pnr``
     - The OpenROAD flow for ASAP7 from ``syn/config.mk`` and ``syn/constraint.sdc``, synthesized unit by
       unit, and OpenSTA on the synthesized netlist at the slow corner.
     - outside CI

Test plan
---------

Every top-level test runs one or more RV32 programs or random streams through the scalar-core model and
checks every response against the reference model, the final registers and memory against the model,
and, for programs of standard instructions, against QEMU's run of the same program. In every test the
port checker enforces the AXI and issue/response handshake rules (including the withdrawal after a trap
response), a cycle watchdog ends a stuck run, each written register is checked to receive each of its
four EGs exactly once, discarded instructions are checked to write nothing after the kill, and the
response bound and the handler-acceptance bound are measured and enforced. Each test is a case of
``dv/tb/test_top.py::test_case`` with a fixed seed derived from its name.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 24 52 24

   * - Area
     - Tests
     - Status
   * - ALU instructions
     - ``alu_smoke``, ``alu_smoke_response_backpressure``, ``alu_cover_e8``, ``alu_cover_e16``,
       ``alu_cover_e32``, ``alu_cover_mixed`` (every ALU instruction at each SEW, LMUL mf4 to m8, masked
       and unmasked, ta/tu, ma/mu, all vxrm modes, vstart inside a group, vl = 0, corner operands),
       ``random_stream_alu``, ``vxsat_order``
     - pass
   * - Chaining
     - ``alu_chain_timing``, ``alu_chain_timing_three_groups``, ``chain_random`` (ALU and load
       producers, LMUL 1 to 8, random registers, with and without an instruction between, behind a load
       of 40-cycle latency at the window head, three-deep chains). Every pair starts after a ``vxsat``
       read, so its consumer waits for no source but its producer, and the tests fail a pair whose
       consumer reads another source written after the producer's first EG.
     - ``alu_chain_timing`` passes, the other two fail (known issue)
   * - Memory and AXI
     - ``memory_latency_0``, ``memory_latency_40``, ``memory_latency_100``, ``memory_backpressure``,
       ``lsu_cover_latency_0``, ``lsu_cover_latency_40``, ``lsu_cover_latency_100`` (every built access
       at each EEW, unaligned bases, bursts across 4 KB, reordered responses), ``memory_same_bytes``,
       ``memory_order_scalar``, ``lsu_fault_only_first``, ``bus_error``, ``bus_error_data``,
       ``random_stream_memory``, ``load_stream_rate``, ``lsu_reads_outstanding_split`` (16 reads
       outstanding from single-register loads that cross 4 KB, two bursts each)
     - pass
   * - Strided, indexed and segment accesses
     - ``lsu_strided``, ``lsu_indexed``, ``lsu_segment`` (every EEW and index EEW against every SEW,
       strides of 0, negative and not a multiple of the element size, indices made by an ALU instruction
       just ahead, unordered stores to distinct addresses, nf 2 to 8 in unit-stride, strided, indexed and
       fault-only-first form, masks, vstart, both policies, with backpressure and reordered responses),
       ``lsu_fault_forms`` (faults at the first and last element, inside a segment, misaligned base,
       stride and index, a strided address that wraps past the top of the address space, fault-only-first
       segment loads, each resumed from vstart), ``lsu_legality`` (register-overlap, EMUL, field-count and
       alignment rules), ``lsu_bus_error_strided``, ``lsu_reset_strided`` (reset with indexed traffic
       outstanding, then a strided load in the second cycle after reset, behind the ``vsetivli`` that the
       reset vtype needs), ``lsu_reads_outstanding``, ``random_stream_memory_forms``
     - pass
   * - Unit-stride load stream against one beat per cycle
     - ``load_stream_rate_target`` (LMUL 4 and 8 at 40-cycle latency)
     - fail, known issue
   * - Permutation instructions
     - ``perm_cover_e8``, ``perm_cover_e16``, ``perm_cover_e32`` (every instruction of ``scp_perm`` at
       every LMUL, masks, vstart where legal, both policies, vl = 0, slide amounts past VLMAX, gather
       indices out of range), ``perm_legality`` (the register-overlap rules and the vstart rule, each
       with its instruction word as tval), ``perm_chain`` (behind ALU instructions and loads, and a load
       trapping while a reduction is in flight), ``perm_rate`` (the span of each form's register writes
       against its stated rate), ``random_stream_perm``,
       ``random_stream_perm_traps``
     - pass
   * - Mask instructions
     - ``mask_cover`` (every instruction of ``scp_mask`` at every SEW and LMUL, with masks, vstart where
       legal, both policies and vl = 0), ``mask_legality``, ``mask_chain``, ``mask_rate`` (as ``perm_rate``),
       ``random_stream_mask``
     - pass
   * - Traps and rollback
     - ``trap_first_element``, ``trap_last_element``, ``trap_resume_mid_group``,
       ``trap_store_mid_group``, ``trap_misaligned_masked``, ``trap_timing_older_load``,
       ``random_stream_traps``
     - pass
   * - Trap with shadowed consumer
     - ``trap_consumer_shadowed`` (a trapping ``scp.vqdot`` whose younger consumer has written shadow
       copies)
     - pass
   * - Shadow slots and release
     - ``slots_full_widening``, ``slots_full_load``, ``release_after_readers``,
       ``release_store_backpressure``, ``release_trap_kills_reader``, ``release_writer_late``, and the
       cases of the review of the release rule: ``release_ff_tail`` (a fault-only-first load trimmed at
       element 16 under tu, then an allocation and a read of its tail), ``release_resume_prestart`` (a
       load resumed at vstart 16 with a reused tag while younger instructions allocate),
       ``release_long_divide``, ``release_rollback_same_cycle`` (the kill swept from one cycle before to
       three after the cycle a register becomes releasable), ``slots_full_divide_load100`` (an
       8-register destination with every slot held, behind a divide and behind a load at 100-cycle
       latency), ``kill_reallocate_earliest`` (a rolled-back register given out again at the earliest
       cycle while a killed write is in flight)
     - pass
   * - CSR ordering and responses
     - ``csr_order``, ``vxsat_order``, ``reduction_and_vl_zero``
     - pass
   * - Response bound behind a full window
     - ``response_bound_window_full``
     - pass
   * - Reset
     - ``reset_mid_traffic``, ``reset_then_load`` (a load in the first cycle after reset)
     - pass
   * - Custom instructions
     - ``custom_legality`` (including unassigned custom-2 operand forms), ``dot_overflow_trap``,
       ``requantize_saturation_trap``
     - pass
   * - Integer multiply
     - ``mac_cover_e8``, ``mac_cover_e16``, ``mac_cover_e32`` (every standard multiply instruction, .vv
       and .vx, LMUL 1 to 8, masked and unmasked, all policies and vxrm modes, vstart inside a group,
       against the model and QEMU), ``mac_vsmul_most_negative`` (at every SEW, masked and unmasked),
       ``random_stream_mac``
     - pass
   * - Dot product
     - ``dot_numpy`` (every form against NumPy, the most negative byte by itself in every form),
       ``random_stream_dot``, ``dot_trap_first_element``, ``dot_trap_last_element`` (LMUL 8),
       ``dot_trap_resume_mid_group``, ``dot_trap_masked_inactive``, ``dot_response_full_window``,
       ``dot_chain_timing`` (behind a load and an ALU producer, four back to back at LMUL 4)
     - pass
   * - Fused requantize
     - ``rq_unfused_qemu`` (against the five-instruction sequence on QEMU, LMUL 1 to 8, every vxrm
       mode, masked and unmasked), ``rq_trap_first_element``, ``rq_trap_last_element``,
       ``rq_trap_resume_mid_group``, ``rq_trap_consumer_shadowed``, ``rq_legality`` (every reserved
       encoding and register-group rule), ``rq_chain_timing``, ``rq_accuracy_onnx``,
       ``random_stream_rq``
     - pass
   * - Convolution loop
     - ``conv_throughput`` (the 1x1 convolution at a fixed 40-cycle memory latency, with the trap enables
       clear and set, and with a memory that reorders bursts across IDs). The loop starts after the
       prologue's loads have completed.
     - pass

The test plan's cover points are SVA ``cover property`` statements in ``dv/tb/tb_top.sv`` on the
ports and the two documented probes: a trap response of each cause, a trap while another instruction is
offered, a trap handshake after ``i_resp_ready`` was low, an issue stall with a full queue, an acceptance
in the first cycle after reset, a kill in the cycle of a register-file write, four banks written in one
cycle, read bursts of 8 beats, read and write bursts ending at a 4 KB boundary, 16 reads and 8 writes
outstanding, each AXI error response, read data out of ID order, reset with a read outstanding,
``o_irq_buserr`` rising, and ``o_idle`` falling and rising. The top-level build collects them with
Verilator user coverage, and ``dv/tb/test_top_cover.py`` merges the files of the session and prints the
hit count of each. It fails when a coverage file is missing or cannot be read. A point with no hits
fails ``make coverage``, described under Coverage below.

The known failing tests stay in the suite, marked as expected failures with their reason, so that
``make test`` stays green while they fail and turns red when one starts to pass.

.. list-table:: Unit and model tests
   :header-rows: 1
   :widths: 24 52 24

   * - Unit
     - Tests
     - Status
   * - Reference model
     - ``dv/model``: every standard mnemonic against QEMU, fixed-seed streams at every SEW and policy,
       the encoder against the GNU assembler, ``scp.vqdot`` against NumPy, ``scp.vrq`` against the
       unfused sequence run on QEMU, legality, traps, regions and CSRs
     - pass
   * - Programs of the memory forms and of ``scp_perm`` and ``scp_mask``
     - ``dv/tb/test_programs_forms.py``: the generated strided, indexed, segment, permutation and mask
       programs and streams against QEMU on the model with every group built, the fault and legality
       programs against their expected trap lists, and model streams of permutations chained behind
       ALU instructions and loads
     - pass
   * - ``scp_shadow``
     - ``dv/unit/shadow``: random rename, commit, release with writers finishing at random, retirement
       and rollback against a reference model in the testbench, commits without a response, no rename
       in the cycle after a kill, all 16 slots held when an instruction needs 8, reset in mid-traffic
     - pass
   * - ``scp_seq``
     - ``dv/unit/seq``: random dispatch, reports, scoreboard, reads-done pointer and release, and kills
       against a reference model in the testbench, with the kill one cycle after the trap response and
       reports of killed tags in that cycle, a full window, reset in mid-traffic
     - pass
   * - ``scp_shadow`` with ``scp_seq``
     - ``dv/unit/shadow_seq``: the two units connected by their link against a Python model, random
       streams of 500 instructions (traps, pool pressure, slow units, response stalls), a full window, a
       full pool with an 8-register writer released while the oldest writer never finishes,
       back-to-back traps, a trap after younger writes, resets in traffic
     - pass
   * - ``scp_rq``
     - ``dv/unit/rq``: 230 directed and random batches on named seeds against a plain-integer model of
       the five-step sequence written from the specification, every vxrm mode, shifts 0 to 31, zero
       points at the limits, the most negative multiplier and accumulator, masks, vstart inside an EG,
       both policies, the trap enable set and clear, write and read backpressure, kills, traps followed
       by kills, reset in mid-traffic, chaining and throughput
     - pass
   * - ``scp_ram_1r1w``
     - ``dv/unit/ram``: random reads and masked writes against a golden array in five configurations
       (flops, one 64-word macro row, forced macro, the 128-word reorder-buffer shape, several 128-word
       rows with a narrow last slice), with same-address read and write in one cycle and held read data.
     - pass

Targets
-------

The figures below were measured by ``make test`` (the test named in the last column).

.. list-table:: Measured targets
   :header-rows: 1
   :widths: 34 16 30 20

   * - Target
     - Required
     - Measured
     - Test
   * - Dependent ALU instruction, first EG written after its producer's first EG
     - 3 cycles
     - 2 cycles for ALU producers at LMUL 1 to 8, with and without an instruction between, behind a
       load at the window head up to LMUL 4, and in three-deep chains up to LMUL 4, and 3 cycles for a
       narrowing consumer (``alu_chain_timing``). 2 to 3 cycles for load producers. Missed where three
       LMUL 8 groups are in flight: 7 cycles behind a head load, 64 with an instruction between
       (``alu_chain_timing_three_groups``), 7 to 67 in ``chain_random``, and 4 cycles for a load
       producer at LMUL 8 with an ALU instruction between (``chain_random``).
     - ``alu_chain_timing``, ``alu_chain_timing_three_groups``, ``chain_random``
   * - Fused requantize, first EG written after the dot product that feeds it
     - 9 cycles
     - 8 cycles
     - ``rq_chain_timing``
   * - MAC use in the 1x1 convolution loop, 64 channels, LMUL 4, 40-cycle memory
     - 85% of 32 MACs per cycle
     - 90.8% with both trap enables clear (2,256 cycles). Reported beside it: 82.1% with them set and
       83.9% with a memory that reorders bursts across IDs.
     - ``conv_throughput``
   * - Clear-or-trap response after the last element group (or the previous response)
     - 12 cycles
     - at most 4 cycles in every test
     - every top-level test, ``trap_timing_older_load``
   * - First handler instruction accepted after a trap response
     - 8 cycles
     - 2 cycles
     - every trap test
   * - Fused requantize within one LSB of onnxruntime QLinearMatMul
     - 99.9% of outputs
     - 100% of 1,024 outputs within one LSB, 1,023 exact, no miss
     - ``rq_accuracy_onnx``
   * - Unit-stride load stream at 40-cycle memory latency
     - 1 beat per cycle
     - 0.868 beats per cycle at LMUL 4, 0.668 at LMUL 8
     - ``load_stream_rate``

The control units were synthesized alone (``make synth UNIT=...``) and timed at the slow corner
(``make sta UNIT=...``) against the 2,500 ps clock. Ports are timed with 750 ps of external delay.

.. list-table:: Control units alone
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack
     - Worst endpoint
   * - ``scp_seq``
     - 86,091
     - 1,002 ps
     - ``o_disp_uop`` (output)
   * - ``scp_shadow``
     - 21,961
     - 399 ps
     - ``o_ren_valid`` (output)
   * - ``scp_issue``
     - 10,419
     - 94 ps
     - ``vstart_r``

Lint waivers
------------

The waivers are kept in ``rtl/lint`` (``verilator.vlt``, ``verilator_synthesis.vlt``, ``slang.f``,
``verible.rules`` and ``verible.waiver``), each beside its reason. The synthesis build is linted with the macro models given
as library files, because the macros have no Verilog view of their own and both tools need the pin
lists to check the connections. Synthesis and ``make elab`` treat the macros as black boxes.

Mutants
-------

``scripts/mutants.sh draw UNIT COUNT [TEST]`` draws lines of logic from the unit's RTL with ``shuf``
and picks one fault per line from a fixed list of operators. ``scripts/mutants.sh run`` applies each row
of ``dv/mutants.tsv`` to a copy of the tree under ``build/mutants`` and runs its test. A mutant that does
not build counts as no build, not as killed. A failing test (assertion, check or watchdog) kills it, and
the same test must pass on an unchanged copy first. A row whose test is ``eqy`` is run as an equivalence
proof of the named module with the other modules as black boxes.

The table holds three rows for each of the ten units: ``scp_issue``, ``scp_shadow``, ``scp_seq``,
``scp_vrf``, ``scp_alu``, ``scp_mac``, ``scp_rq``, ``scp_perm``, ``scp_lsu`` and ``scp_mask`` (its
element-policy file). The rows are deliberate test bugs, never part of the design. Of the 30, 15 are in
control logic and 15 in datapath. Two ALU rows (m013 and m015) left the table because the rewritten ALU
no longer holds their lines, and two new rows (m028, m029) were drawn in their place. The equivalence
proof of m002 held only while the custom units were not built, so it is now run against
``custom_legality``, which sends the unassigned custom-2 operand forms.

.. list-table:: Mutant results (``make mutants``)
   :header-rows: 1

   * - Result
     - Rows
   * - Killed by a test
     - 25
   * - Proved equivalent with eqy
     - 3 (m017: the changed input is never read; m020: the changed output only feeds an assertion; m031:
       a minimum that takes the first operand on a tie returns the same value)
   * - Waived
     - 2 (m001 and m012, each with its reason in the table)
   * - Survived
     - 0

Deliberate test bugs
--------------------

Two rules of register release are each removed by a one-line change to check that a test catches the
loss. The changes are deliberate test bugs, applied only to a copy of the tree like the mutants, and
never part of the design. The matching Murphi counterexamples are described in the design review. Each
test was run with ``python3 -m pytest -q dv/tb/test_top.py -k CASE`` in the copy and passes on the
unchanged tree.

.. list-table::
   :header-rows: 1
   :widths: 16 34 20 30

   * - Rule removed
     - Change in ``rtl/scp_seq.sv``
     - Test
     - Result on the copy
   * - Writer condition
     - ``o_reg_written[p] = &eg_ready_r[p*EG_PER_REG+:EG_PER_REG];`` becomes
       ``o_reg_written[p] = 1'b1;``
     - ``release_writer_late``
     - Fails. The add writes the divide's register p16 first, and the divide's last write at cycle
       302 stops the simulation on ``a_write_once`` of ``scp_vrf``.
   * - Pointer moved back on a kill
     - ``if (tag_older(cmt_tag_r + 1'b1, rd_tag_nxt)) rd_tag_nxt = cmt_tag_r + 1'b1;`` becomes
       ``if (1'b0) rd_tag_nxt = cmt_tag_r + 1'b1;``
     - ``release_resume_prestart``
     - Passes, with the same tags as on the unchanged tree. The case is not caught (see the known
       issues).

In ``release_writer_late`` the other 15 shadow slots are held by the destinations of an m8 divide and
three moves behind it, whose superseded registers stay unreleased while the divide holds the reads-done
pointer. On the unchanged tree the add is accepted at cycle 196, while the divide writes p16 from cycle
200 to 302, and is given p16 with its first write at cycle 310.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the harnesses in ``dv/formal``, one ``.sby`` file and one harness per
proof. Both harnesses contain ``scp_window_env``, which connects ``scp_shadow`` and ``scp_seq`` as
``scp_vpu`` does and stands in for decode and the units. The environment turns free choices into legal
stimulus: instructions for the ALU, the LSU or no unit, with aligned destination groups of 1, 2, 4 or 8
registers and traps from decode or from a unit's status report, dispatch backpressure, commit
backpressure, and the reports and register-file writes that a unit could legally make. A unit reports
only entries dispatched to it, each report once, and reports done only after every EG of the entry's
group is written. Each EG of an entry's group is written once, on the bank of that register and EG. A
killed entry may still report until the units see the kill, one cycle after the trap response, and
may still write only in the trap-response cycle. The environment keeps its own record of the window
(tags, groups, reports and pointers), and the properties compare the design with that record.

The units are proved at full size (48 physical registers, 16 window entries, 6-bit tags), because their
sizes are package constants and neither module has a parameter. Both proofs are bounded model checks
from reset with the ``smtbmc`` engine and Yices, ``scp_seq_order`` 7 cycles deep and
``scp_shadow_owner`` 6 cycles deep. The rename stage can take a writing instruction from the second
cycle after reset. In 7 cycles the window reaches its first retirement and kill (cycle 4) and its first
release at the reads-done pointer (cycle 6). In 6 cycles the shadow state reaches a rollback that
returns registers (cycle 5) but no release, so the ownership properties are proved only over rename,
commit and rollback. A run of ``scp_shadow_owner`` at 7 cycles was stopped after seven minutes in its
last step, on a loaded machine. Each ``.sby`` file has a ``cover`` task that checks these events are
reached at its depth, and ``make formal`` fails if one is not.

The depths do not reach a full window (17 cycles), a register that waits in the pending bitmap for its
writer, or a drained register given out again. These cases, and release in ``scp_shadow``, are checked
only by the random simulation of the same properties described below. No unbounded proof is run,
since k-induction on the window would need auxiliary invariants over the window payload that have not
been written.

Yosys reads only immediate assertions and single-expression clocked assertions, so every property is
written twice in its harness: an immediate assertion (``f_`` labels) for the solver and a concurrent
assertion (``a_`` labels, in the ``ifndef SYNTHESIS`` section) for Verilator.

.. list-table:: Properties of ``scp_shadow_owner``
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Checked
   * - ``owner_disjoint``, ``owner_cover``
     - Every physical register is in exactly one of the free pool, the committed set, the superseded
       registers awaiting release, the speculative set and the pending-release bitmap.
   * - ``arch_is_cmt_map``, ``cmt_map_distinct``, ``spec_map_owned``
     - The committed set is exactly the registers of the committed map, which holds 32 distinct
       registers. The speculative map names only committed or speculative registers.
   * - ``idle_exact``
     - With the window empty, every register is free, committed or pending, once each.
   * - ``alloc_free``, ``alloc_count``, ``alloc_leaves_pool``
     - A renamed group takes exactly ``nreg_vd`` distinct registers, all from the pool, and they leave
       the pool.
   * - ``release_once``, ``release_held``
     - A released register is a superseded one and is neither free nor pending already.
   * - ``killed_not_free``, ``rollback_exact``
     - A trap returns to the pool exactly the registers of the younger entries in the environment's
       record of the window, none of which was free, together with the registers that drain in the
       same cycle.
   * - ``drain_next``
     - A pending register whose four EGs are written is free in the next cycle.

.. list-table:: Properties of ``scp_seq_order``
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Checked
   * - ``window_count``, ``rename_tag``
     - Rename is ready exactly when the window holds fewer than 16 entries, and each entry gets the
       next tag.
   * - ``commit_pointer``, ``commit_in_order``
     - The commit candidate is the oldest uncommitted entry, by tag.
   * - ``retire_in_order``
     - Only the head retires, once it has committed and reported its last read and its completion.
   * - ``reads_done_inside``, ``reads_done_reported``
     - The reads-done pointer stays inside the window and never passes an entry that has not
       reported its last read.
   * - ``release_at_pointer``
     - Registers are released only for the committed entry the reads-done pointer is passing.
   * - ``dispatch_in_order``
     - Each unit is offered its oldest undispatched entry.
   * - ``write_once``, ``alloc_unwritten``
     - The scoreboard marks no EG as written ahead of its write, and clears every EG of a newly
       allocated register.
   * - ``kill_tag``, ``kill_follows``
     - The kill reaches the units exactly one cycle after the trap response, with its tag.
   * - ``retire_bound``
     - A head entry that has committed and reported everything retires within one cycle.

``dv/formal/sim_harness.py``, run by ``make formal`` after the proofs, builds each harness with
Verilator (``scp_formal_sim`` draws the choices at random, traps kept rare) and runs 200,000 cycles for
each of three named seeds from random initial state. The concurrent copies and the RTL's own assertion
sections are checked in every cycle. A run fails unless renames, commits, kills, retirements and
releases all occurred.

.. list-table:: Proof results (``make formal``)
   :header-rows: 1
   :widths: 22 30 30 18

   * - Proof
     - Mode and depth
     - Result
     - Run time
   * - ``scp_shadow_owner``
     - bmc, 6 cycles, and cover
     - pass, rollback reached at cycle 5
     - 84 s and 60 s
   * - ``scp_seq_order``
     - bmc, 7 cycles, and cover
     - pass, retirement and kill reached at cycle 4, release at cycle 6
     - 122 s and 60 s
   * - ``sim_harness.py``
     - 2 harnesses, 3 seeds, 200,000 cycles each
     - pass, 6 runs
     - 123 s with the two builds

The whole target took 7 min 34 s on a machine shared with other builds, the proofs running one at
a time.

Coverage
--------

The top-level simulator is built with Verilator line and user coverage (``--coverage-line``,
``--coverage-user`` in ``dv/tb/test_top.py``), so one run of ``make test`` leaves a coverage file for
every top-level case. ``dv/tb/test_top_cover.py`` merges them with ``verilator_coverage`` into
``build/tb/coverage/merged.dat`` and records which cases were merged. ``make coverage`` runs
``dv/coverage_report.py`` on the merged file and needs no simulation of its own. It counts the line and
branch points of ``rtl/`` per unit, one point per source location, hit when any instance hit it. A
unit's row includes its submodules and package (``scp_alu`` counts every ``scp_alu*.sv`` file).

The target is 90% of the line points and 90% of the branch points of the whole design, and every
cover point of the test plan hit. The report fails below either figure, on a missed cover point, on a
missing or unreadable coverage file, on a line it cannot parse, on data older than the RTL, on a
top-level case missing from the merge, and on an exclusion that matches no line. It prints the table
below and writes every point not hit to ``build/tb/coverage/summary.txt``.

Exclusions are listed in ``dv/coverage_exclusions`` as a file pattern, the first and last line of the
range, and the reason.

.. list-table:: Coverage exclusions
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - The ``ifndef SYNTHESIS`` section of each RTL file
     - It holds the assertions and their bookkeeping, which are not part of the synthesized design.
   * - ``rtl/ram/sim/*.v``
     - Simulation models of the register-file macros, which belong to the PDK.

Line coverage slows the top-level simulation. On ``alu_cover_e8``, ``memory_latency_40`` and
``random_stream_traps`` the three cases took 34.1 s without line coverage and 53.6 s with it, about
1.6 times as long, on a shared machine (``python3 -m pytest dv/tb/test_top.py -k``, each case's time
in its results file).

.. list-table:: Coverage per unit (``make test``, then ``make coverage``)
   :header-rows: 1

   * - Unit
     - Line points hit
     - Lines
     - Branch points hit
     - Branches
   * - ``scp_alu``
     - 330 of 342
     - 96.5%
     - 198 of 200
     - 99.0%
   * - ``scp_issue``
     - 258 of 270
     - 95.6%
     - 145 of 148
     - 98.0%
   * - ``scp_lsu``
     - 165 of 166
     - 99.4%
     - 429 of 436
     - 98.4%
   * - ``scp_mac``
     - 151 of 155
     - 97.4%
     - 120 of 122
     - 98.4%
   * - ``scp_mask``
     - 88 of 88
     - 100.0%
     - 54 of 54
     - 100.0%
   * - ``scp_perm``
     - 168 of 192
     - 87.5%
     - 142 of 144
     - 98.6%
   * - ``scp_pkg`` functions
     - 2 of 6
     - 33.3%
     - none
     - 
   * - ``scp_rq``
     - 78 of 78
     - 100.0%
     - 88 of 90
     - 97.8%
   * - ``scp_seq``
     - 26 of 26
     - 100.0%
     - 46 of 46
     - 100.0%
   * - ``scp_shadow``
     - 20 of 20
     - 100.0%
     - 48 of 48
     - 100.0%
   * - ``scp_vrf``
     - 22 of 22
     - 100.0%
     - 14 of 14
     - 100.0%
   * - Whole design
     - 1,308 of 1,365
     - 95.8%
     - 1,284 of 1,302
     - 98.6%

The exclusions remove 52 line and 66 branch points. All 24 cover points are hit in the 103 top-level
cases, so ``make coverage`` passes. ``dv/coverage_known`` lists misses accepted as known issues, each
with its reason; it is empty, and a listed miss that is met again fails the report.

Known issues
------------

This is the one list of failing tests, missed targets, weaknesses found and limitations accepted.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Chaining misses 3 cycles where three LMUL 8 groups are in flight: 7 cycles behind a load at
       the window head and 64 with an instruction between (``alu_chain_timing_three_groups``), 7 to
       67 cycles in ``chain_random``.
     - The head load or the instruction between, the producer and the consumer need 24 registers
       against 16 shadow slots. The consumer is renamed only after a release, which comes after the
       producer's first write. With an instruction between it comes after the producer has finished,
       and the consumer then waits for the older instruction in the ALU.
   * - A load producer at LMUL 8 with an ALU instruction between chains in 4 cycles
       (``chain_random``, seed 0xc4a10001, pair ``chain_15``).
     - The consumer reaches the ALU two cycles before the load's first write, so its other source
       arrives from the register file one cycle after the capture. Its first write then loses its bank
       to the load's fourth EG.
   * - The unit-stride load stream misses one beat per cycle at 40-cycle latency
       (``load_stream_rate_target``: 0.880 beats per cycle at LMUL 4, while LMUL 8 meets it).
     - The reorder buffer frees its slots in program order, and the memory model returns bursts of
       different IDs out of order, so a late burst holds every slot behind it and the eight-entry load
       table fills. A 16-entry table would exceed the 4,096-bit limit on inferred memories.
   * - Strided, indexed and segment accesses move at most 16 elements in flight, one read ID each,
       which is about 0.4 elements per cycle at 40-cycle latency, not one.
     - Each element is a single narrow transfer with its own ID.
   * - Indexed accesses are always checked element by element, and strided accesses that fail the
       one-step range check respond only once they reach the head of the load-store table.
     - The per-EG minimum and maximum check of indexed addresses is not built.
   * - An element address that wraps past 2^32 is not a fault of its own: the address wraps modulo
       2^32 and is checked against the regions like any other (``lsu_fault_forms``, ``strided_wrap``).
     - The specification and the reference model define the wrap this way.
   * - ``vcompress.vm`` takes the source EGs plus the destination EGs the packed elements did not fill,
       plus about four cycles, near two cycles per EG for a sparse selection, against one EG per cycle.
     - The tail EGs are only known after the sweep over the source.
   * - ``vrgatherei16.vv`` at SEW 8 takes one more cycle per output EG than the other gathers.
     - It reads two index EGs.
   * - ``scp_perm`` and ``scp_mask`` read every operand from the register file and never capture from
       the write bus, and each holds one instruction at a time with a one-cycle gap.
     - A chained permutation or mask consumer waits one cycle longer than an ALU consumer.
   * - A long reader holds the reads-done pointer (``release_long_divide``: the third of three LMUL 4
       adds behind an LMUL 8 divide waits 1,179 cycles for a register).
     - The pointer is in order, so registers superseded by younger instructions wait for the divide's
       last read. It never deadlocks. This is accepted because divides and gathers are not on the
       inference path, and the test checks the results and a bound of 4,000 cycles only.
   * - An ALU source operand that is written while the capture path of its port serves the other
       entry of the slot is read from its bank and arrives two cycles after the write.
     - Each port of a slot has one capture path. This needs two EGs of one source group written in
       one cycle or out of order, which only happens when different instructions wrote the group.
   * - The ALU reads the old destination operand and never captures it. An instruction whose old
       destination EG is still being written (under ``tu`` or ``mu``, or with vstart above zero) issues
       that step two cycles after the write instead of in its cycle.
     - The old value carries only tail, prestart, inactive and masked-off elements, and its capture
       path cost about a third of each slot.
   * - No top-level test catches a reads-done pointer left ahead after a kill (see Deliberate test
       bugs).
     - ``release_resume_prestart`` and two stronger variants pass on the copy with the move back
       removed. The old destination was given out only after its last read in every run, so the
       pointer had not passed the reused tag at the kill. A testbench view of the pointer is needed.
   * - Timing at 400 MHz is closed unit by unit but not for the whole block, and ``make pnr`` has not
       been run. ``scp_lsu`` alone misses by 15.5 ps (``make synth UNIT=scp_lsu``, then
       ``make sta UNIT=scp_lsu``), after four attempts, and ``scp_mask`` meets it by 0.25 ps.
     - The ``scp_lsu`` paths are the strided range multiply, whose operands come through the table
       read, and the empty flag of the stepped check. Registering the multiply operands when the
       checker leaves idle is the next fix. The whole block was last timed with the old ALU
       (-1,665 ps).
   * - ``scp_alu`` (181,131 cells), ``scp_mac`` (148,165), ``scp_rq`` (129,784), ``scp_perm`` (about
       112,900), ``scp_seq`` (86,091) and ``scp_mask`` (45,020) are each above 40,000 cells.
     - Layout must go unit by unit at reduced size. Each ALU slot still holds two entries of three
       256-bit operands, about 26,000 cells per slot. ``scp_mask_elem`` works out classes for 256
       elements where ``scp_rq`` needs 32.
   * - ``scp.vrq`` at LMUL 8 with vd equal to vs2 is illegal.
     - The rule that vd may overlap only the lowest register of the vs2 group is applied literally,
       although the narrowing rule of the vector specification would allow this overlap.
   * - The formal proofs are bounded at 7 cycles from reset for ``scp_seq`` and 6 for ``scp_shadow``
       (``make formal``), so no release is proved in ``scp_shadow``.
     - Deeper runs take too long for CI. Release, a full window, a register drained from the pending
       bitmap and a drained register given out again are checked only by the random simulation of the
       same properties.
   * - A planted off-by-one in the model's ``vslidedown`` was caught by ``perm_cover_e16`` but not by
       ``perm_cover_e8`` or ``random_stream_perm``.
     - The slide amounts of those streams do not reach the faulty case at every SEW.
   * - ``make model`` can run past its five-minute limit on a loaded machine (``scp_commit_pipe``:
       169 s idle, 315 s at a load average of 17).
     - The pipeline model with the pending bitmap, the writer condition and tag reuse has 2.6 million
       states.
   * - QEMU stands in for Spike and departs from the specification in four places.
     - Masked instructions that also read v0 as data are legal in RVV 1.0 but rejected by QEMU,
       ``vmv.s.x`` with 0 < vstart < vl writes element 0 in QEMU, ``vmv.s.x`` under ta does not write
       the tail as ones in QEMU 10, and a source register used at two element widths is rejected by
       QEMU. The programs compared with QEMU avoid these cases.
