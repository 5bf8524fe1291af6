Scarp-VPU verification
======================

Testbench
---------

The top-level testbench drives ``scp_vpu`` from cocotb 2.1 on Verilator. A scalar-core model
(``dv/tb/core.py``) runs RV32 test programs built with ``riscv64-unknown-elf-gcc`` and sends their
vector instructions, with their scalar operands, over the issue port once it has committed them. It
holds a scalar instruction until every older vector instruction has been answered. Memory is an AXI4
slave built on cocotbext-axi (``dv/tb/axi_memory.py``) with configurable latency, reordering across
IDs, interleaving of R beats, channel pauses, held B responses and SLVERR or DECERR responses on chosen
ranges. Every simulation starts from random initial state (``+verilator+rand+reset+2``) with the
assertions of the RTL enabled.

The transaction-level reference model (``dv/model/scpmodel``) is written from *Scarp-VPU interface
specification* and holds the architectural state: the 32 vector registers, the vector CSRs, the
regions, the bus-error status and memory. It checks every response of the unit, the final registers
and memory, and the trap log of each handler. Bytes whose value the specification leaves open (agnostic
elements) are unknown in the model and are not compared. Every expected value comes from the model, from
QEMU running the same program, from NumPy, from onnxruntime or from a golden array in a unit testbench,
never from the design.

Besides the model, every top-level test runs these checks:

- The port checker enforces the AXI and issue/response handshake rules, including the withdrawal of
  offered instructions after a trap response and ``o_issue_ready`` low in every cycle of a trap
  response.
- Each written register receives each of its four EGs exactly once, and a discarded instruction writes
  nothing after the kill. An illegal instruction sends no kill, so an instruction it discards must
  write nothing at all. These are read from the write-bus and kill probes of *Scarp-VPU
  microarchitecture*, section Testbench probes.
- The response bound (12 cycles, below) and the handler-acceptance bound (8 cycles) are measured and
  enforced.
- A watchdog ends a run in which no response comes for 20,000 cycles (a few tests set a shorter
  limit).

Each top-level test is one case of ``dv/tb/test_top.py::test_case``, run in its own simulation with a
fixed seed derived from its name (the CRC-32 of the name). All cases share one build of the simulator
in ``build/tb``, built again only when the digest of its sources and build arguments changes. The
build has line and user coverage enabled (``--coverage-line``, ``--coverage-user``). The gate-level
cases also run as ``test_harness_case`` on a second build without coverage, of the netlist harness
(Gate-level checks).

QEMU (``qemu-riscv32`` with ``v=true,vlen=1024`` and agnostic elements written as all ones) stands in
for Spike, which no package registry available to the project serves. Programs of standard
instructions are also run on QEMU, and their final state is compared with the unit's. Spike's log of
vector writes is replaced by the ``write_log_*`` tests, which compare every register-file write with
the model.

Response bound check
~~~~~~~~~~~~~~~~~~~~

Every top-level test checks that ``o_resp_valid`` of each answered instruction rises at most 12 cycles
after the later of its reference event and the taking of the previous response. The reference events
are taken from the probes of ``tb_top.sv``: the bank write buses (``vrf_wbus``) and the granted read
requests of every unit (``vrf_rreq`` with ``vrf_rgnt``, all 24 ports). Each write and read is credited
to the instruction that carries its tag, except a read in the cycle the instruction is accepted. The
worst response of each class is logged under the name in the table.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Instruction
     - Counted from
     - Logged as
   * - With a vector destination
     - The last write of a destination EG
     - ``response_after_reference``
   * - Load, dot product or requantize trapping at an element
     - The write of the EG that holds the first offending element
     - ``response_after_element_trap``
   * - Store
     - Its last granted read
     - ``response_after_source_read``
   * - Store without a granted read
     - Its acceptance
     - ``response_after_acceptance_without_read``
   * - ``vmv.x.s``, ``vcpop.m``, ``vfirst.m``, where a granted read is the last source access
     - Their last granted read, on any unit
     - ``response_after_scalar_source_read``
   * - ``vmv.x.s``, ``vcpop.m``, ``vfirst.m``, where a source EG taken off the write bus is the last
     - The write of that EG by its producer
     - ``response_after_scalar_source_write``
   * - ``vmv.x.s``, ``vcpop.m``, ``vfirst.m`` with neither
     - Their acceptance
     - ``response_after_acceptance_scalar_without_read``
   * - CSR access other than ``vxsat`` and ``vcsr``, ``vset{i}vl{i}``
     - Its acceptance
     - ``response_after_acceptance``
   * - Updating no element (vl = 0, or vstart at or past vl)
     - Its acceptance
     - ``response_after_acceptance_no_element``
   * - Illegal instruction
     - Its acceptance
     - ``response_after_illegal``
   * - Read or write of ``vxsat`` or ``vcsr``
     - The later of its acceptance and the last write or read of every older answered instruction
     - ``response_after_vxsat_access``

The source EGs of a scalar result are EG 0 of vs2 for ``vmv.x.s``, and for ``vcpop.m`` and
``vfirst.m`` the EGs of vs2, and of v0 when the instruction is masked, that hold mask bits 0 to vl - 1.
The producer of a source register is the nearest older instruction in program order whose written
group covers it. That group starts at its vd and spans as many registers as the instruction wrote
physical registers, so an instruction that wrote nothing (vl = 0) is passed over. Within the group the
register at offset n is the physical register written (n + 1)-th, when the producer's EGs were credited
register by register in EG order. A segment load keeps the field-major and the register-major
placement as two candidates, and a group credited in any other order leaves every one of its registers
a candidate. A source EG that the result read counts as that read. Otherwise it counts as the
producer's write of it, or as acceptance when that write came earlier. A source with no producer in
the program also counts as acceptance. The result is counted from the latest of these accesses and its
own last granted read. Where the candidate registers give different cycles, the earliest and the
latest are the candidates of the rule above.

A response is not measured, and the test log gives a warning with the count, where the probes leave
the event open: candidate cycles on both sides of the bound, an instruction with a vector destination
that writes no EG (a whole-register move at a large vstart), or a class counted from a read on the
netlist harness, which has no read probe. ``scalar_results_behind_trim`` fails when the general check
leaves one of its results unmeasured. ``response_bound_scalar_results`` counts its results on its own
as well, from the loads that it knows write their sources.

A miss does not stop the test. Each late response is written to ``response_bound_misses.txt`` in the
run folder of the case, one JSON object a line with its delay and its class, the row of the timing
bounds table of the interface specification that it falls under: ``vector destination``,
``element trap``, ``vector sources``, ``store element trap``, ``csr or vset``, ``illegal``,
``no element`` or ``vxsat or vcsr``. The case runner fails the case on that file after every other check
of the test has passed. The cases in ``BOUND_MISSES`` of ``dv/tb/test_top.py`` are expected failures
keyed by the worst delay of each class (Known issues). Such a case fails on a late response of another
class, on a later one than listed, on any other failure, and when it meets the bound.

Tags go only to the instructions that enter the window, in program order. In ``tb_top.sv`` the core
gives each instruction its tag at decode, from ``probe_dec_valid`` and ``probe_dec_local`` of
``scp_issue``. The netlist has neither net, so ``tb_netlist.v`` takes each window entry from the rename
port of ``scp_seq`` (``i_ren_valid`` with ``o_ren_ready``) with the tag that the sequencer gives it
(``o_ren_tag``). The core hands the entry and its tag to the oldest instruction that the decode rule
puts in the window and that has no entry yet. Writes that arrive before that match are kept with the
entry. A trap of an instruction without a tag must have cause 2, and no younger instruction may have
taken a tag before it.

The decode rule answers an instruction at decode when it is a ``vset{i}vl{i}`` or a CSR access, or when
it updates no element (vl = 0, or vstart at or past vl). ``vlm.v`` and ``vsm.v`` count ceil(vl / 8)
elements for this, whole-register loads, stores and moves count the elements given by *Scarp-VPU
interface specification* under Loads and stores, and ``vmv.x.s`` always enters the window. An illegal
instruction is answered at decode too. The rule keeps its own vtype, vl and vstart in program order. Legality
and the effect of ``vset{i}vl{i}`` and of CSR writes come from a second instance of the reference model
with an empty memory, loaded with that state before each instruction. After a trap, and after a
fault-only-first load that entered the window, the rule takes vtype, vl and vstart from the reference
model, which has then stepped exactly the instructions older than the next one.

``tb_top.sv`` has the same rename probe, and there the rule runs beside the decode probes. Every
top-level test fails where the two disagree on whether an instruction enters the window or on its tag.
In both testbenches a response of an instruction that the rule puts in the window with no entry left
for it fails, and so does a window entry that no instruction has taken when the program ends.

The netlist testbench (``tb_netlist.v``) has the write-bus, kill and rename probes but no read probe,
so ``dv/gate/run_netlist.py`` prints the responses of stores, scalar results and ``vxsat`` or ``vcsr``
accesses as not measured in its closing lines.

Make targets
~~~~~~~~~~~~

.. table::

   =================================== ===================================================== ==================
   Target                              Checks                                                Run in
   =================================== ===================================================== ==================
   ``lint``                            Verilator ``-Wall`` and slang ``-Wextra`` on the      CI
                                       synthesis and simulation file lists, Verible lint,
                                       and the Verible format check of ``rtl/``.
   ``test``                            ``python3 -m pytest -q -n JOBS dv``: model            CI
                                       self-tests, unit testbenches and top-level tests on
                                       one shared build of the top-level simulator, then
                                       ``dv/tb/test_top_cover.py``, which collects the cover
                                       points of every top-level case. A run that collects
                                       no test fails.
   ``elab``                            slang data-flow checks (inferred latch,               CI
                                       never-assigned variable, unconnected input port),
                                       then Yosys elaboration of ``scp_vpu`` with the macros
                                       as black boxes. It fails on any latch, logic loop,
                                       undriven or multiply driven net, and on an inferred
                                       memory over 4,096 bits, which the flow would refuse.
   ``coverage``                        Line, branch and cover-point coverage from the data   CI, after ``test``
                                       that ``make test`` leaves, against 90%.
   ``formal``                          SymbiYosys proofs, a bounded search and reachability  CI
                                       covers of ``scp_shadow`` with ``scp_seq`` at reduced
                                       sizes, and a Verilator run of the same properties at
                                       full size.
   ``mutants``                         Every row of ``dv/mutants.tsv`` that is not waived,   CI
                                       applied to its own copy of the RTL and run against
                                       its test, or proved equivalent with eqy.
   ``model``                           The Murphi models of ``dv/murphi`` with Rumur, each   outside CI
                                       stopped after five minutes.
   ``synth``, ``sta``                  OpenROAD flow synthesis for ASAP7 from                outside CI
                                       ``syn/config.mk`` and ``syn/constraint.sdc``, then
                                       OpenSTA on the netlist (setup and hold at the slow
                                       and the fast corner).
   ``sta-block``                       OpenSTA on the block top with each unit taken as the  outside CI
                                       abstract of its layout in ``LAYOUT_WORK``.
   ``netlist-test``, ``netlist-reset`` ``netlist_smoke`` and ``netlist_reset`` on the        outside CI
                                       netlist that ``synth`` leaves, in Icarus Verilog.
   ``pnr``, ``pnr-run``                Layout of every run of ``PNR_RUNS`` (``pnr``) or of   outside CI
                                       one run (``pnr-run UNIT=<run>``), and the report of
                                       their figures (``pnr`` only).
   =================================== ===================================================== ==================

``.ci/run`` runs ``lint``, ``elab`` and ``formal`` side by side, then ``test``, ``coverage`` and
``mutants``, with ``JOBS`` set to the number of cores.

Test plan
---------

Requirements map
~~~~~~~~~~~~~~~~

Every feature of the customer's requirements is checked at the top level by the tests below, in
addition to the checks that every test makes (responses, final state, port rules, response and handler
bounds, whole groups, no write after a kill). The features left to later work (packed int4 dot
products, fp16 and bf16 arithmetic, virtual memory, tensor loads, fast save and restore) are not part of
this version and have no tests.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Requirement
     - Tests
   * - Integer instructions of RVV 1.0 at SEW 8, 16 and 32 in every operand form, against the model
       and QEMU
     - ``alu_cover_e8``, ``alu_cover_e16``, ``alu_cover_e32``, ``alu_cover_mixed``, ``alu_logic``,
       ``mac_cover_e8``, ``mac_cover_e16``, ``mac_cover_e32``, ``perm_cover_e8``, ``perm_cover_e16``,
       ``perm_cover_e32``, ``mask_cover``, ``lsu_cover_latency_0``, ``lsu_cover_latency_40``,
       ``lsu_cover_latency_100``
   * - Every vector register write matches the model (in place of Spike's log of vector writes)
     - ``write_log_alu``, ``write_log_mac_perm``, ``write_log_memory``, ``write_log_custom_mixed``,
       ``write_log_kill``, ``write_log_sweeps``
   * - No 64-bit elements and no floating point
     - ``decode_sweep`` (OPFVV, OPFVF, EEW 64, mew), ``config_sweep`` (SEW 64 sets vill),
       ``lsu_legality``
   * - SEW, LMUL, vl and the vtype rules set at run time
     - ``config_sweep``, ``alu_cover_*`` (LMUL mf4 to m8, vl 0 and above VLMAX)
   * - vstart: prestart elements kept, resume inside a group, rule 7 of the legality checks, unchanged
       by an illegal instruction
     - ``alu_cover_*``, ``mac_cover_*``, ``trap_resume_mid_group``, ``dot_trap_resume_mid_group``,
       ``rq_trap_resume_mid_group``, ``perm_legality``, ``mask_legality``, ``vill_whole_register``,
       ``illegal_vstart_kept``, ``illegal_at_restored_vstart``, ``vstart_clear_in_decode_register``
   * - Mask and tail policies, mask destinations, vl = 0
     - ``alu_cover_*``, ``mac_cover_*``, ``perm_cover_*``, ``mask_cover``, ``reduction_and_vl_zero``,
       ``custom_sweep``, ``vfirst_vl_zero_and_vmv_x_s``
   * - Whole-register loads, stores and moves under vill
     - ``vill_whole_register``, ``config_sweep``
   * - Fixed-point rounding modes and vxsat
     - ``alu_cover_*`` (every vxrm), ``shift_round_bits``, ``mac_cover_*`` (``vsmul``), ``vxsat_order``,
       ``csr_order``, ``response_bound_vxsat_busy``, ``vxsat_behind_load_and_saturation``
   * - ``vsmul`` of the most negative value by itself
     - ``mac_vsmul_most_negative``
   * - Dot product in three forms, ``.vv`` and ``.vx``, against NumPy
     - ``dot_numpy``, ``random_stream_dot``, ``custom_sweep``, ``mac_rate``
   * - Dot-product overflow: wraps with DOTOVF clear, traps with cause 25 at the first offending element
       with it set
     - ``dot_overflow_trap``, ``dot_trap_first_element``, ``dot_trap_last_element``,
       ``dot_trap_masked_inactive``, ``dot_bounded_response``, ``custom_sweep``
   * - Fused requantize equal to the unfused sequence under every vxrm, most negative operands included
     - ``rq_unfused_qemu``, ``rq_in_place_saturate``, ``random_stream_rq``, ``custom_sweep``
   * - Requantize saturation: vxsat with RQSAT clear, cause 24 at the first offending element with it set
     - ``requantize_saturation_trap``, ``rq_trap_first_element``, ``rq_trap_last_element``,
       ``rq_in_place_trap_m2``, ``rq_in_place_trap_m4``, ``rq_in_place_trap_m8``, ``custom_sweep``
   * - Encodings and register rules of the custom instructions
     - ``custom_legality``, ``rq_legality``, ``rq_in_place_legality``, ``decode_sweep``
   * - Precise traps: elements below the offender written, vstart at it, every younger instruction
       undone, resume from vstart
     - ``trap_first_element``, ``trap_last_element``, ``trap_resume_mid_group``,
       ``trap_store_mid_group``, ``trap_misaligned_masked``, ``random_stream_traps``, ``kill_ahead_*``
   * - Trap causes and tval (2, 4 to 7, 24, 25)
     - ``custom_legality``, ``lsu_legality``, ``decode_sweep``, ``trap_misaligned_masked``,
       ``lsu_fault_forms``, ``region_sweep_fast``, and the dot-product and requantize trap tests
   * - A trapping instruction whose consumer has written shadow copies
     - ``trap_consumer_shadowed``, ``rq_trap_consumer_shadowed``, ``release_trap_kills_reader``
   * - 16 shadow slots, a widening LMUL 8 instruction with every slot held
     - ``slots_full_widening``, ``slots_full_widening_waits``, ``slots_full_load``,
       ``slots_full_divide_load100``
   * - The three invariants
     - the assertions of the RTL in every test, ``make formal``, ``release_*``,
       ``kill_reallocate_earliest``
   * - One response per instruction in order, scalar results, instructions answered without waiting
       for execution or memory
     - every test, ``response_bound_scalar_results``, ``mask_cover``, ``perm_cover_*``,
       ``response_without_execution``, ``dot_bounded_response``
   * - Response within 12 cycles of the reference event
     - every test, ``trap_timing_older_load``, ``response_bound_window_full``,
       ``response_bound_scalar_results``, ``response_bound_vxsat_busy``,
       ``response_bound_indexed_store_idle``, ``response_bound_indexed_store_busy``,
       ``move_after_trimmed_vl``, ``scalar_results_behind_trim``, ``vxsat_behind_strided_store``,
       ``vxsat_behind_late_b``, ``vxsat_behind_held_stores``, ``vxsat_behind_load_and_saturation``,
       ``move_behind_chained_narrowing``, ``moves_behind_chained_mixes``, ``vxsat_behind_late_move``,
       ``vxsat_behind_move_of_multiply``
   * - First handler instruction accepted by t+8, nothing accepted during a trap response
     - every trap test, ``trap_timing_older_load``, ``dot_response_full_window``, ``port_rules_traps``
   * - Dependent ALU instruction within 3 cycles
     - ``alu_chain_timing``, ``alu_chain_timing_units``, ``alu_chain_timing_move``,
       ``alu_chain_timing_three_groups``, ``chain_random``
   * - Fused requantize within 9 cycles of the dot product
     - ``rq_chain_timing``, ``rq_chain_after_short_dot``
   * - 85% of 32 MACs in the 1x1 convolution loop
     - ``conv_throughput*``, ``conv_pipelined*``
   * - Requantize within one LSB of onnxruntime on 99.9% of outputs
     - ``rq_accuracy_onnx``
   * - Multiply, permutation and mask rates
     - ``mac_rate``, ``perm_rate``, ``mask_rate``
   * - Unit-stride, strided, indexed, segment, fault-only-first, whole-register and mask accesses
     - ``lsu_cover_*``, ``lsu_strided``, ``lsu_indexed``, ``lsu_segment``, ``lsu_fault_only_first``,
       ``random_stream_memory_forms``, ``random_stream_memory_forms_full``
   * - Eight regions with precise access faults and vstart
     - ``region_sweep_fast``, ``region_sweep_lat40``, ``region_race_lat40``, ``load_fault_reads_lat0``,
       ``load_fault_reads_lat40``, ``lsu_fault_forms``, ``lsu_address_range_load``,
       ``lsu_address_range_store``
   * - Ordering of accesses to one address, of scalar and vector accesses, of CSR writes and of stores
       behind instructions that may trap
     - ``memory_same_bytes``, ``memory_order_scalar``, ``csr_order``, ``region_race_lat40``,
       ``store_waits_for_older``, ``release_store_backpressure``, ``store_b_delay_tag_wrap``,
       ``lsu_fault_only_first``, ``csr_write_behind_decode_*``, ``illegal_behind_waiting_csr_write``
   * - AXI bursts, IDs, strobes and the limits of 16 reads and 8 writes outstanding
     - the port checker in every test, ``region_sweep_*`` (strobes), ``lsu_reads_outstanding``,
       ``lsu_reads_outstanding_split``, ``axi_aw_after_w``, the cover points
   * - 16 reads of 8 beats cover 100 cycles of latency at one beat per cycle
     - ``load_stream_rate_lat100``, ``load_stream_rate_lat100_reordering``
   * - AXI outputs and inputs registered, no output valid that depends on its ready
     - ``port_rules_traps``
   * - Imprecise bus errors, the status and the interrupt
     - ``bus_error``, ``bus_error_data``, ``bus_error_clear_read``, ``bus_error_clear_write``,
       ``bus_error_read_write_close``, ``random_stream_mixed_buserr``, ``lsu_bus_error_strided``,
       ``release_bus_error_pending``, ``bus_status_write_forms``, ``bus_error_discarded_load``
   * - CSR numbers, reset values, access forms and side effects
     - ``config_sweep``, ``csr_order``, ``vxsat_order``, ``bus_status_write_forms``,
       ``reset_with_bus_error_set``
   * - Reset in mid-traffic, outputs held in reset, an access in the first cycle after it
     - ``reset_mid_traffic``, ``reset_then_load``, ``reset_release_pending``, ``lsu_reset_strided``,
       ``lsu_reset_indexed``, ``lsu_reset_segment``, ``reset_with_bus_error_set``, ``netlist_reset``,
       ``soak_dense_interleave``, ``illegal_reset_pending``
   * - ``o_idle``
     - the port checker and the core in every test, ``port_rules_traps``, ``illegal_idle_while_held``

Top-level tests
~~~~~~~~~~~~~~~

Every test below is checked as described under Testbench, and every one passes except the expected
failures under Known issues. Seeds in hexadecimal are those of the program generators.

A rate or chaining figure is checked last, once every check of the data has passed. The test adds each
figure and its target to a ``Rates`` object of ``dv/tb/checkers.py`` and calls its ``check``, which
writes every figure to ``rate_figures.txt`` in the run folder, one JSON object a line, and raises
``RateMiss`` on those that miss. ``KNOWN_ISSUES`` of ``dv/tb/test_top.py`` keys each expected failure by
its missed figures. Such a case is expected to fail with ``RateMiss`` alone, on listed figures no worse
than listed, and fails ``make test`` on any other failure, on a worse or unlisted figure, and when it
meets every target.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Area
     - Tests
   * - ALU
     - ``alu_smoke``, ``alu_smoke_response_backpressure``, ``alu_cover_e8``, ``alu_cover_e16``,
       ``alu_cover_e32``, ``alu_cover_mixed`` (every ALU instruction at each SEW, LMUL mf4 to m8, masks,
       every policy and vxrm, vstart inside a group, vl = 0, corner operands), ``alu_logic``,
       ``shift_round_bits`` (``vssrl`` and ``vssra`` at SEW 8, 16 and 32, ``vnclipu`` and ``vnclip``
       from SEW 16 and 32, under each vxrm: every shift amount against each single set bit, alone and
       beside the round bit of its shift, so that each bit below the round bit decides the rounding of
       some element alone; the results and each clip's vxsat against the model and QEMU),
       ``random_stream_alu``, ``vxsat_order``, ``vill_whole_register`` (``vmv<n>r.v`` with vstart in
       bytes and whole-register accesses from a vstart above zero under vill, then an add and a load that
       must trap as illegal and leave vstart as written)
   * - Register writes
     - ``write_log_alu``, ``write_log_mac_perm``, ``write_log_memory``, ``write_log_custom_mixed``,
       ``write_log_kill``, ``write_log_sweeps``: the programs of the cover, memory, custom, mixed, kill
       and sweep tests, with the data of every write taken from the write bus. An instruction that is not
       discarded and writes G registers must write, in every EG it wrote, a different one of the model's
       registers vd to vd + G - 1 after the instruction, on every byte the model knows. The six tests
       compare the writes of 2,350 instructions to 6,524 registers.
   * - Port rules
     - ``port_rules_traps``: trap and fault programs with AXI pauses and half of the responses held. In
       the middle of every cycle the four ready inputs, then every AXI input, are inverted for 1 ns, and
       no output may change. It also fails on a register-file write with ``o_idle`` high, on
       ``o_issue_ready`` high in a trap response, and unless a trap response was held (35 traps, 39 held
       cycles, 13,199 cycles with inverted inputs).
   * - Chaining
     - ``alu_chain_timing``, ``alu_chain_timing_three_groups``, ``chain_random`` (ALU and load producers,
       LMUL 1 to 8, with and without an instruction between, behind a 40-cycle head load, three-deep
       chains, latency 0 and 40), ``alu_chain_timing_units`` (behind ``vmul.vv``, ``scp.vqdot.vv``,
       ``scp.vrq``, ``vslidedown.vi``, ``vrgather.vi``, ``vid.v``, ``viota.m``, ``vmand.mm``). A pair
       fails when its consumer reads another source written after the producer's first EG, or when a
       head load finished before the producer's first write. ``alu_chain_timing_move`` repeats those
       pairs and an ALU pair (``vadd.vv`` at e32 m4) with a ``vmv.x.s`` of v31, which only the
       register loads at the start write, placed ahead of the producer, between producer and consumer,
       or behind the consumer after 0 to 10 ``vsetvli`` that keep vtype and vl. The move counts as
       issuable in the cycle after its read grant and the consumer's first step in the producer's first
       write cycle (ALU producer) or the cycle after. The test fails for a unit where no position makes
       the two coincide, and checks every register write against the model.
   * - Memory and AXI
     - ``memory_latency_0``, ``memory_latency_40``, ``memory_latency_100``, ``memory_backpressure``,
       ``lsu_cover_latency_0``, ``lsu_cover_latency_40``, ``lsu_cover_latency_100`` (every access form at
       each EEW, unaligned bases, bursts across 4 KB, reordering), ``memory_same_bytes``,
       ``memory_order_scalar``, ``lsu_fault_only_first``, ``random_stream_memory``,
       ``lsu_reads_outstanding``, ``lsu_reads_outstanding_split``, ``axi_aw_after_w`` (AWREADY held until
       WVALID, failing unless some AW waited), ``store_b_delay_tag_wrap`` (a B held 400 cycles while the
       window tags wrap, then a load of the stored bytes)
   * - Strided, indexed and segment
     - ``lsu_strided``, ``lsu_indexed``, ``lsu_segment`` (every EEW against every SEW, zero, negative and
       unaligned strides, nf 2 to 8, masks, vstart, reordering), ``lsu_fault_forms``,
       ``lsu_address_range_load``, ``lsu_address_range_store`` (elements below 0 or past 2^32, no burst at
       a wrapped address), ``lsu_legality``, ``lsu_bus_error_strided``, ``lsu_reset_strided``,
       ``lsu_reset_indexed``, ``lsu_reset_segment``, ``random_stream_memory_forms``,
       ``random_stream_memory_forms_full``, ``store_element_order`` (every single-transfer AW in the
       model's element order), ``lsu_element_rate``
   * - Regions
     - ``region_sweep_fast`` (0x2e610001, latency 0), ``region_sweep_lat40`` (0x2e610003): the eight
       regions set six times over a 16 KB arena with every permission, overlaps and base above limit,
       each followed by nine random accesses across edges. A monitor requires aligned full-beat bursts,
       single-beat narrow transfers inside a permitting region, no strobe outside their lanes, and
       exactly the model's stored bytes. ``region_race_lat40`` (0x2e610005) rewrites a region while
       accesses are in flight, which must not see it. ``load_fault_reads_lat0``,
       ``load_fault_reads_lat40`` (0xfa170001): 53 unit-stride loads across region edges, whose every
       beat must lie below the first faulting element worked out from the region rule (32 fault past
       vstart, 10 at it, 11 not at all).
   * - Stores behind older traps
     - ``store_waits_for_older``: a store behind each kind of older instruction that may trap must raise
       neither AWVALID nor WVALID before the deciding source is written, and none at all when the older
       instruction traps (eight cases).
   * - Load streams
     - ``load_stream_rate_target``, ``load_stream_rate``, ``load_stream_rate_bounded_m4``,
       ``load_stream_rate_bounded_m8`` (LMUL 4 and 8 at latency 40, reordering across IDs, the bounded
       memory taking a burst due for 16 cycles first), ``load_stream_rate_lat100``,
       ``load_stream_rate_lat100_reordering`` (24 loads at LMUL 4, then 12 at LMUL 8, 100 cycles after
       each AR, failing below one R beat per cycle)
   * - Permutation and mask
     - ``perm_cover_e8``, ``perm_cover_e16``, ``perm_cover_e32``, ``perm_legality``, ``perm_chain``,
       ``perm_rate``, ``random_stream_perm``, ``random_stream_perm_traps``, ``mask_cover``,
       ``mask_legality``, ``mask_chain``, ``mask_rate``, ``random_stream_mask``. The rate tests compare
       the span of each form's writes with its stated rate.
   * - Traps
     - ``trap_first_element``, ``trap_last_element``, ``trap_resume_mid_group``,
       ``trap_store_mid_group``, ``trap_misaligned_masked``, ``trap_timing_older_load``,
       ``random_stream_traps``, ``trap_consumer_shadowed``
   * - Kills of loads drained out of order
     - ``kill_ahead_sweep_issue``, ``kill_ahead_sweep_burst``, ``kill_ahead_sweep_drain``,
       ``kill_ahead_sweep_drain_late``: episodes of ``dv/tests/cases/kill_ahead.h`` with a late load, an
       overflowing ``scp.vqdot.vx`` and three younger loads, where the kill moves one cycle at a time
       from issue through the burst and the drains. Each fails unless the kill lands on every cycle of
       its range, and on a response that rises before its instruction was accepted.
       ``kill_ahead_sweep_hold`` moves the end of the late burst around the kill.
       ``kill_ahead_random_a``, ``kill_ahead_random_b``, ``kill_ahead_random_c``, ``kill_ahead_random_d``
       (0x4b1a0001 to 0x4b1d0006, the last two with the handler of ``kill_ahead_sweep_burst``) and
       ``kill_ahead_random_forms`` (0x5cde0014, 0x5cde0001 to 0x5cde0005, narrow younger loads): random
       episodes, each test failing unless a younger load is killed after its first drain write.
       ``kill_ahead_reuse_issue``, ``kill_ahead_reuse_drain``, ``kill_ahead_reuse_random``
       (0x4b1e0001 to 0x4b1e0006): a handler that at once reuses the killed loads' entries, slots and
       registers while the late load waits.
   * - Kills of element accesses
     - ``kill_narrow_reissue``, ``kill_narrow_outside``, ``decode_sweep_kill_segment`` (0xea390012): a
       ``vlseg4e32.v`` killed with its 16 element reads in flight, with the assertions
       ``response_of_running_access``, ``eg_of_own_responses`` and ``no_write_after_kill`` of
       ``scp_lsu_elem``
   * - Shadow slots and release
     - ``slots_full_widening``, ``slots_full_widening_waits``, ``slots_full_load``,
       ``slots_full_divide_load100``, ``release_after_readers``, ``release_store_backpressure``,
       ``release_trap_kills_reader``, ``release_writer_late``, ``release_ff_tail``,
       ``release_resume_prestart``, ``release_long_divide``, ``release_rollback_same_cycle``,
       ``release_kill_pointer``, ``release_bus_error_pending``, ``kill_reallocate_earliest``
   * - CSRs and decode
     - ``csr_order``, ``reduction_and_vl_zero``, ``config_sweep`` (0xc5f60001 to 0xc5f60003: every
       vtype encoding, AVLs from 0 to 2^32 - 1, every CSR in all six access forms), ``decode_sweep``
       (0xdec00001, 0xdec00002: 260 random words each in the vector opcodes, about 60% illegal),
       ``illegal_behind_fault`` (a reserved encoding decoded behind a load that faults at element 0,
       discarded by the load's trap and trapping itself after the handler),
       ``decode_answer_behind_decode_register`` (a ``vsetvli`` decoded while an add waits in the decode
       register behind a full window), ``decode_answer_discarded_by_trap`` (a ``vsetvli`` decoded behind
       a dot product that traps at element 200, with vl and vtype read in the handler)
   * - Illegal instructions answered from decode
     - ``illegal_behind_waiting_csr_write`` (a ``vxrm`` write, a ``vstart`` write, and a ``vxrm`` write
       followed by a write of the read-only vl, each waiting for older responses with a reserved word
       right behind it), ``illegal_behind_vxsat_access`` (a ``vxsat`` read and a ``vxsat`` write waiting
       for a saturating add), ``illegal_behind_saturating_add`` (the handler reads and clears ``vxsat``
       while the add that saturated still writes), ``illegal_vstart_kept`` (a reduction at vstart 5, a
       reduction at vstart 8 past vl 4, a reserved word at vstart 5 and a misaligned add at vl 0, each
       trapping with vstart kept, and a reduction made legal by an add that clears vstart),
       ``vstart_clear_in_decode_register`` (the add that clears vstart 5 waits in the decode register
       while a reduction, a ``vsetivli`` or a reserved word behind it is accepted or decoded),
       ``illegal_at_restored_vstart`` (a mask count in the handler of a load fault at element 5),
       ``illegal_first_in_handler`` (a reserved word as the first unit instruction of a handler, offered
       at t+2), ``illegal_config_kept`` (``vsetvl`` with bit 25 set and writes of vl, vtype, vlenb and
       ``scpbusaddr``, alone and behind an add in the decode register, with vl, vtype and vstart read in
       the handler), ``illegal_after_vset`` (five words made illegal and five made legal by the vtype of
       the ``vsetvli`` just ahead), ``illegal_behind_load_fault``, ``illegal_behind_store_fault``,
       ``illegal_behind_dot_overflow``, ``illegal_behind_strided_fault``,
       ``illegal_behind_fault_only_first``, ``illegal_behind_fault_only_first_trap`` (0, 1, 3, 5, 6 or 7
       adds between the older instruction and a reserved word, failing unless the word is decoded before
       the older trap, or accepted while decode waits for the fault-only-first load),
       ``illegal_decoded_at_rollback`` (a load fault whose commit is delayed by held responses, so that
       the word is decoded two cycles before the kill in one run and is still in the issue queue at the
       kill in another), ``illegal_pair_back_to_back`` (two reserved words and five legal instructions
       offered one a cycle, behind 0, 3, 4 or 5 ``vsetvli`` and behind a scalar read of a divide, with
       response pauses), ``illegal_idle_while_held`` (``o_idle`` low while the trap response is held for
       60 cycles and while the word waits in the local queue), ``illegal_reset_pending`` (reset with the
       word just decoded, waiting in the local queue, or with its trap response held, then an instruction
       offered in the first cycle after reset), ``illegal_random_stream`` (0x111e0001 to 0x111e000a: 64
       vector instructions with no scalar instruction between them, mixing illegal words, CSR writes,
       ``vsetvli``, divides, faulting and trimming loads and faulting stores). Every trap log and handler
       read is compared with a run of the program on the model alone.
   * - Response bound
     - ``response_bound_window_full``, ``response_bound_scalar_results`` (stores, scalar results and CSR
       accesses alone and behind their source, counted from the latest of acceptance, source writes and
       the previous response), ``window_full_illegal`` (a reserved encoding behind a strided load and
       fifteen ``vcpop.m`` that fill the window), ``response_bound_vxsat_busy`` (counted from the older
       add's last EG), ``response_without_execution`` (on a memory 100 cycles away, accesses answer
       before their data and ``vdivu.vv``, ``scp.vqdot.vx`` and ``scp.vrq`` with their traps disabled
       before their last EG), ``move_after_trimmed_vl`` (a ``vmv.x.s`` behind adds chained to a divide,
       with a fault-only-first load between them that trims vl to 12), ``vxsat_behind_strided_store``
       and ``vxsat_behind_late_b`` (a ``vxsat`` read, a ``vxsat`` write, a ``vcsr`` read and a ``vxsat``
       read behind a saturating add, each behind a strided store of 12 elements, on the busy40 memory
       and on a memory whose B responses come 40 cycles after the W beat, ``move_behind_chained_narrowing``
       (the report's program of a ``vmv.x.s`` older than three chained narrowing instructions, behind an
       m8 ``vmul.vv`` that keeps the write banks busy, on fixed memories 11, 26 and 29 cycles away and
       two free-pool states set by ``vmv1r.v`` copies), ``moves_behind_chained_mixes`` (ten seeded cases
       of the same frame with two or three moves among chained narrowing, widening, wide-source, compare
       and add instructions), ``vxsat_behind_late_move`` and ``vxsat_behind_move_of_multiply`` (the four
       ``vxsat`` and ``vcsr`` accesses right behind a ``vmv.x.s`` whose source a load or an m8 multiply
       writes late, with a saturating or non-saturating add among chained work)
   * - Response bound of indexed stores
     - ``response_bound_indexed_store_idle`` and ``response_bound_indexed_store_busy``: ``vsuxei32.v``,
       ``vsoxei32.v`` and ``vsuxseg2ei32.v`` at e32 m1 (4 index EGs) and ``vsuxei32.v`` at e32 m4 (16),
       each once inside the regions and once with element 27 (121 at m4) in a 1 KB gap between the two
       enabled regions, where it takes a store access fault checked against the model. The first test
       runs each store alone in an idle unit, the second right behind the ``vle32.v`` of its indices on
       a 40-cycle memory. Every granted read of the load-store unit's register-file ports is credited to
       the instruction of its tag, every index EG up to the faulting element and every data EG below it
       must be among them, and the bound counts from the later of the last such read and the taking of
       the previous response. ``store_inactive_outside`` runs, each in an idle unit, a masked
       ``vsoxseg2ei16.v`` with no active element, with elements 0 to 15 active and with element 0
       alone active, the same store from vstart 20 with no active element, a masked ``vsse32.v`` and
       ``vsseg2e32.v`` with no active element, and a masked ``vsoxseg2ei16.v`` with no active element and
       an unmasked one, both with every offset below the guard page. Elements 16 to 31 of the other
       indexed and strided stores and elements 8 to 31 of the segment store fall in the closed guard
       page, and every store must answer clear.
   * - Response bound of strided stores faulting at vstart
     - ``store_fault_vstart_strided`` and ``store_fault_vstart_segment``: ``vsse16.v`` and
       ``vssseg2e16.v`` at vl 40, vstart 4 and 17, strides 0, 0x4000, 0x1000 and -0x40, each right behind
       a ``vlse32.v`` of 256 elements on a 40-cycle memory. Element vstart lies on 0x50000 in a page no
       region opens (the segment store's second field, under the segment test), and every store must
       be accepted before the load's last write and trap at element vstart as the model gives.
   * - Response bound behind a trimmed vl and of ``vxsat`` accesses
     - Each case runs its program on the lat40 and busy40 memories. ``scalar_results_behind_trim``:
       ``vmv.x.s``, ``vcpop.m`` and ``vfirst.m`` right behind a ``vle*ff.v`` that trims vl to 12, reading
       a register written long before, the load's own destination, and the result of an add or compare
       chained to a ``vdivu.vv`` ahead of the load (e32 m2, e16 m4 and e8 m8). Every result must see vl 12
       in the model. The general check must measure every one of these results.
       ``vxsat_behind_held_stores``: a read and a write of ``vxsat`` and of ``vcsr``, and as a control a
       read and a write of ``vxrm``, each right behind ``vse16.v``, ``vsse16.v``, ``vsuxei16.v``,
       ``vsseg2e16.v`` and a masked ``vse16.v`` at vl 12 (6 segments), alone and again behind two
       ``vse32.v`` of 1 KB that take all eight write bursts. The memory holds every B response of the
       buffer 100 cycles more, and each store's last B must come more than 12 cycles after both its last
       read and the access's acceptance. ``vxsat_behind_load_and_saturation``: the same four accesses
       behind a ``vle32.v`` at m8 and behind ``vsadd.vv`` (e8 m8), ``vsmul.vv`` of -128 by itself (e8 m4)
       and ``scp.vrq`` (m4) that saturate, each still writing when the access is accepted. Every access
       behind a saturation must return the flag set in the model.
   * - Bus errors
     - ``bus_error``, ``bus_error_data``, ``bus_error_read_write_close`` (the B error from 3 cycles before
       to 3 cycles after the R error, with 32 status reads while they arrive), ``bus_error_clear_read``,
       ``bus_error_clear_write`` (the error moved one cycle at a time across a clear, failing unless both
       outcomes occur), ``bus_status_write_forms``, ``bus_error_discarded_load``
   * - Reset
     - ``reset_mid_traffic``, ``reset_then_load``, ``reset_release_pending``, ``reset_with_bus_error_set``
       (13 CSR reads from the first cycle after reset against a new model)
   * - Multiply, dot product, requantize
     - ``mac_cover_e8``, ``mac_cover_e16``, ``mac_cover_e32``, ``mac_vsmul_most_negative``,
       ``random_stream_mac``, ``random_stream_mac_chained`` (0x3ac00201 to 0x3ac00204, failing unless 20
       multiply-adds are accepted while the multiply before still writes their accumulator: 83, 113, 63
       and 60), ``mac_rate`` (G EGs within (G - 1) x R + 1 cycles, R being 1 at SEW 8 and for dot
       products, 2 at SEW 16 and 4 at SEW 32), ``dot_numpy``, ``random_stream_dot``,
       ``dot_overflow_trap``, ``dot_trap_first_element``, ``dot_trap_last_element``,
       ``dot_trap_resume_mid_group``, ``dot_trap_masked_inactive``, ``dot_response_full_window``,
       ``dot_chain_timing``, ``dot_bounded_response``, ``rq_unfused_qemu``,
       ``requantize_saturation_trap``, ``rq_trap_first_element``, ``rq_trap_last_element``,
       ``rq_trap_resume_mid_group``, ``rq_trap_consumer_shadowed``, ``rq_legality``, ``rq_chain_timing``,
       ``rq_accuracy_onnx``, ``random_stream_rq``, ``custom_legality``, ``custom_sweep`` (0xd07c0001,
       0xd07c0002)
   * - Narrowing in place
     - ``rq_in_place_trap_m2``, ``rq_in_place_trap_m4``, ``rq_in_place_trap_m8`` (the snapshot at the
       trap holds the outputs below vstart and the original accumulators above), ``rq_in_place_saturate``,
       ``rq_in_place_legality``, ``narrow_overlap_low_e8``, ``narrow_overlap_low_e16``,
       ``narrow_overlap_high``
   * - Mixed and soak streams
     - ``random_stream_mixed_busy40``, ``random_stream_mixed_steady40``, ``random_stream_mixed_buserr``
       (every unit, every access form, trap enables and guard-page faults, with ``SCP_SEED`` replacing the
       seeds). ``soak_dense_interleave``, ``soak_dense_buserr`` (0x50a10001, 0x50a10002, 0x50a20001,
       0x50a20002), ``soak_mixed_interleave`` (0x50a30001, 0x50a30002), ``soak_kill_interleave``
       (0x63100012), ``soak_bound_waits`` (the eight seeds of ``SOAK5_SEEDS``),
       ``soak_scalar_write_banks`` (the eight seeds of ``SOAK6_SEEDS``), and the soak seeds kept
       as tests, described under Seed soaks. ``soak_dense_early_trap`` (0x5c0a0052),
       ``soak_mixed_early_trap`` (0x5c0a0060) and ``soak_dense_buserr_early_trap`` (0x5c0a00f2, behind
       0x5c0a00f0 and 0x5c0a00f1) are fresh soak seeds that stopped on the assertion ``early_trap_agrees``
       of ``scp_lsu_report``, each run under the name and memory of its soak test, since the memory draws
       its delays from that name.
   * - Convolution loop
     - ``conv_throughput``, ``conv_throughput_traps``, ``conv_throughput_reordering``,
       ``conv_throughput_traps_reordering``, ``conv_pipelined``, ``conv_pipelined_traps``,
       ``conv_pipelined_bounded``, ``conv_pipelined_traps_bounded``, ``conv_pipelined_reordering``,
       ``conv_pipelined_traps_reordering``: the 1x1 convolution at latency 40, trap enables clear and set,
       on in-order, bounded-wait and reordering memories, checked against NumPy exactly and onnxruntime
       within one LSB
   * - Gate-level cases
     - ``netlist_smoke``, ``netlist_reset`` (Gate-level checks), also run on the RTL under ``tb_top.sv``
       and under ``tb_netlist.v``

Figures logged by the tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sweep, kill and bus-error tests log how far they reached. Kill offsets count cycles from the
acceptance of the first younger load.

.. table::

   ======================================= ==========================================================================
   Test                                    Reached (``make test``)
   ======================================= ==========================================================================
   ``kill_ahead_sweep_issue``              kill at +2 to +27, 26 distinct offsets
   ``kill_ahead_sweep_burst``              kill at +24 to +41, 18 distinct, against R beats at +31 to +38 and drain
                                           writes at +38 to +45 in the episode without a trap
   ``kill_ahead_sweep_drain``              kill at +36 to +55, 20 distinct
   ``kill_ahead_sweep_drain_late``         kill at +53 to +74, 22 distinct. Over the four sweeps the kill lands on
                                           every cycle from +2 to +74 after the first younger load's acceptance, +1
                                           to +72 after the second's and +1 to +70 after the third's, against last
                                           drain writes at +45, +53 and +62 without a trap.
   ``kill_ahead_sweep_hold``               the late burst ended on 22 distinct cycles, from 24 before the kill to 15
                                           after it
   ``kill_ahead_reuse_issue``              kill at +2 to +40, 39 distinct, a handler load written ahead of the late
                                           load after all 39 kills
   ``kill_ahead_reuse_drain``              kill at +36 to +74, 39 distinct, a handler load ahead of the late load
                                           after all 42 kills, a register of a killed load written by the handler
                                           after 27
   ``kill_ahead_reuse_random``             24 of 30 episodes trapped, kill at +1 to +82 (40 distinct), 5 younger
                                           loads killed after their first write, a handler load ahead of the late
                                           load after 14 kills, a register of a killed load written by the handler
                                           after 4
   ``kill_ahead_random_forms``             on seeds 0x5cde0001 to 0x5cde0005, 19 of 25 episodes trapped and 2 younger
                                           loads killed after their first write
   ``bus_error_clear_*``                   the error handshake moved from 34 to 41 cycles after the clear was
                                           accepted, and the outcome changed between 37 and 38 cycles in both tests
   ``bus_error_read_write_close``          ``o_irq_buserr`` rose 3 cycles after the first error handshake
                                           (``bus_error_irq_rise`` in its log)
   ``response_without_execution``          the loads and the store answered 8 to 18 cycles after acceptance
   ``response_bound_scalar_results``       worst response 12 cycles after the last index EG of a busy indexed store
                                           was written (``response_without_destination`` in the log)
   ``response_bound_indexed_store_*``      every response before the store's last source read, -113 cycles at
                                           most in the idle test and -111 in the busy one
                                           (``response_after_last_source_read``). A store without a fault answers
                                           10 cycles after the first read of its last index EG, and a faulting one
                                           6 cycles after the last read of the index EG holding the fault.
   ======================================= ==========================================================================

Bus-error status reads
~~~~~~~~~~~~~~~~~~~~~~

The memory reports each SLVERR or DECERR to the reference model at its R or B handshake, in handshake
order with R ahead of B in one cycle, with the address the unit must capture (ARADDR + 32 x beat
number, or AWADDR). The window below is wider than the capture delay and the read edge of a CSR access
that *Scarp-VPU interface specification* gives under Bus errors. Where the status is
read while errors arrive (``random_stream_mixed_buserr``, ``bus_error_read_write_close``), an error
handshaken 8 or more cycles before the access is accepted counts as captured before it, and one
handshaken after its response rose as captured after it. An error in between may fall on either side,
in handshake order. When ``o_irq_buserr`` holds one level from two cycles before the acceptance to one
cycle after the response rose, that level decides ERR. Otherwise the access may return any allowed
value, and the value returned narrows the status the model carries on. These tests also check that
``o_irq_buserr`` rises within 8 cycles of an error handshaken while it is low, and falls only while a
write of ``scpbuserr`` is between acceptance and response.

Cover points
~~~~~~~~~~~~

The cover points are SVA ``cover property`` statements in ``dv/tb/tb_top.sv`` on the ports and the
write-bus and kill probes. The top-level build collects them with Verilator user coverage, and
``dv/tb/test_top_cover.py`` merges the files of every top-level case and prints the hit count of
each. It fails on a missing or unreadable coverage file. ``make coverage`` fails on a point with no
hits.

.. table:: Cover points (``dv/tb/tb_top.sv``)

   ========================================== =======================================================
   Label                                      Event
   ========================================== =======================================================
   ``cover_trap_cause_illegal``               Trap response handshake with cause 2
   ``cover_trap_cause_load_misaligned``       Trap response handshake with cause 4
   ``cover_trap_cause_load_access``           Trap response handshake with cause 5
   ``cover_trap_cause_store_misaligned``      Trap response handshake with cause 6
   ``cover_trap_cause_store_access``          Trap response handshake with cause 7
   ``cover_trap_cause_requantize_saturation`` Trap response handshake with cause 24
   ``cover_trap_cause_dot_overflow``          Trap response handshake with cause 25
   ``cover_trap_with_issue_offered``          Trap response handshake while an instruction is offered
   ``cover_trap_after_response_held``         Trap response handshake after ``i_resp_ready`` was low
   ``cover_issue_stall_queue_full``           Issue handshake after a stall on a full queue
   ``cover_issue_first_cycle_after_reset``    Issue handshake in the first cycle after reset
   ``cover_kill_with_write``                  Kill in the cycle of a register-file write
   ``cover_write_all_banks``                  Four banks written in one cycle
   ``cover_read_burst_8_beats``               Read burst of 8 beats
   ``cover_read_burst_ends_at_4k``            Read burst ending at a 4 KB boundary
   ``cover_write_burst_ends_at_4k``           Write burst ending at a 4 KB boundary
   ``cover_reads_outstanding_16``             16 reads outstanding
   ``cover_writes_outstanding_8``             8 writes outstanding
   ``cover_read_slverr``                      SLVERR read beat
   ``cover_read_decerr``                      DECERR read beat
   ``cover_write_response_error``             Error write response
   ``cover_read_out_of_order``                Read data out of ID order
   ``cover_reset_with_read_outstanding``      Reset with a read outstanding
   ``cover_irq_buserr_rise``                  ``o_irq_buserr`` rising
   ``cover_idle_fall``                        ``o_idle`` falling
   ``cover_idle_rise``                        ``o_idle`` rising
   ========================================== =======================================================

Unit and model tests
~~~~~~~~~~~~~~~~~~~~

Only the units whose behaviour is hardest to reach from the ports have a testbench of their own. All
run in ``make test`` and pass.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - Tests
   * - Reference model
     - ``dv/model``: every standard mnemonic against QEMU, fixed-seed streams at every SEW and policy, the
       encoder against the GNU assembler, ``scp.vqdot`` against NumPy, ``scp.vrq`` against the unfused
       sequence on QEMU (also in place), legality, traps, regions, the address range and CSRs, and the
       register-overlap rule of the RISC-V vector specification, section 5.2, at every vd for each
       narrowing form and for ``scp.vrq``
   * - Test programs
     - ``dv/tb/test_programs.py``, ``dv/tb/test_programs_forms.py``: the programs and streams of the
       top-level tests on the model against QEMU, and the fault programs against their expected trap lists
   * - ``scp_shadow``
     - ``dv/unit/shadow``: random rename, commit, release, retirement and rollback against a model in the
       testbench, no rename in the cycle after a kill, all 16 slots held when an instruction needs 8,
       reset in mid-traffic
   * - ``scp_seq``
     - ``dv/unit/seq``: random dispatch, reports, scoreboard, reads-done pointer, release and kills
       against a model, ``sat_busy`` and ``sat_pending`` (failing unless some cycle has only stores
       unfinished), reports of killed tags in the kill cycle, a full window, reset in mid-traffic
   * - ``scp_shadow`` with ``scp_seq``
     - ``dv/unit/shadow_seq``: the linked pair against a Python model, random streams of 500
       instructions with traps, pool pressure, slow units and response stalls, a full pool with an
       8-register writer while the oldest writer never finishes, back-to-back traps, resets in traffic
   * - ``scp_rq``
     - ``dv/unit/rq``: 230 batches against a plain-integer model of the five-step sequence, every vxrm,
       shifts 0 to 31, zero points at the limits, the most negative operands, masks, vstart inside an EG,
       the trap enable, backpressure, kills, reset in mid-traffic, chaining and throughput
   * - ``scp_issue`` decode
     - ``dv/unit/issue``: the legality verdict of ``scp_issue_dec`` against the model for the narrowing
       shifts and clips at every SEW, LMUL and vd against aligned and misaligned sources, and for
       ``scp.vrq`` at every LMUL
   * - ``scp_ram_1r1w``
     - ``dv/unit/ram``: random reads and masked writes against a golden array in five configurations
       (flops, the 48 x 256 register-file bank, a forced macro, 128 x 256, and 300 x 100 with a narrow
       last slice), same-address read and write, held read data. The 256 x 256 reorder buffer of
       ``scp_lsu`` is not one of them.

Targets
-------

The figures below were measured by ``make test`` on the RTL of this tree, each by the test named in the
last column.

.. list-table::
   :header-rows: 1
   :widths: 28 14 38 20

   * - Target
     - Required
     - Measured
     - Test
   * - Dependent ALU instruction, first EG written after its producer's first EG
     - 3 cycles
     - 2 cycles for ALU producers at LMUL 1 to 8, with and without an instruction between, behind a
       load at the window head and in three-deep chains up to LMUL 4. 3 cycles for a narrowing consumer,
       for a load producer and behind producers on the multiply, requantize, permutation and mask
       units. Missed with three LMUL 8 groups in flight: 6 cycles behind a head load, 64 with an
       instruction between, 6 to 67 in ``chain_random``. Load producers in ``chain_random`` take 3 to 5
       cycles at memory latency 0 and 40. With a ``vmv.x.s`` issuable in the cycle of the consumer's
       first step, 2 cycles behind an ALU producer and 3 behind the other units.
     - ``alu_chain_timing``, ``alu_chain_timing_units``, ``alu_chain_timing_move``,
       ``alu_chain_timing_three_groups``, ``chain_random``
   * - Fused requantize, first EG written after the dot product that feeds it
     - 9 cycles
     - 8 cycles, and 7 behind a dot product of four EGs with one to eight instructions after it
     - ``rq_chain_timing``, ``rq_chain_after_short_dot``
   * - MAC use in the 1x1 convolution loop, 64 channels, LMUL 4, 40-cycle memory
     - 85% of 32 MACs per cycle
     - See the next table. Missed on the reordering memory except by the pipelined loop with the trap
       enables set.
     - ``conv_throughput*``, ``conv_pipelined*``
   * - Clear-or-trap response after the reference event of the interface specification (or the
       previous response)
     - 12 cycles
     - Met by every response measured (Response bound check) except in the cases of ``BOUND_MISSES``:
       faulting masked stores checked element by element (up to 42 cycles after the last source read)
       and masked strided, segment and indexed stores with no active element (up to 40), both under
       Known issues. An illegal instruction behind a full window answers 1 cycle after the previous
       response is taken (``window_full_illegal``).
     - every top-level test, ``trap_timing_older_load``, ``response_bound_*``
   * - First handler instruction accepted after a trap response
     - 8 cycles
     - 2 cycles
     - every trap test
   * - Fused requantize within one LSB of onnxruntime QLinearMatMul
     - 99.9% of outputs
     - 100% of 1,024 outputs within one LSB, 1,023 exact, no miss
     - ``rq_accuracy_onnx``
   * - Unit-stride load stream at 40-cycle latency
     - 1 beat per cycle
     - 1.000 at LMUL 4 and 8 on the bounded-wait memory (3 and 4 of the 52 read bursts answered ahead of
       an older one), and on the unbounded reordering memory for the tests' own streams on both memory
       seeds only. Longer streams on the unbounded memory miss (Known issues).
     - ``load_stream_rate_target``, ``load_stream_rate``, ``load_stream_rate_bounded_m4``,
       ``load_stream_rate_bounded_m8``
   * - Unit-stride load stream at 100-cycle latency
     - 1 beat per cycle
     - 1.000 at LMUL 4 and 8 in order. Reordering across IDs without a bound on the wait, for the test's
       own stream on its seed: 1.000 at LMUL 4, 0.995 at LMUL 8, missed.
     - ``load_stream_rate_lat100``, ``load_stream_rate_lat100_reordering``
   * - Strided and indexed loads at latency 0 (16 reads outstanding)
     - 1 element per cycle
     - 0.960 (strided) and 0.955 (indexed) over three loads, 1.0 within each load. 0.338 and 0.336 at
       latency 40.
     - ``lsu_element_rate``

.. table:: MAC use in the convolution loop (``make test``)

   ===================================== ============ ============ ====== ==============
   Test                                  Trap enables Memory       Cycles MAC use
   ===================================== ============ ============ ====== ==============
   ``conv_throughput``                   clear        in order     2,286  89.6%
   ``conv_throughput_traps``             set          in order     2,396  85.5%
   ``conv_throughput_reordering``        clear        reordering   2,422  84.6%, missed
   ``conv_throughput_traps_reordering``  set          reordering   2,648  77.3%, missed
   ``conv_pipelined``                    clear        in order     2,178  94.0%
   ``conv_pipelined_traps``              set          in order     2,183  93.8%
   ``conv_pipelined_bounded``            clear        bounded wait 2,247  91.1%
   ``conv_pipelined_traps_bounded``      set          bounded wait 2,214  92.5%
   ``conv_pipelined_reordering``         clear        reordering   2,434  84.1%, missed
   ``conv_pipelined_traps_reordering``   set          reordering   2,385  85.9%
   ===================================== ============ ============ ====== ==============

Chaining beyond 3 cycles
~~~~~~~~~~~~~~~~~~~~~~~~

A head load or an instruction between, the producer and the consumer at LMUL 8 need 24 registers
against 16 shadow slots, so the consumer is renamed only after a release. Counted from the head load's
rename in cycle L, the producer is renamed in L + 1 and writes its first EG in L + 7. The consumer's
operand queue watches the write bus from the third cycle after its rename, so it must be renamed by
L + 4 to capture that EG. The first registers the release rule can free are the eight the load
supersedes, at its commit in L + 4, and they are allocated in L + 6 (L + 5 if the free-register
preselection took them in the same cycle). Behind a head load the consumer therefore reads the
producer's first EGs from the register file, which gives 6 cycles. With an instruction between, the
producer and that instruction hold all 16 slots, and nothing they supersede returns before the
producer's last read, about 32 cycles after its first.

An EG written by another unit is captured into the ALU operand queue at the end of its write cycle and
selected in the next cycle, so a consumer of a load is written in the third cycle at the earliest, and
in the fourth when that write loses its bank to the load's fourth EG. The load's write request leaves
the ``scp_lsu`` write buffer one cycle after its data is known, which costs a fifth cycle in some pairs
(``chain_random``, seeds 0xc4a10001 and 0xc4a10003, pairs ``chain_9`` to ``chain_15``). Only the unit's
own write request is selected in its write cycle, because the grant of another unit's request would put
the write arbitration back on the path into issue select.

Convolution loop cycles
~~~~~~~~~~~~~~~~~~~~~~~

Each convolution case logs a timeline of its loads, dot products and pixel ends, and sorts every cycle
in which the MAC writes no dot-product EG. The 128 dot products write 2,048 EGs, and 85% allows 2,409
cycles, so 361 may be lost. The tables give the lost cycles before the first dot-product write, between
dot products, inside dot products and after the last write. A gap between dot products is put down to
the weights when the load that feeds the dot product writes its last EG no earlier than 3 cycles before
the dot product's first write, and to the scalar core when the dot product was offered less than 8
cycles (the shortest path from acceptance to the first write) before the previous dot product's last
write.

The table below was taken on the tree before the AXI channels and the load write request of ``scp_lsu``
were registered, which adds about two cycles to every memory round trip. In that tree the first load's
AR leaves at cycle 7, its first R beat returns at 49 and the first dot product writes at 55, and the
last pixel's ``scp.vrq``, ``vse8.v`` and B response take 51 to 56 cycles after the last dot-product
write.

.. table:: Lost cycles of the loop (``make test``, tree before the AXI channels were registered)

   ===================================== ====== ====== ======= ====== =====
   Case                                  Cycles Before Between Inside After
   ===================================== ====== ====== ======= ====== =====
   ``conv_throughput``                   2,256  55     48      54     51
   ``conv_throughput_traps``             2,366  55     182     25     56
   ``conv_throughput_reordering``        2,435  55     104     177    51
   ``conv_throughput_traps_reordering``  2,575  55     288     128    56
   ===================================== ====== ====== ======= ====== =====

On the tree with the AXI channels registered and before the out-of-order drain of plain loads, the
timeline of the four cases put the idle cycles between dot products down to the weights for 15, 14,
122 and 162 cycles, to the scalar core for 0, 180, 0 and 127, and to other causes for 38, 2, 4 and 54,
in the order of the table.

With the trap enables set on the in-order memory, the scalar core sends nothing past a scalar
instruction until every older instruction has answered. The loop has two such points per pixel, the
``li`` block that sets the activations of quads 8 to 15 and the pointer increment after ``vse8.v``. The
``li`` blocks cost nothing, because a dot product whose accumulator bound rules out an overflow is
answered at commit (*Scarp-VPU microarchitecture*, section Accumulator bounds). At the pixel end
``scp.vrq`` owes its status: its last output EG is written 4 cycles after the last dot product, its
response and the store's follow 2 and 3 cycles later, the ``vmv.v.i`` and the next load answer 5 and 9
cycles after that, and the first dot product of the pixel, accepted in the next cycle, writes 8 to 10
cycles after its acceptance. Each of the seven pixel ends costs 24 to 26 cycles, 177 of the 182 cycles
between dot products in the table above.

On the reordering memory a burst can wait far past its 40 cycles. A weight load is renamed only once
the dot product two places ahead of it has read its weights, since the 16 shadow slots hold two
accumulator versions and two weight buffers, and its AR leaves about 70 cycles before its first EG is
needed. A burst held back longer stalls its dot product, and because the next loads wait for that dot
product to release registers, the R channel runs dry behind the stall (idle 253 cycles against 78 in
order). In the table above the clear case on this memory lost 100 cycles between dot products to the
weights and 4 to other causes, and 123 more inside dot products than in order. The figures move by tens
of cycles with any one-cycle change of timing, because every change
moves the memory's random picks. The 1-cycle gaps and the 4-cycle gap at each pixel start of the clear
in-order case have not been traced.

The pipelined loop (``dv/tests/cases/conv_loop_pipelined.S``) has the layer, data and weight loads of
the loop above. Even pixels accumulate in v8 and odd pixels in v12. The ``scp.vrq`` of pixel p runs in
place on its accumulators and is issued with its ``vse8.v`` after the second dot product of pixel
p + 1, and the pointer increment joins the ``li`` block of pixel p + 1, so every scalar instruction sits
behind a load and at least six dot products after the last ``scp.vrq``. The table below is of this
tree.

.. table:: Lost cycles of the pipelined loop (``make test``, the log of each case)

   ===================================== ====== ====== ======= ====== =====
   Case                                  Cycles Before Between Inside After
   ===================================== ====== ====== ======= ====== =====
   ``conv_pipelined``                    2,178  59     4       15     52
   ``conv_pipelined_traps``              2,183  59     4       15     57
   ``conv_pipelined_bounded``            2,247  59     9       79     52
   ``conv_pipelined_traps_bounded``      2,214  59     5       45     57
   ``conv_pipelined_reordering``         2,434  59     68      207    52
   ``conv_pipelined_traps_reordering``   2,385  59     93      128    57
   ===================================== ====== ====== ======= ====== =====

No cycle of the pipelined loop is put down to the scalar core. On the in-order and bounded-wait
memories each dot product chains behind its weight load and writes its last EG four or five cycles
after the load's last EG, and the R channel carries the 2,048 beats in 2,056 cycles (in order) and in
2,123 and 2,085 (bounded wait), so the loop runs at the memory's rate. The cycles before the first
write are the round trip of the first weight burst (AR at cycle 9, first R beat at 51). After the last
write, ``scp.vrq`` writes its last EG 4 cycles later and the store's B follows after the 40-cycle write
latency. With the trap enables set the store's AW waits 5 cycles more for the response of that
``scp.vrq``. On the in-order memory the gaps between dot products are four single cycles put down to
the weights. The 15 cycles lost inside dot products, and the longer losses on the bounded-wait memory,
where a weight burst is held up to 16 cycles, have not been traced. On the reordering memory the R
channel carries the beats in 2,299 and 2,228 cycles, a held weight burst stalls the dot product that
needs it, and the timeline puts 54 and 89 of the cycles between dot products down to the weights.

Coverage
--------

One run of ``make test`` leaves a Verilator coverage file for every top-level case.
``dv/tb/test_top_cover.py`` merges them with ``verilator_coverage`` into
``build/tb/coverage/merged.dat`` and records which cases were merged. ``make coverage`` runs
``dv/coverage_report.py`` on the merged file and needs no simulation of its own. It counts the line and
branch points of ``rtl/`` per unit, one point per source location, hit when any instance hit it. A
unit's row includes its submodules (``scp_alu`` counts every ``scp_alu*.sv`` file).

The target is 90% of the line points and 90% of the branch points of the whole design, and every cover
point hit. The report fails below either figure, on a missed cover point, on a missing or unreadable
coverage file, on a line it cannot parse, on data older than the RTL, on a top-level case missing from
the merge, and on an exclusion that matches no line. It writes every point not hit to
``build/tb/coverage/summary.txt``. ``dv/coverage_known`` lists misses accepted as known issues. It is
empty, and a listed miss that is met again fails the report.

.. list-table:: Exclusions (``dv/coverage_exclusions``)
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - The ``ifndef SYNTHESIS`` section of each RTL file
     - It holds the assertions and their bookkeeping, which the synthesized design does not contain.
   * - ``rtl/ram/sim/*.v``
     - Simulation models of the register-file macros, which belong to the PDK.

On this tree ``make coverage`` reported 97.4% of the line points (1,454 of 1,493) and 99.3% of the
branch points (1,466 of 1,476) of the whole design and hit all 26 cover points. The table per unit below was taken on an
earlier tree with 146 top-level cases, in which the exclusions removed 51 line and 62 branch points and
all 24 cover points were hit as well. Its whole-design row includes the RAM wrapper (1 line point and 2
branch points), which has no row of its own.

.. table:: Coverage per unit, tree with 146 top-level cases (``make test``, then ``make coverage``)

   ================================ =============== ====== ================= ========
   Unit                             Line points hit Lines  Branch points hit Branches
   ================================ =============== ====== ================= ========
   ``scp_alu``                      343 of 352      97.4%  213 of 214        99.5%
   ``scp_issue``                    266 of 277      96.0%  131 of 134        97.8%
   ``scp_lsu``                      227 of 227      100.0% 532 of 538        98.9%
   ``scp_mac``                      142 of 142      100.0% 108 of 108        100.0%
   ``scp_mask``                     87 of 87        100.0% 50 of 50          100.0%
   ``scp_perm``                     166 of 184      90.2%  152 of 154        98.7%
   ``scp_pkg`` functions            3 of 7          42.9%  0 of 0            100.0%
   ``scp_rq``                       48 of 48        100.0% 75 of 76          98.7%
   ``scp_seq``                      28 of 28        100.0% 52 of 52          100.0%
   ``scp_shadow``                   32 of 32        100.0% 60 of 60          100.0%
   ``scp_unit_*`` shared modules    35 of 35        100.0% 16 of 16          100.0%
   ``scp_vrf``                      34 of 34        100.0% 18 of 18          100.0%
   Whole design                     1,412 of 1,454  97.1%  1,409 of 1,422    99.1%
   ================================ =============== ====== ================= ========

Line coverage makes the top-level simulation about 1.6 times as slow: ``alu_cover_e8``,
``memory_latency_40`` and ``random_stream_traps`` took 34.1 s without it and 53.6 s with it
(``python3 -m pytest dv/tb/test_top.py -k``, the time of each case in its results file).

Mutants
-------

The mutants are deliberate test bugs: one-line faults of the RTL, each applied only to a copy of the
tree and never part of the design. ``dv/mutants.tsv`` holds them as id, file, recorded line, kind
(control or datapath), old text, new text, test and result. ``scripts/mutants.sh draw UNIT COUNT TEST``
draws lines of logic from the unit's RTL with ``shuf`` and picks one fault per line from a fixed list
of operators. The table holds three rows for each of the ten units, 15 in control logic and 15 in
datapath. Rows m013 and m015 left the table because their lines are gone, and m028 and m029 were drawn
in their place. Row m033 was not drawn: it drops bit 7 of each byte from the sticky bit of the ALU
shifter's rounding, which decides a result only when no lower bit of the element is set beside it. Four
other faults of the same lines, each applied to a copy of the tree and run with ``python3 -m pytest -q
dv/tb/test_top.py -k shift_round_bits``, also fail that case on the stored results: the round bit or
the kept bit taken over seven bits of each byte, the sticky bit without bit 0 of each byte, and a
sticky bit that leaves out the bit just below the round bit.

``scripts/mutants.sh run`` (``make mutants``) applies each row that is not waived to a copy under
``build/mutants`` and runs its test:

- A row is placed by its old text. The recorded line is used while it holds the text, then the only
  line of the file that does, then the nearest of several copies. A row whose text is gone, or whose
  nearest copies are equally far from the recorded line, fails the run. ``scripts/mutants.sh check``
  lists the rows that have moved, have several copies or cannot be placed.
- The simulator or unit testbench of a row is built first with no time limit (``SCP_BUILD_ONLY=1``).
  A row that does not build counts as no build, not as killed.
- The test then runs under a wall-clock limit of 900 s (``MUTANT_TIMEOUT``), or the 300 s limit of
  ``dv/unit/bench.py`` for a unit testbench. A time-out is not a kill.
- A failing test (assertion, check or watchdog) kills the row, and the same test must pass on the
  unchanged tree, which runs the tests of the rows on the shared simulator of ``make test``.
- A row whose test is ``eqy`` is an equivalence proof of the named module with the other modules as
  black boxes, run on ``JOBS`` jobs (``MUTANT_PROOF_JOBS``).

The rows run ``JOBS`` at a time (``MUTANT_JOBS``), each compiling on ``JOBS / MUTANT_JOBS`` jobs
(``MUTANT_BUILD_JOBS``), with the proofs started first, then the top-level rows, then the unit
testbench rows. Every simulator is compiled through ccache (``OBJCACHE=ccache``), so a mutant takes
from the cache the Verilator output files that its line leaves unchanged. A row that changes the set
of variables Verilator keeps changes the model's root header and recompiles all 74 output files. Of
the 15 top-level rows that are run, m010, m014, m023 and m024 do so. A row runs against a unit
testbench where one compiles the mutated file and catches the fault, because that builds one unit
instead of the whole top level.

==== ============================ ======== ===================================== ==========
Id   File                         Kind     Test                                  Result
==== ============================ ======== ===================================== ==========
m001 ``rtl/scp_issue.sv``         control  ``reset_then_load``                   waived
m002 ``rtl/scp_issue_opv.sv``     control  ``custom_legality``                   killed
m003 ``rtl/scp_issue_csr.sv``     datapath ``csr_order``                         killed
m004 ``rtl/scp_shadow.sv``        control  ``dv/unit/shadow``                    killed
m005 ``rtl/scp_shadow.sv``        control  ``dv/unit/shadow``                    killed
m006 ``rtl/scp_shadow.sv``        control  ``dv/unit/shadow``                    killed
m007 ``rtl/scp_seq_window.sv``    control  ``dv/unit/seq``                       killed
m008 ``rtl/scp_seq_window.sv``    control  ``dv/unit/seq``                       killed
m009 ``rtl/scp_seq_window.sv``    datapath ``dv/unit/seq``                       killed
m010 ``rtl/scp_vrf.sv``           control  ``alu_smoke``                         killed
m011 ``rtl/scp_vrf.sv``           control  ``alu_smoke``                         killed
m012 ``rtl/scp_vrf_bank.sv``      datapath ``alu_smoke``                         waived
m014 ``rtl/scp_alu_wbuf.sv``      datapath ``alu_smoke``                         killed
m016 ``rtl/scp_lsu_rob.sv``       control  ``memory_latency_0``                  killed
m017 ``rtl/scp_lsu.sv``           control  eqy ``scp_lsu``                       equivalent
m018 ``rtl/scp_lsu_st.sv``        control  ``memory_latency_0``                  killed
m019 ``rtl/scp_mask_elem.sv``     datapath ``dv/unit/rq``                        killed
m020 ``rtl/scp_mask_elem.sv``     control  eqy ``scp_alu``                       equivalent
m021 ``rtl/scp_mask_elem.sv``     datapath ``dv/unit/rq``                        killed
m022 ``rtl/scp_mac_mul.sv``       datapath ``random_stream_mac``                 killed
m023 ``rtl/scp_unit_operands.sv`` datapath ``random_stream_mac``                 killed
m024 ``rtl/scp_mac_mul.sv``       datapath ``random_stream_mac``                 killed
m025 ``rtl/scp_rq_sum.sv``        datapath ``dv/unit/rq``                        killed
m026 ``rtl/scp_rq_clip.sv``       datapath ``dv/unit/rq``                        killed
m027 ``rtl/scp_rq_clip.sv``       datapath ``dv/unit/rq``                        killed
m028 ``rtl/scp_alu.sv``           control  ``alu_smoke``                         killed
m029 ``rtl/scp_alu_adder.sv``     datapath ``alu_smoke``                         killed
m030 ``rtl/scp_perm_wbuf.sv``     control  ``perm_cover_e16``                    killed
m031 ``rtl/scp_perm_reduce.sv``   datapath eqy ``scp_perm_reduce``               equivalent
m032 ``rtl/scp_perm_plan.sv``     datapath ``perm_cover_e16``                    killed
m033 ``rtl/scp_alu_lane.sv``      datapath ``shift_round_bits``                  killed
==== ============================ ======== ===================================== ==========

In the CI run of this tree ``make mutants`` killed 26 of the 31 rows and proved 3 equivalent with eqy.
The two waived rows are not run, and none survived.

.. table:: Rows not killed

   ==== ========== ============================================================================================
   Row  Result     Reason
   ==== ========== ============================================================================================
   m001 waived     ``hold_r`` stalls decode only while an older instruction is unresponded, and none is after
                   reset, so its reset value is never seen.
   m012 waived     ``FORCE_MACRO`` only decides for arrays up to 4,096 bits, and a bank copy holds 16,384, so
                   both values elaborate to the same macros.
   m017 equivalent The changed input is never read.
   m020 equivalent The changed output only feeds an assertion.
   m031 equivalent A minimum that takes the first operand on a tie returns the same value.
   ==== ========== ============================================================================================

The top-level tests are named without the ``dv/tb/test_top.py::test_case[...]`` of the table, and the
unit testbenches by their folder. m002 runs against ``custom_legality``, which sends the unassigned
custom-2 operand forms. The ``scp_mask_elem`` rows m019 and m021 run against ``dv/unit/rq``, which
compiles ``scp_mask_elem`` with ``scp_rq``.

Planted faults
--------------

Planted faults are deliberate test bugs that remove one rule each, to show that a named test or proof
catches its loss. They are applied only to a copy of the tree and are never part of the design. The rows
of ``dv/planted.tsv`` are applied with ``scripts/planted.sh ID [--no-assert] -- COMMAND`` to a copy
under ``build/planted``, which fails unless the old text matches exactly one line. The faults marked
"copy" below are not rows of the table and were applied to a copy of their own. A top-level test was run
with ``python3 -m pytest -q dv/tb/test_top.py -k CASE`` in the copy, and every test named passes on the
unchanged tree. The Murphi counterexamples of the same rules are in *Scarp-VPU design review*, section
Model checking.

.. list-table:: Faults against the tests
   :header-rows: 1
   :widths: 16 32 20 32

   * - Fault
     - Change
     - Test
     - Result on the copy
   * - Writer condition (copy)
     - ``rtl/scp_seq_board.sv``: ``o_reg_written[p] = &eg_ready_r[p*EG_PER_REG+:EG_PER_REG];`` becomes
       ``o_reg_written[p] = 1'b1;``
     - ``release_writer_late``
     - Fails. The add writes the divide's register p16 first, and the divide's last write at cycle 302
       stops the run on ``a_write_once`` of ``scp_vrf``.
   * - ``pointer_kill``
     - ``rtl/scp_seq.sv``: the kill does not move the reads-done pointer back
     - ``release_kill_pointer``
     - Fails. The kill at cycle 367 stops the run on ``a_rd_inside`` of ``scp_seq``. Built with
       ``--no-assert``, the reader's v16 differs from the model in 955 bytes from EG 2 on. The other two
       runs of the test fail both ways as well. ``release_resume_prestart`` passes on the copy.
   * - Tail-agnostic splat (copy)
     - ``rtl/scp_shadow.sv``: ``i_dec_uop.vstart == '0 && i_dec_uop.vtype.vta &&`` becomes
       ``i_dec_uop.vstart == '0 &&``
     - ``dot_overflow_trap``
     - Fails. The dot product at ``dot_last``, behind ``vmv.v.i v5, 0`` at vl 31 under tu, answers clear
       at cycle 299 where the model expects cause 25 at element 31.
   * - ``ahead_copy_kill``
     - ``rtl/scp_lsu_table.sv``: the kill term of the copy a load is drained ahead from is removed
     - the nine ``kill_ahead_sweep_*`` and ``kill_ahead_random_*`` tests, ``kill_ahead_reuse_issue``,
       ``kill_ahead_reuse_drain``, ``kill_ahead_reuse_random``
     - Ten of the twelve fail on ``ahead_copy_live`` of ``scp_lsu_table`` (``kill_ahead_sweep_drain``
       at 12,090 ns, ``kill_ahead_sweep_issue`` at 46,230 ns, ``kill_ahead_reuse_drain`` at 12,690 ns,
       ``kill_ahead_reuse_issue`` at 50,970 ns, ``kill_ahead_reuse_random`` at 70,260 ns).
       ``kill_ahead_sweep_drain_late`` and ``kill_ahead_sweep_hold`` pass. Built with ``--no-assert``,
       all twelve pass.
   * - ``reset_bitmap``
     - ``rtl/scp_shadow.sv``: reset leaves the pending-release bitmap as it was
     - ``reset_release_pending``, ``release_bus_error_pending``, unit benches
     - Both top-level tests and ``dv/unit/shadow_seq`` fail on ``a_owner_disjoint`` in the first cycle
       after reset, because the random initial state leaves bits set. ``dv/unit/shadow`` passes, because
       it starts from zero state. Without assertions both top-level tests stop on their watchdog.
   * - ``reset_pointer``
     - ``rtl/scp_seq.sv``: reset leaves the reads-done pointer as it was
     - as above
     - Both top-level tests, ``dv/unit/seq`` and ``dv/unit/shadow_seq`` fail on ``a_rd_inside``. Without
       assertions ``release_bus_error_pending`` stops on its watchdog and ``reset_release_pending``
       passes.
   * - ``bitmap_drop``
     - ``rtl/scp_shadow.sv``: a register that waits more than one cycle for its writer leaves the bitmap
       and is lost
     - as above
     - Both top-level tests, ``dv/unit/shadow`` and ``dv/unit/shadow_seq`` fail on ``a_owner_cover``.
       Without assertions ``release_bus_error_pending`` fails its own check that a younger writer gets
       the load's registers (p24 to p31), and ``reset_release_pending`` passes.
   * - ``bitmap_duplicate``
     - ``rtl/scp_shadow.sv``: a drained register stays in the bitmap and is freed again after it is
       given out
     - as above
     - Both top-level tests, ``dv/unit/shadow`` and ``dv/unit/shadow_seq`` fail on
       ``a_owner_disjoint``. Without assertions both top-level tests stop on their watchdog.
   * - Decode register left out of the local count (copy)
     - ``rtl/scp_issue.sv``: ``unresp_r + UNRESP_W'(dec_valid_r) - UNRESP_W'(cmt_take)`` in ``lq_ahead``
       becomes ``unresp_r - UNRESP_W'(cmt_take)``
     - ``decode_answer_behind_decode_register``, ``decode_answer_discarded_by_trap``
     - Both fail. In the first the ``vsetvli`` behind the strided load is answered while the load waits
       in the decode register, so at cycle 62 the load's response carries vl 128. In the second the
       ``vsetvli`` is answered ahead of the dot product, whose trap the model expects at cycle 80.
   * - vl kept on a trap (copy)
     - ``rtl/scp_issue.sv``: ``vl_r <= i_rollback.vl;`` becomes ``vl_r <= vl_r;``
     - ``decode_answer_discarded_by_trap``
     - Fails. The handler reads vl 16, set by the discarded ``vsetvli``, at cycle 364 where the model
       expects 256.
   * - Local queue kept on a trap (copy)
     - ``rtl/scp_issue.sv``: ``.i_clear(rollback)`` of the local-queue pointers becomes ``.i_clear(1'b0)``
     - ``decode_answer_discarded_by_trap``
     - Fails. The discarded ``vsetvli`` is answered at cycle 354, after the trap response, with no
       instruction outstanding.

Every fault is caught by a test of ``make test``. Without assertions ``reset_release_pending`` misses
``reset_pointer`` and ``bitmap_drop``, which is listed under Known issues.

With ``ahead_copy_kill`` applied and the simulator told to go on after a failed assertion
(``+verilator+error+limit``), programs of reuse, random and sweep episodes with a plain load between
the late load and the trap failed ``ahead_copy_live`` 35 times, each in the cycle after the kill cycle
and never in two cycles in a row. Five of these programs, with three of the failures, were run on the
copy built with ``--no-assert`` and on the unchanged tree while every port and the whole ``vrf_wbus``,
data included, were recorded in every cycle. The two records were the same, and every program matched
the model on both. In one of the three failures the load between the late load and the trap had been
written out of order until the cycle before the kill cycle.

In ``release_writer_late`` the other 15 shadow slots are held by an m8 divide and three moves behind it,
whose superseded registers stay unreleased while the divide holds the reads-done pointer. On the
unchanged tree the add is accepted at cycle 196 while the divide writes p16 from cycle 200 to 302, and
gets p16 with its first write at cycle 310. In ``release_kill_pointer`` an m8 ``scp.vqdot.vv`` overflows
at its last body element, after the pointer has passed the five ``vsetvli`` behind it, and the handler
sends a reader of v16 and v24, with v16 loaded at 100-cycle latency, and fresh groups on the reused
tags. The test requires a fresh group accepted before the reader's first write to get an old v24
register (p32 to p39, given to ``vid.v`` at cycle 479 on the unchanged tree), so that the case is known
to be reached. It runs the program again at latency 40 and a second program at m2 with vstart left at
63, where one of nine fresh groups must get an old v6 register. Both programs come from a seeded random
search on the faulty copy, which is not part of the suite.

Formal proofs
-------------

``make formal`` proves properties of ``scp_shadow`` and ``scp_seq`` together with SymbiYosys. The
harness ``dv/formal/scp_window_proof.sv`` contains ``scp_window_env``, which connects the two units as
``scp_vpu`` does and stands in for decode and the functional units. It turns free choices into legal
stimulus: instructions for the ALU, the LSU or no unit with aligned groups of 1, 2, 4 or 8 registers,
traps from decode or from a unit's status report, dispatch and commit backpressure, and the reports
and register-file writes a unit could legally make. A unit reports only entries dispatched to it, each
report once, and reports done only after every EG of the entry's group is written, once each, on its
bank. A killed entry may still report until the units see the kill, one cycle after the trap response,
and may still write only in the trap-response cycle. A quiet load (unmasked, agnostic tail) whose status
is clear reads no register.

The environment keeps its own record of the window, of the committed map and of the EGs written since
each physical register was last allocated, and the properties compare the design with that record,
reading the pool, speculative set, pending-release bitmap, maps and preselection of ``scp_shadow`` and
the window and pointers of ``scp_seq``. Yosys reads only immediate assertions, so every property is
written once, in a macro of ``dv/formal/scp_formal.svh``, as an immediate assertion for the solver
(``f_`` labels) and a concurrent assertion for Verilator (``a_`` labels).

``make formal`` writes a copy of ``rtl/scp_pkg.sv`` to ``build/formal`` with 8 shadow slots (40 physical
registers), a window of 4 entries and 4-bit tags, and fails if the three constants are not found.
Neither unit has a parameter, so the package copy is the only way to set the sizes, and the RTL is read
unchanged. The 32 architectural registers, four EGs per register, four banks and groups of up to 8
registers are kept, so an 8-register group still needs every shadow slot.

Tasks
~~~~~

Every task of ``dv/formal/scp_window_proof.sby`` uses the ``smtbmc`` engine under a limit of ten
minutes, and ``make formal`` fails on a failed, undecided or timed-out task and on an unreached cover.
An induction of length 1 assumes the properties in one cycle and proves them in the next, so a property
proved with only proved properties assumed holds in every state reachable from reset.

.. table:: Tasks (``make formal``, every task passes)

   ================= ================ ======== ===========================================================
   Task              Mode, depth      Solver   Proves
   ================= ================ ======== ===========================================================
   ``order``         k-induction, 1   Bitwuzla the order properties, assuming nothing
   ``owner_core``    k-induction, 1   Bitwuzla ``pick_free``, assuming the order properties
   ``owner_known``   k-induction, 1   Bitwuzla ``writer_known``, assuming three core invariants and two steps
   ``owner_all``     k-induction, 1   Bitwuzla ``owner_cover``, assuming four core invariants and four steps
   ``owner_rank``    k-induction, 1   Bitwuzla ``pick_ordered``, assuming ``pick_free`` and two steps
   ``owner_free``    k-induction, 1   Bitwuzla steps 1 to 3, assuming the core invariants
   ``owner_pool``    k-induction, 1   Bitwuzla steps 4 to 6, assuming the core invariants
   ``owner_pick``    k-induction, 1   Bitwuzla steps 7 to 10, assuming the core invariants
   ``owner``         bounded, 4       Yices    every ownership property, core and step, from reset
   ``cover``         cover, 10        Yices    the covers
   ``cover_deep``    cover, 11        Yices    the covers with every group of one register (``SCP_LMUL_MAX`` 0)
   ================= ================ ======== ===========================================================

``owner_known`` assumes ``owner_disjoint``, ``speculative_exact`` and ``unfinished_kept`` in the same
cycle and the steps ``scoreboard`` and ``alloc_free`` in the cycle before. ``owner_all`` assumes
``arch_distinct`` and ``owner_disjoint`` in the same cycle and ``speculative_exact``, ``maps``,
``release_once``, ``alloc_free``, ``rollback_exact`` and ``drain_next`` in the cycle before.
``owner_rank`` assumes ``pick_free`` in the same cycle and ``pick_follows_pool`` and ``pick_complete``
in the cycle before. The step tasks assume the core invariants and the order properties in every cycle,
the lower-numbered steps in the same cycle and the higher-numbered ones in the cycle before. The split
is sound because every step is proved by one task, so the first step to fail on any run would
contradict the task that proves it.

The steps, ``writer_known``, ``owner_cover`` and ``pick_ordered`` therefore hold on every run on which
the assumed core invariants hold. The other core invariants (``arch_distinct``, ``owner_disjoint``,
``speculative_exact``, ``group_distinct``, ``maps``, ``unfinished_kept``, ``read_kept``) are proved
only 4 cycles deep by ``owner``, which reaches no release, reallocation or kill. The deeper cases are
reached by the covers, and every property is checked at full size by the Verilator run below.
Restricting the stimulus in ``cover_deep`` only removes behaviour, so a case reached there is reachable
in the machine of the proofs.

The harness can also run the induction of one core invariant alone (``SCP_OWNER_CORE``, with
``SCP_USE`` and ``SCP_STEP_USE`` choosing the assumptions). Run that way outside ``make formal``, the
inductions of ``arch_distinct``, ``owner_disjoint``, ``maps`` and ``unfinished_kept`` gave no result
within 400 to 600 s with Bitwuzla or Yices, ABC's ``pdr`` decided no core invariant in about 5 minutes,
and the counterexamples of runs that assumed too little came only from unreachable states, so no
strengthening invariant was found. A bounded search from reset stalls at cycle 5.

Properties
~~~~~~~~~~

.. list-table:: Order properties (``order``)
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Checked
   * - ``commit_known``, ``commit_trap``, ``arch_map``
     - No group becomes architectural while an older instruction may still trap. Only the oldest
       uncommitted entry commits, and only once it cannot trap any more. It kills exactly when its status
       or decode reports a trap. The committed map changes only at those commits.
   * - ``reads_done_inside``, ``reads_done_reported``
     - The reads-done pointer stays inside the window and never passes an entry that has not reported
       its last read, unless it is a quiet load whose clear status has arrived, also on reused tags after
       a kill has moved the pointer back.
   * - ``release_at_pointer``
     - Registers are released only for the committed entry the pointer passes, and exactly its
       superseded registers.
   * - ``window_count``, ``rename_tag``, ``commit_pointer``, ``retire_in_order``,
       ``dispatch_in_order``, ``kill_follows``, ``kill_tag``
     - Rename is ready exactly when the window has room, with the next tag. The commit candidate is the
       oldest uncommitted entry. Only the head retires, once committed, passed by the pointer and done.
       Each unit is offered its oldest undispatched entry. The kill reaches the units exactly one cycle
       after the trap response, with its tag.
   * - ``response_ready``, ``reads_done_advances``, ``retire_next``
     - An entry at the commit point that cannot trap any more presents its response in that cycle. The
       pointer moves on from an entry that has made its last read, and a head that may retire retires,
       in the next cycle.
   * - ``env_pointers``, ``env_window``, ``env_records``, ``env_status``, ``env_order``,
       ``env_reports``, ``env_kill``, ``env_arch_map``
     - The design's window agrees with the environment's record.

.. list-table:: Core invariants of ownership
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Checked
   * - ``owner_disjoint``, ``owner_cover``, ``arch_distinct``
     - Every physical register is in exactly one of the free pool, the committed set, the superseded
       registers not yet released, the speculative set and the pending-release bitmap. The committed map
       names distinct registers.
   * - ``speculative_exact``, ``group_distinct``, ``maps``
     - The speculative set is exactly the groups of the uncommitted entries, which are distinct and
       disjoint. The speculative map and the superseded registers follow from the committed map and the
       uncommitted entries in program order.
   * - ``pick_free``, ``pick_ordered``
     - The preselected registers are the lowest of a subset of the pool, in order.
   * - ``unfinished_kept``, ``writer_known``
     - A register whose writer has not written all its EGs is not free and belongs to that writer. A
       register that is not free is written, or its writer is in the window and has not finished it.
   * - ``read_kept``
     - A register that an entry may still read is neither free nor pending, is not given to a younger
       entry or superseded by an unreleased older one, and its ready bits are only EGs written since it
       was allocated.

.. list-table:: Ownership steps, numbered in order
   :header-rows: 1
   :widths: 14 26 60

   * - Task
     - Steps
     - Checked
   * - ``owner_free``
     - ``scoreboard``, ``release_once``, ``alloc_free``
     - No chained consumer is granted a read of an EG before it is written. A released register is
       freed once. A renamed group takes its registers from the pool.
   * - ``owner_pool``
     - ``rollback_exact``, ``alloc_leaves_pool``, ``drain_next``
     - A trap returns to the pool exactly the registers of the younger entries and those that drain in
       that cycle. Renamed registers leave the pool. A pending register whose four EGs are written is
       free in the next cycle.
   * - ``owner_pick``
     - ``pick_follows_pool``, ``pick_complete``, ``wide_renamed``, ``idle_pool``
     - After a cycle without a rename the preselection holds the lowest registers of that cycle's pool.
       An 8-register instruction is renamed when 8 registers are preselected, the window has room and
       no trap is at the commit point or was in the cycle before. An empty window with nothing pending
       has every shadow slot free.

The bounds of progress are composed from these steps and are not proved as one property. The response
leaves the window one cycle after the status report or after the previous response is taken
(``response_ready``), which leaves the rest of the 12 cycles to the units and ``scp_issue``. An
8-register instruction that finds every slot held waits for the older entries to commit, for the
pointer to pass them at one entry per cycle, for their superseded registers to drain and for one
preselection cycle, at most W(U + 1) + 3 cycles for a window of W entries and units that finish each
entry within U cycles.

Covers and simulation
~~~~~~~~~~~~~~~~~~~~~

.. table:: Covers (reached at the cycle given)

   ==================== ===== ====================================================================================
   Cover                Cycle Case
   ==================== ===== ====================================================================================
   ``wide_after_full``  4     An 8-register instruction renamed after it was offered with every slot held (``cover`` only)
   ``chained_kill``     5     A kill while a younger consumer of the trapping instruction's destination is dispatched
   ``quiet_pass``       5     The pointer passing a quiet load that has not reported its last read
   ``release_retire``   6     A release in the cycle of a retirement
   ``reallocated``      7     A released register given out again
   ``pointer_back``     7     A kill that moves the reads-done pointer back
   ``reuse_kill``       10    A kill while a consumer reads a register of the trapping instruction that was released,
                              given out again to it and partly written by it (``cover_deep`` only)
   ==================== ===== ====================================================================================

``dv/formal/sim_harness.py``, run by ``make formal`` beside the proofs, builds the harness with
Verilator at the full sizes (16 shadow slots, a window of 16), where ``scp_formal_sim`` draws the
choices at random with traps kept rare. It runs 40,000 cycles for each of three named seeds from random
initial state and checks the concurrent copies of every property and the RTL's own assertions in every
cycle. A run fails unless renames, commits, kills, retirements, releases and pointer passes over quiet
loads ahead of their ``rdone`` all occurred. It passes.

Planted faults of the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each group of properties was shown to catch a planted fault (Planted faults). A fault of the order
properties was run with ``scripts/planted.sh ID -- make formal FORMAL_TASKS=order FORMAL_SIM=``, a fault
of a step or of an induction-proved invariant with its task in ``FORMAL_TASKS``, and a fault of the
other core invariants with ``scripts/planted.sh ID -- python3 -m pytest -q dv/formal/sim_harness.py``.

.. list-table::
   :header-rows: 1
   :widths: 20 36 44

   * - Fault
     - Change
     - Result on the copy
   * - ``commit_early``
     - ``rtl/scp_shadow.sv``: a trappable candidate counts as known before its status arrives
     - ``order`` fails on ``commit_known``. As a bounded search of 8 cycles it fails at cycle 2.
   * - ``pointer_kill``
     - ``rtl/scp_seq.sv``: the kill does not move the reads-done pointer back
     - ``order`` fails on ``reads_done_inside``. The bounded search fails at cycle 6.
   * - ``release_uncommitted``
     - ``rtl/scp_seq.sv``: the pointer releases the registers of an uncommitted entry
     - ``order`` fails on ``release_at_pointer``. ``owner_free`` passes, because it assumes that
       property.
   * - ``ready_on_alloc``
     - ``rtl/scp_seq_board.sv``: a renamed register is marked written
     - ``owner_free`` fails on ``scoreboard``. The Verilator run fails on ``a_scoreboard`` within 10
       cycles for every seed.
   * - ``drain_stuck``
     - ``rtl/scp_shadow.sv``: a pending register does not drain into the pool
     - ``owner_all`` fails on ``owner_cover``, and the Verilator run on ``a_drain_next`` within 1,510
       cycles. ``owner_pool`` passes, because it assumes ``owner_cover``. ``owner`` was not run.
   * - ``bitmap_duplicate``
     - ``rtl/scp_shadow.sv``: a drained register stays in the bitmap
     - The Verilator run fails on ``a_owner_disjoint`` within 152 cycles for every seed.
   * - ``pick_stale``
     - ``rtl/scp_shadow.sv``: the preselection set is not refreshed from the pool
     - ``owner_rank`` fails on ``pick_ordered``. ``pick_free`` holds, because the pool shrinks only at
       a rename.
   * - Allocated registers kept in the preselection set (copy)
     - ``rtl/scp_shadow.sv``: ``pick_pool_r & ~alloc_mask : pool_r;`` becomes ``pick_pool_r : pool_r;``
     - ``owner_core`` fails on ``pick_free``.
   * - Killed registers not returned (copy)
     - ``rtl/scp_shadow.sv``: ``pool_nxt = pool_nxt | speculative_nxt;`` becomes ``pool_nxt = pool_nxt;``
     - ``owner_known`` fails on ``writer_known``. The fault also breaks ``owner_cover``.

A step task therefore catches only a fault that leaves the core invariants and the order properties
intact, such as ``ready_on_alloc``. A fault that breaks a core invariant other than ``pick_free``,
``pick_ordered``, ``owner_cover`` or ``writer_known`` is left to the 4-cycle ``owner`` search and the
Verilator run.

Murphi models
-------------

``make model`` compiles each model of ``dv/murphi`` with Rumur (``--threads JOBS``), builds the C with
``-O2 -mcx16`` and runs it, failing on an error, a deadlock or a run past five minutes. The target runs
outside CI. The contents of the models, the rules each counterexample shows to be needed and the tests
those counterexamples became are in *Scarp-VPU design review*, section Model checking.

.. table::

   =================== ================================= ======= =============================================
   Model               Size                              States  Left out
   =================== ================================= ======= =============================================
   ``scp_issue_msg``   3 instructions in flight          496     the response and handler bounds of the RTL
                                                                 (only the protocol's own bound is checked)
   ``scp_issue_pipe``  issue, local and response queues  99,241  vtype, vstart, CSR reads, ``vxsat`` and
                       of 2, a window of 2                       ``vcsr`` waits, fault-only-first loads, the
                                                                 unit pipelines and reset
   ``scp_commit_pipe`` 2 architectural registers, 2      511,440 Stores. With them the model has 2,593,952
                       shadow slots, a window of 3               states and runs past the five-minute limit.
                                                                 Every window entry therefore holds a new
                                                                 register, so no entry commits without a
                                                                 write. ``release_store_backpressure`` covers
                                                                 the store case. Element and register groups,
                                                                 bank conflicts, unit pipelines and more than
                                                                 one read per instruction are not modelled.
   ``scp_lsu_order``   2 addresses, 2 table entries, 2   209,540 A third table entry (3,426,540 states, cut for
                       read IDs with one reorder slot            its run time on a loaded machine), so orderings
                       each, 1 write outstanding                 that need three entries in flight are left to
                                                                 ``memory_same_bytes`` and the random memory
                                                                 streams. Bursts of more than one beat,
                                                                 several writes outstanding, cycles,
                                                                 fault-only-first loads, scalar accesses and
                                                                 reset are not modelled.
   =================== ================================= ======= =============================================

Every model reports no error in ``make model JOBS=2``.

Synthesis and timing
--------------------

``make synth`` runs the synthesis of the stock OpenROAD flow for ASAP7 (``FLOW_HOME``) with
``syn/config.mk`` and ``syn/constraint.sdc``: the slang front end, ``SYNTH_ARGS = -noabc -noshare``,
and each unit mapped on its own (``SYNTH_HIERARCHICAL``). ``make sta`` times the netlist with OpenSTA
before placement, setup and hold at the slow and the fast corner, and fails on a negative slack. It
takes the constraints of the layout runs (Port constraints), except that the reset port has no driving
cell. Before placement the reset port drives every unit with no buffer between, so that net is timed
as ideal, and the buffers and gates behind it inside the units are timed like any other path. ``make sta`` also lists the worst path of each pair of start and end
units. ``make synth UNIT=scp_<unit> FLOW_VARIANT=whole`` synthesizes one unit whole, ``make synth
UNIT=<run>`` one layout run, and ``make sta`` takes the same ``UNIT`` and ``FLOW_VARIANT``, or another
netlist in ``NETLIST``.

Whole block
~~~~~~~~~~~

The whole block of this tree was synthesized with ``make synth`` (1,062,176 cells, each unit mapped on
its own) and timed with ``make sta``. It meets the 2,500 ps clock with no failing endpoint:

.. table:: ``make sta`` on the whole block (ps)

   ====== ============ ===========
   Corner Setup slack  Hold slack
   ====== ============ ===========
   Slow   207.1        52.3
   Fast   944.9        1.7
   ====== ============ ===========

The worst setup path runs from the bypass register of a ``scp_vrf`` bank through ``rdata`` into the
carry-save sums of the ``scp_mac`` multiply stage, with 207.1 ps, and leaves ``scp_vrf`` at 558.7 ps,
within the 670 ps of ``rdata``. A path inside ``scp_mac``, from its operand queue to the same sums,
comes next with 231.1 ps. The write path, from the write buffer of ``scp_mask`` (``o_done_tag``)
through the write arbitration of ``scp_vrf`` to the read-request state of ``scp_alu``, has 312.4 ps. It
leaves ``scp_mask`` at 140.6 ps against the 380 ps of ``wreq`` and ``scp_vrf`` at 913.9 ps against the
1,050 ps of ``wbus``, so the register file takes 773.3 ps of its 670 ps here, because every unit that
captures the write bus loads the net. The last gate of that ``wbus`` bit drives 37 inputs, 25 of them
in the four ALU slots, and takes 170.0 ps. The worst path inside ``scp_lsu`` has 422.3 ps. The paths
from ``i_rst_n`` have 754.2 ps of setup slack at the slow corner and 47.6 ps of hold slack at the fast
corner (to ``o_resp_valid``). The worst hold path runs from the write data register of a register-file
bank to a macro data pin, whose hold time is 50 ps. ``make netlist-test`` and ``make netlist-reset``
pass on this netlist (Gate-level checks).

The figures before placement move by tens of picoseconds between syntheses of unchanged modules. On the
tree before the ALU's write request valid left from a register of its own, the same write path left
``scp_vrf`` after 738.0 ps and the worst path inside ``scp_lsu`` had 485.5 ps, with the RTL of both
units as now. The slot RTL of ``scp_alu`` is also unchanged, and its captures load each ``wbus`` bit
with 12.9 fF at most in the unit synthesis of that tree (``make synth UNIT=scp_alu FLOW_VARIANT=whole``)
and with 13.5 fF at most in that of this tree, on a different bit.

Units alone
~~~~~~~~~~~

Each unit was synthesized whole with ``make synth UNIT=scp_<unit> FLOW_VARIANT=whole`` and timed with
``make sta UNIT=scp_<unit> FLOW_VARIANT=whole``. The trees differ per unit, as the last column says.

.. table:: Units alone

   ============== ======= =========== =========================================================================
   Unit           Cells   Setup slack Tree and worst path
   ============== ======= =========== =========================================================================
   ``scp_alu``    184,841 172.1 ps    This tree. From ``i_wbus`` through the captures of a slot and the read
                                      arbitration to ``o_rreq``. The write request leaves at 172.1 ps, with
                                      207.9 ps to spare within the 380 ps of ``wreq``. Worst hold slack
                                      26.9 ps at the fast corner.
   ``scp_mac``    107,085 89.5 ps     Tree with the running total in the multiply stage, before the
                                      multiplicand reuse of the widening forms.
   ``scp_rq``     114,541 426.1 ps    Tree after the split of the queue, before the stage registers moved into
                                      the datapath modules.
   ``scp_vrf``    112,943 161.6 ps    Earlier tree, split into banks and read returns with a valid-qualified
                                      bank decode. From a read request to ``o_rgnt``. Write request to write
                                      bus 630 ps, kill to write bus 577 ps.
   ``scp_perm``   113,925 583.7 ps    Tree after the split of the crossbar, before ``scp_perm`` and
                                      ``scp_mask`` shared their report logic.
   ``scp_seq``    111,914 1,015.5 ps  Earlier tree, mapped sub-module by sub-module. To the output
                                      ``o_disp_uop``.
   ``scp_mask``   46,793  430.7 ps    Earlier tree. From ``i_kill`` through the fetch-queue head and ``pop`` to
                                      the registered read requests of ``scp_perm_fetch``. Every path ending in
                                      the unit's own registers has at least 955.2 ps.
   ``scp_lsu``    234,433 295.7 ps    Tree with the registered LSU read-port select, before the load-store
                                      table was split.
   ``scp_shadow`` 33,365  127.4 ps    This tree, without ``AO221`` cells as its layout run needs (31,747 cells
                                      and 141.3 ps with them). From the decoded ``vd`` (``i_dec_uop``) to the
                                      ``trappable`` bit of ``o_ren_uop``, through a chain of ten buffers,
                                      because the same ``vd`` selects the superseded registers from the
                                      speculative map. Worst hold slack 23.6 ps, from ``pick_r`` to
                                      ``o_ren_uop``.
   ``scp_issue``  11,177  189.4 ps    This tree. From ``i_rollback`` through the CSR write enable to
                                      ``o_vxsat_clear``, port to port under the unit budgets. Worst hold
                                      slack 27.3 ps.
   ============== ======= =========== =========================================================================

.. table:: Sub-modules alone (``make synth UNIT=<run>``, then ``make sta UNIT=<run>``)

   ====================== ========== ============ =======================================================================================
   Run                    Cells      Setup slack  Notes
   ====================== ========== ============ =======================================================================================
   ``scp_alu_exec``       32,146     297.8 ps     the four lanes and the execute register in front of them
   ``scp_alu_pipe``       50,035     82.9 ps      with ``scp_alu_exec`` inside (``FLOW_VARIANT=whole``)
   ``scp_mac_mul``        43,695     94.5 ps      no path from port to port
   ``scp_mac_sum``        3,573      635.8 ps     one path from port to port, which takes 364.2 ps (``i_total`` to ``o_result``)
   ``scp_lsu_table``      18,601 own 193.5 ps     with its banks (``FLOW_VARIANT=whole``), worst port-to-port path 565.8 ps (``i_res_idx`` to ``o_res_early``)
   ``scp_lsu_table_bank`` 20,081     not recorded four entries
   ``scp_rq_queue``       9,715      571.7 ps     the four stores as black-box cells, timed with their timing model
   ====================== ========== ============ =======================================================================================

Layout runs
-----------

``make pnr`` lays out each run of ``PNR_RUNS`` with the stock OpenROAD flow for ASAP7, one after another
in its own folder under ``build/syn``, then prints the figures of every run with
``scripts/pnr_report.py``. ``make pnr PNR_RUNS=<run> PNR_PENDING=`` lays out one run with the report,
and ``make pnr-run UNIT=<run>`` without it. ``pnr-run`` also makes the flow's ``do-generate_abstract``
target, which writes the run's LEF and a Liberty timing model per corner, named after the module
(``scp_perm_fetch.lef`` in the folder of ``scp_mask_fetch``).

Every run takes ``syn/config.mk`` and ``syn/constraint.sdc``. By default a run has a core utilization
of 40%, a square core, a placement density of 0.60, a macro halo of 2 um, pins and macros placed by the
flow, and routing up to M7. ``syn/config.mk`` may give a run its own floorplan (``<run>_UTILIZATION``,
``_ASPECT_RATIO``, ``_DENSITY``, ``_HALO``, ``_PINS_TCL``, ``_MACRO_TCL``), a top routing layer
(``_MAX_ROUTING_LAYER``) and a hold margin for the repair after global routing
(``_ROUTE_HOLD_MARGIN``), but never a constraint or a check.

A run passes when every signal net is routed, the detailed router leaves no DRC violation, and the
worst setup and hold slack after detailed routing, with parasitics from OpenRCX, are not negative at
the slow (WC) and the fast (BC) corner. ``syn/corner_report.tcl`` writes the slack of each corner, the
ends of the worst paths and the count of routed signal nets to ``6_corners.rpt``, because the flow's
own reports take the worst over both corners. ``scripts/pnr_report.py`` reads that file, the floorplan
metrics (cells as synthesized, before tap and filler cells) and the router log (violations after the
last iteration), and fails on a missing report or section. ``make pnr`` also fails while a unit of
``PNR_PENDING`` has no layout of its top.

Port constraints
~~~~~~~~~~~~~~~~

The clock is 2,500 ps. Every port of the block but ``i_clk`` has 750 ps of external delay, with a
minimum of 50 ps on inputs and -20 ps on outputs (the hold time of the receiving flop). Every input of
the block and of a unit top is driven by ``BUFx2_ASAP7_75t_R`` and every output drives 4 fF.

A net between two units is valid at one boundary time after the clock edge, which
``syn/constraint.sdc`` lists by the port name without its ``i_`` or ``o_`` (``wreq`` for ``o_wreq`` of
a unit and ``i_wreq`` of ``scp_vrf``). The unit that drives the net has the period less that time as its
output delay, and every unit that takes it has the time as its input delay, with a minimum of 20 ps on
both sides. A path from a flop of one unit to a flop of another, through ``scp_vrf`` or ``scp_shadow``
where it passes, is therefore given at most 2,500 ps by all the runs on it together. A unit port at the
edge of the block keeps the delays of the block port, and ``i_rst_n`` reaches a unit at 1,000 ps, which
leaves 250 ps for the reset buffer tree of the block top.

The boundary times were set from the whole-block synthesis of an earlier tree. Each unit was timed alone with
zero port delays for the latest arrival at each output, the latest time each input can arrive, and the
delay of every path from an input to an output. Each boundary time splits the slack of the longest
chain through its net evenly between the runs on that chain. The chains with the least slack are:

.. table:: Tightest chains between units (slow corner, before placement, ps)

   ====================================================== ======== ======== ======== ======== ========
   Chain                                                  Driver   Through  Receiver Total    Slack
   ====================================================== ======== ======== ======== ======== ========
   ALU write buffer, ``wreq`` to ``wbus`` in ``scp_vrf``, 346.5    646.2    1,417.4  2,410.1  89.9
   capture into the next ALU read requests
   ``scp_vrf`` bypass register to ``rdata``, MAC multiply 537.6             1,699.8  2,237.4  262.6
   stage
   ``kill`` from ``scp_seq``, ``kill`` to ``wbus`` in     106.9    577.0    1,417.4  2,101.3  398.6
   ``scp_vrf``, ALU read requests
   Reset at 1,000 ps, load-store table                    1,000.0           1,034.8  2,034.8  465.2
   LSU read request, ``rreq`` to ``rgnt`` in ``scp_vrf``, 376.0    817.5    607.7    1,801.2  698.8
   next read request of ``scp_perm``
   ====================================================== ======== ======== ======== ======== ========

The receiver figure includes the setup time of the capturing flop. The first chain gives each of its
three runs about 30 ps beyond its synthesized delay (``wreq`` at 380 ps, ``wbus`` at 1,050 ps). It
passes through the write bus, which ``scp_vrf`` does not register because of the chaining target
(*Scarp-VPU microarchitecture*, section Register file), and the bus is a net to every unit that captures
from it, which no run lays out. The figures were taken with no load on the unit outputs. In the
whole-block netlist, where the write bus drives the gates of every capturing unit directly, the chain
takes 773.3 ps in ``scp_vrf`` on this tree (Whole block), 103.3 ps over its budget. The run of ``scp_vrf`` sees 4 fF
on ``wbus``, and ``make sta-block`` adds the input pins of the units but not the wire between them, so
the wire of this net is timed nowhere.

A sub-module run is constrained like the block, so a path from an input to a flop, or from a flop to an
output, has 1,750 ps, and a path from port to port 1,000 ps. A sub-module without a clock port
(``scp_rq_clip``, ``scp_perm_plan``, ``scp_perm_exec``) is timed against a virtual clock ``i_clk``, so
every one of its paths has 1,000 ps. In the unit the same logic has the whole period between two
registers, so a negative slack from port to port means that the logic takes more than 1,000 ps, not that
the unit misses the clock, but the run still fails. The unit top times the paths through its sub-modules
against its own budgets, with their abstracts. Sub-module ports have neither driving cell nor load,
because the cells of the unit top drive them.

``syn/constraint.sdc`` counts the port delays from the clock at one flop of the run (``-reference_pin``,
the first clock pin by name), which is the ideal edge before clock-tree synthesis and the propagated
clock after it. A run without flops counts from the ideal edge. The run that takes a sub-module as a
macro balances its own flops against the insertion delay of the macro, so the flops outside that drive
and take the ports are clocked about as late as those inside. Counted from the ideal edge instead,
every input that reaches a flop or a macro data pin with no logic between needs hold buffers for the
whole clock latency of the run. On the placed ``scp_mask_fetch``, with a clock tree built through the
flow's ``run`` target and timed both ways, the reference pin gave a worst hold slack of 33.2 ps and a
worst setup slack of 448.1 ps, against -234.4 ps and 386.3 ps from the ideal edge.

Split of the units
~~~~~~~~~~~~~~~~~~

A unit above 40,000 cells is laid out by sub-module, because the flow's memory and run time grow with
the cell count and no unit has a size parameter at its top (lanes, slots and queue depths are package
constants). Each large sub-module is a run with the parameters of its instance, a sub-module
instantiated several times with the same parameters is laid out once, and the unit's top is laid out
last with those runs as macros, in the same build folder. A module of fewer than about 35,000 cells
with everything below it is laid out flat as one run, and a run takes a sub-module as a macro only where
the sub-module is larger or one run serves several identical instances. A macro blocks M1 to M6 over
its whole area, so a flat run avoids the walls, channels and hold chains at the macro pins. ``PNR_RUNS`` lists every macro's run before
the run that takes it. The cells come from the flow's synthesis of each run, except the pieces of
``scp_alu`` and ``scp_lsu``, which are those of the whole-block synthesis, and ``scp_lsu_table_bank``
and ``scp_lsu_table``, which come from ``make synth UNIT=scp_lsu_table_bank`` and
``make synth UNIT=scp_lsu_table FLOW_VARIANT=whole``.

.. table::

   ============== ============= ===============================================================================
   Unit           Method        Pieces, with cells
   ============== ============= ===============================================================================
   ``scp_issue``  whole         ``scp_issue`` (11,091)
   ``scp_shadow`` whole         ``scp_shadow`` (33,365)
   ``scp_mask``   by sub-module ``scp_mask_fetch`` (``scp_perm_fetch`` with ``INFO_W`` 49, 23,196), then
                                ``scp_mask`` (23,636 of its own)
   ``scp_perm``   by sub-module ``scp_perm_plan`` (1,487), ``scp_perm_fetch`` (``INFO_W`` 180, ``DEPTH`` 4,
                                25,792), ``scp_perm_reduce`` (25,486), ``scp_perm_gather`` (27,263),
                                ``scp_perm_wbuf`` (2,156), ``scp_perm_exec`` (16,282 of its own) with the
                                gather, then ``scp_perm``
   ``scp_rq``     by sub-module ``scp_rq_mul`` (6,840), ``scp_rq_sum`` (1,130) and ``scp_rq_clip`` (989), eight
                                instances each, ``scp_rq_queue`` flat with its four lane stores (32,421),
                                then ``scp_rq``
   ``scp_mac``    by sub-module ``scp_mac_queue`` flat with its four lane stores (about 36,000),
                                ``scp_mac_mul`` (43,695), ``scp_mac_sum`` (3,573), then ``scp_mac``
   ``scp_alu``    by sub-module ``scp_alu_slot`` (about 26,000, four instances), ``scp_alu_exec`` (32,146),
                                ``scp_alu_div`` (11,859), ``scp_alu_pipe`` (17,822 of its own) with
                                ``scp_alu_exec``, then ``scp_alu`` (18,882 of its own)
   ``scp_lsu``    by sub-module ``scp_lsu_fetch_entry`` (4,738 to 6,017, four instances),
                                ``scp_lsu_table_bank`` (20,081, four instances), ``scp_lsu_table`` (18,601 of
                                its own) with the banks, ``scp_lsu_check`` (27,427), ``scp_lsu_rob`` (12,804
                                and eight macros), ``scp_lsu_drain`` (19,197), ``scp_lsu_st`` (18,933),
                                ``scp_lsu_fetch_elem`` (4,816 to 5,892, three instances), ``scp_lsu_elem_addr``
                                (13,292), ``scp_lsu_elem_bus`` (14,791), ``scp_lsu_elem`` (10,672 of its own)
                                with these three, then ``scp_lsu`` (about 12,900 of its own)
   ``scp_seq``    by sub-module ``scp_seq_window`` (29,959), ``scp_seq_entry`` (12,246, two instances),
                                ``scp_seq_disp_alu`` to ``scp_seq_disp_lsu`` (7,398 to 11,176),
                                ``scp_seq_board`` (1,916), then ``scp_seq`` (2,646 of its own)
   ``scp_vrf``    by sub-module ``scp_vrf_bank`` (4,998 and 8 macros, four instances), ``scp_vrf_return``
                                (12,644, six instances), then ``scp_vrf`` (19,411 of its own)
   ============== ============= ===============================================================================

A run is named by its nickname (``UNIT``), and ``syn/config.mk`` gives the module behind it
(``<run>_DESIGN``) and the parameters of its instance (``<run>_PARAMS``, passed to synthesis as
``VERILOG_TOP_PARAMS``). ``scp_lsu_check``, ``scp_lsu_drain`` and ``scp_lsu_st`` take ``IDX_W`` 4, as in
``scp_lsu``. A macro is a Liberty cell, a LEF macro and a GDS cell named after its module, so a unit top
must never take one module with two parameter sets. Where a unit needs several, each set has a thin
module that only sets the parameters: ``scp_seq_disp_alu`` to ``scp_seq_disp_lsu`` set ``UNIT`` of
``scp_seq_disp`` once each in ``scp_seq``, ``scp_lsu_fetch_entry`` sets ``MARK_W`` of ``scp_lsu_fetch``
to ``LSU_IDX_W`` (4) for the four fetches of ``scp_lsu``, and ``scp_lsu_fetch_elem`` sets it to 1 for
the three of ``scp_lsu_elem``.

Because a path from port to port has only 1,000 ps, the datapath sub-modules hold a pipeline register
of their unit, with ``i_clk`` and the register's enable as ports and, like the other data registers of
the stage, no reset:

.. table::

   ================ ================================================================== ============
   Module           Register                                                           Enable
   ================ ================================================================== ============
   ``scp_rq_mul``   Stage A partial products and the -2^31 x -2^31 flag, after it      ``pipe_go``
   ``scp_rq_sum``   Stage B rounded product, after it                                  ``pipe_go``
   ``scp_mac_mul``  Sum and carry rows of the multiply stage with the running total    ``issue``
   ``scp_alu_exec`` Lane controls, source operands and lane v0 bits, in front of it    ``i_load``
   ================ ================================================================== ============

``scp_rq_clip`` stays combinational, because its result passes through the element policy and the
merge of stage S before it reaches a register. ``scp_mac_mul`` ends in the adder after its stage
register, so ``scp_mac_sum`` only picks the result bits and works out the saturation and overflow flags.

Runs that take macros
~~~~~~~~~~~~~~~~~~~~~

``syn/config.mk`` lists the runs a run takes (``scp_rq_MACROS`` and the like) and adds their LEF, GDS
and timing models (``_WC.lib`` to the slow corner, ``_BC.lib`` to the fast one). The source files of the
macro modules are left out of the synthesis of the run that takes them, so the slang front end imports
each instance as the Liberty cell. With the source read, slang puts the module's parameters on the
black box, and the flow's hierarchy check fails. The flow's ``BLOCKS`` option is not used, because it
reads a configuration of its own for every block and names the block runs after the top.

The abstract of a run has its power pins on M6 and blocks every layer the run uses, while the grid of
the platform connects macros through M4 and M5. A run that takes macros therefore uses
``syn/pdn_macros.tcl``, which adds M7 stripes connected to the M6 pins of every macro run, and its own
pins are on M7. A run taken as a macro (named in any ``_MACROS`` list) routes no higher than M6,
because a signal wire on M7 would block M7 over the macro, and the grid of the run that takes it then
stops with PDN-0006. ``scp_mask`` is the first run that takes a macro to be routed, and its GDS merge
took the routed GDS of ``scp_mask_fetch``.

A run that takes macros routes up to M9 where its wires must cross them (``scp_vrf``, ``scp_mask``,
``scp_rq``),
because a macro blocks M1 to M6 over its whole area and M7 runs in one direction only. The platform's
OpenRCX rules cover M8 and M9, and its estimates before extraction (``setRC.tcl``) do not list them.

.. table:: Floorplans of their own (``syn/config.mk``, blank for the default)

   ================== =========== ======= ========== ======= ====================================================
   Run                Utilization Density Halo       Top     Other
   ================== =========== ======= ========== ======= ====================================================
   ``scp_vrf_bank``   20%         0.45    6 x 4 um           hold margin 15 ps after global routing
   ``scp_vrf_return`` 15%         0.30
   ``scp_vrf``        30%                 25 x 25 um M9      hold margin 5 ps
   ``scp_seq_board``  12%
   ``scp_shadow``     25%         0.45                       synthesis without ``AO221`` cells
   ``scp_rq_queue``   40%         0.50                       hold margin 5 ps
   ``scp_mac_queue``  25%         0.45                       hold margin 5 ps
   ``scp_mask_fetch`` 40%         0.50                       hold margin 5 ps
   ``scp_perm_fetch`` 25%         0.45                       hold margin 5 ps
   ``scp_mask``                   0.45               M9      fetch in the middle of the core
                                                             (``syn/macro_center.tcl``), rows cut 10 um around
                                                             it, hold margin 5 ps
   ``scp_rq``                                        M9      hold margin 5 ps
   ================== =========== ======= ========== ======= ====================================================

The register-file macro of ``scp_vrf_bank`` has its 208 pins on its left edge at the M4 pitch and
needs a channel to escape. At 40% with a 2 um halo global routing congested, and at 20% the macro
placer found no arrangement with a 10 um halo. The 3,100 ports of ``scp_vrf_return`` need about 3,100
pin slots, where the edge that 40% gives has about 2,300, and the 1,791 ports of ``scp_seq_board`` need
a die perimeter of at least 172 um, where 40% gives 110 um. At 40% the first detailed-routing iteration
of ``scp_shadow`` left 12,722 violations, most of them M2 end-of-line keep-outs between two pins of one
``AO221x1``. In a square of 25 um cut from its placement, splitting each ``AO221x1`` into ``AO22x1``
and ``OR2x2`` took the first-iteration violations from 1,114 to 620, so synthesis of this run keeps off
``AO221`` (``DONT_USE_CELLS``, overriding the platform's list). The cells of ``scp_mask`` gather at
the pins of the fetch macro. The runs with a hold margin keep it because a second run takes more than
an hour.

The memory of detailed routing follows the core area. ``scp_perm_fetch`` at 25% (14,599 um2 of core)
peaked at 11.3 GB with glibc malloc, and at 25% ``scp_rq_queue`` (16,887 um2) would not fit in the
memory of a shared machine, so ``scp_rq_queue`` and ``scp_mask_fetch`` are laid out at 40%. The router
frees the memory of each batch of route workers, which glibc keeps from the system, so
``syn/config.mk`` preloads jemalloc (``LD_PRELOAD``) where it is installed. At 30% of its first
iteration ``scp_vrf_bank`` held 5.2 GB with glibc and 1.5 GB with jemalloc.

Results
~~~~~~~

Each run below was laid out with ``make pnr-run UNIT=<run>`` on the tree of its row and read with
``scripts/pnr_report.py`` (``--variant`` for a ``FLOW_VARIANT`` other than ``base``). Cells are as
synthesized, and slack is in ps. The sub-module runs of the first group were laid out with
``syn/constraint.sdc`` as it stands, with the RTL of every run unchanged since. A run without flops
(``scp_rq_clip``, ``scp_perm_plan``, ``scp_vrf_return``, ``scp_mac_sum``) counts its port delays from
the ideal edge either way. ``scp_issue`` and ``scp_mask`` are the unit tops laid out with the unit budgets, ``scp_issue`` on the
RTL that answers illegal instructions from decode.
``scp_shadow`` passed with the port delays counted from the ideal clock edge and 750 ps on every port,
and has not been laid out again.

.. table:: Layout runs with the current port reference

   ================== ================ ================ === ======== ======= ======== ======= ======
   Run                Cells            Nets routed      DRC WC setup WC hold BC setup BC hold Result
   ================== ================ ================ === ======== ======= ======== ======= ======
   ``scp_vrf_bank``   4,998 + 8 macros 10,146 of 10,146 0   18.9     57.9    535.5    5.6     pass
   ``scp_vrf_return`` 12,644           16,838 of 16,838 0   307.5    140.8   636.3    82.1    pass
   ``scp_issue``      11,171           10,937 of 10,937 0   161.3    47.0    371.4    32.9    pass
   ``scp_mask_fetch`` 23,196           25,136 of 25,136 0   476.0    64.7    758.2    38.0    pass
   ``scp_perm_fetch`` 25,792           28,107 of 28,107 0   457.8    75.4    749.5    42.0    pass
   ``scp_rq_mul``     6,840            6,866 of 6,866   0   302.3    85.3    1,083.7  36.9    pass
   ``scp_rq_sum``     1,130            1,402 of 1,402   0   694.4    85.0    1,275.8  39.6    pass
   ``scp_rq_clip``    989              1,326 of 1,326   0   25.5     94.6    537.5    63.1    pass
   ``scp_rq_queue``   32,421           35,046 of 35,046 0   235.1    86.6    878.8    38.2    pass
   ``scp_perm_plan``  1,487            2,036 of 2,036   0   295.4    30.0    673.4    30.0    pass
   ``scp_perm_wbuf``  2,156            2,613 of 2,613   0   693.4    70.1    854.7    37.4    pass
   ``scp_mac_sum``    3,596            4,559 of 4,559   0   270.4    104.0   615.6    66.8    pass
   ``scp_mask``       23,292 + 1 macro 26,831 of 26,831 0   14.8     45.0    284.0    16.1    pass
   ``scp_alu_div``    12,115           12,606 of 12,606 0   508.9    84.6    1,183.7  51.5    pass
   ``scp_seq_board``  1,980            2,256 of 2,256   0   1,159.0  104.0   1,480.8  39.2    pass
   ================== ================ ================ === ======== ======= ======== ======= ======

.. table:: Layout runs with the port delays from the ideal clock edge

   ================== ================ ================ === ======== ======= ======== ======= ======
   Run                Cells            Nets routed      DRC WC setup WC hold BC setup BC hold Result
   ================== ================ ================ === ======== ======= ======== ======= ======
   ``scp_shadow``     33,365           32,841 of 32,841 0   113.3    30.0    569.1    30.0    pass
   ================== ================ ================ === ======== ======= ======== ======= ======

``scp_perm_fetch`` is the module of ``scp_mask_fetch`` with wider information. ``scp_mask_fetch`` was
laid out at 40% and peaked at 7.2 GB in detailed routing with jemalloc, and ``scp_issue`` at 3.7 GB.
The worst setup path of ``scp_issue`` runs from port to port (``i_rollback`` to ``o_vxsat_clear``).
``scp_rq_queue`` was laid out at 40% and peaked at 10.2 GB in detailed routing with jemalloc, which took
67 minutes of its 107.
``scp_rq_mul``, ``scp_rq_sum``, ``scp_rq_clip``, ``scp_perm_plan``, ``scp_perm_wbuf`` and ``scp_mac_sum``
were laid out again on this version's RTL and gave the figures of their rows. ``scp_alu_slot`` (26,851
cells, 5,251 ports) needs a utilization of 18% for its ports to fit on the die edge and passed global
routing with no overflow there, but has not been routed.
``scp_alu_div`` was laid out with the default floorplan on a core of 3,628 um2 and has 12,115 cells in
the synthesis of its own run, against 11,859 in the whole-block synthesis. It took 49 minutes, 33 of
them in detailed routing, which peaked at 3.7 GB with jemalloc and two threads. Its worst setup path
at both corners runs from the operation register to ``o_result``, and its worst hold path at the fast
corner ends at the divisor register.
``scp_seq_board`` was laid out at 12% on a core of 2,142 um2. It took 26 minutes, 18 of them in
detailed routing, which peaked at 3.3 GB with jemalloc and two threads. Its worst setup path runs from
``i_ren_uop`` to an ``o_eg_ready`` register, and its worst fast-corner hold path from an ``o_eg_ready``
register to its port. The 4,182 ports of ``scp_seq_entry`` need a die perimeter of at least 402 um,
where 40% gives 296 um, so it is laid out at 20% (a core of 10,367 um2). It has not been routed yet.
Each of ``scp_seq_disp_alu`` to ``scp_seq_disp_lsu`` has 7,944 ports, 7,424 of them the window
entries (``i_entry``). At the 0.096 um of die edge per port that the pin placer asked of
``scp_seq_entry``, they need a perimeter of about 760 um, a square core of about 36,000 um2. At the
11.3 GB that ``scp_perm_fetch`` took for 14,599 um2, detailed routing would need about 28 GB, so these
runs have not been started and need a floorplan of their own first.

Every run taken as a macro routes up to M6. The worst setup path of ``scp_vrf_bank`` runs from port to
port (``i_write_request`` to ``o_wbus``) against the 1,000 ps between ports, and its worst fast-corner
hold path from ``write_data_r`` to a register-file data pin. The worst paths of ``scp_rq_clip``,
``scp_perm_plan`` and ``scp_vrf_return`` run from port to port.

``scp_vrf`` is a listed miss after two attempts, neither of which was routed. With 10 um around each
macro at 40% utilization, timing- and routability-driven global placement left 39.5% of the routing
tiles over capacity after 35 minutes. With 25 um around each macro, 30% and routing up to M9, it reached
routability iteration 21 in 40 minutes with 8.5% of the tiles over capacity (7,973 overflows), and
``repair_design`` had inserted 38,082 buffers on 4,813 nets. Each of the six returns takes all 2,048
read-data bits on pins that the pin placer of its own run spread over its four edges, so every bit is a
net of seven pins across a die of 590 um. The next attempt is a floorplan: lay out ``scp_vrf_return``
tall and narrow with ``i_bank_data`` in bus order on one edge and ``o_data`` on the opposite edge, and
place the returns in a row so that the read-data bus crosses them in a straight line.

The ``scp_rq`` top takes 25 macros (eight each of ``scp_rq_mul``, ``scp_rq_sum`` and ``scp_rq_clip``, and
``scp_rq_queue``), 34,891 um2 of a 305 um square die at 40%. In the first attempt, with the default
halo of 2 um, the macro placer set ``g_clip[7]``, ``g_sum[6]`` and ``g_sum[7]`` 6 um apart, and power
grid generation stopped with PDN-0179 on the 2 um channel between them. In the second, with a halo of
5 x 5 um, the power grid and placement passed, and after clock-tree synthesis 350 setup endpoints were
left at up to -275.9 ps, where the head data of the queue fans out to the eight multiply macros across
the die (``g_mul[1].u_mul/i_mul[7]``), and hold repair stopped at its buffer limit (RSZ-0060) after
5,476 buffers with 2,083 endpoints failing, at worst -108.6 ps into ``u_queue/i_rdata[50]``. The halo is
not in ``syn/config.mk``, because it fixed only the first failure. The next attempt is a
``scp_rq_MACRO_TCL`` that places the multiply, sum and clip macros of each lane next to the queue.

The first attempt of the ``scp_mask`` top (the fetch macro placed by the flow, routing up to M7) failed
global routing with 20,233 overflows, 14,767 of the 15,265 overflowing cells of iteration 5 over the
fetch macro, whose abstract leaves no routing capacity. The fetch had been put in a corner 11 um from
the die edge. The second attempt places the fetch in the middle of the core (``syn/macro_center.tcl``),
cuts the rows 10 um around it, and routes up to M9. It passed global routing with no overflow on any
layer and no setup or hold violation after clock-tree synthesis and global routing, with a worst slack
of 59.4 ps after global routing with the earlier port delays. With the unit budgets it passes after
detailed routing (the ``scp_mask`` row), which took two hours and peaked at 11.2 GB. Its worst setup
path runs from the read-grant inputs into the ``i_rgnt`` pins of the fetch macro, against the 1,660 ps
of ``rgnt``.

The runs of ``PNR_RUNS`` not in the tables have not been laid out: ``scp_mac_queue``, ``scp_mac_mul``,
``scp_perm_reduce``, ``scp_perm_gather``, ``scp_perm_exec``, the pieces of ``scp_seq`` other than
``scp_seq_board``, the pieces of ``scp_lsu``, ``scp_alu_slot``, ``scp_alu_exec`` and
``scp_alu_pipe``, and the tops of ``scp_rq``, ``scp_mac``, ``scp_perm``, ``scp_alu``, ``scp_lsu`` and
``scp_seq``. ``scp_mac_mul`` is above the 40,000 cells that one run is meant to hold.

Block timing
~~~~~~~~~~~~

``make sta-block`` times the whole block over the laid-out units. It takes the top module of the
``make synth`` netlist (or ``NETLIST``) and puts in place of each of the ten units the abstract of its
layout in ``LAYOUT_WORK`` (``build/syn`` by default), which ``make pnr-run`` writes from the routed unit
with its extracted parasitics: the Liberty timing model ``<unit>_WC.lib`` at the slow corner and
``<unit>_BC.lib`` at the fast one. It times setup and hold at both corners with the constraints of the
block, and fails on a negative slack and on a unit without its LEF or either timing model, naming the
unit. Every path between units is timed with the cells and wires inside each unit and the clock
insertion delay of each unit.

The check does not time the wires and buffers of the block top, because the top is not laid out: the
nets between units, from the block ports to the units, and the clock and reset distribution to the
units. Each unit port sees only the 4 fF load and the ``BUFx2`` drive of the constraints, every unit
gets the ideal clock at its ``i_clk`` pin, and the reset distribution has the 250 ps that the unit
budgets leave it. The paths inside a unit are left to the run of that unit, whose timing model keeps
only the paths that reach its ports. ``make sta-block`` has not been run on laid-out units yet, because
only the ``scp_issue`` and ``scp_mask`` tops have been laid out with the unit budgets.

Gate-level checks
-----------------

``make netlist-test`` and ``make netlist-reset`` simulate the netlist of ``make synth``
(``build/syn/results/asap7/scp_vpu/base/1_2_yosys.v``, or the file named by ``NETLIST``) in Icarus
Verilog with the ASAP7 cell models (the ``*RVT*.v`` files and ``empty.v`` of the platform) and the macro
models of ``rtl/ram/sim``. ``dv/gate/run_netlist.py`` builds the netlist under ``dv/gate/tb_netlist.v``
with the cocotb Icarus runner in ``build/gate``, which both targets share, and runs one case of
``dv/tb/top_tests_netlist.py``. A missing netlist or cell library, an initial value in any design
source, a failed case or a simulation that ends without results fails the target. Icarus starts every
net, flop and RAM word at X, and the macro models turn a whole array to X on a write with an unknown
enable or address, so no state is known before reset.

``netlist_reset`` holds ``i_rst_n`` low for exactly one rising edge, with every input at zero. Before
that edge ``o_issue_ready``, ``o_resp_valid``, ``o_axi_arvalid``, ``o_axi_awvalid``, ``o_axi_wvalid``,
``o_axi_rready`` and ``o_axi_bready`` must be 0, and after it, still in reset, ``o_idle`` must be 1 and
``o_irq_buserr`` 0. For 64 cycles from the first cycle with reset released, with the AXI and response
ready inputs high, ``o_issue_ready``, ``o_axi_rready``, ``o_axi_bready`` and ``o_idle`` must be 1 and
the valid outputs and ``o_irq_buserr`` 0. An X or Z on any of them fails.

``netlist_smoke`` runs ``dv/tests/cases/netlist_smoke.S`` with the reference model, port checker and
watchdog. It loads 64 int32 accumulators, adds a dot product with ``scp.vqdot.vx`` at e32 m2,
requantizes with the saturation trap enabled, saturates at element 45, resumes from vstart 45 with the
trap disabled, stores the output and dumps every vector register and the vector CSRs. As in the
``write_log_*`` tests, the data of every register-file write is compared with the model's registers
after the instruction that its tag names, so a wrong window tag fails the case. A write data bit that is
X in Icarus fails the comparison in every byte that the model knows.

``tb_netlist.v`` takes its probes from the ports of ``u_vrf`` (``o_wbus``) and ``u_seq`` (``o_kill``,
``i_ren_valid``, ``o_ren_ready``, ``o_ren_tag``), which synthesis keeps, with the bit offsets of
``vrf_wr_t`` and ``kill_t`` written out. Its window tags come from the rename probe (Response bound
check). ``make test`` runs both cases under ``tb_top.sv`` and again on the RTL under ``tb_netlist.v`` in
Verilator (``test_harness_case`` of ``dv/tb/test_top.py``, built in ``build/tb/harness_sim``), which
checks those offsets and the rename probe. In a copy of ``tb_netlist.v`` that adds one to the rename
tag, ``netlist_smoke`` fails in the write comparison.

Both targets pass on the whole-block netlist of the final RTL, 1,062,176 cells (Synthesis and timing),
with the rename-port tags and the write comparison of this harness. ``netlist_smoke`` took 186 s in
Icarus, and the peak of ``make netlist-test`` was 10.9 GB. Six responses were not
measured against the bound, because the harness has no read probe. The netlist check was also shown to
fail on a small stand-in
for ``scp_vpu`` whose ``o_axi_arvalid`` comes from a flop without reset: ``netlist_reset`` fails with
that output at X from the first cycle after reset.

``dv/gate/tb_vrf_idle_x.v`` checks the netlist of ``scp_vrf`` synthesized whole
(``make synth UNIT=scp_vrf FLOW_VARIANT=whole``). In
every cycle it offers random read and write requests, with tags less than 16 apart and an occasional
kill, and drives X on every field of an idle request but its valid and on the tag of an idle kill. It
fails on an X on any grant, ``o_rvalid`` bit or write-bus valid bit, on a grant or bus valid bit that
differs from its own oldest-first model, on a bus that does not carry its winner's request, on an
``o_rvalid`` that does not follow the grants of the cycle before, and on read data other than the last
write to that EG. It has no make target and runs with:

.. code-block:: text

   cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
   iverilog -g2012 -s tb_vrf_idle_x -o build/tb_vrf_idle_x.vvp dv/gate/tb_vrf_idle_x.v \
     build/syn/results/asap7/scp_vrf/whole/1_2_yosys.v $cells/*RVT*.v $cells/empty.v rtl/ram/sim/*.v
   vvp -n build/tb_vrf_idle_x.vvp +cycles=1000

It passes 1,000 cycles on the netlist of ``scp_vrf`` with the valid-qualified bank decode and on the
one without it.

Seed soaks
----------

The soak tests of ``make test`` run programs of ``dv/tb/soak_streams.py`` on memories that interleave
the R beats of bursts of different IDs. A dense stream is the mixed stream of
``random_stream_mixed_busy40`` with every address, stride, AVL, vstart value and accumulator pattern in
a scalar register set before the stream starts, so the vector instructions run back to back and fill
the issue queue, the window and the shadow slots, and a trap discards many younger instructions. It adds
LMUL mf4, widening to and narrowing from eight registers, whole-register moves, ``vmv.x.s``,
``vcpop.m``, ``vfirst.m``, vstart writes of 1 to 511, whole-register and mask accesses, and pointers one
or two bytes off the element alignment. The handler opens the guard page after an access fault in it,
skips the instruction after any other access, illegal-instruction or misaligned fault, and clears both
trap enables on every other overflow or saturation. The core holds back 30% of the responses and, with
a chance of 0.5% per cycle, holds ``i_resp_ready`` low for 1 to 200 cycles.

.. table:: Soak tests (``make test``)

   =========================== ====================== ===========================================================
   Test                        Seeds                  Memory and program
   =========================== ====================== ===========================================================
   ``soak_dense_interleave``   0x50a10001, 0x50a10002 ``interleave40``: 40 to 52 cycles, up to four open IDs, a
                                                      switch with a chance of 0.5 per beat. The unit is reset
                                                      after 100 to 1,500 cycles for 1 to 6 cycles, and the
                                                      program runs again from the first cycle after reset.
   ``soak_dense_buserr``       0x50a20001, 0x50a20002 ``interleave_stale``: 6 to 16 cycles, channel pauses, a
                                                      switch with a chance of 0.7, reads at the AR handshake and
                                                      writes at the B response (the two ends the interface
                                                      allows), B held 60 cycles on a 2 KB range, SLVERR, DECERR
                                                      and both on three 64-byte ranges, status reads and clears
                                                      in the stream.
   ``soak_mixed_interleave``   0x50a30001, 0x50a30002 ``interleave_slow``: the programs of
                                                      ``random_stream_mixed_busy40`` at 30 to 90 cycles, up to
                                                      eight open IDs, a switch with a chance of 0.3.
   ``soak_kill_interleave``    0x63100012             a kill program of ``kill_ahead_random_forms`` with up to
                                                      six open IDs, a switch with a chance of 0.5, and the reads
                                                      and writes of ``interleave_stale``.
   ``soak_bound_waits``        ``SOAK5_SEEDS``        the programs of ``bound_stream``, three on ``lat40``,
                                                      three on ``busy40`` and two on ``lat100``, with the
                                                      response holds of the dense streams.
   ``soak_scalar_write_banks`` ``SOAK6_SEEDS``        the programs of ``scalar_stream``, two each on
                                                      ``fixed11``, ``fixed40``, ``lat40`` and ``busy40``.
   =========================== ====================== ===========================================================

The first four soak tests fail unless the memory interleaved beats. The dense streams also fail unless a
trap discarded at least four younger instructions and ``soak_dense_buserr`` unless its programs met R
and B errors, ``soak_mixed_interleave`` unless a trap discarded a younger instruction, and
``soak_kill_interleave`` unless a younger load was killed after its first write. ``soak_bound_waits``
fails unless its programs answered clear a fault-only-first load that trimmed vl, a scalar result and a
``vxsat`` or ``vcsr`` access within four instructions of a store. ``SCP_SOAK_SEED`` and
``SCP_SOAK_COUNT`` replace the fixed seeds (for ``soak_bound_waits`` on each of its three memories), and
``SCP_SOAK_LENGTH`` sets the steps of the dense, mixed and bound programs (60, 40 and 60).

A bound stream (``bound_stream`` of ``dv/tb/soak_streams.py``) is the dense stream weighted toward the
instructions whose response can wait on older ones. Fault-only-first loads reach the closed guard page
past element 0 through a pointer 48 to 400 bytes below it, so they trim vl. Half of them follow a divide
or an instruction that writes eight registers, and up to three instructions chained to that producer or
to the load come after them, most often ending in a scalar result or a CSR access. Stores of every kind,
about a third of them behind such a producer, are followed by a CSR access or a scalar result in four
cases of five. The stream also carries
``vmv.x.s``, ``vcpop.m`` and ``vfirst.m`` on their own, reads and writes of ``vxsat``, ``vxrm``,
``vcsr``, vl, vtype and vstart, and saturating adds, subtracts, multiplies, clips and requantizes.

The random tests run fixed seeds. Their generators were also run on fresh seeds by a runner kept
outside the repository, one program per seed, in the top-level testbench with assertions on and random
initial state, each checked against the model as the tests are and against QEMU where the program
holds standard instructions only. A failing program was shrunk by deleting lines while the failure
stayed. The response backpressure was 0 to 50%.

The first soak ran 2,334 seeds on the tree before the kill handling of ``scp_lsu_elem`` (*Scarp-VPU
microarchitecture*, section Element accesses). Besides the generators of the suite it used the chained
multiply-add stream of ``random_stream_mac_chained``, the same stream with back-to-back loads and
stores of every form from base registers (not in the repository), and the random kill programs with
narrow younger loads of ``kill_ahead_random_forms``.

.. table::

   +----------------------------------------+-------+--------------------------------------+------------------+
   | Generators                             | Seeds | Memory profiles                      | Failing seeds    |
   +========================================+=======+======================================+==================+
   | ``mac_stream``, ``mac_cover_stream``,  | 952   | fast, lat40, busy0, busy40, fixed40  | none             |
   | ``dot_stream`` with and without        |       |                                      |                  |
   | requantize, ``custom_sweep``, chained  |       |                                      |                  |
   | multiply-adds with and without custom  |       |                                      |                  |
   | instructions and with a scalar         |       |                                      |                  |
   | instruction between steps              |       |                                      |                  |
   +----------------------------------------+-------+--------------------------------------+------------------+
   | ``mixed_stream`` (plain, B holds, bus  | 240   | lat40, steady40, busy, busy40        | none             |
   | errors, standard only)                 |       |                                      |                  |
   +----------------------------------------+-------+--------------------------------------+------------------+
   | ``memory_stream``,                     | 510   | fast, lat40, lat100, busy, busy0,    | none             |
   | ``memory_forms_stream``,               |       | busy40, busy100, ordered, bounded40, |                  |
   | ``memory_forms_full_stream``,          |       | aw_after_w_some                      |                  |
   | ``trap_stream``, region sweeps and     |       |                                      |                  |
   | races, back-to-back loads and stores   |       |                                      |                  |
   +----------------------------------------+-------+--------------------------------------+------------------+
   | ``decode_sweep``, ``config_sweep``     | 293   | fast, lat40, busy0, busy40           | 0xea390012       |
   +----------------------------------------+-------+--------------------------------------+------------------+
   | Random kill programs, unit-stride and  | 189   | the programs' own (latency 0 to 40,  | 0x7fa60003,      |
   | narrow younger loads                   |       | held bursts)                         | 0x7fa6002f,      |
   |                                        |       |                                      | 0x5cde0014       |
   +----------------------------------------+-------+--------------------------------------+------------------+
   | ``alu_stream``, ``alu_cover_stream``,  | 150   | fast, lat40, busy40                  | none             |
   | ``alu_mixed_stream``,                  |       |                                      |                  |
   | ``chain_stream``, ``perm_stream``,     |       |                                      |                  |
   | ``mask_stream``, ``perm_trap_stream``  |       |                                      |                  |
   +----------------------------------------+-------+--------------------------------------+------------------+

The four failing seeds are strided and segment loads killed with element reads in flight, which the
kill handling of ``scp_lsu_elem`` addresses. Two of them are the tests ``decode_sweep_kill_segment``
and ``kill_ahead_random_forms``, which pass. The other two (0x7fa60003, 0x7fa6002f) are not in the suite
and have no result on the current tree. The first soak ran no convolution loop, rate, timing or
kill-offset sweep and no unit testbench.

The second soak ran the four soak tests on 910 fresh seeds with ``SCP_SOAK_SEED`` and
``SCP_SOAK_COUNT``, ten programs to a simulation. It covers what the first never produced: interleaved
R beats, reads and writes at the two ends of the window the interface allows, vector instructions back
to back, resets at a random cycle of a running program, and ``i_resp_ready`` held low for up to 200
cycles. Programs of 150 steps were set with ``SCP_SOAK_LENGTH``, and resets fall at a random cycle of
a running program.

.. table:: Second soak

   ==================================================================================== ===== ==================== ==========
   Generator and configuration                                                          Seeds Memory profile       Failing
   ==================================================================================== ===== ==================== ==========
   Dense stream, 60 steps, the first 10 seeds without LMUL mf4                          40    ``interleave40``     none
   Dense stream, 60 steps, resets, response holds in the last 20 seeds                  140   ``interleave40``     none
   Dense stream, 150 steps, resets, response holds                                      90    ``interleave40``     none
   Dense stream with bus errors, 60 steps, reads at R and writes at W                   40    ``interleave_stale`` none
   Dense stream with bus errors, 60 steps, B holds, response holds in the last 20 seeds 70    ``interleave_stale`` none
   Dense stream with bus errors, 150 steps, B and response holds                        110   ``interleave_stale`` 0x6120001b
   ``mixed_stream``, 40 steps                                                           170   ``interleave_slow``  none
   ``mixed_stream``, 150 steps                                                          70    ``interleave_slow``  none
   Random kill programs with narrow younger loads                                       30    own, interleaved     none
   The same, with reads at AR and writes at B                                           150   own, interleaved     none
   ==================================================================================== ===== ==================== ==========

Seed 0x6120001b failed in the testbench. A vstart write of 64 ahead of a ``vid.v`` left the indices
below vstart unchanged, the unordered indexed store that used them reached an element address past
2^32, and the handler of that seed opened the guard page and resumed the store, which faulted again
until the cycle limit. The unit answered every instruction as the model did. With the handler of
``dv/tb/soak_streams.py``, which skips an access fault outside the closed guard page, the seed passes.
The second soak found no fault in the RTL. It ran no reset in the programs with bus errors, no
convolution loop and no rate or timing sweep.

The third soak ran 927 fresh seeds, numbered from 0x7fb10000, in the build of ``make test``, one seed
to a simulation. ``SCP_SOAK_SEED`` drove the four soak tests and ``SCP_SEED`` the three mixed stream
tests. A runner kept outside the repository added configurations that the suite does not have,
among them memory delays, channel pauses and response holds drawn from the program seed instead of the
test name, and the kill programs with the late and reuse handlers on an interleaving memory. The core
held back 30% of the responses in the dense and mixed streams and 20% in the decode, requantize and
trap streams, and the dense streams also held ``i_resp_ready`` low for 1 to 200 cycles at a chance of
0.5% per cycle. A seed that failed only the reach checks of its test (interleaved beats, a discard of
four, both R and B errors, a load killed after its first write) counts as passed, because every check
of its own program passed. 196 seeds did so.

.. list-table:: Third soak (seeds from 0x7fb10000)
   :header-rows: 1
   :widths: 46 14 26 14

   * - Generator and configuration
     - Seeds
     - Memory
     - Failing seeds
   * - ``soak_dense_interleave`` with reset cut, 60, 150 and 300 steps
     - 64, 63, 22
     - ``interleave40``
     - 0x7fb20002
   * - ``soak_dense_buserr``, 60 and 150 steps
     - 63, 62
     - ``interleave_stale``
     - none
   * - ``soak_mixed_interleave``, 40 and 150 steps
     - 62, 62
     - ``interleave_slow``
     - none
   * - ``soak_kill_interleave``
     - 61
     - own, interleaved
     - none
   * - ``random_stream_mixed_busy40``, ``_steady40`` and ``_buserr``, three programs to a seed
     - 42 each
     - ``busy40``, ``steady40``, ``lat40``
     - none
   * - Dense stream with bus errors, reset cut, 60 steps
     - 42
     - ``interleave_stale``
     - none
   * - Mixed stream, reset cut, 60 steps
     - 42
     - ``interleave_slow``
     - none
   * - Dense stream, 100 steps, no reset
     - 23
     - ``interleave_slow``
     - none
   * - Dense, dense with bus errors and mixed, delays drawn from the seed
     - 19, 19, 13
     - as the soak tests
     - none
   * - Kill programs with the late and the reuse handler
     - 23, 23
     - own, interleaved
     - 0x7fbe0010 (late)
   * - Kill programs with narrow younger loads
     - 23
     - own
     - none
   * - ``decode_sweep``, ``memory_forms_full_stream``, requantize, trap and permutation-trap streams
     - 23 each
     - ``lat40``, ``busy40``
     - none

Seed 0x7fb20002 failed the assertion ``a_wreq_hold`` of ``scp_alu_wbuf``: a chained ``vmv.x.s``, which
writes nothing, was swapped ahead of an ALU write that had lost its bank, and the write request was
withdrawn for a cycle. The results matched the model. Shrunk to 14 instructions it is
``soak_alu_write_hold``, which passes since a chained EG overtakes only when it requests a write. Kill
program 0x7fbe0010 (late handler) hung after a dot-product trap, finding 28 of the design review, and is
``soak_kill_late_hang``, which no longer hangs. The soak stopped when the hang was found. It ran no
convolution loop, rate, timing or kill-offset sweep, unit testbench or gate-level simulation, no ALU,
memory, multiply, dot-product, permutation or mask stream, no ``chain_random``, and no
``kill_ahead_random_a`` to ``d`` on their own memory.

The fourth soak ran the four soak tests on 446 fresh seeds, numbered from 0x5d3e0100, on the RTL before
the check of the first active element of a faulting store, in the build of ``make test``, with
``SCP_SOAK_SEED``, ``SCP_SOAK_COUNT`` and ``SCP_SOAK_LENGTH`` and 6 to 20 programs to a simulation.
Seeds are counted as in the third soak.

.. list-table:: Fourth soak (seeds from 0x5d3e0100)
   :header-rows: 1
   :widths: 46 14 40

   * - Test and program length
     - Seeds
     - Failing seeds
   * - ``soak_dense_interleave`` with reset cut, 60, 150 and 300 steps
     - 58, 42, 8
     - 0x5d3e0507 (150 steps)
   * - ``soak_dense_buserr``, 60, 150 and 300 steps
     - 74, 48, 8
     - 0x5d3e0205 (60 steps), 0x5d3e0e04 (300 steps)
   * - ``soak_mixed_interleave``, 40 and 150 steps
     - 78, 72
     - 0x5d3e0813, 0x5d3e1505, 0x5d3e1509 (150 steps)
   * - ``soak_kill_interleave``
     - 58
     - none

Every program matched the model and no assertion fired. The six failing seeds missed only the
response bound, each at a masked store. Four are of the ``store element trap`` class. Seed 0x5d3e0507
is ``soak_dense_late_masked_store``, a ``vsse32.v`` into the closed guard page that faults at element
32, its first active element, 42 cycles after its last source read. Seeds 0x5d3e0205, 0x5d3e0e04 and
0x5d3e1505 answer 13, 25 and 16 cycles after their last source read and are not in the suite, the
first with a misaligned first active element. The other two are stores with no active element that answer clear 40 cycles
after their last source read. Seed 0x5d3e0813 is ``soak_mixed_late_clear_store``, a
``vsoxseg2ei16.v``, and ``store_inactive_outside`` is that case made directed. Seed 0x5d3e1509, a
``vsoxei16.v``, is not in the suite. The kill programs 0x5d3e0100 to 0x5d3e0105 failed only the reach
check of their test. The fourth soak ran no other generator, no reset in the programs with bus
errors, and no rate, timing, unit or gate-level run.

The fifth soak ran ``bound_stream`` on 390 fresh seeds on the RTL before the fixes of design review
findings 37 and 38, in the build of ``make test``, nine
or ten programs to a simulation, with the response holds of the dense streams. Its runner, kept outside
the repository, also logged the AXI handshakes and the register-file accesses around the late responses
of most programs.

.. list-table:: Fifth soak
   :header-rows: 1
   :widths: 30 20 14 36

   * - Seeds
     - Memory
     - Steps
     - Programs with a late response
   * - 0x5e510000 to 0x5e510063
     - ``lat40``
     - 60
     - 24
   * - 0x5e520000 to 0x5e520063
     - ``busy40``
     - 60
     - 38
   * - 0x5e530000 to 0x5e530063
     - ``lat100``
     - 60
     - 46
   * - 0x5e620000 to 0x5e62002c
     - ``busy40``
     - 100
     - 27
   * - 0x5e630000 to 0x5e63002c
     - ``lat100``
     - 100
     - 22

The programs answered 5,592 scalar results and 3,893 ``vxsat`` or ``vcsr`` accesses, and 1,579
fault-only-first loads trimmed vl. Every program matched the model, no assertion fired and none hung.
The late responses fall into four classes. A late ``vxsat`` or ``vcsr`` access was filed by the stores
among the 12 instructions before it, so the counts of its two classes are close but not exact. Each new
class was shrunk by deleting lines while the late response stayed, then written again by hand on an idle
unit (a scalar load first).

.. list-table:: Late responses of the fifth soak
   :header-rows: 1
   :widths: 34 12 54

   * - Class
     - Worst
     - Reduced program and finding
   * - ``vector sources``: ``vmv.x.s`` (15 responses in 14 programs, seeds 0x5e510050, 0x5e520054
       and 0x5e630025 among them)
     - 36
     - At e32 m8 and vl 1 on ``lat40``: ``vle32.v v24``, ``vssubu.vv v8, v16, v24``,
       ``vminu.vv v16, v24, v8, v0.t``, ``vssub.vv v8, v16, v16``, ``vmv.x.s a7, v1``. The move reads
       v1 at cycle 373 and rises at 409, three cycles after the last EG write of ``vssub.vv``, though
       neither of them writes v1. Every late move that was looked at rose one to five cycles after the
       last EG of an older ALU instruction that was still issuing when the move read its source. This is
       the class of ``move_after_trimmed_vl``. Without its ``vle32ff.v`` that program still answers
       three cycles after the last add is written (10 after the move's read), so the trim is not needed
       and only widens the gap. ``vcpop.m`` in the place of the move answers 6 cycles after its read,
       and no ``vcpop.m`` or ``vfirst.m`` was late in the soak. A chained move is late as well but is
       not measured: at e8 m8 and vl 256, ``vle8.v v8``, ``vor.vv v16, v8, v8``, ``vmv.x.s a7, v16``
       rises 35 cycles after ``vor.vv`` writes EG 0 of v16, three after its last EG, and makes no read.
   * - ``vxsat or vcsr`` behind a strided, indexed or segment store (168 responses in 128 programs)
     - 133
     - The known wait for the store's B responses. At e32 m1 and vl 12 on ``lat40``, ``vsoxei32.v``,
       ``vsuxei32.v`` and ``vsse32.v`` with a ``vxsat`` or ``vcsr`` access behind each answer 50 and 51
       cycles late, so the wait reaches indexed stores as well as strided ones. The worst, seed
       0x5e530036 on ``lat100``, is a masked ``vsse32.v``.
   * - ``vxsat or vcsr`` behind a unit-stride store with EMUL above 1 (32 responses in 29 programs,
       seeds 0x5e51002b, 0x5e51003d and 0x5e520029 among them)
     - 37
     - ``vsetivli x0, 29, e8, m4, ta, mu``, ``vse16.v v24``, ``csrr a7, vxsat``: the access rises 38
       cycles after the store's last source read on ``lat40``, ahead of the store's B response, and
       the same on ``lat100`` and on a memory of latency 0. Behind ``vse8.v`` at vl 1 the access rises
       11, 15, 23 and 39 cycles after the store's read at EMUL 1, 2, 4 and 8, about 7 cycles plus one
       per EG of the store's register group. Behind ``vsm.v`` it rises 11 cycles after the read, and
       behind ``vs8r.v``, which reads every EG, 8.
   * - ``vector sources``: a masked indexed or segment store with no active element (3 responses)
     - 40
     - The known class of ``store_inactive_outside``.

No ``vcpop.m``, ``vfirst.m``, ``vxrm``, vl, vtype or vstart access and no trapping store answered late.
The check of that tree left a scalar result that made no read unmeasured when it answered more than 12
cycles after its acceptance, and 955 responses of the soak were left so. For the first 30 seeds of each
memory, a second run counted each such response from the first EG 0 write of the nearest older
instruction with its source as destination. Of the 304 responses that could be counted so, 293 of them
``vmv.x.s``, 29 came more than 12 cycles after that write, up to 230, all of them ``vmv.x.s``, so the
first class is larger than the count above. This count is an estimate, because the producer is found
from register numbers alone.

The seeds 0x5e510000 to 0x5e51001d were run again on each of the three memories with the check that
counts a scalar result from the write of its source EG, on a tree that puts an issuable ``vmv.x.s``
ahead of chained work in the ALU (``soak_bound_waits`` with ``SCP_SOAK_SEED=0x5e510000`` and
``SCP_SOAK_COUNT=30``). The 90 programs answered 1,059 scalar results, and none was late. The worst
came 6 cycles after the write of its source EG and 6 after its read. Three ``vmv.x.s`` of seed
0x5e510010 were left undecided between two candidate registers of their producer.

``soak_bound_waits`` runs eight of these seeds, which show the first three classes, in 44 s. Before the
fixes it failed on the response bound with ``vector sources`` 36 and ``vxsat or vcsr`` 114, and on this
tree it meets the bound. The fifth soak ran no other generator, no reset and no interleaving memory.

The sixth soak (``scalar_stream``) puts ``vmv.x.s``, ``vcpop.m`` and ``vfirst.m`` ahead of, between or
behind two to six chained consumers (narrowing, widening, compares, plain operations) of a load or ALU
result, mostly right behind an instruction that writes eight registers for a long time (an m8 multiply,
a widening multiply from m4, an m8 requantize or permutation), with vl changes, trims, stores and CSR
accesses between the episodes. Each seed runs one 24-step program on ``fixed11`` (reads answered 11
cycles after AR, in order), ``fixed40``, ``lat40`` or ``busy40``. On the tree before the ``vmv.x.s``
result left the ALU from its slot, 660 seeds (0x5e6a0100 to 0x5e6a011d, 0x5e6a0200 to 0x5e6a021d,
0x5e6a1000 to 0x5e6a112b, 0x5e6a2000 to 0x5e6a212b) all matched the model, and two missed the bound
with a ``vmv.x.s`` 14 cycles after the write of its source EG (0x5e6a020f on ``busy40`` and 0x5e6a1056
on ``lat40``), 12 more at exactly 12. On the final RTL those 660 and 300 more (0x5e6a3000 to
0x5e6a312b) gave no miss and no other failure, the worst scalar result at 8 cycles.
``soak_scalar_write_banks`` runs the two missing seeds and six that came at 12, and fails unless some
scalar results took their source off the write bus while an eight-register write was in progress.

Lint waivers
------------

The waivers are kept in ``rtl/lint`` (``verilator.vlt``, ``verilator_synthesis.vlt``, ``slang.f``,
``verible.rules`` and ``verible.waiver``), each beside its reason. The synthesis build is linted with
the macro models given as library files, because the macros have no Verilog view of their own and both
tools need the pin lists to check the connections. Synthesis and ``make elab`` treat the macros as
black boxes.

Known issues
------------

This is the one list of failing tests, missed targets, weaknesses found and limitations accepted.

Expected failures
~~~~~~~~~~~~~~~~~

The tests below are expected failures in ``KNOWN_ISSUES`` of ``dv/tb/test_top.py``, keyed by the
figures given here, each against its target (Top-level tests). ``make pnr`` is expected to fail as well.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Expected failure
     - Reason
   * - ``alu_chain_timing_three_groups``: chaining against 3 cycles, ``m8 head`` 6, ``m8 between``
       64 and ``m8 between head`` 64
     - At LMUL 8 the three groups need 24 registers against 16 shadow slots, so the consumer is renamed
       only after a release (Chaining beyond 3 cycles).
   * - ``chain_random``: chaining against 3 cycles, with three LMUL 8 groups in flight
       ``alu m8 behind load`` 6, ``alu m8 behind load between`` 65, ``alu m8 between`` 64,
       ``alu m8 three-deep (third)`` 67 and ``alu older m8`` 67, and for load producers (seeds
       0xc4a10001 and 0xc4a10003, ``chain_9`` to ``chain_15``) ``load m1 between``, ``load m2`` and
       ``load m8`` 4 each at latency 0 and 40, ``load m8 between`` 5 at latency 0 and 4 at 40, and
       ``load m4 between`` 5
     - The 24 registers as above, and an EG written by another unit is selected in the cycle after its
       capture, where the consumer's first write can then lose its bank to the load.
   * - ``conv_throughput_reordering``: MAC use 0.846 against 0.85, trap enables clear
     - A weight load is renamed only once the dot product two ahead has read its weights, about 70 cycles
       before its data is needed, and a burst the memory holds back past that stalls the MAC. Meeting
       the target needs the weight reads to start ahead of rename, or more registers for the weights
       than the loop's four groups.
   * - ``conv_throughput_traps_reordering``: MAC use 0.773, trap enables set
     - The late weight bursts above, and each pixel end waits 24 to 26 cycles for the response of
       ``scp.vrq``, which comes after its last EG.
   * - ``conv_pipelined_reordering``: MAC use 0.841, trap enables clear
     - The late weight bursts stretch the dot products that wait for them: 207 cycles lost inside dot
       products and 68 between them.
   * - ``load_stream_rate_lat100_reordering``: 0.995 beats per cycle against 1 at LMUL 8 on a
       reordering memory 100 cycles away
     - From the seventh load on, each load waits 31 to 127 cycles for registers, because the 16 shadow
       slots hold two LMUL 8 groups and a superseded group is released only after its load has drained.
   * - ``lsu_element_rate``: 0.960 (strided) and 0.955 (indexed) elements per cycle against 1 at
       latency 0
     - The element engine takes the next access only after the last EG of the one before is written
       and its entry has retired, 16 and 18 idle cycles between loads.
   * - ``make pnr``: no layout of the tops of ``scp_perm``, ``scp_rq``, ``scp_mac``,
       ``scp_alu``, ``scp_lsu``, ``scp_seq`` and ``scp_vrf`` (``PNR_PENDING``)
     - Each is above 40,000 cells and must be laid out by sub-module. ``scp_mask`` is the only unit top
       that takes a macro and passes, the ``scp_vrf`` and ``scp_rq`` tops are missed after two attempts
       each, and the other tops and most of their pieces are not yet laid out (Layout runs).

The cases below meet every other check but miss the response bound, and are expected failures in
``BOUND_MISSES`` of ``dv/tb/test_top.py``, keyed by the worst delay of each class of late response in
cycles, counted as under Response bound check. Each class is one known issue.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Class
     - Reason
   * - ``store element trap``: a store that faults answers late after its last source read, or after
       its acceptance when it reads none
     - Apart from a fault of the first active element of an unmasked strided or segment store, the fault
       is found by the element engine, one element a cycle, once the store is at the head of the
       load-store table behind every older access. A masked store reads v0 there first.
   * - ``vector sources``: a masked strided, segment or indexed store with no active element answers
       late after its last source read
     - Its address range reaches a closed region only through inactive elements, so the element
       engine walks every body element at the head of the load-store table after the store has read
       v0 and its indices, and makes no later read that the bound could count from.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Worst delay by class
   * - ``region_sweep_lat40``
     - ``store element trap`` 16
   * - ``soak_dense_late_masked_store``
     - ``store element trap`` 42
   * - ``soak_mixed_late_clear_store``
     - ``vector sources`` 40
   * - ``store_inactive_outside``
     - ``vector sources`` 40

Other known issues
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - The read-request arbitration of the ALU ranks a ``vmv.x.s`` with chained heads by age, so a
       chained first step that still reads a source on the port of an older move can lose a cycle
       there. No test shows it.
     - Found by reading the arbitration. ``alu_chain_timing_move`` uses adds as consumers, whose sources
       are captured off the write bus.
   * - The ALU and MAC cover streams draw operands at random, so a fault in logic that decides a result
       only for rare bit patterns of an operand can pass them. ``shift_round_bits`` takes every bit
       position through the rounding of the right shifts; the rounding of ``vaadd``, ``vasub`` and
       ``vsmul`` has no such directed test.
     - Found by reasoning from mutant m033, reported as passing the tests before ``shift_round_bits``
       (that run was not repeated here). Random operands clear bits 0 to 6 of a byte beside a set bit 7
       in one byte of 256, and the shift amount, round bit and kept bit must then let it decide.
   * - The response bound of a store counts from its last source read, which the load-store unit makes
       element by element after the response, so the bound does not limit how long a store holds back
       younger scalar instructions.
     - An indexed store answers 20 cycles after acceptance in an idle unit with 4 index EGs and 32 with
       16, and one with an access fault at element 121 of 128 answers 166 cycles after acceptance while
       the element check walks to the fault. Its last source read still comes 111 or more cycles after
       the response (``response_bound_indexed_store_idle``, ``response_bound_indexed_store_busy``).
   * - The layout of the ``scp_vrf`` top is missed after two attempts, with no routed figures.
     - Global placement stayed congested (8.5% of the routing tiles over capacity at best), because every
       read return takes all 2,048 read-data bits on pins spread over its four edges (Layout runs).
   * - The layout of the ``scp_rq`` top is missed after two attempts, with no routed figures.
     - The power grid could not fill a 2 um channel between macros, and with a wider halo the queue's
       head data to the eight multiply macros across the die missed setup by up to 275.9 ps after
       clock-tree synthesis, and hold repair ran out of buffers (Layout runs). ``syn/macro_rq.tcl`` places each lane's
       multiply, sum and clip macros beside the queue pins that feed it, with 10.8 um channels, at 25%
       utilization. With the abstracts of the four pieces it passed floorplan, macro placement and the
       power grid, and the top has not been laid out past that. Timing the queue alone shows its
       ``o_head_data`` leaving about 1,027 ps after the clock, because ``head_r`` selects all 1,024 head
       bits through a chain of six buffers, while the multiply macro needs about 1,448 ps from its
       inputs, so about 25 ps remain for the wire between them. A copied or one-hot ``head_r`` in
       ``scp_rq_queue`` would give that path room, and has not been made.
   * - Only the ``scp_issue`` and ``scp_mask`` tops have been laid out with the unit port budgets of
       ``syn/constraint.sdc``, so ``make sta-block`` cannot run, and the wires of the block top between
       units are timed by no check.
     - A top needs every piece first, and a piece of about 25,000 cells takes two to three hours and up
       to 11 GB in detailed routing, so only one or two such runs fit in memory at a time. The ``scp_rq`` top is
       missed after two attempts (Layout runs), and the layouts of ``scp_vrf_bank`` and
       ``scp_perm_reduce`` were not run again for this version. The earlier passing layout of ``scp_shadow`` used the
       earlier port delays.
   * - In the whole-block netlist the write path through ``scp_vrf`` takes 773.3 ps from its
       ``wreq`` inputs to its ``wbus`` outputs, 103.3 ps past the 670 ps that the unit budgets give it.
       It took 738.0 ps in the synthesis of the tree before, with the same ``scp_vrf`` RTL.
     - The path meets the clock by 312.4 ps, because the units on either side use less than their
       budgets, but a ``scp_vrf`` top laid out to its own budgets would miss there. Every unit that
       captures the write bus loads the net, and before placement the load is buffered as a chain. The
       fix is a registered ``wbus`` boundary or a shorter capture path in the units, and has not been
       made (Synthesis and timing).
   * - The assertion ``killed_in_order`` of ``scp_lsu_wbuf`` assumes that killed writes are the
       youngest in the buffer. With a plain load drained ahead of an older one, a killed write can sit
       in the output register with a live older write in the skid entry behind it.
     - The logic of the buffer handles that case, and no test has reached it, but the assertion would
       fire there. Found by reading the code while fixing the load drain.
   * - ``scp_shadow`` alone meets the clock by 127.4 ps, less than a tenth of the period.
     - The decoded vd drives the lookup of the superseded registers as well as the rename decision, and
       before placement its load is buffered as a chain of ten buffers.
   * - Of the core ownership invariants, only ``pick_free`` is proved by induction from reset, and
       ``writer_known``, ``owner_cover`` and ``pick_ordered`` on the condition that some others hold.
       ``arch_distinct``, ``owner_disjoint``, ``speculative_exact``, ``group_distinct``, ``maps``,
       ``unfinished_kept`` and ``read_kept`` are proved only 4 cycles deep, which reaches no release,
       reallocation or kill. The steps hold only on the condition that the core invariants hold. Every
       proof runs at reduced sizes, and the progress bounds are composed, not proved as one property.
     - The inductions of the other core invariants gave no result within their limits, and a bounded
       search stalls at cycle 5 (Formal proofs). ``speculative_exact``, ``group_distinct`` and
       ``read_kept`` were not run alone. The core invariants are checked by the Verilator run of
       ``make formal`` at full size and by the assertions of the RTL in every test, and ``reuse_kill``
       shows the deep case reachable.
   * - A copy taken for the out-of-order drain of a load killed in that cycle is caught only by the
       assertion ``ahead_copy_live`` of ``scp_lsu_table`` (``ahead_copy_kill`` under Planted faults).
     - The stale copy is used only in the cycle after the kill cycle, in which the out-of-order sequencer
       does not start a drain from it by the drain rules of *Scarp-VPU microarchitecture*, section
       Load-store unit. No port or result showed it, so the rule rests on the assertion.
   * - Without assertions, ``reset_release_pending`` passes with ``reset_pointer`` and ``bitmap_drop``.
     - Both faults show only later, as a hang or a lost register. With assertions, as in ``make test``,
       it fails, and ``release_bus_error_pending`` catches both without them.
   * - On the unbounded reordering memory, longer unit-stride load streams fall below one beat per
       cycle. In runs outside the suite at 40 cycles, on four seeds of the memory's order, 12
       back-to-back loads at LMUL 8 or 24 at LMUL 4 fell to 0.82 to 0.89 beats per cycle whenever a
       burst was held back for longer than the loads in flight can cover. The 8 and 16 loads of
       ``load_stream_rate`` run at 1.000.
     - The load of the late burst cannot drain, a superseded group is released only after its load has
       drained, and the next load waits for registers.
   * - A burst that the memory holds back stops the reads once the 32 reorder slots are in use.
     - Slots of loads drained ahead of the late burst are freed only in drain order. Loads that read old
       destination values or v0 drain only in program order.
   * - On a memory that interleaves the beats of two IDs, the out-of-order drain loses a cycle per
       switch.
     - One sequencer owns the drain stage in a cycle, and the owner is chosen a cycle ahead to keep the
       choice off the read path.
   * - Strided and indexed loads reach 0.338 and 0.336 elements per cycle at latency 40
       (``lsu_element_rate``).
     - Each element is a single transfer with its own read ID, and 16 IDs cover about 45 cycles of round
       trip, two of them in the registers of the AXI ports.
   * - Strided accesses that fail the bounding-range check, and indexed accesses that fail the range
       check of an index EG, respond only at the head of the load-store table, unless the access is an
       unmasked strided or segment store whose first active element faults. An unmasked store that
       faults past its first active element reads no source and misses the response bound, which counts
       from its acceptance. Fresh soak programs on the bus-error memory (seeds 0x5c0a0020 to 0x5c0a01c4),
       run on the RTL before the element-0 trap was kept in the table, saw such stores answered 41 to 316
       cycles after acceptance. Of 35 programs from those seeds at 60 and 150 steps on the RTL before the
       check of the first active element, one missed (seed 0x5c0a0081, ``soak_dense_buserr_late_store``,
       a store whose first active element faults), and it meets the bound since that check.
     - The element check runs in the element engine, which takes one access at a time from the head.
       The address check answers only a fault of the first active element. A later faulting element is
       found only by walking the elements before it, one a cycle, or by dividing the distance to each
       region bound by the stride, and neither fits in the bound.
   * - The range check of a masked indexed access includes inactive body elements, so an inactive index
       outside every region sends the access to the element check.
     - The check reads no v0 EG, to keep one register read per index EG.
   * - A multiply-add or dot product at SEW 8 or 32 that reads three groups per EG can lose a cycle
       against the stated rate. Pairs run outside the suite before the v0 reuse wrote 16 EGs in 17
       cycles (``vnmsac.vv`` at SEW 8 and LMUL 4, ``scp.vqdotu.vv`` at LMUL 4), and these have not been
       measured since. ``mac_rate`` holds no such pair.
     - A port that loses a three-way bank tie after the first EG stays one EG behind until the spare
       v0 port catches it up (*Scarp-VPU microarchitecture*, section Multiply unit).
   * - ``vcompress.vm`` takes the source EGs plus the destination EGs that the packed elements did not
       fill, plus about four cycles, near two cycles per EG for a sparse selection, against one.
     - The tail EGs are known only after the sweep over the source.
   * - ``vrgatherei16.vv`` at SEW 8 takes one more cycle per output EG than the other gathers.
     - It reads two index EGs.
   * - ``scp_perm`` and ``scp_mask`` never capture from the write bus and hold one instruction at a time
       with a one-cycle gap.
     - A chained permutation or mask consumer of an ALU producer waits one cycle longer than an ALU
       consumer.
   * - A long reader holds the reads-done pointer (``release_long_divide``: an add behind an LMUL 8
       divide waits 1,179 cycles for a register).
     - The pointer is in order. It never deadlocks, divides and gathers are not on the inference path,
       and the test checks the results and a bound of 4,000 cycles.
   * - An ALU source written while the capture path of its port serves the other entry of the slot
       arrives from its bank two cycles after the write.
     - Each port of a slot has one capture path. This needs two EGs of one group written in one cycle or
       out of order, which happens only when different instructions wrote the group.
   * - The ALU never captures the old destination operand, so a step whose old destination EG is being
       written issues two cycles after the write.
     - The old value carries only tail, prestart, inactive and masked-off elements, and its capture path
       cost about a third of each slot.
   * - *Scarp-VPU interface specification* does not define the value of a ``scpbuserr`` or
       ``scpbusaddr`` access that meets an erroring beat in flight, so the tests accept either order.
     - A unit that captured such an error on the wrong side within the window of Bus-error status reads
       would pass.
   * - A planted off-by-one in the model's ``vslidedown`` was caught by ``perm_cover_e16`` but not by
       ``perm_cover_e8`` or ``random_stream_perm``.
     - The slide amounts of those streams do not reach the faulty case at every SEW.
   * - ``scp_commit_pipe`` of ``make model`` has no stores, so it never holds a window entry without a
       register.
     - With stores it runs past the five-minute limit. ``release_store_backpressure`` covers the store
       reads.
   * - The first soak's failing seeds 0x7fa60003 and 0x7fa6002f are not in the suite and have no result
       on the current tree.
     - They failed on the tree before the kill handling of ``scp_lsu_elem``, as the two seeds that became
       ``decode_sweep_kill_segment`` and ``kill_ahead_random_forms`` did.
   * - QEMU stands in for Spike and departs from the specification in four places.
     - Masked instructions that also read v0 as data are rejected, ``vmv.s.x`` with 0 < vstart < vl
       writes element 0, ``vmv.s.x`` under ta does not write the tail as ones in QEMU 10, and a source
       used at two element widths is rejected. The programs compared with QEMU avoid these cases.
   * - ``.ci/run`` has not been timed on a 2-core machine. On an earlier tree it took 26 min 47 s on 8 cores
       beside layout runs and used 6,715 CPU seconds in all (``/usr/bin/time``), so a 2-core machine
       needs at least 56 minutes of the 120-minute CI limit, more where a step runs on one core. On
       this tree it took 28.5 minutes on 8 cores beside synthesis and layout runs, and its CPU time was
       not measured.
     - The four mutant rows that recompile the whole simulator (m010, m014, m023, m024) take 570 to 610
       s each under that load, and the proof of m031 about 700 s.
