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
   * - ``synth``, ``sta``
     - The OpenROAD flow for ASAP7 from ``syn/config.mk`` and ``syn/constraint.sdc``, synthesized unit by
       unit, and OpenSTA on the synthesized netlist at the slow corner.
     - outside CI
   * - ``pnr``
     - The same flow to a routed layout for each run in ``PNR_RUNS``, one at a time, then
       ``scripts/pnr_report.py``, which fails on a missing report or section, an unrouted net, a router
       DRC violation or negative setup or hold slack at either corner. It also fails while any unit in
       ``PNR_PENDING`` has no layout run.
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
       of 40-cycle latency at the window head, three-deep chains, load producers at memory latency 0 and
       40). Every pair starts after a ``vxsat`` read, so its consumer waits for no source but its
       producer, and the tests fail a pair whose consumer reads another source written after the
       producer's first EG. A pair behind a head load also fails when that load has written its last EG
       before the producer's first write.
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
       ``lsu_fault_forms`` (faults at the first and last element of strided, indexed and segment loads and
       stores, inside a segment, misaligned base, stride and index, fault-only-first segment loads, each
       resumed from vstart), ``lsu_address_range_load``, ``lsu_address_range_store`` (elements below 0 or
       past 2^32 from unit-stride, whole-register and mask ends, positive, far and most negative strides,
       large and zero-extended indices and segment fields, at the first, a middle and the last element,
       masked off where they must not fault, and misalignment found first on the address modulo 2^32, with
       no AR or AW burst at the wrapped address of a faulting element. Element 0 of a unit-stride or
       single-field strided access is always in range, so the first-element cases are indexed and segment
       accesses), ``lsu_legality`` (register-overlap, EMUL, field-count and alignment rules),
       ``lsu_bus_error_strided``, ``lsu_reset_strided`` (reset with indexed traffic outstanding, then a
       strided load in the second cycle after reset, behind the ``vsetivli`` that the reset vtype needs),
       ``lsu_reset_indexed``, ``lsu_reset_segment`` (the same with strided or segment traffic and an
       indexed or segment load right after reset), ``lsu_reads_outstanding``,
       ``random_stream_memory_forms``, ``random_stream_memory_forms_full`` (adds strided and indexed
       segments, fault-only-first loads, index widths other than SEW and unordered indexed stores)
     - pass
   * - Strided and indexed element rate
     - ``lsu_element_rate`` (three loads of 256 elements at LMUL 8, at memory latency 0 and 40)
     - fail, known issue
   * - Unit-stride load stream against one beat per cycle
     - ``load_stream_rate_target`` (LMUL 4 and 8 at 40-cycle latency)
     - pass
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
       cycle while a killed write is in flight), ``release_kill_pointer`` (a kill after the reads-done
       pointer has run past the trapping instruction, then a reader on a reused tag that waits for a
       load at 100-cycle latency while its source is overwritten and given out again),
       ``release_bus_error_pending`` (an m8 load superseded at once, whose registers wait for its
       data while one beat returns SLVERR, and are then given to a younger writer)
     - pass
   * - CSR ordering and responses
     - ``csr_order``, ``vxsat_order``, ``reduction_and_vl_zero``
     - pass
   * - Response bound behind a full window
     - ``response_bound_window_full``
     - pass
   * - Reset
     - ``reset_mid_traffic``, ``reset_then_load`` (a load in the first cycle after reset),
       ``reset_release_pending`` (reset four cycles after the writer that supersedes an m8 load has
       answered and written its group, while the load's registers wait for its data at 100-cycle
       latency, then a faulting load in the first cycle after reset and a program that gives every
       register out again)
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
       unfused sequence run on QEMU, legality, traps, regions, the address range and CSRs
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
       narrowing consumer (``alu_chain_timing``). 2 to 3 cycles for load producers, 2 cycles at memory
       latency 40. Missed where three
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
     - 1.000 beats per cycle at LMUL 4 and at LMUL 8 (``load_stream_rate_target``), 0.831 at both
       with another memory seed (``load_stream_rate``)
     - ``load_stream_rate_target``, ``load_stream_rate``
   * - Strided and indexed loads at memory latency 0 (16 reads outstanding)
     - 1 element per cycle
     - 0.965 (strided) and 0.960 (indexed) elements per cycle over three loads, 1.0 within each load, and
       0.352 and 0.351 at latency 40
     - ``lsu_element_rate``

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

The whole block was synthesized with ``make synth`` (1,064,478 cells, each unit mapped on its own) on
the tree before the mask policy stage and the register-file changes below, and timed with
``make sta``, which reports setup at the slow corner and hold at the fast corner.

.. list-table:: Whole block, worst path ending in each unit
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack
     - Worst path
   * - ``scp_alu``
     - 246,062
     - -716.9 ps
     - ``scp_lsu`` write request, write arbitration, write bus, operand capture and slot select
   * - ``scp_mask``
     - 44,778
     - -88.4 ps
     - fetch-queue head through the policy to the report register
   * - ``scp_mac``
     - 146,772
     - -28.9 ps
     - ``scp_lsu`` write request through the write bus to the read requests
   * - ``scp_rq``
     - 131,510
     - -19.4 ps
     - as for ``scp_mac``
   * - ``scp_issue``
     - 10,276
     - 57.8 ps
     - issue-queue head to ``vstart_r``
   * - ``scp_lsu``
     - 169,795
     - 98.7 ps
     - element fetch to the element address
   * - ``scp_seq``
     - 60,896
     - 462.4 ps
     - ``scp_lsu`` write request to the ready bits
   * - ``scp_perm``
     - 112,033
     - 542.8 ps
     - fetch-queue head to the datapath register
   * - ``scp_vrf``
     - 120,467
     - 799.2 ps
     - ``scp_lsu`` write request to the bank read address
   * - ``scp_shadow``
     - 21,872
     - 808.6 ps
     - free-register pick to ``o_ren_uop``

The worst hold slack at the fast corner is 0.0 ps, from ``i_axi_rid`` straight into the write address
of the reorder-buffer macro. Every write request reaches the ALU operand capture through the write
arbitration and the write bus in one cycle, so the worst paths start in each unit's write buffer:
-289.7 ps from ``scp_alu``, -271.6 ps from ``scp_rq``, -299.6 ps from ``scp_perm``, -315.1 ps from
``scp_mask``, -321.6 ps from ``seq_kill``, -508.6 ps from ``scp_mac``, whose request is selected by
the buffer head pointer, and -716.9 ps from ``scp_lsu``, whose request is selected between the drain
and the element engine.

Two units were then changed and timed alone with ``make synth UNIT=...`` and ``make sta UNIT=...``.
``scp_mask`` registers the element policy, the logical result and the merge value ahead of the prefix,
count and merge logic. Its worst slack alone is now 477.2 ps (47,188 cells), against -88.4 ps inside
the whole block before. ``scp_vrf`` chooses the
write-bus winner without the kill, compares tags without a subtract chain (``tag_older``) and writes
the banks from a register with a read bypass, so the write bus no longer drives the macro pins. Alone,
its worst slack went from -36.4 ps to 127.7 ps (121,862 cells), the write request to write bus delay
from 1,036 ps to 829 ps and the kill to write bus delay from 1,002 ps to 546 ps.

``scp_alu`` was then given one capture path per operand port and reads its old destination operand,
which brought it to 181,131 cells and 28.1 ps alone. ``scp_lsu``, with its 16-entry load-store table,
the 256-row reorder buffer and the element checks, has 213,633 cells and misses by 9.9 ps alone, on the
check pointer ``chk_r``. The whole block has not been synthesized again since.

Layout
------

Layout runs the same flow, configuration and constraints to a routed design, unit by unit. The clock
is 2,500 ps. Every input except ``i_clk`` has an input delay of 750 ps maximum and 50 ps minimum, and
every output an output delay of 750 ps maximum and -20 ps minimum, the hold time of the receiving flop.
Setup and hold are checked at the slow (WC) and the fast (BC) corner after detailed routing, with
parasitics from OpenRCX. The flow's own reports take the worst slack over both corners together, so
``syn/corner_report.tcl`` runs after the final report and writes the slack of each corner and the count
of routed signal nets to ``6_corners.rpt``. ``scripts/pnr_report.py`` reads that file, the
floorplan metrics (cells as synthesized, before tap and filler cells) and the router log (violations
after the last iteration).

Units above 40,000 cells are laid out by sub-module, as the README lists per unit. The sub-module
runs, the parameters of their instances and the runs of the unit tops with the sub-modules as macros
are not yet set up in ``syn/config.mk``.

.. list-table:: Layout runs (``make pnr``)
   :header-rows: 1

   * - Run
     - Cells
     - Nets routed
     - DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``scp_issue``
     - 10,375
     - 11,534 of 11,534
     - 0
     - 87.5 ps
     - 25.0 ps
     - 890.3 ps
     - 21.7 ps

The worst setup path of ``scp_issue`` runs from the issue-queue head pointer ``iq_head_r`` to the
region registers of ``scp_issue_csr``, and the worst hold path from ``i_issue_insn`` into the issue
queue. Its detailed route took 63 minutes and 4.5 GB on a loaded machine. A run of ``scp_shadow``
(21,961 cells) was stopped in detailed routing with 12,722 violations after the first iteration, so it
has no layout yet. After global routing its worst setup slack was 117.7 ps and its worst hold slack
5.2 ps over both corners. No other unit has been laid out.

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
the same test must pass on an unchanged copy. A test stopped by the wall-clock limit (900 s,
``MUTANT_TIMEOUT``) counts as a time-out, not as a kill. A row whose test is ``eqy`` is run as an
equivalence proof of the named module with the other modules as black boxes.

A row is placed by its old text, because later edits move the drawn lines. The recorded line is used
while it still holds the text, then the only line of the file that does, then the nearest of several
copies. A row whose text is gone, or whose nearest copies are equally far from the recorded line, is
not run and fails the run. ``scripts/mutants.sh check`` lists the rows that have moved, that have
several copies and those that cannot be placed, so that a gone row can leave the table and be replaced
by a new draw after a merge.

The unchanged top level is built first, and every simulator is compiled through ccache
(``OBJCACHE=ccache``), so that a mutant recompiles only the Verilator output files that its line
changes. An operator swap leaves nearly every output file unchanged, but a row that changes which
signals Verilator schedules, such as m014, rewrites most of them and gains little. In CI the builds of
``make test`` fill the cache. The rows run ``JOBS`` at a time
(``MUTANT_JOBS``) with two compile jobs each (``MUTANT_BUILD_JOBS``), and the lint that decides
whether a mutant builds runs beside its test. An equivalence proof has thousands of partitions, one
for each matched bit, so it runs them on ``JOBS`` jobs (``MUTANT_PROOF_JOBS``) and starts first.

.. list-table:: Mutant run times (``scripts/mutants.sh run`` on a shared 8-core machine)
   :header-rows: 1
   :widths: 30 35 35

   * - Run
     - Rows
     - Time
   * - Before the cache, one row alone, lint before the test
     - m014 (``alu_smoke``), m028 (``alu_cover_e16``)
     - 540 s at a load average of 17, and a time-out of the test at 900 s at a load average of 24
   * - With the cache, every test row, two at a time (``MUTANT_JOBS=2``, ``SCP_JOBS=2``)
     - 25 rows
     - 43 minutes at load averages of 8 to 28. Directed tests took 23 to 425 s a row and the two
       rows on ``random_stream_mac`` about 600 s.
   * - The same run, the three proofs after the test rows
     - m017, m020, m031
     - 200 s, 547 s and 1,306 s (8,501 partitions), 67 minutes for the whole run

Rows m007, m008, m014 and m028 had been run once before on the same cache, so their times in that run
(38 to 142 s) are shorter than on a new cache. CI has not been timed with these changes.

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
     - ``release_kill_pointer``
     - Fails. The kill at cycle 367 stops the simulation on ``a_rd_inside`` of ``scp_seq``. On a
       second copy built without assertions (``--no-assert``) the reader's v16 differs from the model
       in 955 bytes from EG 2 on. Each of the other two runs, run alone, fails both ways as well.
       ``release_resume_prestart`` passes on the copy.

In ``release_writer_late`` the other 15 shadow slots are held by the destinations of an m8 divide and
three moves behind it, whose superseded registers stay unreleased while the divide holds the reads-done
pointer. On the unchanged tree the add is accepted at cycle 196, while the divide writes p16 from cycle
200 to 302, and is given p16 with its first write at cycle 310.

In ``release_kill_pointer`` an e32 m8 ``scp.vqdot.vv`` with ``scptrap.DOTOVF`` set overflows at its
last body element, which is found after its last read, so the pointer can pass the five ``vsetvli``
entries behind it before the kill. The handler clears vstart and sends ``vadd.vv v16, v16, v24``, whose
v16 comes from a load at 100-cycle latency, then ``vmv.v.i v24, 5``, ``vle32.v v8`` and ``vid.v v0`` on
the reused tags. On the unchanged tree the reader writes from cycle 432, and ``vid.v`` is given the old
v24 registers (p32 to p39) and writes them from cycle 479. The test checks that a fresh group accepted
before the reader's first write was given an old v24 register, so that the case is known to be reached.
The program is run again with a memory latency of 40 cycles, where the reader writes from cycle 1188 and
``vid.v`` is again given p32 to p39. A second program repeats the case at m2 with vstart left at 63 by the handler, so that the reader reads
only the last EG of v6, and with CSR reads and short adds behind the trap. Nine fresh groups empty the
pool there, and the test checks that one of them is given an old v6 register. Both programs come from
a seeded random search of such programs on the second copy, which varied LMUL, vl, the entries behind
the trap and the fresh groups at a memory latency of 100 cycles. The search is not part of the suite.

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
cycle after reset. In 7 cycles the window reaches its first retirement and kill (cycle 4), its first
release at the reads-done pointer (cycle 6) and a pointer pass over a quiet load that has not yet
reported ``rdone`` (cycle 6). The environment marks a load quiet by making it unmasked with an
agnostic tail. In 6 cycles the shadow state reaches a rollback that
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
       reported its last read, unless it is a quiet load whose clear status has arrived.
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
sections are checked in every cycle. A run fails unless renames, commits, kills, retirements,
releases and pointer passes over quiet loads ahead of their ``rdone`` all occurred.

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
     - 70 s and 48 s
   * - ``scp_seq_order``
     - bmc, 7 cycles, and cover
     - pass, retirement and kill reached at cycle 4, release and the pass over a quiet load at
       cycle 6
     - 102 s and 58 s
   * - ``sim_harness.py``
     - 2 harnesses, 3 seeds, 200,000 cycles each
     - pass, 6 runs
     - 314 s with the two builds

Run times are solver process times. The whole target took about 15 minutes on a machine shared with
other builds, the proofs running one at a time, and the ``scp_seq_order`` bmc task took 571 s of wall
time against the 600 s limit.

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
     - 347 of 359
     - 96.7%
     - 211 of 212
     - 99.5%
   * - ``scp_issue``
     - 259 of 270
     - 95.9%
     - 145 of 148
     - 98.0%
   * - ``scp_lsu``
     - 198 of 199
     - 99.5%
     - 483 of 490
     - 98.6%
   * - ``scp_mac``
     - 151 of 155
     - 97.4%
     - 120 of 122
     - 98.4%
   * - ``scp_mask``
     - 93 of 93
     - 100.0%
     - 58 of 58
     - 100.0%
   * - ``scp_perm``
     - 168 of 192
     - 87.5%
     - 142 of 144
     - 98.6%
   * - ``scp_pkg`` functions
     - 3 of 7
     - 42.9%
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
     - 27 of 27
     - 100.0%
     - 24 of 24
     - 100.0%
   * - Whole design
     - 1,371 of 1,427
     - 96.1%
     - 1,367 of 1,384
     - 98.8%

The exclusions remove 48 line and 58 branch points. All 24 cover points are hit in the 112 top-level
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
       against 16 shadow slots, so the consumer is renamed only after a release. Counted from the head
       load's rename in cycle L, the producer is renamed in L + 1 and writes its first EG in L + 7. The
       consumer's operand queue waits on the write bus from the third cycle after its rename, so it must
       be renamed by L + 4 to capture that EG. The first registers the release rule can free are the
       eight the load supersedes, at its commit in L + 4, and they are allocated in L + 6 (L + 5 if the
       free-register preselection took released registers in the same cycle). With an instruction
       between, the producer and that instruction hold all 16 slots, and nothing they supersede can
       come back before the producer's last read, about 32 cycles after its first. Behind a head load
       the consumer reads the producer's first EGs from the register file and is marked chained from
       then on, which gives 7 cycles.
   * - A load producer at LMUL 8 with an ALU instruction between chains in 4 cycles
       (``chain_random``, seed 0xc4a10001, pair ``chain_15``).
     - The consumer reaches the ALU two cycles before the load's first write, so its other source
       arrives from the register file one cycle after the capture. Its first write then loses its bank
       to the load's fourth EG.
   * - The unit-stride load stream misses one beat per cycle when the memory holds back a burst of an
       early load: 0.831 beats per cycle at LMUL 4 and at LMUL 8 in ``load_stream_rate``, while
       ``load_stream_rate_target`` meets it with another memory seed.
     - The shadow pool runs empty. In the LMUL 8 gap the next load waits for rename while 6 of the 16
       table entries and 24 of the 32 reorder slots are in use. In these streams an LMUL 4 load finds
       free registers only once the load 12 places ahead of it has finished writing (6 places at
       LMUL 8), so a late burst of that load holds back the loads that would keep the read channel
       busy. A stream longer than the 32 reorder slots can also stall in the LSU itself,
       because a burst may be held back for any time.
   * - Three back-to-back strided or indexed loads of 256 elements miss one element per cycle at
       latency 0 (``lsu_element_rate``: 0.965 strided, 0.960 indexed). Each load moves one element per
       cycle, with 15 (strided) or 17 (indexed) idle cycles between loads.
     - The element engine runs one access at a time. The next one starts from the table head after
       the last EG of the one before is written and that entry has retired.
   * - Strided and indexed loads reach 0.352 and 0.351 elements per cycle at 40-cycle latency
       (``lsu_element_rate``).
     - Each element is a single narrow transfer with its own read ID, and 16 IDs cover about 43 cycles
       of round trip.
   * - Strided accesses that fail the bounding-range check and indexed accesses that fail the range
       check of an index EG respond only once they reach the head of the load-store table.
     - The element check runs in the element engine, which takes one access at a time from the head.
   * - The range check of a masked indexed access includes its inactive body elements, so an inactive
       index outside every region sends the access to the element check.
     - The check reads no v0 EG, to keep one register read per index EG.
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
   * - The whole block misses 400 MHz by 716.9 ps at the slow corner (``make synth``, then
       ``make sta``), measured before the ALU, mask, register-file and LSU changes of this version and
       not run again since. ``scp_lsu`` alone misses by 9.9 ps
       (``make synth UNIT=scp_lsu``, then ``make sta UNIT=scp_lsu``).
     - A write request, the write arbitration, the write bus and the ALU operand capture and slot
       select share one cycle. The ``scp_lsu`` and ``scp_mac`` write requests are selected after their
       registers. In ``scp_lsu`` alone the check pointer ``chk_r`` reads its entry of the 16-entry
       load-store table, runs through ``scp_lsu_check`` and advances itself in one cycle. Registering
       the checked entry is the next fix.
   * - The hold slack of ``i_axi_rid`` into the reorder-buffer macro is 0.0 ps at the fast corner
       before clock-tree synthesis.
     - The ID goes from the port to the macro write address without a register.
   * - ``scp_lsu`` (213,633 cells), ``scp_alu`` (181,131), ``scp_mac`` (148,165), ``scp_rq`` (129,784),
       ``scp_vrf`` (121,862), ``scp_perm`` (about 112,900), ``scp_seq`` (86,091) and ``scp_mask``
       (46,793) are each above 40,000 cells and have no layout yet, so ``make pnr`` fails.
     - They must be laid out by sub-module, since no unit has a size parameter at its top. Each ALU
       slot still holds two entries of three 256-bit operands, about 26,000 cells per slot.
       ``scp_mask_elem`` works out classes for 256 elements where ``scp_rq`` needs 32. ``scp_seq`` and
       ``scp_vrf`` have no sub-module to lay out alone and need a split in the RTL.
   * - ``scp.vrq`` at LMUL 8 with vd equal to vs2 is illegal.
     - The rule that vd may overlap only the lowest register of the vs2 group is applied literally,
       although the narrowing rule of the vector specification would allow this overlap.
   * - The formal proofs are bounded at 7 cycles from reset for ``scp_seq`` and 6 for ``scp_shadow``
       (``make formal``), so no release is proved in ``scp_shadow``.
     - Deeper runs take too long for CI. Release, a full window, a register drained from the pending
       bitmap and a drained register given out again are checked only by the random simulation of the
       same properties.
   * - ``reset_release_pending`` and ``release_bus_error_pending`` infer from the write bus that the
       load's registers wait in the pending bitmap, and no planted fault of reset or of the bitmap has
       been run against them.
     - No probe shows the bitmap. The reset or the error comes after the superseding writer has answered
       and before the load's first write, which releases the registers only if the load has reported
       ``rdone`` by then, as an unmasked unit-stride load may at dispatch.
   * - A planted off-by-one in the model's ``vslidedown`` was caught by ``perm_cover_e16`` but not by
       ``perm_cover_e8`` or ``random_stream_perm``.
     - The slide amounts of those streams do not reach the faulty case at every SEW.
   * - The pipeline model ``scp_commit_pipe`` of ``make model`` has no stores, so it never holds a
       window entry without a register.
     - With stores it has 2.6 million states and runs past the five-minute limit on a loaded machine.
       The store reads it leaves out are covered by ``release_store_backpressure``.
   * - ``make model`` fails on a heavily loaded machine because ``scp_lsu_order`` passes the five-minute
       limit. At a load average of 24 it had explored 2.44 million of its 3,426,540 states after 252 s.
     - The load-store model has not been cut down. Its time in the design review is 66 s.
   * - QEMU stands in for Spike and departs from the specification in four places.
     - Masked instructions that also read v0 as data are legal in RVV 1.0 but rejected by QEMU,
       ``vmv.s.x`` with 0 < vstart < vl writes element 0 in QEMU, ``vmv.s.x`` under ta does not write
       the tail as ones in QEMU 10, and a source register used at two element widths is rejected by
       QEMU. The programs compared with QEMU avoid these cases.
