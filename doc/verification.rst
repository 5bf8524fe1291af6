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
     - ``python3 -m pytest -q dv``: model self-tests, unit testbenches and top-level tests. A run that
       collects no test fails.
     - CI
   * - ``elab``
     - slang data-flow checks (inferred latch, never-assigned variable, unconnected input port), then
       Yosys elaboration of ``scp_vpu`` with the macros as black boxes, failing on any latch, logic loop,
       undriven or multiply driven net, and on any inferred memory over 4,096 bits, which the flow
       would refuse.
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
     - ``alu_chain_timing``, ``chain_random`` (ALU and load producers, LMUL 1 to 8, random registers,
       with and without an instruction between, three-deep chains)
     - fail, known issue
   * - Memory and AXI
     - ``memory_latency_0``, ``memory_latency_40``, ``memory_latency_100``, ``memory_backpressure``,
       ``lsu_cover_latency_0``, ``lsu_cover_latency_40``, ``lsu_cover_latency_100`` (every built access
       at each EEW, unaligned bases, bursts across 4 KB, reordered responses), ``memory_same_bytes``,
       ``memory_order_scalar``, ``lsu_fault_only_first``, ``bus_error``, ``bus_error_data``,
       ``random_stream_memory``, ``load_stream_rate``
     - pass
   * - Traps and rollback
     - ``trap_first_element``, ``trap_last_element``, ``trap_resume_mid_group``,
       ``trap_store_mid_group``, ``trap_misaligned_masked``, ``trap_timing_older_load``,
       ``random_stream_traps``
     - pass
   * - Trap with shadowed consumer
     - ``trap_consumer_shadowed``
     - fail, known issue
   * - Shadow slots and release
     - ``slots_full_widening``, ``slots_full_load``, ``release_after_readers``,
       ``release_store_backpressure``, ``release_trap_kills_reader``, ``release_writer_late``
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
     - ``custom_legality``, ``dot_overflow_trap``, ``requantize_saturation_trap``
     - pass, with cause 2 until ``scp_mac`` and ``scp_rq`` are built

The test plan's cover points are SVA ``cover property`` statements in ``dv/tb/tb_top.sv`` on the
ports and the two documented probes: a trap response of each cause, a trap while another instruction is
offered, a trap handshake after ``i_resp_ready`` was low, an issue stall with a full queue, an acceptance
in the first cycle after reset, a kill in the cycle of a register-file write, four banks written in one
cycle, read bursts of 8 beats, read and write bursts ending at a 4 KB boundary, 16 reads and 8 writes
outstanding, each AXI error response, read data out of ID order, reset with a read outstanding,
``o_irq_buserr`` rising, and ``o_idle`` falling and rising. The top-level build collects them with
Verilator user coverage, and ``dv/tb/test_top_cover.py`` merges the files of the session and prints the
hit count of each. It fails when a coverage file is missing or cannot be read, not when a point has no
hits.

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
     - 2 cycles for ALU producers at LMUL 1 to 4, with and without an instruction between, and in
       three-deep chains, and at LMUL 8 back to back; 2 to 3 cycles for load producers at LMUL 1 and 2.
       Missed: 64 to 69 cycles for ALU producers and 56 for a load producer at LMUL 8 with an
       instruction between, 4 cycles for a load producer at LMUL 4 with an instruction between
       (``chain_random``), 17 cycles at LMUL 2 and 32 at LMUL 8 (``alu_chain_timing``)
     - ``chain_random``, ``alu_chain_timing``
   * - Fused requantize, first EG written after the dot product that feeds it
     - 9 cycles
     - not measured, ``scp_rq`` not built
     -
   * - MAC use in the 1x1 convolution loop, 64 channels, LMUL 4, 40-cycle memory
     - 85% of 32 MACs per cycle
     - not measured, ``scp_mac`` not built
     -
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
     - not measured, ``scp_rq`` not built
     -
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

The table holds three rows for each unit with its own passing tests: ``scp_issue``, ``scp_shadow``,
``scp_seq``, ``scp_vrf``, ``scp_alu``, ``scp_lsu`` and the element-policy file of ``scp_mask``. The rows
are deliberate test bugs, never part of the design. Of the 21, 14 are in control logic and 7 in
datapath.

.. list-table:: Mutant results (``make mutants``)
   :header-rows: 1

   * - Result
     - Rows
   * - Killed by a test
     - 16
   * - Proved equivalent with eqy
     - 3 (m002: the instruction stays illegal while ``scp_mac`` is not built; m017: the changed input is
       never read; m020: the changed output only feeds an assertion)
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

Known issues
------------

This is the one list of failing tests, missed targets, features not yet built and weaknesses found.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - ``scp_mac``, ``scp_rq`` and ``scp_perm`` are not built.
     - Their instructions, including both custom instructions, answer with an illegal-instruction trap.
   * - Only the element-policy logic of ``scp_mask`` is built.
     - The other mask instructions answer with an illegal-instruction trap.
   * - Strided, indexed and segment accesses are not built.
     - They answer with an illegal-instruction trap.
   * - Chaining misses 3 cycles in ``chain_random`` (LMUL 8 with an instruction between, load producer
       at LMUL 4 with an instruction between).
     - At LMUL 8 three register groups in flight need 24 registers against 16 shadow slots, so the
       third waits for a release. The LMUL 4 load case has not been traced.
   * - ``alu_chain_timing`` misses 3 cycles at LMUL 2 (17) and LMUL 8 (32).
     - Release at the reads-done pointer did not change these figures, so the pool is not the cause.
       The consumers' second sources are still being loaded by the program's first loads, which is the
       likely cause. It has not been traced.
   * - A long reader holds the reads-done pointer.
     - A divide at LMUL 8 or a ``vrgather`` at LMUL 8 keeps every register superseded by a younger
       instruction out of the pool until its last read, about 1,000 cycles for the divide. This delays
       release and never deadlocks. It is accepted because neither is on the inference path.
   * - No top-level test catches a reads-done pointer left ahead after a kill.
     - ``release_resume_prestart`` passes with the move back removed, with the same tags and registers
       as on the unchanged tree. Two variants were also run on the copy and passed: a load faulting at
       element 960 with only read-done entries behind it, and a handler divide under tu that reuses a
       killed tag while two m8 moves ask for every free register. In each run the old destination was
       given out only after its last read, so the pointer had not passed the reused tag at the kill. A
       testbench view of the pointer is needed to aim the case.
   * - ``trap_consumer_shadowed`` fails.
     - A faulting load traps before it writes any EG, so no younger consumer can have written shadow
       copies. The dot-product form of the case needs ``scp_mac``.
   * - The unit-stride load stream reaches 0.868 beats per cycle at LMUL 4 and 0.668 at LMUL 8, against
       one beat per cycle (``load_stream_rate``).
     - Each load renames its whole destination group, so the 16 shadow slots hold the destinations of
       at most two LMUL-8 loads, which cannot cover 40 cycles of latency.
   * - The requantize chaining, convolution throughput and requantize accuracy targets are not measured.
     - They need ``scp_mac`` and ``scp_rq``.
   * - Timing at 400 MHz is not closed: the worst setup slack at the slow corner is -1,665 ps
       (``make synth``, then ``make sta``), on paths that all end in ``scp_alu``. The other units have
       positive slack. ``make pnr`` has not been run.
     - The ALU's single stage runs issue select, operand muxing, the scaling shifter, the split adder,
       saturation and the merge in one cycle. The kill broadcast now comes from a register. A register
       between issue select and execute is the planned fix. The ALU's four instruction slots also make it 270,049 of
       the block's 485,712 cells, too large for layout in one piece.
   * - ``scp.vrq`` at LMUL 8 with vd equal to vs2 is illegal.
     - The rule that vd may overlap only the lowest register of the vs2 group is applied literally, although
       the narrowing rule of the vector specification would allow this overlap.
   * - The cover points for four banks written in one cycle and for 16 reads outstanding are not hit.
     - Only the ALU and the LSU write the register file, one EG per cycle each. Sixteen reads would
       need more loads in flight than the shadow slots allow (see the load stream rate above).
   * - Line and branch coverage, the formal proofs and the nine mutants of the units not built are not
       run yet.
     - They join CI once every unit runs at the top level.
   * - QEMU stands in for Spike and departs from the specification in three places.
     - Masked instructions that also read v0 as data are legal in RVV 1.0 but rejected by QEMU,
       ``vmv.s.x`` with 0 < vstart < vl writes element 0 in QEMU, and a source register used at two
       element widths is rejected by QEMU. The random streams avoid these cases.
