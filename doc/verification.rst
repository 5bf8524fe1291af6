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
     - SymbiYosys induction proofs, a bounded search and reachability covers of the harness in
       ``dv/formal`` at reduced sizes, then a Verilator run of the harness with its concurrent
       assertions at full size.
     - CI
   * - ``model``
     - The Murphi models in ``dv/murphi`` with Rumur, each stopped after five minutes. At a load
       average of about 30 the whole target took 242 s, of which ``scp_lsu_order`` ran 21 s.
     - outside CI
   * - ``mutants``
     - Every row of ``dv/mutants.tsv`` that is not waived, applied to its own copy of the RTL and run
       against its test, or proved equivalent with eqy.
     - CI
   * - ``synth``, ``sta``
     - The OpenROAD flow for ASAP7 from ``syn/config.mk`` and ``syn/constraint.sdc``, synthesized unit by
       unit, and OpenSTA on the synthesized netlist at the slow corner.
     - outside CI
   * - ``netlist-test``, ``netlist-reset``
     - The top-level cases ``netlist_smoke`` and ``netlist_reset`` on the netlist that ``synth`` leaves
       (``NETLIST``), in Icarus Verilog with the ASAP7 cell models and the macro models. See Gate-level
       checks.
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

Each feature of the customer's requirements is checked at the top level by the tests below. The checks
that every test makes (responses, final state, port rules, response and handler bounds, whole groups,
no write after a kill) are not repeated in the table.

.. list-table:: Requirements map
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
   * - Every vector register write matches the model, as Spike's log of vector writes would be
       compared
     - ``write_log_alu``, ``write_log_mac_perm``, ``write_log_memory``, ``write_log_custom_mixed``,
       ``write_log_kill``, ``write_log_sweeps``
   * - No 64-bit elements and no floating point
     - ``decode_sweep`` (OPFVV, OPFVF, EEW 64, mew), ``config_sweep`` (SEW 64 sets vill),
       ``lsu_legality``
   * - SEW, LMUL, vl and the vtype rules set at run time
     - ``config_sweep``, ``alu_cover_*`` (LMUL mf4 to m8, vl 0 and above VLMAX)
   * - vstart: prestart elements kept, resume inside a group, legality rule 7, unchanged by an
       illegal instruction
     - ``alu_cover_*``, ``mac_cover_*``, ``trap_resume_mid_group``, ``dot_trap_resume_mid_group``,
       ``rq_trap_resume_mid_group``, ``perm_legality``, ``mask_legality``, ``vill_whole_register``
   * - Mask and tail policies, mask destinations, vl = 0
     - ``alu_cover_*``, ``mac_cover_*``, ``perm_cover_*``, ``mask_cover``, ``reduction_and_vl_zero``,
       ``custom_sweep``
   * - Whole-register loads, stores and moves under vill
     - ``vill_whole_register``, ``config_sweep``
   * - Fixed-point rounding modes and vxsat
     - ``alu_cover_*`` (every vxrm), ``mac_cover_*`` (``vsmul``), ``vxsat_order``, ``csr_order``,
       ``response_bound_vxsat_busy``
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
   * - One response per instruction in order, scalar results, and the instructions answered without
       waiting for execution or memory
     - every test, ``response_bound_scalar_results``, ``mask_cover``, ``perm_cover_*``,
       ``response_without_execution``, ``dot_bounded_response``
   * - Response within 12 cycles of the reference event
     - every test, ``trap_timing_older_load``, ``response_bound_window_full``,
       ``response_bound_scalar_results``, ``response_bound_vxsat_busy``,
       ``response_bound_indexed_store_idle``
   * - First handler instruction accepted by t+8, and nothing accepted during a trap response
     - every trap test, ``trap_timing_older_load``, ``dot_response_full_window``, ``port_rules_traps``
   * - Dependent ALU instruction within 3 cycles
     - ``alu_chain_timing``, ``alu_chain_timing_units``, ``alu_chain_timing_three_groups``,
       ``chain_random``
   * - Fused requantize within 9 cycles of the dot product
     - ``rq_chain_timing``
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
       ``lsu_fault_only_first``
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
       ``lsu_reset_indexed``, ``lsu_reset_segment``, ``reset_with_bus_error_set``, ``netlist_reset``
   * - ``o_idle``
     - the port checker and the core in every test, ``port_rules_traps``

The features that the requirements leave to later work (packed int4 dot products, fp16 and bf16
arithmetic, virtual memory, tensor loads and fast save and restore) are not part of this version and
have no tests.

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
       ``alu_logic`` (``vand``, ``vor`` and ``vxor`` in every operand form at SEW 8, 16 and 32, masked
       and unmasked, under both policies, against the model and QEMU), ``random_stream_alu``,
       ``vxsat_order``
     - pass
   * - Whole-register instructions under vill
     - ``vill_whole_register``: ``vmv2r.v``, ``vmv4r.v`` and ``vmv8r.v`` with vstart counted in bytes,
       and whole-register loads and stores from a vstart above zero, all with vill set, then an add and
       a load that must trap as illegal and leave vstart at the value written before them
     - pass
   * - Register writes against the model
     - ``write_log_alu`` (the programs of ``alu_cover_mixed``), ``write_log_mac_perm`` (the programs of
       ``mac_cover_e8`` to ``mac_cover_e32``, ``perm_cover_e8`` to ``perm_cover_e32`` and the SEW 8
       program of ``mask_cover``), ``write_log_memory`` (the programs of ``lsu_cover_latency_40``,
       ``random_stream_memory_forms_full`` and ``random_stream_traps``), ``write_log_custom_mixed`` (the
       programs of ``custom_sweep`` and ``random_stream_mixed_busy40``). The data of every register-file
       write is taken from the write bus as well. An instruction that is not discarded and writes G
       registers writes vd to vd + G - 1, and each physical register it writes must equal, in every EG
       it wrote, a different one of those registers of the model after the instruction, on every byte
       that the model knows. This stands in for the comparison with Spike's log of vector writes, which
       the other tests make only through the final register dump. ``write_log_kill`` does the same for
       the first two programs of ``kill_ahead_random_a``, ``kill_ahead_reuse_random`` and
       ``kill_ahead_random_forms``, in which loads drain out of order across kills, and
       ``write_log_sweeps`` for the programs of ``decode_sweep`` and ``decode_sweep_kill_segment``, the
       first of ``config_sweep`` and that of ``region_sweep_fast``. The six tests compared the writes of
       2,350 instructions to 6,524 registers.
     - pass
   * - Port rules
     - ``port_rules_traps``: the programs of ``random_stream_traps`` and ``lsu_fault_forms``, the first
       program of ``custom_sweep`` and ``mem_basic``, with AXI pauses and half of the responses held
       back. In the middle of every cycle the four ready inputs are inverted for 1 ns and restored, and
       no AXI output and no ``o_resp_valid`` may change. Every AXI input is then inverted the same way,
       and no output may change, since the unit registers those inputs before it acts on them. The
       test also fails on a register-file write in
       a cycle with ``o_idle`` high, on ``o_issue_ready`` high in any cycle of a trap response, and
       unless some trap response was held back. The run had 35 traps, 39 cycles of a held trap response
       and 13,199 cycles with the inputs inverted.
     - pass
   * - Chaining
     - ``alu_chain_timing``, ``alu_chain_timing_three_groups``, ``chain_random`` (ALU and load
       producers, LMUL 1 to 8, random registers, with and without an instruction between, behind a load
       of 40-cycle latency at the window head, three-deep chains, load producers at memory latency 0 and
       40). Every pair starts after a ``vxsat`` read, so its consumer waits for no source but its
       producer, and the tests fail a pair whose consumer reads another source written after the
       producer's first EG. A pair behind a head load also fails when that load has written its last EG
       before the producer's first write. ``alu_chain_timing_units``: an ALU consumer behind
       ``vmul.vv``, ``scp.vqdot.vv``, ``scp.vrq``, ``vslidedown.vi``, ``vrgather.vi``, ``vid.v``,
       ``viota.m`` and ``vmand.mm``, each pair behind a ``vxsat`` read.
     - ``alu_chain_timing`` and ``alu_chain_timing_units`` pass, the other two fail (known issue)
   * - Memory and AXI
     - ``memory_latency_0``, ``memory_latency_40``, ``memory_latency_100``, ``memory_backpressure``,
       ``lsu_cover_latency_0``, ``lsu_cover_latency_40``, ``lsu_cover_latency_100`` (every access
       form at each EEW, unaligned bases, bursts across 4 KB, reordered responses), ``memory_same_bytes``,
       ``memory_order_scalar``, ``lsu_fault_only_first``, ``bus_error``, ``bus_error_data``,
       ``bus_error_read_write_close`` (a store whose B response and a load whose R beat carry an error,
       which the memory hands over with the B handshake 3, 2 and 1 cycles before the R handshake, in
       the same cycle and 1, 2 and 3 cycles after it. The status is read 32 times while both errors
       arrive, once more with the unit idle, and then cleared), ``random_stream_memory``,
       ``lsu_reads_outstanding_split`` (16 reads outstanding from single-register loads that cross
       4 KB, two bursts each), ``axi_aw_after_w`` (stores and loads of the same bytes on a memory that
       holds AWREADY low until it has seen WVALID of the burst, for every burst and then for about half of
       them with channel pauses. It fails unless some AW bursts waited),
       ``store_b_delay_tag_wrap`` (the B response of a store held 400 cycles while 40 younger
       instructions wrap the window tags past it, then a load of the stored bytes, which must wait for
       that B and return the stored data, and an illegal instruction behind it)
     - pass
   * - Regions and AXI access rules
     - ``region_sweep_fast`` (seed 0x2e610001, memory at latency 0), ``region_sweep_lat40`` (seed
       0x2e610003, memory at 40 cycles with reordering and channel pauses): six episodes each, in which all eight regions are set over a 16 KB arena as adjacent
       and overlapping spans with read, write, both or no permission, regions whose base lies above
       their limit, and random low bits in base and limit and upper bits in the permission. Nine
       random accesses follow each set, unit-stride, strided (with segments), indexed (ordered and
       unordered, with segments), unit-stride segment, fault-only-first, whole-register and mask loads
       and stores at every EEW, placed inside a permitting region or across a region edge, masked or
       not, some from a vstart above zero. The handler logs the trap and skips the instruction. Every
       loaded register is stored after its episode. Besides the model's checks, a monitor requires every
       full-beat burst to be aligned to 32 bytes, every narrow transfer to be a single beat aligned to
       its size inside a region of the episode that permits the read, no strobe outside a narrow
       transfer's lanes, and the strobed bytes of the whole program to be exactly the bytes that the
       model stores, each as often as the model stores it. ``region_race_lat40`` (seed 0x2e610005)
       adds, after 40% of the accesses, a write of a random permission or limit to one region, which
       the accesses still in flight must not see and the younger ones must. It holds back 20% of the
       responses and checks the strobes but not the regions of the narrow reads.
     - pass
   * - Reads of a unit-stride load that faults part way
     - ``load_fault_reads_lat0``, ``load_fault_reads_lat40`` (seed 0xfa170001, memory at latency 0 and
       40): 53 loads, each between two scalar loads that wait for ``o_idle``, so every AR burst between
       its acceptance and the next load's acceptance is its own. Regions 2 to 7 divide a 4 KB arena
       into readable spans with a gap of one granule, two adjacent readable regions, a write-only
       region and a region whose base lies above its limit. The loads cross each of these edges at EEW
       8, 16 and 32 under SEW and LMUL from mf4 to m8, plain, masked, from a vstart below the fault,
       from a vstart at or past it and as fault-only-first loads. Three whole-register and two mask
       loads are added. Every beat of every burst must hold a byte of a body element and lie below the
       beat of the first faulting element. The test works that element out from the region rule and
       fails if the model's trap, tval, vstart or trimmed vl disagree with it. Of the 53 loads, 32
       fault past their vstart, 10 at it and 11 not at all.
     - pass
   * - Stores behind older instructions that may trap
     - ``store_waits_for_older`` (memory at latency 40): episodes between idle points, each ending in a
       store. In eight of them an older instruction traps, and the store must be accepted, discarded
       and never raise AWVALID or WVALID. The older instructions are a masked load whose fault depends
       on a ``v0`` still being loaded, an indexed load whose fault depends on indices still being
       loaded, a ``scp.vqdot.vx`` with its trap enabled that overflows on accumulators still being
       loaded, an illegal word whose response waits behind such a dot product that does not overflow,
       an illegal word alone, a store that faults at element 16 (whose own bursts below the fault are
       the only ones allowed), a plain load into the guard page and a strided load that fails its
       range check behind a load at the head of the table. In three more the older load or dot product
       does not trap, and the store must raise neither AWVALID nor WVALID in or before the cycle in
       which the source that decides the older instruction (``v0``, the indices or the accumulators)
       is written.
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
     - ``load_stream_rate_target``, ``load_stream_rate`` (LMUL 4 and 8 at 40-cycle latency on a memory
       that reorders bursts across IDs, each with the memory seed of its own name),
       ``load_stream_rate_bounded_m4``, ``load_stream_rate_bounded_m8`` (the same streams on a memory
       that also reorders but takes a burst due for 16 cycles ahead of any other, the oldest first)
     - pass
   * - Unit-stride load stream at 100-cycle latency
     - ``load_stream_rate_lat100``, ``load_stream_rate_lat100_reordering``: the streams of
       ``load_stream_rate`` (24 loads at LMUL 4, then 12 at LMUL 8) on a memory that answers each burst
       100 cycles after its AR, in order and reordering bursts across IDs. Each fails below one R beat
       per cycle from the first beat to the last.
     - ``load_stream_rate_lat100`` passes, ``load_stream_rate_lat100_reordering`` fails (known issue)
   * - Element order of single-transfer stores
     - ``store_element_order``: the programs of ``lsu_strided``, ``lsu_indexed``, ``lsu_segment``,
       ``random_stream_memory_forms_full`` and ``lsu_fault_forms``. The address and size of every
       single-transfer AW must be those of the elements that the model stores for strided, indexed and
       segment stores, in the model's order, element by element and field by field.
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
   * - Kill of loads drained out of order, from issue to the burst
     - ``kill_ahead_sweep_issue``: programs of episodes from ``dv/tests/cases/kill_ahead.h``, each
       between two ``vxsat`` reads that empty the unit. An episode issues a plain ``vle32.v`` whose
       burst the memory holds back 60 cycles, a ``scp.vqdot.vx`` at LMUL 8 with its trap enabled that
       overflows in one EG, and three younger plain ``vle8.v`` loads of eight beats into v24, v26 and
       v28, at 20-cycle latency on a memory that reorders bursts across IDs. The overflowing EG and up
       to seven ``vsetvl`` instructions after the dot product move the kill one cycle at a time. An
       episode without a trap runs first, and its younger loads must drain ahead of the late load.
       Missed offsets are aimed at once more, and the test fails unless the kill has landed on every
       cycle from the third after the first younger load is accepted to the 15th after its AR. The
       handler logs cause, tval and vstart, reads v24 to v31 at once into the registers that the killed
       loads gave back, stores them and resumes the dot product, and every episode then stores all 32
       registers, vl and vtype, which the model checks as it does the trap log. A response that rises
       before its own instruction was accepted fails the test, because it belonged to a discarded
       instruction. The kill reached offsets +2 to +25 from the first younger load's acceptance, 24
       distinct.
     - pass
   * - Kill of loads drained out of order, during the burst
     - ``kill_ahead_sweep_burst``: as ``kill_ahead_sweep_issue``, from there to the first drain write of
       the first younger load. Its handler saves vstart and reads v24 to v31 into v0 to v7 first, so the
       new registers are written a few cycles after the kill, and logs the trap after that. The kill
       reached offsets +22 to +39, 18 distinct, against R beats from +31 to +38 and drain writes from
       +37 to +44 without a trap.
     - pass
   * - Kill of loads drained out of order, during the first drain
     - ``kill_ahead_sweep_drain``: as ``kill_ahead_sweep_issue`` with a ``vmul.vx`` at e32 m1 ahead of
       the dot product, which holds the multiplier about 15 cycles and moves the trap later, through the
       first younger load's drain and 8 cycles after it. The kill reached offsets +34 to +53, 20
       distinct.
     - pass
   * - Kill of loads drained out of order, during the later drains
     - ``kill_ahead_sweep_drain_late``: as ``kill_ahead_sweep_drain`` with two or three multiplies and
       the handler of ``kill_ahead_sweep_burst``, from there to 3 cycles after the last drain write of
       the third younger load. The kill reached offsets +51 to +72, 22 distinct. Over the four sweeps
       the kill landed on every cycle from +2 to +72 after the first younger load's acceptance, +2 to
       +70 after the second's and +1 to +68 after the third's, against last drain writes at +44, +53 to
       +58 and +62 to +67 in the episodes without a trap.
     - pass
   * - Kill of loads drained out of order, late burst around the kill
     - ``kill_ahead_sweep_hold``: the episode of ``kill_ahead_sweep_issue`` that overflows in EG 28, at
       4-cycle latency on a memory that takes due bursts oldest first, with the late burst held 0 to 35
       cycles and the late load alternately older and younger than the dot product, so that the kill
       lands in the younger loads' drains while the late burst ends before, in or after the kill cycle.
       The younger bursts share the R channel, so not every cycle around the kill can be reached, and
       the test fails unless the late burst has ended in the kill cycle, 8 or more cycles before it and
       8 or more after it. It ended on 17 distinct cycles from 22 before the kill to 17 after it.
     - pass
   * - Kill of loads drained out of order, random programs
     - ``kill_ahead_random_a``: six programs of five random episodes, seeds 0x4b1a0001 to 0x4b1a0006,
       each on a memory with a latency of 0 to 40 cycles that reorders bursts across IDs and holds each
       other burst back, with a chance of 0, 20 or 40%, for up to 30 or 80 cycles. An episode holds back
       its late load 0 to 150 cycles and places it before or after a trapping ``scp.vqdot.vx`` (LMUL 1
       to 8), ``scp.vrq`` (LMUL 1 or 2), unit-stride ``vle32.v`` into the guard page or strided
       ``vlse32.v``, with random vl, policies, masks, offending element, up to three multiplies ahead
       and up to eight instructions after it. One to four younger unit-stride loads of every EEW, SEW
       and LMUL with EMUL up to 2 follow, mostly plain, at random addresses, then at times an ALU
       instruction or a store that reads one of them. Some dot products overflow again after the resume,
       at a later element, and trap a second time. The checks are those of ``kill_ahead_sweep_issue``,
       and the test fails when no younger load is killed after its first drain write.
     - pass
   * - Kill of loads drained out of order, random programs
     - ``kill_ahead_random_b``: as ``kill_ahead_random_a`` on seeds 0x4b1b0001 to 0x4b1b0006.
     - pass
   * - Kill of loads drained out of order, random programs
     - ``kill_ahead_random_c``: as ``kill_ahead_random_a`` on seeds 0x4b1c0001 to 0x4b1c0006, with the
       handler of ``kill_ahead_sweep_burst``.
     - pass
   * - Kill of loads drained out of order, random programs
     - ``kill_ahead_random_d``: as ``kill_ahead_random_a`` on seeds 0x4b1d0001 to 0x4b1d0006, with the
       handler of ``kill_ahead_sweep_burst``.
     - pass
   * - Kill of loads drained out of order, freed entries and registers taken at once
     - ``kill_ahead_reuse_issue``, ``kill_ahead_reuse_drain``: the sweep episodes over the kill range of
       ``kill_ahead_sweep_issue`` and ``kill_ahead_sweep_burst`` together, and of
       ``kill_ahead_sweep_drain`` and ``kill_ahead_sweep_drain_late`` together, with the late burst held
       120 cycles and the handler ``kill_handler_reuse`` of ``dv/tests/cases/kill_ahead.h``. It saves and
       clears vstart and at once sends three plain ``vle8.v`` loads of the killed loads' shape (e32 m8,
       256 bytes) from an area of its own into v24, v26 and v28, then ``vadd.vv v4, v24, v28``, and only
       then logs the trap. The new loads take the table entries, reorder slots and registers that the
       killed loads gave back while the late load still waits, and drain ahead of it. Their data, the sum
       and the later episodes are compared with the model as in ``kill_ahead_sweep_issue``. Each test
       fails unless the kill has landed on every cycle of its range and a handler load was written ahead
       of the late load, and ``kill_ahead_reuse_drain`` also unless the handler wrote a register that a
       killed load had written before the kill. The kill reached offsets +2 to +39 (38 distinct) and +34
       to +72 (39 distinct) from the first younger load's acceptance. A handler load was written ahead of
       the late load after all 39 and all 42 kills, and after 13 of the 42 the handler wrote a register
       of a killed load.
     - pass
   * - Kill of loads drained out of order, freed entries taken at once, random programs
     - ``kill_ahead_reuse_random``: as ``kill_ahead_random_a`` on seeds 0x4b1e0001 to 0x4b1e0006 with the
       handler of ``kill_ahead_reuse_issue``, and with up to three loads (EMUL up to 2, mostly plain)
       into v2 to v7 between the late load and the trap, which drain out of order across the kill. It
       also fails unless a handler load was written ahead of the late load and the handler wrote a
       register of a killed load. Of 30 episodes 24 trapped, with kill offsets +1 to +82 (40 distinct)
       and 5 younger loads killed after their first write. A handler load was written ahead of the late
       load after 14 kills, and the handler wrote a register of a killed load after 4.
     - pass
   * - Kill of loads drained out of order, random programs with narrow younger loads
     - ``kill_ahead_random_forms``: as ``kill_ahead_random_c`` on seed 0x5cde0014
       (``KILL_NARROW_OWNER``) and then 0x5cde0001 to 0x5cde0005, with more than half of the younger
       loads unit-stride segment loads of two to eight fields or strided loads with stride x0, which move
       one element per transfer. The last five programs pass when run alone (19 of 25 episodes trapped,
       2 younger loads killed after their first write).
     - pass
   * - Kill of strided and segment loads with element reads in flight
     - ``kill_narrow_reissue``: ``vlseg4e32.v`` (vl 17) behind an illegal custom word, which waits for
       a ``scp.vqdot.vx`` at e32 m8 with its trap enabled, so that the load has sent its 16 element
       reads when the kill comes. The reads return while the handler runs, and the handler skips the
       illegal word, so the load is sent again. ``kill_narrow_outside``: the same load at an address
       outside every region, behind a chain of two ``scp.vrq`` and a ``scp.vqdot.vx`` at e32 m1, and
       entered right after a scalar trap so that the vector words arrive back to back. The load faults
       when it is sent again. ``decode_sweep_kill_segment``: the program of ``decode_sweep`` with seed
       0xea390012 (``DECODE_KILL_SEGMENT``), in which a ``vlseg4e32.v`` is killed in this way.
       Memory latency 40, 20% of the responses held back. In every test the assertions
       ``response_of_running_access`` and ``eg_of_own_responses`` of ``scp_lsu_elem`` check that every
       response taken outside the abort state belongs to the running access and that every EG written
       holds exactly its own responses, and ``no_write_after_kill`` checks that no EG is written after
       the kill cycle.
     - pass
   * - Shadow slots and release
     - ``slots_full_widening``, ``slots_full_widening_waits`` (the same program, failing unless the
       widening add writes only after the divide's last reads, so that every slot was held when it
       arrived), ``slots_full_load``, ``release_after_readers``,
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
   * - Configuration and CSR access
     - ``config_sweep``: three programs, seeds 0xc5f60001 to 0xc5f60003, that first read every CSR at
       its reset value and then mix random ``vsetvli``, ``vsetivli`` and ``vsetvl`` over the whole
       vtype field (reserved SEW and LMUL codes, fractional LMUL too small for SEW, reserved bits, the
       vill bit of ``vsetvl``, ``vsetvl`` with bits 29 to 25 set, rs1 and rd of x0, AVLs from 0 to
       2^32 - 1) with reads of vl, vtype and vstart, instructions that depend on vtype and
       whole-register moves, which do not, vstart writes, and every CSR in all six access forms with
       random values, rs1 of x0 and zero immediates, writes of read-only CSRs included. The core holds
       back 30% of the responses.
     - pass
   * - Random words in the vector opcodes
     - ``decode_sweep``: two programs, seeds 0xdec00001 and 0xdec00002, of 260 words each, built from the
       instruction table with random registers and vm, as loads and stores with random width, mop,
       lumop, nf and mew, as custom-2 words with random funct3, funct6 and bit 26, or with random fields
       in OP-V, under a vtype, vxrm and trap enables changed every 20 words and occasional vstart
       writes. Region 0 covers a 4 KB arena, which the scalar registers point into. About 60% of the
       words are illegal. Divides and ``vrgather.vv`` and ``vrgatherei16.vv`` are left out for their run
       time. The memory answers at 40 cycles, and the core holds back 20% of the responses.
     - pass
   * - Response bound behind a full window
     - ``response_bound_window_full``
     - pass
   * - Response bound without a vector destination
     - ``response_bound_scalar_results``: unit-stride, strided, indexed and segment stores,
       ``vmv.x.s``, ``vcpop.m``, ``vfirst.m`` and CSR accesses (a ``vl`` read, ``vxrm``, ``vcsr`` and
       region writes, a ``vxsat`` read), first each but the indexed store alone in an idle unit, then
       each store and scalar result right behind the load that writes its source, and then all in a
       row behind a ``scp.vqdot.vx`` at LMUL 8 with its trap enabled, which answers after its last EG.
       The program runs at memory latency 40 and again at latency 0 with 30% of the responses held
       back. No probe shows the read of the last source EG, so the bound is counted from the latest of
       the acceptance, the write of each source EG that must be read and the taking of the previous
       response, none of which can come after that read. A response more than 12 cycles after that
       fails the test, as a miss if it also comes more than 12 cycles after the last AW or W beat of a
       store alone on the bus, and as undecided otherwise. The worst response came
       12 cycles after the last index EG of a busy indexed store was written
       (``response_without_destination`` in the log). ``response_bound_indexed_store_idle`` (unordered,
       ordered and segment indexed stores at LMUL 1 and an unordered one at LMUL 4, each alone in an
       idle unit) is counted in the same way. ``response_bound_vxsat_busy`` runs a ``vxsat`` read and a
       ``vcsr`` write, each right behind an add of 32 EGs that answers at once, and counts from the write
       of the add's last EG, since these accesses wait for every older instruction to complete.
     - ``response_bound_scalar_results`` and ``response_bound_vxsat_busy`` pass,
       ``response_bound_indexed_store_idle`` fails (known issue)
   * - Responses that do not wait for execution
     - ``response_without_execution``: on a memory 100 cycles away, a unit-stride, a strided and an
       indexed load inside one region must answer before their first R beat and a store before its B
       response, and ``vdivu.vv``, ``scp.vqdot.vx`` with DOTOVF clear and ``scp.vrq`` with RQSAT clear
       before their last EG, while ``scp.vrq`` with RQSAT set must answer after it. Each runs alone in
       the unit. The loads and the store answered 8 to 18 cycles after acceptance.
     - pass
   * - Bus error and a clear of the status in one cycle
     - ``bus_error_clear_read``, ``bus_error_clear_write``: an SLVERR read beat or a DECERR write
       response, and a ``csrrw`` that clears ``scpbuserr`` behind a ``scp.vqdot.vx`` at LMUL 8 with its
       trap enabled. The memory latency steps by one cycle over eight runs, so the handshake moves one
       cycle at a time from 34 to 41 cycles after the clear is accepted. The error must appear in
       exactly one of the value that the clear returns and the status read at the end with the unit
       idle. Each test fails unless both outcomes occur on consecutive cycles, so with a fixed delay
       from handshake to capture one run captures the error in the cycle of the clear. The outcome
       changed between 37 and 38 cycles in both tests. R and B errors in one cycle are the run of
       ``bus_error_read_write_close`` with both handshakes in one cycle.
     - pass
   * - Writes of the bus-error status, errors of discarded loads
     - ``bus_status_write_forms``: SLVERR and DECERR read beats set ERR, and every CSR form then writes
       ``scpbuserr``. ``csrrc`` and ``csrrci`` of bit 0, ``csrrw`` and ``csrrwi`` with bit 0 clear and
       the forms that do not write must leave it, while ``csrrs`` and ``csrrsi`` of other bits, and
       ``csrrc`` and ``csrrci`` of other bits, write a value whose bit 0 is the set ERR and must clear
       it. A second error must not replace the first. Every access is compared with the model, the test
       fails unless the model holds ERR at each step where the program expects it, and
       ``o_irq_buserr`` must go through the levels of ERR that the model holds.
       ``bus_error_discarded_load``: a load behind a ``scp.vqdot.vx`` at LMUL 8 that traps at element
       255, whose first beat returns SLVERR before the trap. The handler's read of ``scpbuserr`` must
       show the error of the discarded load, and the test fails unless that beat came 8 or more cycles
       before the read.
     - pass
   * - Reset
     - ``reset_mid_traffic``, ``reset_then_load`` (a load in the first cycle after reset),
       ``reset_release_pending`` (reset four cycles after the writer that supersedes an m8 load has
       answered and written its group, while the load's registers wait for its data at 100-cycle
       latency, then a faulting load in the first cycle after reset and a program that gives every
       register out again)
     - pass
   * - Reset with the bus-error status set
     - ``reset_with_bus_error_set``: a reset while loads run with ERR, ``scptrap``, vxrm and vxsat set
       and two reads outstanding, then 13 CSR reads from the first cycle after reset, the first accepted
       at once, each against the reset values of a new model. ``o_irq_buserr`` must be low after the
       reset.
     - pass
   * - Custom instructions
     - ``custom_legality`` (including unassigned custom-2 operand forms), ``dot_overflow_trap``,
       ``requantize_saturation_trap``
     - pass
   * - Custom instructions under every policy
     - ``custom_sweep``: two programs, seeds 0xd07c0001 and 0xd07c0002, of 40 random ``scp.vqdot*`` (all
       six forms) and ``scp.vrq`` at LMUL 1 to 8, with random vl (0 included), ta or tu, ma or mu, vxrm,
       trap enables, masks, vstart up to two past vl, and sources overlapping the accumulators. The
       accumulators are reloaded from a table in which 8% lie within 60,000 of either end of int32, so
       overflows and saturations fall on body, prestart, tail and inactive elements. The handler clears
       both trap enables and resumes from vstart, and every destination group is stored after its
       instruction. The memory answers at 40 cycles.
     - pass
   * - Integer multiply
     - ``mac_cover_e8``, ``mac_cover_e16``, ``mac_cover_e32`` (every standard multiply instruction, .vv
       and .vx, LMUL 1 to 8, masked and unmasked, all policies and vxrm modes, vstart inside a group,
       against the model and QEMU), ``mac_vsmul_most_negative`` (at every SEW, masked and unmasked),
       ``random_stream_mac``
     - pass
   * - Multiply-adds chained on one accumulator
     - ``random_stream_mac_chained``: four programs of 50 steps, seeds 0x3ac00201 and 0x3ac00202 of
       standard instructions (also against QEMU) and 0x3ac00203 and 0x3ac00204 with dot products,
       requantizes and trap enables. Runs of two to five multiply-adds go into one group (widening
       ones up to LMUL 4), sources are often the group written just before or one register read as
       both operands, and vstart falls inside a group. The programs have no scalar instruction between
       vector instructions, and the registers start from random data with corner values. The test fails
       unless at least 20 multiply-adds are accepted while the multiply before them is still writing
       their accumulator. The four programs had 83, 113, 63 and 60 of them, against 2 in each program of
       ``random_stream_mac``. Memory latency 40, 20% of the responses held back.
     - pass
   * - Multiply rate
     - ``mac_rate``: each of ``vmul.vv``, ``vmulh.vx``, ``vmulhsu.vv``, ``vmacc.vv``, ``vnmsub.vx`` and
       ``vsmul.vv`` at SEW 8, 16 and 32 and LMUL 2 and 8, the six widening multiplies and multiply-adds
       at SEW 8 and 16 and LMUL 1 and 4, and ``scp.vqdot.vv`` and ``scp.vqdotus.vx``, twice in a row on
       separate registers at vl = VLMAX behind a ``vxsat`` read. The first must write its G destination
       EGs within (G - 1) x R + 1 cycles, R being 1 at SEW 8 and for the dot products, 2 at SEW 16 and 4
       at SEW 32 (the source SEW for the widening forms), and the second must write its first EG no more
       than R cycles after the first's last.
     - pass
   * - Dot product
     - ``dot_numpy`` (every form against NumPy, the most negative byte by itself in every form),
       ``random_stream_dot``, ``dot_trap_first_element``, ``dot_trap_last_element`` (LMUL 8),
       ``dot_trap_resume_mid_group``, ``dot_trap_masked_inactive``, ``dot_response_full_window``,
       ``dot_chain_timing`` (behind a load and an ALU producer, four back to back at LMUL 4),
       ``dot_bounded_response`` (with the trap enabled, dot products on accumulators whose bound rules
       out an overflow answer before their last EG and the others after it, and splats at SEW 16,
       with vstart above zero and by ``vmerge`` leave the accumulator unbounded and trap)
     - pass
   * - Fused requantize
     - ``rq_unfused_qemu`` (against the five-instruction sequence on QEMU, LMUL 1 to 8, every vxrm
       mode, masked and unmasked), ``rq_trap_first_element``, ``rq_trap_last_element``,
       ``rq_trap_resume_mid_group``, ``rq_trap_consumer_shadowed``, ``rq_legality`` (every reserved
       encoding and register-group rule), ``rq_chain_timing``, ``rq_accuracy_onnx``,
       ``random_stream_rq``
     - pass
   * - Narrowing destination on its own source
     - ``rq_in_place_trap_m2``, ``rq_in_place_trap_m4``, ``rq_in_place_trap_m8`` (``scp.vrq`` with vd
       equal to vs2 and the requantize trap enabled, saturating at element 29, 27 or 58, inside the
       part of vs2 that vd overlaps). The handler stores v8 to v15, v4, v5, vtype, vl and vxsat. The
       snapshot must hold the outputs below vstart, the original accumulators from vstart on, and none
       of the results of the discarded younger instructions, one of which writes the top register of
       vs2. The resume from vstart must then complete every output and set vxsat. ``rq_in_place_saturate``
       (LMUL 2, 4 and 8 with the trap enable clear, against the unfused sequence run in place on QEMU,
       each setting vxsat), ``rq_in_place_legality`` (vd on the lowest part of vs2 at LMUL 1 to 8,
       masked and unmasked, and on each upper part), ``narrow_overlap_low_e8``,
       ``narrow_overlap_low_e16`` (``vnsrl``, ``vnsra``, ``vnclipu`` and ``vnclip`` in ``.wv``, ``.wx``
       and ``.wi`` form with vd on the lowest part of vs2 at LMUL mf4 to m4, masked and unmasked, both
       policies, every vxrm mode, against the model and QEMU), ``narrow_overlap_high`` (the same 12
       forms with vd on the upper part of vs2 at LMUL 1, 2 and 4, and at LMUL 8, where no narrowing
       instruction is legal, each trapping with cause 2 and its word as tval). At fractional LMUL the
       source is a single register, so no upper part exists.
     - pass
   * - All units in one stream
     - ``random_stream_mixed_busy40``, ``random_stream_mixed_steady40``, ``random_stream_mixed_buserr``
       (random programs that interleave ALU, multiply, dot-product, requantize, permutation and mask
       instructions with unit-stride, strided, indexed, segment and fault-only-first accesses, ``vsetvli``
       changes over SEW 8 to 32 and LMUL mf2 to m8 under both policies, ``vxrm`` and trap-enable writes,
       and accesses that reach a closed guard page. Most instructions read or supersede the groups of the
       few instructions before them, and masked ones read a ``v0`` rewritten by compares, mask logic and
       ``vlm.v``. Dot products run on accumulators pushed to the edge of int32, and requantizes on shifts
       of 20 to 31 with a small zero point, so both enabled traps occur often. The handler opens the
       page and clears both enables on every other trap, so a resumed dot product or requantize can trap
       again at vstart. Each test runs two such programs and one of standard instructions only, which
       QEMU checks as well, with response backpressure, on the reordering memory with random channel
       pauses (``busy40``), on the reordering memory at a steady 40 cycles (``steady40``), and at 40
       cycles (``buserr``) with SLVERR on reads of one 64-byte range of the buffer, DECERR on writes of
       a second and errors in both directions on a third. The ``buserr`` programs also read and clear
       the bus-error status at random points, most of them right behind an access that reaches one of
       the ranges, and read it once more at the end with the unit idle. The test fails unless its
       programs meet both R and B errors. ``SCP_SEED`` replaces the fixed seeds of these tests)
     - pass
   * - Dense streams on interleaved read data
     - ``soak_dense_interleave``, ``soak_dense_buserr``: two programs each (seeds 0x50a10001 and
       0x50a10002, 0x50a20001 and 0x50a20002) from ``dv/tb/soak_streams.py``. A program is the mixed
       stream of ``random_stream_mixed_busy40`` with every address, stride, AVL, vstart value and
       accumulator pattern in a scalar register set before the stream starts. The scalar core holds a
       scalar instruction until every older vector instruction has been answered, so with none between
       vector instructions the issue queue, the window and the shadow slots fill up, and a trap
       discards many younger instructions. The stream adds LMUL mf4, widening to and narrowing from
       eight registers, whole-register moves, ``vmv.x.s``, ``vcpop.m`` and ``vfirst.m``, vstart writes
       of 1 to 511 ahead of any instruction, whole-register and mask accesses, and accesses through
       pointers one or two bytes off the element alignment. Loads read a 16 KB arena of random bytes.
       The handler opens the guard page after an access fault in it, skips the instruction after any
       other access fault and after an illegal-instruction or misaligned trap, and clears both trap
       enables on every other overflow or saturation. The memory interleaves the R beats of up to four
       open bursts of different IDs. The core holds back 30% of the responses and, with a chance of
       0.5% per cycle, holds ``i_resp_ready`` low for 1 to 200 cycles. ``soak_dense_interleave`` runs
       at 40 to 52 cycles and moves to another open burst with a chance of 0.5 per beat
       (``interleave40``). It starts each program once and resets the unit after 100 to 1,500 cycles
       for 1 to 6 cycles, then runs the program again from the first cycle after the reset.
       ``soak_dense_buserr`` runs at 6 to 16 cycles with channel pauses and a chance of 0.7 per beat, and
       reads a burst's data at its AR handshake and writes a burst's data at its B response
       (``interleave_stale``), the two ends of the window that the interface allows, so a load sent
       ahead of the B response of an older store to its bytes reads stale data. It holds the B
       responses of stores to a 2 KB range of the arena 60 cycles, answers reads of one 64-byte range
       with SLVERR, writes of a second with DECERR and both on a third, and reads and clears the
       bus-error status in the stream as ``random_stream_mixed_buserr`` does. Each test fails unless
       the memory interleaved beats and a trap discarded at least four younger instructions, and
       ``soak_dense_buserr`` also unless its programs met R and B errors.
     - pass
   * - Mixed streams and kill programs on interleaved read data
     - ``soak_mixed_interleave``: the programs of ``random_stream_mixed_busy40`` on seeds 0x50a30001
       and 0x50a30002, on a memory that interleaves up to eight open bursts with a chance of 0.3 per
       beat at 30 to 90 cycles (``interleave_slow``). ``soak_kill_interleave``: one random kill
       program of ``kill_ahead_random_forms`` on seed 0x63100012, with the R beats of up to six open
       bursts interleaved at a chance of 0.5 and the reads and writes of ``interleave_stale``. Both
       fail unless the memory interleaved beats, ``soak_mixed_interleave`` also unless a trap
       discarded a younger instruction, and ``soak_kill_interleave`` unless a younger load was killed
       after its first write. ``SCP_SOAK_SEED`` and ``SCP_SOAK_COUNT`` replace the fixed seeds of the
       four soak tests, and ``SCP_SOAK_LENGTH`` sets the steps of the dense and mixed programs (60
       and 40).
     - pass
   * - Gate-level checks
     - ``netlist_smoke`` (a load, ``scp.vqdot.vx``, a trapping ``scp.vrq`` resumed from vstart 45, a
       store and the register dump), ``netlist_reset`` (the control outputs in and after a reset of one
       edge). Both also run on the RTL in ``make test``.
     - pass on the RTL
   * - Convolution loop
     - ``conv_throughput``, ``conv_throughput_traps``, ``conv_throughput_reordering``,
       ``conv_throughput_traps_reordering`` (the 1x1 convolution at 40-cycle memory latency with the trap
       enables clear and set, on a memory that answers in order and on one that picks at random among
       the bursts that are due, each against 85% of 32 MACs per cycle). The loop starts after the
       prologue's loads have completed. ``conv_pipelined``, ``conv_pipelined_traps``,
       ``conv_pipelined_bounded``, ``conv_pipelined_traps_bounded``, ``conv_pipelined_reordering``,
       ``conv_pipelined_traps_reordering`` (the same layer and data with the requantize and store of
       each pixel issued inside the next pixel, with the trap enables clear and set, on the in-order
       memory, on the bounded-wait memory of the load stream cases and on the reordering memory).
       These also compare the outputs with NumPy, exactly, and with onnxruntime's QLinearMatMul, within
       one LSB, and the accumulators left in the register dump with NumPy.
     - ``conv_throughput``, ``conv_throughput_traps``, ``conv_pipelined_traps_reordering`` and the
       four pipelined cases on the other memories pass. ``conv_throughput_reordering``,
       ``conv_throughput_traps_reordering`` and ``conv_pipelined_reordering`` fail (known issue).

The memory reports each SLVERR or DECERR response to the reference model at its handshake on R or
B, in handshake order with R ahead of B in one cycle, together with the address that the unit must
capture (ARADDR + 32 x beat number, or AWADDR). The interface specification gives neither the cycle in
which a CSR access reads ``scpbuserr`` and ``scpbusaddr`` nor the delay from a handshake to the capture.
Where the status is read while errors arrive (``random_stream_mixed_buserr``,
``bus_error_read_write_close``), an error handshaken 8 or more cycles before a status access is
accepted therefore counts as captured before the access, and one handshaken after its response rose as
captured after it. An error in between may fall on either side, in handshake order. When
``o_irq_buserr`` holds one level from two cycles before the acceptance to one cycle after the response
rose, that level decides ERR among the allowed values. Otherwise the access must return one of them,
and the value it returns narrows the status that the model carries on. These tests also check that
``o_irq_buserr`` rises within 8 cycles of an error handshaken while it is low and falls only while a
write of ``scpbuserr`` is between its acceptance and its response. In ``bus_error_read_write_close`` the
rise came 3 cycles after the handshake of the first error, R or B (``bus_error_irq_rise`` in its log).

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
       unfused sequence run on QEMU (also in place), legality, traps, regions, the address range and
       CSRs. The overlap rule of section 5.2 is checked at every vd for each narrowing form at every
       SEW and LMUL and for ``scp.vrq`` at every LMUL, and in-place narrowing is run against QEMU.
     - pass
   * - Programs of the memory forms and of ``scp_perm`` and ``scp_mask``
     - ``dv/tb/test_programs_forms.py``: the generated strided, indexed, segment, permutation and mask
       programs and streams against QEMU on the model, the fault and legality
       programs against their expected trap lists, and model streams of permutations chained behind
       ALU instructions and loads
     - pass
   * - Programs of the standard instructions
     - ``dv/tb/test_programs.py``: the directed programs of the ALU, memory, chaining, release and
       full-window cases, the random ALU and memory streams, the ALU cover and mixed streams, the memory
       cover streams and the chaining streams against QEMU on the model, and the trap program against its
       expected handler log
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
   * - ``scp_issue`` decode
     - ``dv/unit/issue``: the legality verdict of ``scp_issue_dec`` against the reference model for
       ``vnsrl``, ``vnsra``, ``vnclipu`` and ``vnclip`` in all three forms at every SEW and LMUL,
       fractional ones included, with every vd from v0 to v31 against aligned and misaligned vs2 and
       overlapping vs1, and for ``scp.vrq`` at every LMUL with every vd against five vs2 and five vs1
       positions, masked and unmasked
     - pass
   * - ``scp_ram_1r1w``
     - ``dv/unit/ram``: random reads and masked writes against a golden array in five configurations
       (flops, the 48 x 256 register-file bank in one row of 64-word macros, a forced macro, 128 x 256
       in one row of 128-word macros, and 300 x 100 in three rows of 128-word macros with a narrow last
       slice), with same-address read and write in one cycle and held read data. The reorder buffer of
       ``scp_lsu`` (256 x 256, two rows of 128-word macros) is not one of them.
     - pass

Seed soak
---------

The random tests above run fixed seeds. Their generators were also run with 2,334 fresh seeds by a
runner kept outside the repository, one program per seed, in the top-level testbench with assertions
on and random initial state, each checked against the reference model as the tests are and against
QEMU where the program holds standard instructions only. The runner also drew programs from three
generators of its own: the chained multiply-add stream now run by ``random_stream_mac_chained``, the
same stream with back-to-back loads and stores of every form from base registers (not in the
repository), and the random kill programs with narrow younger loads now run by
``kill_ahead_random_forms``. A failing program was shrunk by deleting lines while the failure stayed.

.. list-table:: Seeds of the soak
   :header-rows: 1
   :widths: 36 12 36 16

   * - Generators
     - Seeds
     - Memory profiles
     - Failing seeds
   * - ``mac_stream``, ``mac_cover_stream``, ``dot_stream`` with and without requantize,
       ``custom_sweep``, chained multiply-adds with and without custom instructions, the same with a
       scalar instruction between steps
     - 952
     - fast, lat40, busy0, busy40, fixed40
     - none
   * - ``mixed_stream`` (plain, B holds, bus errors, standard only)
     - 240
     - lat40, steady40, busy, busy40
     - none
   * - ``memory_stream``, ``memory_forms_stream``, ``memory_forms_full_stream``, ``trap_stream``,
       region sweeps and races, back-to-back loads and stores
     - 510
     - fast, lat40, lat100, busy, busy0, busy40, busy100, ordered, bounded40, aw_after_w_some
     - none
   * - ``decode_sweep``, ``config_sweep``
     - 293
     - fast, lat40, busy0, busy40
     - 0xea390012
   * - Random kill programs, unit-stride younger loads and with narrow ones
     - 189
     - the programs' own (latency 0 to 40, held bursts)
     - 0x7fa60003, 0x7fa6002f, 0x5cde0014
   * - ``alu_stream``, ``alu_cover_stream``, ``alu_mixed_stream``, ``chain_stream``, ``perm_stream``,
       ``mask_stream``, ``perm_trap_stream``
     - 150
     - fast, lat40, busy40
     - none

The response backpressure was 0 to 50%. The four failing seeds failed as strided and segment loads
killed with element reads in flight did before the kill handling of ``scp_lsu_elem`` was changed, and
every other seed passed. Two of the four are now the tests ``decode_sweep_kill_segment`` and
``kill_ahead_random_forms``, which pass. The other two (0x7fa60003 and 0x7fa6002f) are not in the
suite, and no result of them on this version is recorded. The soak ran no convolution loop, rate,
timing or kill-offset sweep and no unit testbench.

A second soak ran the generators of the four soak tests over 910 fresh seeds with ``SCP_SOAK_SEED`` and
``SCP_SOAK_COUNT``, ten programs to a simulation and two simulations at a time, each checked as the
test checks it. It aimed at what the first soak never produced: R beats of different IDs interleaved,
reads and writes at the two ends of the window that the interface allows, vector instructions back to
back with no scalar instruction between them, resets at a random cycle of a running program, and
``i_resp_ready`` held low for up to 200 cycles. The knobs were added while it ran, so the table gives
the seeds of each configuration. The programs of 150 steps were set with ``SCP_SOAK_LENGTH``.

.. list-table:: Seeds of the soak on interleaved read data
   :header-rows: 1
   :widths: 40 10 34 16

   * - Generator and configuration
     - Seeds
     - Memory profile
     - Failing seeds
   * - Dense stream, 60 steps, the first 10 without LMUL mf4
     - 40
     - ``interleave40``
     - none
   * - Dense stream, 60 steps, reset at a random cycle, response holds in the last 20
     - 140
     - ``interleave40``
     - none
   * - Dense stream, 150 steps, reset at a random cycle, response holds
     - 90
     - ``interleave40``
     - none
   * - Dense stream with bus errors, 60 steps
     - 40
     - ``interleave_stale`` with reads at the R beat and writes at the W beat
     - none
   * - Dense stream with bus errors, 60 steps, B holds, response holds in the last 20
     - 70
     - ``interleave_stale``
     - none
   * - Dense stream with bus errors, 150 steps, B holds, response holds
     - 110
     - ``interleave_stale``
     - 0x6120001b
   * - ``mixed_stream``, 40 steps
     - 170
     - ``interleave_slow``
     - none
   * - ``mixed_stream``, 150 steps
     - 70
     - ``interleave_slow``
     - none
   * - Random kill programs with narrow younger loads
     - 30
     - the programs' own, R beats interleaved
     - none
   * - Random kill programs with narrow younger loads
     - 150
     - the programs' own, R beats interleaved, reads at AR and writes at B
     - none

Seed 0x6120001b ran into a loop of access faults that the testbench caused. A vstart write of 64
ahead of a ``vid.v`` left the indices below vstart as they were, the unordered indexed store that used
them reached an element address past 2^32 (which faults with the wrapped address as tval), and the
handler opened the guard page and resumed the store, which faulted again until the program ran past
its cycle limit. The unit answered every instruction of the loop as the model did. The handler now
skips an access fault outside the closed guard page, and the seed passes. Every other seed passed, so
the soak found no fault in the RTL. It ran no reset in the programs with bus errors, no convolution
loop and no rate or timing sweep.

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
       narrowing consumer and for a load producer (``alu_chain_timing``). Missed where three LMUL 8
       groups are in flight: 6 cycles behind a head load, 64 with an instruction between
       (``alu_chain_timing_three_groups``), 6 to 67 in ``chain_random``. Load producers in
       ``chain_random`` take 3 to 5 cycles at memory latency 0 and 40. 3 cycles behind producers on
       the multiply, requantize, permutation and mask units (``alu_chain_timing_units``).
     - ``alu_chain_timing``, ``alu_chain_timing_units``, ``alu_chain_timing_three_groups``,
       ``chain_random``
   * - Fused requantize, first EG written after the dot product that feeds it
     - 9 cycles
     - 8 cycles
     - ``rq_chain_timing``
   * - MAC use in the 1x1 convolution loop, 64 channels, LMUL 4, 40-cycle memory
     - 85% of 32 MACs per cycle
     - In order: 89.9% with both trap enables clear (2,277 cycles) and 85.6% with them set (2,393).
       Reordering memory: 82.2% with them clear (2,493) and 77.3% with them set (2,648), both missed.
       Pipelined loop, in order: 94.0% with them clear (2,178) and 93.8% with them set (2,183).
       Pipelined loop, bounded-wait memory: 91.1% with them clear (2,247) and 92.5% with them set
       (2,214). Pipelined loop, reordering memory: 84.1% with them clear (2,434), missed, and 85.9%
       with them set (2,385).
     - ``conv_throughput``, ``conv_throughput_traps``, ``conv_throughput_reordering``,
       ``conv_throughput_traps_reordering``, ``conv_pipelined``, ``conv_pipelined_traps``,
       ``conv_pipelined_bounded``, ``conv_pipelined_traps_bounded``, ``conv_pipelined_reordering``,
       ``conv_pipelined_traps_reordering``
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
     - 1.000 beats per cycle at LMUL 4 and at LMUL 8 with both memory seeds (``load_stream_rate_target``,
       ``load_stream_rate``). On the bounded-wait memory 1.000 at LMUL 4 and at LMUL 8, with 3 and 4 of
       the program's 52 read bursts answered ahead of an older one.
     - ``load_stream_rate_target``, ``load_stream_rate``, ``load_stream_rate_bounded_m4``,
       ``load_stream_rate_bounded_m8``
   * - Unit-stride load stream at 100-cycle memory latency
     - 1 beat per cycle
     - 1.000 beats per cycle at LMUL 4 and 8 on a memory that answers in order. On a memory that
       reorders bursts across IDs 1.000 at LMUL 4 and 0.995 at LMUL 8, missed.
     - ``load_stream_rate_lat100``, ``load_stream_rate_lat100_reordering``
   * - Strided and indexed loads at memory latency 0 (16 reads outstanding)
     - 1 element per cycle
     - 0.960 (strided) and 0.955 (indexed) elements per cycle over three loads, 1.0 within each load, and
       0.338 and 0.336 at latency 40
     - ``lsu_element_rate``

Convolution loop cycles
~~~~~~~~~~~~~~~~~~~~~~~

Each case of the convolution loop logs a timeline of its loads, dot products and pixel ends, and sorts
every cycle in which the MAC writes no dot-product EG. The 128 dot products write 2,048 EGs, and 85%
allows 2,409 cycles in all, so 361 cycles may be lost. The cycles before the first dot-product write
and after the last one are the same in every case: the first load's AR leaves at cycle 7, its first R
beat returns at 49 and the first dot product writes at 55, and the last pixel's ``scp.vrq`` and
``vse8.v`` and the store's B response take 51 to 56 cycles after the last dot-product write. That leaves
about 250 cycles, two per dot product, for the loop itself.

.. list-table:: Lost cycles (``make test``, the log of each case)
   :header-rows: 1

   * - Case
     - Cycles
     - Before the first write
     - Between dot products
     - Inside dot products
     - After the last write
   * - ``conv_throughput`` (clear, in order)
     - 2,256
     - 55
     - 48
     - 54
     - 51
   * - ``conv_throughput_traps`` (set, in order)
     - 2,366
     - 55
     - 182
     - 25
     - 56
   * - ``conv_throughput_reordering`` (clear, reordering)
     - 2,435
     - 55
     - 104
     - 177
     - 51
   * - ``conv_throughput_traps_reordering`` (set, reordering)
     - 2,575
     - 55
     - 288
     - 128
     - 56

The gaps between dot products are sorted by the timeline. A gap is put down to the weights when the
load that feeds the dot product writes its last EG no earlier than 3 cycles before the dot product's
first write, and to the scalar core when the dot product was offered less than 8 cycles (the shortest
path from acceptance to the first write) before the previous dot product's last write.

Trap enables set, in-order memory
  The scalar core sends nothing past a scalar instruction until every older instruction has answered.
  The loop has two such points per pixel, the ``li`` block that sets the activations of quads 8 to 15
  and the pointer increment after ``vse8.v``. With the trap enable set, every dot product owed its
  response after its last EG, so each ``li`` block emptied the pipeline for 11 to 12 cycles and each
  pixel end for 24 to 25, 248 cycles in all (82.1%). Since a dot product whose accumulator bound rules
  out an overflow is now answered at commit (microarchitecture, Accumulator bounds), the ``li`` blocks
  cost nothing, and the seven pixel ends still cost 24 to 26 cycles each, 177 of the 182 cycles
  between dot products. There ``scp.vrq`` still owes its status: its last output EG is written 4 cycles
  after the last dot product, its response and the store's follow 2 and 3 cycles later, the
  ``vmv.v.i`` and the next load are answered 5 and 9 cycles after that, and the first dot product of
  the pixel, accepted in the next cycle, writes 8 to 10 cycles after its acceptance. The timeline puts
  the pixel ends where that last step took more than 8 cycles under other causes.
Reordering memory
  The memory picks at random among the bursts that are due, so a burst can wait far past its 40 cycles.
  A weight load is renamed only once the dot product two places ahead of it has read its weights, since
  the 16 shadow slots hold two accumulator versions and two weight buffers. Its AR leaves about 70 cycles
  before its first EG is needed. A burst held back longer stalls its dot product, inside it when it is
  the second burst, and because the next loads wait for that dot product to release registers, the R
  channel also runs dry behind the stall: it is idle 253 cycles against 78 in order. The lost cycles
  of the clear case are 100 between dot products put down to the weights, 4 others, and 123 more inside
  dot products than in order. With the trap enables set the pixel ends add their drain on top.
  The figures move by tens of cycles with any one-cycle change of timing, because every change moves
  the memory's random picks. A preselection that let a rename take registers released while renames
  followed each other gained 2 cycles in the clear case and lost 93 with the trap enables set, and was
  not kept.

The remaining gaps of the clear in-order case (1-cycle gaps between and inside dot products and a 4-cycle
gap at each pixel start) have not been traced further, since the case is within its target.

The table above was taken before the AXI channels and the load write request of ``scp_lsu`` were
registered, which adds about two cycles to every memory round trip. After that change the four cases
took 2,276, 2,393, 2,460 and 2,613 cycles (90.0%, 85.6%, 83.3% and 78.4%), and their logs put the MAC
idle cycles between dot products down to the weights for 15, 14, 122 and 162 cycles, to the scalar
core for 0, 180, 0 and 127, and to other causes for 38, 2, 4 and 54, in the order of the table. On this
version, with the out-of-order drain of plain loads, they take 2,277, 2,393, 2,493 and 2,648 cycles
(89.9%, 85.6%, 82.2% and 77.3%).

The pipelined loop (``dv/tests/cases/conv_loop_pipelined.S``) has the layer, the data and the weight
loads of the loop above, and differs only in where the requantize, the store and the scalar
instructions sit. Even pixels accumulate in v8 and odd pixels in v12. The ``scp.vrq`` of pixel p runs
in place on its accumulators and is issued with its ``vse8.v`` after the second dot product of pixel
p + 1, and the pointer increment joins the ``li`` block of quads 8 to 15 of pixel p + 1. The last
pixel's requantize and store follow the last dot product. Every scalar instruction then sits behind a
load and at least six dot products after the last ``scp.vrq``.

.. list-table:: Lost cycles of the pipelined loop (``make test``, the log of each case)
   :header-rows: 1

   * - Case
     - Cycles
     - Before the first write
     - Between dot products
     - Inside dot products
     - After the last write
   * - ``conv_pipelined`` (clear, in order)
     - 2,178
     - 59
     - 4
     - 15
     - 52
   * - ``conv_pipelined_traps`` (set, in order)
     - 2,183
     - 59
     - 4
     - 15
     - 57
   * - ``conv_pipelined_bounded`` (clear, bounded wait)
     - 2,247
     - 59
     - 9
     - 79
     - 52
   * - ``conv_pipelined_traps_bounded`` (set, bounded wait)
     - 2,214
     - 59
     - 5
     - 45
     - 57
   * - ``conv_pipelined_reordering`` (clear, reordering)
     - 2,434
     - 59
     - 68
     - 207
     - 52
   * - ``conv_pipelined_traps_reordering`` (set, reordering)
     - 2,385
     - 59
     - 93
     - 128
     - 57

The timeline puts no cycle down to the scalar core in any of the six cases. On the in-order and the
bounded-wait memory each dot product chains behind its weight load and writes its last EG four or five
cycles after the load's last EG. The R channel carries the loop's 2,048 beats in 2,056 cycles on the
in-order memory and in 2,123 and 2,085 on the bounded-wait memory, so the loop runs at the memory's rate
of one beat per cycle. The cycles before the first write are the round trip of the first weight burst,
whose AR leaves at cycle 9 and whose first R beat returns at 51. After the last write, the last
``scp.vrq`` writes its last EG 4 cycles later and the store's B response follows after the memory's
40-cycle write latency. With the trap enables set the store's AW waits for the response of that
``scp.vrq``, which adds 5 cycles, and inside the loop the trap enables change nothing on the in-order
memory.

On the in-order memory the gaps between dot products are four single cycles put down to the weights.
The 15 cycles inside dot products, 1 or 2 at a time, and the longer losses inside dot products on the
bounded-wait memory, where a weight burst is held back up to 16 cycles, have not been traced further on
this version.

On the reordering memory without a bound the pipelined loop reaches 84.1% with the trap enables clear
and 85.9% with them set. The R channel carries the 2,048 beats in 2,299 and 2,228 cycles. A weight
burst that the memory holds back stalls the dot product that needs it, mostly from inside, and the
timeline puts 54 and 89 of the cycles between dot products down to the weights. The case with the trap
enables set takes 49 fewer cycles. As on the loop above, the figures follow the memory's random picks,
which move with any change of timing.

The control units were synthesized alone (``make synth UNIT=...``) and timed at the slow corner
(``make sta UNIT=...``) against the 2,500 ps clock. Ports are timed with 750 ps of external delay.

.. list-table:: Control units alone
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack
     - Worst endpoint
   * - ``scp_seq``
     - 111,914
     - 1,015.5 ps
     - ``o_disp_uop`` (output)
   * - ``scp_shadow``
     - 33,365
     - 127.4 ps
     - ``o_ren_uop`` (from ``i_dec_uop``)
   * - ``scp_issue``
     - 11,091
     - 1,131.1 ps
     - ``lq_r`` (from the registered head class through the legality checks)

``scp_seq`` is mapped sub-module by sub-module (``scp_seq_window``, two ``scp_seq_entry``, the six
dispatch modules ``scp_seq_disp_alu`` to ``scp_seq_disp_lsu`` and ``scp_seq_board``), which gives 111,914 cells where the same logic in one module
gave 86,091.

The figures of ``scp_shadow`` in the table are those of its mapping without ``AO221`` cells, which its
layout run needs (Layout). With them it had 31,747 cells and 141.3 ps, on the path described below.

The same two targets on the version of ``scp_shadow`` that looked the bounds up through the
speculative map at rename gave 31,901 cells and -271.4 ps. Its hold slack at the fast corner is 23.6 ps,
as in this version, from ``pick_r`` straight to ``o_ren_uop``. With the bound flags the worst path still
runs from the decoded ``vd`` to the ``trappable`` bit, with 750 ps of external delay at each end. It
starts with ten buffers in a chain, because the same ``vd`` also selects the superseded registers from
the speculative map, a load that synthesis buffers as one chain.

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
the whole block before. Timed alone again on the current tree, it has 46,793 cells and 430.7 ps of
slack. The worst path runs from ``i_kill`` through the fetch-queue head and ``pop`` to the registered
read requests of ``scp_perm_fetch``, and every path that ends in the unit's own registers, the count
and report registers of ``vcpop.m`` and ``vfirst.m`` among them, has at least 955.2 ps. ``scp_vrf`` chooses the
write-bus winner without the kill, compares tags without a subtract chain (``tag_older``) and writes
the banks from a register with a read bypass, so the write bus no longer drives the macro pins. Alone,
its worst slack went from -36.4 ps to 127.7 ps (121,862 cells), the write request to write bus delay
from 1,036 ps to 829 ps and the kill to write bus delay from 1,002 ps to 546 ps.

``scp_vrf`` was then split into banks and read returns for layout, with the bank decode of each
request qualified by its valid. Alone (``make synth UNIT=scp_vrf``, then ``make sta UNIT=scp_vrf``)
it now has 112,943 cells, of which 19,411 are in ``scp_vrf`` itself, 4,407 in each ``scp_vrf_bank``
and 12,644 in each ``scp_vrf_return``. Its worst slack is 161.6 ps, from a read request to
``o_rgnt``. The write request to write bus delay is 630 ps and the kill to write bus delay 577 ps.

``scp_alu`` was then given one capture path per operand port and reads its old destination operand,
which brought it to 181,131 cells and 28.1 ps alone. Its issue select now works on registered state,
so a write-bus capture ends in the operand queue and the step is selected in the next cycle, and only
the unit's own write request, with its grant, reaches select in the write cycle. ``scp_mac`` drives
its write request straight from the head of a shifting write buffer and keeps the write bus out of its
read requests. The figures of these two units alone are in the table below. The ALU move costs one
cycle of chaining for producers in other units (3 cycles, 4 when the consumer's first write loses its
bank to the producer), while ALU producers keep 2 cycles and a narrowing consumer 3.

.. list-table:: Changed units alone
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack
     - Worst path
   * - ``scp_alu``
     - 182,380
     - 391.3 ps
     - ``i_wbus`` through a capture that falls back to a read, into the read request register
   * - ``scp_mac``
     - 147,808
     - 217.3 ps
     - ``i_kill`` through the read-done and retire logic into the report register

An earlier ALU step, in which every queue entry also took the own
write request and the kill still reached the divider pick, gave 203,331 cells and 217.2 ps, on the
path from ``i_kill`` into the divider start. An earlier MAC step picked the queue head inside
``scp_mac_queue``, where the module boundary kept synthesis from mapping the pick with the
multipliers, and missed by 49.2 ps on that path. The MAC stays 33 ps short of the 250 ps aimed at for
a unit alone.

``scp_lsu`` missed by 9.9 ps alone, on the check pointer ``chk_r``, which read its table entry and ran
through the region compare in one cycle. It now
checks a copy of the entry taken a cycle ahead, registers every AXI channel in both directions and its
register-file write request, and compares each element of the element check with the regions from a
registered address. Alone (``make synth UNIT=scp_lsu``, then ``make sta UNIT=scp_lsu``) it has 225,974
cells and a worst setup slack of 244.8 ps, on the path from the input ``i_cmt_tag`` (750 ps of input
delay) through the store start to the store pointer ``st_r``. Its worst hold slack at the fast corner is
1.8 ps, from the R-channel register into the write data of the reorder-buffer macro, so no AXI input
reaches a macro any more. With the out-of-order drain of plain loads it has 233,961 cells and
288.7 ps, on the same path.

The whole block was then synthesized again with ``make synth`` (1,066,730 cells, 120 minutes and 3.9 GB
on a shared 8-core machine) and timed with ``make sta`` (3.3 minutes, 4.1 GB), on the tree with every
change above except the ``scp_shadow`` bound flags, the ``scp_seq`` and ``scp_vrf`` splits, the
valid-qualified bank decode, the shared unit functions and the out-of-order drain. Its worst setup
slack at the slow corner is -82.0 ps and its worst hold slack at the fast corner 1.7 ps, from the
bank write-data register of ``scp_vrf`` into its macro. The write-bus path of the earlier runs now
has 184.4 ps (``scp_mac`` write buffer to the ALU read request).

.. list-table:: Whole block, worst setup path of each start and end unit (``make sta``)
   :header-rows: 1

   * - From
     - To
     - Worst setup slack
     - Failing endpoints
   * - ``scp_lsu``
     - ``scp_alu``
     - -82.0 ps
     - 16
   * - ``scp_issue``
     - ``scp_issue``
     - 103.5 ps
     - 0
   * - ``scp_mac``
     - ``scp_alu``
     - 184.4 ps
     - 0
   * - ``scp_lsu``
     - ``scp_lsu``
     - 241.8 ps
     - 0
   * - ``scp_mac``
     - ``scp_mac``
     - 277.7 ps
     - 0
   * - ``scp_lsu``
     - ``scp_perm``
     - 404.5 ps
     - 0
   * - ``scp_alu``
     - ``scp_alu``
     - 478.4 ps
     - 0

The failing path starts at the state register of the ``scp_lsu`` element engine, whose busy flag
selects between the engine and the other users of the LSU read ports (about 620 ps with the fan-out
of that select), crosses the read arbitration of ``scp_vrf`` (about 830 ps) into the grant of an ALU
slot, and ends in the registered read request of ``scp_alu`` through the slot's next-request logic
(about 1,000 ps). It ends in 16 read-request bits of the ALU.

The tree of the previous version, with the ``scp_shadow`` bound flags, the ``scp_seq`` and ``scp_vrf``
splits, the valid-qualified bank decode, the shared unit functions and the out-of-order drain, was
then synthesized as a whole (``make synth``, 1,087,484 cells, 156 minutes and 3.9 GB beside the other
work of the machine) and timed with ``make sta``. Its worst setup slack at the slow corner is -1.6 ps,
with a total of -10.0 ps over 8 endpoints, and its worst hold slack at the fast corner 1.7 ps, on the
same bank write-data path as before.

.. list-table:: Whole block of the previous version, worst setup path of each start and end unit (``make sta``)
   :header-rows: 1

   * - From
     - To
     - Worst setup slack
     - Endpoints among the 2,000 worst
   * - ``scp_issue``
     - ``scp_issue``
     - -1.6 ps
     - 888
   * - ``scp_lsu``
     - ``scp_alu``
     - 44.4 ps
     - 72
   * - ``scp_mac``
     - ``scp_mac``
     - 210.1 ps
     - 896
   * - ``scp_lsu``
     - ``scp_lsu``
     - 245.9 ps
     - 22
   * - ``scp_lsu``
     - ``scp_perm``
     - 514.7 ps
     - 14

The failing path runs from the issue-queue head pointer ``iq_head_r`` through the decode of the head
entry, its legality checks and the CSR write decode of ``scp_issue_csr`` into ``vstart_r``, which is
cleared by every legal vector instruction and written by a CSR access. It ends in 8 bits of
``vstart_r``. The LSU to ALU path has the same start and end as the failing path of the run before and
gained 126.4 ps with the changes of that version, which were not timed one by one. This
version, with the registered LSU read-port select and the ALU read requests worked out for both grant
outcomes, has not been synthesized as a whole.

Gate-level checks
-----------------

``make netlist-test`` and ``make netlist-reset`` simulate the netlist of ``make synth``
(``build/syn/results/asap7/scp_vpu/base/1_2_yosys.v``, or the file named by ``NETLIST``) in Icarus
Verilog with the ASAP7 cell models (the ``*RVT*.v`` files and ``empty.v`` of the platform) and the macro
models of ``rtl/ram/sim``. ``dv/gate/run_netlist.py`` builds the netlist under ``dv/gate/tb_netlist.v``
with the cocotb Icarus runner and runs one case of ``dv/tb/top_tests_netlist.py``. The two targets share
the build in ``build/gate``, which is compiled again only when a source is newer. A missing netlist or
cell library, an initial value in any design source, a failed case or a simulation that ends without
results fails the target.

Icarus starts every net, flop and RAM word at X, and the run refuses sources that set an initial
value, so no state is known before reset. The macro models turn a whole array to X on a write with an
unknown enable or address.

``netlist_reset`` holds ``i_rst_n`` low for exactly one rising edge, with every input at zero. Before
that edge it checks that ``o_issue_ready``, ``o_resp_valid``, ``o_axi_arvalid``, ``o_axi_awvalid``,
``o_axi_wvalid``, ``o_axi_rready`` and ``o_axi_bready`` are 0. After it, and still in reset, it also
checks that ``o_idle`` is 1 and ``o_irq_buserr`` is 0. From the first cycle with reset released it
checks 64 cycles, with the AXI and response ready inputs high: ``o_issue_ready``, ``o_axi_rready``,
``o_axi_bready`` and ``o_idle`` are 1, and the valid outputs and ``o_irq_buserr`` are 0. An X or Z on
any of them fails.

``netlist_smoke`` runs ``dv/tests/cases/netlist_smoke.S`` in the usual environment, with its reference
model, port checker and watchdog. The program loads 64 int32 accumulators, adds a dot product of
register bytes with ``scp.vqdot.vx`` at e32 m2, requantizes with the saturation trap enabled, and stores
the result. Element 45 saturates, the handler disables the trap and resumes, and the program stores its
output and dumps every vector register and the vector CSRs. The response bound, the whole-group check
and the kill check need the write-bus and kill probes, which ``tb_netlist.v`` takes from the ports of
``u_vrf`` (``o_wbus``) and ``u_seq`` (``o_kill``) that synthesis keeps, with the bit offsets of
``vrf_wr_t`` and ``kill_t`` written out. Both cases pass on the RTL with ``tb_netlist.v`` in Verilator,
which checks those offsets.

Both targets pass on the whole-block netlist of the previous version (``make synth``, 1,087,484
cells), whose register file decodes the bank of a request only when it is valid. Its Icarus build took
180 s with a peak of 10.5 GB, above the aim of 8 GB for one run on a shared machine, so the build needs
most of the machine, and a first build beside ``.ci/run`` was stopped by the kernel for lack of memory.
The simulation of ``netlist_smoke`` then took 480 s, and that of ``netlist_reset`` 138 s in 3.7 GB.
Both targets also passed on the netlist of the version before (1,066,730 cells). The netlist of this
version has not been synthesized, and neither target has been run on it. The Icarus path of ``run_netlist.py`` was also checked on a small stand-in
for ``scp_vpu`` whose ``o_axi_arvalid`` comes from a flop without reset, and ``netlist_reset`` fails on
it with that output at X from the first cycle after reset.

``dv/gate/tb_vrf_idle_x.v`` checks the netlist of ``scp_vrf`` alone (``make synth UNIT=scp_vrf``).
In every cycle it offers a random set of read and write requests, with tags less than 16 apart and
an occasional kill, and drives X on every field of an idle request but its valid and on the tag of
an idle kill. It fails on an X on any grant, ``o_rvalid`` bit or write-bus valid bit, on a grant or
bus valid bit that differs from its own oldest-first model, on a bus that does not carry its
winner's request, on an ``o_rvalid`` that does not follow the grants of the cycle before, and on
read data other than the last write to that EG. It has no make target and runs with:

.. code-block:: text

   cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
   iverilog -g2012 -s tb_vrf_idle_x -o build/tb_vrf_idle_x.vvp dv/gate/tb_vrf_idle_x.v \
     build/syn/results/asap7/scp_vrf/base/1_2_yosys.v $cells/*RVT*.v $cells/empty.v rtl/ram/sim/*.v
   vvp -n build/tb_vrf_idle_x.vvp +cycles=1000

It passes 1,000 cycles on the netlist of this version, and also on the netlist of the ``scp_vrf``
before the valid-qualified decode, so the unit alone does not reproduce the X of ``netlist_smoke``.
On a shared machine the 1,000 cycles took 198 s on the netlist of this version and 308 s on the one
before, each in about 0.4 GB, after a build of about 30 s.

Layout
------

Layout runs the same flow, configuration and constraints to a routed design, unit by unit. The clock
is 2,500 ps. Every input except ``i_clk`` has an input delay of 750 ps maximum and 50 ps minimum, and
every output an output delay of 750 ps maximum and -20 ps minimum, the hold time of the receiving flop.
The delays count from the clock at the first flop of the run by name (``-reference_pin``), which is
the ideal edge before clock-tree synthesis and the propagated clock after it. The run that takes a
sub-module as a macro balances its own flops against the insertion delay of the macro, so the flops
outside that drive and take the ports are clocked about as late as those inside. Counted from the
ideal edge instead, every input that reaches a flop with no logic between needs hold buffers for the
whole insertion delay of the run. ``scp_mask_fetch`` stopped that way after clock-tree synthesis, at
the repair's buffer limit with 5,214 buffers and a worst hold slack of -203.6 ps on its 4,549 data
flops, from -231.6 ps before the repair, with a clock latency of 191 to 342 ps. A script run through
the flow's ``run`` target built a clock tree on the placed run and timed it both ways. Counted from the
clock at a flop, the delays gave a worst hold slack of 33.2 ps and a
worst setup slack of 448.1 ps, against -234.4 ps and 386.3 ps from the ideal edge. A run without
flops (``scp_rq_clip``, ``scp_perm_plan``) still counts from the edge. The runs in the table below
were laid out with the delays counted from the ideal edge, except where the text says otherwise.
Setup and hold are checked at the slow (WC) and the fast (BC) corner after detailed routing, with
parasitics from OpenRCX. The flow's own reports take the worst slack over both corners together, so
``syn/corner_report.tcl`` runs after the final report and writes the slack of each corner, the start and
end of its worst paths and the count of routed signal nets to ``6_corners.rpt``.
``scripts/pnr_report.py`` reads that file, the floorplan metrics (cells as synthesized, before tap and
filler cells) and the router log (violations after the last iteration), and names the start and end of
every negative worst slack.

Units above 40,000 cells are laid out by sub-module, as the README lists per unit. A run is named by
its nickname (``UNIT`` of ``make pnr-run``), and ``syn/config.mk`` gives the module behind the
nickname and the parameters of its instance, which the flow passes to synthesis as
``VERILOG_TOP_PARAMS``. A run takes the name of its module unless two units instantiate the module with
different parameters. ``scp_perm_fetch`` is laid out with ``INFO_W`` 180 and ``DEPTH`` 4, as in
``scp_perm``, and ``scp_mask_fetch`` is the same module with ``INFO_W`` 49, as in ``scp_mask``.
``scp_lsu_check``, ``scp_lsu_drain`` and ``scp_lsu_st`` take ``IDX_W`` 4, as in ``scp_lsu``, where the
default of the module is 3. After each run ``make pnr-run`` also makes the flow's
``do-generate_abstract`` target, which writes the run's LEF and a Liberty timing model for each corner
into its results. ``make synth UNIT=<run>`` runs the same synthesis as the layout of the run, and
``make sta UNIT=<run>`` times its netlist with the timing models of its macros. The names of the
abstracts are those of the module (``scp_unit_store.lef`` in the folder of ``scp_rq_store``).

Within one unit top a module must never be a macro with two parameter sets, because its Liberty cell,
LEF macro and GDS cell all carry the module name. The GDS merge of a unit top would add two different
layouts into one cell of that name. Where a unit instantiates a module with several parameter sets, each
set has a module of its own that only sets the parameters and is laid out as a run of that name.

.. list-table:: Modules that set the parameters of one instance
   :header-rows: 1

   * - Module
     - Instance
     - Instantiated in
   * - ``scp_seq_disp_alu`` to ``scp_seq_disp_lsu``
     - ``scp_seq_disp`` with ``UNIT`` of the ALU, MAC, RQ, PERM, MASK and LSU
     - ``scp_seq``, once each
   * - ``scp_lsu_fetch_entry``
     - ``scp_lsu_fetch`` with ``MARK_W`` of ``LSU_IDX_W`` (4)
     - ``scp_lsu``, four times
   * - ``scp_lsu_fetch_elem``
     - ``scp_lsu_fetch`` with ``MARK_W`` 1
     - ``scp_lsu_elem``, three times

These modules change no logic. The top-level tests, the unit testbenches of ``scp_seq`` and of the
``scp_shadow`` and ``scp_seq`` pair and the proofs read them like any other file.

Every run takes a core utilization of 40%, a square core, a placement density of 0.60, a macro halo
of 2 um, pins and macros placed by the flow and routing up to M7, unless ``syn/config.mk`` gives it a
floorplan of its own (``<run>_UTILIZATION``, ``<run>_ASPECT_RATIO``, ``<run>_DENSITY``,
``<run>_HALO``, ``<run>_PINS_TCL``, ``<run>_MACRO_TCL`` and ``<run>_MAX_ROUTING_LAYER``). A pin file
is sourced just before the pins are placed, and a macro file places every macro before the macro
placer of the flow, which then has nothing left to place. Only the floorplan is set per run, never a
constraint or a check.

.. list-table:: Floorplans of their own
   :header-rows: 1

   * - Run
     - Utilization
     - Density
     - Halo
     - Reason
   * - ``scp_vrf_bank``
     - 20%
     - 0.45
     - 6 um by 4 um
     - Global routing congested at 40% with a 2 um halo. The 208 pins of a register-file macro lie
       on its left edge at the M4 pitch and need a channel to escape. Routes up to M6 as a macro of
       ``scp_vrf``.
   * - ``scp_vrf_return``
     - 15%
     - 0.30
     - none
     - Its 3,100 ports need about 3,100 pin slots, and the edge that 40% gives its 1,243 um2 of cells
       has about 2,300. Routes up to M6 as a macro of ``scp_vrf``.
   * - ``scp_shadow``
     - 25%
     - 0.45
     - none
     - At 40% the first detailed-routing iteration left 12,722 violations. Synthesis of this run
       also keeps off ``AO221`` cells (``DONT_USE_CELLS``), which caused most of the rest.
   * - ``scp_mask_fetch``
     - 25%
     - 0.45
     - none
     - The floorplan that took ``scp_shadow`` through global routing, chosen from the start for a
       run of 23,196 cells. It is routed on M2 to M6 only, because it is a macro of ``scp_mask``.
       Both runs of the mask unit keep a hold margin of 5 ps in the repair after global routing,
       because a second run would take more than an hour. The first run stopped in the hold repair
       after clock-tree synthesis, with the port delays counted from the ideal edge (Layout).
   * - ``scp_mask``
     - 40%
     - 0.45
     - 2 um
     - Its own cells gather at the pins of the fetch macro, so they get the lower density. Not yet
       run.
   * - ``scp_rq_store``
     - 40%
     - 0.60
     - none
     - Core aspect ratio 4, inputs on the left edge and outputs on the right
       (``syn/store_pins.tcl``), so that the queue can reach every pin from a channel beside the
       store. Routes up to M6 as a macro of ``scp_rq_queue``.
   * - ``scp_rq_queue``
     - 30%
     - 0.60
     - none
     - Core aspect ratio 0.6, the four stores in one row with channels of about 28 um
       (``syn/store_row.tcl``) and the clock pin in the middle of the top edge
       (``syn/clock_pin.tcl``). No wire of the queue can cross a store. Routes up to M6 as a macro
       of ``scp_rq``.

A sub-module run has ports of its own, and they are constrained like those of the block. A path from an
input to a flop therefore has 1,750 ps, and so has a path from a flop to an output, while a path from
an input straight to an output has 1,000 ps. A sub-module without a clock port (``scp_rq_clip``,
``scp_perm_plan`` and ``scp_perm_exec``) is timed against a virtual clock ``i_clk``
of the same period, so every one of its paths has those 1,000 ps. In the unit the same logic runs
between two registers and has the whole period less the setup time of the capturing flop. A negative
setup slack on a path from port to port therefore means that the logic takes more than 1,000 ps, not
that the unit misses the clock. The run still fails in ``scripts/pnr_report.py``, because the
constraints are not changed for it, and the path is timed against the full period only in the run of
the unit top.

The datapath sub-modules of ``scp_rq`` and ``scp_mac`` therefore hold the pipeline register that
follows them in the unit, with ``i_clk`` and the enable of that register as ports. Each register keeps
the enable of its pipeline stage and, like the other data registers of the stage, has no reset.

.. list-table:: Stage registers held in datapath sub-modules
   :header-rows: 1

   * - Module
     - Register
     - Enable
   * - ``scp_rq_mul``
     - Stage A partial products and the -2^31 x -2^31 flag
     - ``pipe_go``
   * - ``scp_rq_sum``
     - Stage B rounded product
     - ``pipe_go``
   * - ``scp_mac_mul``
     - Sum and carry rows of the multiply stage, which carry the running total of the passes
     - ``issue``
   * - ``scp_alu_exec``
     - Lane controls, both source operands and the lane v0 bits of the execute stage
     - ``i_load``

Every path of the ``scp_rq_mul``, ``scp_rq_sum``, ``scp_mac_mul`` and ``scp_alu_exec`` runs starts or
ends at a flop. ``scp_alu_exec`` alone has 32,146 cells and a worst setup slack of 297.8 ps, and
``scp_alu_pipe`` with it inside (``FLOW_VARIANT=whole``) 50,035 cells and 82.9 ps, against 30,397 cells
and -315.4 ps (``i_ctrl[20]`` to ``o_sat[12]``) and 49,029 cells and -241.9 ps before the register moved.
``scp_rq_clip`` stays combinational, because its result passes through the element policy and the
merge of stage S before it reaches a register. ``scp_mac_mul`` adds the addend, or the sum and carry
rows of the pass before, as rows of its carry-save tree and ends in the adder after the stage register,
so ``scp_mac_sum`` only picks the result bits and works out the saturation and overflow flags. With
``make synth UNIT=<run>`` and ``make sta UNIT=<run>``, ``scp_mac_sum`` has 3,573 cells, a worst setup
slack of 635.8 ps and one path from port to port, of 364.2 ps (``i_total`` to ``o_result``), and
``scp_mac_mul`` has 43,695 cells, 94.5 ps and no path from port to port. Before this change
``scp_mac_sum`` held the running total and had 18,160 cells and -187.9 ps there, on the path from
``i_first`` to ``o_result[64]``, and its layout stopped at -263.2 ps. Neither new run has been laid
out, and ``scp_mac_mul`` is above the 40,000 cells that one run was meant to hold.

A unit top is laid out last, with its sub-module runs as macros. ``syn/config.mk`` lists the runs that
a run takes (``scp_rq_MACROS`` and the like) and adds their LEF, their GDS and their timing models
(``_WC.lib`` to the slow corner, ``_BC.lib`` to the fast one) to it, so ``make pnr-run UNIT=scp_rq``
lays out ``scp_rq`` once its four sub-module runs are done. The slang front end of the flow black-boxes
every module that has a Liberty view, as it does for the register-file macros. The source files of the
macro modules are left out of the synthesis of the run that takes them. Slang then imports each
instance as the Liberty cell and drops the parameters that the instance sets, which the macro's own run
already has. With the source read, slang puts every parameter and localparam of the module on the black
box, and the hierarchy check of the flow fails. The flow's own hierarchical option (``BLOCKS``) is not
used, because it reads a configuration of its own for every block and names the block runs after the
top.

.. list-table:: Runs that take macros, in the order of ``PNR_RUNS``
   :header-rows: 1

   * - Run
     - Macros
   * - ``scp_mac_queue``
     - ``scp_mac_store`` (four instances)
   * - ``scp_perm_exec``
     - ``scp_perm_gather``
   * - ``scp_rq_queue``
     - ``scp_rq_store`` (four instances)
   * - ``scp_alu_pipe``
     - ``scp_alu_exec``
   * - ``scp_lsu_elem``
     - ``scp_lsu_fetch_elem`` (three instances), ``scp_lsu_elem_addr``, ``scp_lsu_elem_bus``
   * - ``scp_mask``
     - ``scp_mask_fetch``
   * - ``scp_perm``
     - ``scp_perm_plan``, ``scp_perm_fetch``, ``scp_perm_reduce``, ``scp_perm_exec``, ``scp_perm_wbuf``
   * - ``scp_rq``
     - ``scp_rq_queue``, ``scp_rq_mul``, ``scp_rq_sum`` and ``scp_rq_clip`` (eight instances each of
       the last three)
   * - ``scp_mac``
     - ``scp_mac_queue``, ``scp_mac_mul``, ``scp_mac_sum``
   * - ``scp_vrf``
     - ``scp_vrf_bank`` (four instances), ``scp_vrf_return`` (six instances)
   * - ``scp_seq``
     - ``scp_seq_window``, ``scp_seq_entry`` (two instances), ``scp_seq_disp_alu`` to
       ``scp_seq_disp_lsu``, ``scp_seq_board``
   * - ``scp_alu``
     - ``scp_alu_slot`` (four instances), ``scp_alu_pipe``, ``scp_alu_div``
   * - ``scp_lsu``
     - ``scp_lsu_table``, ``scp_lsu_check``, ``scp_lsu_rob``, ``scp_lsu_drain``, ``scp_lsu_st``,
       ``scp_lsu_elem``, ``scp_lsu_fetch_entry`` (four instances)

The black box was checked on ``scp_rq_queue`` with the abstract of ``scp_rq_store``
(``scp_unit_store`` with ``DEPTH`` 3). The abstract was written from the clock-tree stage of the
``scp_rq_store`` run while its detailed routing went on (the flow's ``do-generate_abstract`` with
``ABSTRACT_SOURCE=4_cts``), and its Liberty cell and LEF macro are both named ``scp_unit_store``.
``make synth UNIT=scp_rq_queue`` kept the four lane stores of ``scp_unit_operands`` as four instances
of that cell, with no netlist of their own, in 9,715 cells. ``make sta UNIT=scp_rq_queue`` timed the
paths into the macro pins against its timing model, with a worst setup slack of 571.7 ps at the slow
corner before placement. With the sources read as before, the same synthesis stopped in the hierarchy
check, because the black box carried ``DEPTH`` and the Liberty cell has no parameter. A thin module
was checked the same way as far as the elaboration of the flow's synthesis. With an abstract of
``scp_seq_disp_alu`` written from its floorplan and ``scp_seq_MACROS=scp_seq_disp_alu`` given to the
flow, ``u_disp_alu`` of ``scp_seq`` became one instance of the Liberty cell ``scp_seq_disp_alu``,
while the other five dispatch modules were elaborated as before.

The flow's ``floorplan`` target of ``scp_rq_queue`` placed the four macros beside 9,686 standard cells
and then stopped in the power grid (PDN-0233). The grid of the platform connects macros through M4 and
M5, which fits the register-file macros, while the abstract of a run has its power pins on M6 and
blocks every layer up to M6. A run that takes macro runs therefore uses ``syn/pdn_macros.tcl``. It adds
M7 stripes over the grid of the platform and connects them to the M6 pins of every macro run, and its
own pins are on M7. A macro that takes macros itself therefore has its pins on M7, and the run that
takes it adds M8 stripes connected to them. With this grid the floorplan of ``scp_rq_queue`` finished,
with 72 to 81 vias from M7 down to the M6 pins of each macro for each of VDD and VSS. Placement,
routing and the GDS merge of a run that takes macros have not been run, and neither has the M8 grid of
a macro inside a macro (``scp_mac`` takes ``scp_mac_queue``, which takes the stores).

A run that is taken as a macro routes no higher than M6, the top layer of its own grid
(``<run>_MAX_ROUTING_LAYER`` in ``syn/config.mk``, set for ``scp_rq_store``, ``scp_rq_mul``,
``scp_rq_sum``, ``scp_rq_clip``, ``scp_vrf_bank``, ``scp_vrf_return`` and ``scp_mask_fetch``). The abstract blocks every layer that holds a shape of the run
across the whole macro, so one signal wire on M7 would block M7 over the macro, where the run that
takes it places the stripes that reach the macro's M6 power pins, and its power grid then stops with
PDN-0006 (``VDD on M6 is blocked by obstructions on M7``). A small test abstract with M6 power pins
gave this error in OpenROAD, and the same abstract without the M7 blockage got its vias. The same limit keeps M7 free over
the macro for the signal wires of that run. The macro runs of the other units still route up to M7
and must be laid out again with the limit before a unit top takes them.

``make pnr-run UNIT=scp_rq_queue`` was run with the routed abstract of ``scp_rq_store``. Its 9,686
cells and four macros got a die of 158.7 um square. The macro placer put the stores two by two in the
lower left of the core, 16 um apart and 8 um from the core edges, and the grid reached each store with 72 vias from M7
down to its M6 pins for each of VDD and VSS. After detailed placement, with ideal clocks, the worst
setup slack was 219.7 ps and the worst hold slack 35.3 ps. The run then stopped in the hold repair
after clock-tree synthesis, at the repair's buffer limit (RSZ-0060), with 3,236 hold buffers inserted
and the worst hold slack at -14.3 ps, from -130.8 ps on 1,731 endpoints before the repair.

The timing model of a store carries the insertion delay of its own clock tree (63 to 77 ps at the
fast corner) and a hold requirement of 19 to 32 ps at its data pins. Clock-tree synthesis of the
queue balances the queue's own flops against that insertion delay. An input of the queue arrives
50 ps after the ideal clock edge, so every path from an input to a flop of the queue, and to the
2,048 data pins of the stores that ``i_rdata`` and ``i_wbus`` drive with no logic between, needs
about the clock latency of the queue as added delay. The need comes from timing each run against the
block's port constraints with its own clock propagated, and it grows with every level of macros.

A run may therefore let that repair add more buffers (``<run>_HOLD_BUFFER_PERCENT`` in
``syn/config.mk``, which ``syn/cts_buffers.tcl`` passes to the repair in place of the flow's 20% of
the cells, at most 100%). With 80% for ``scp_rq_queue``, that run taken up again from clock-tree
synthesis closed hold with 3,826 hold buffers, and its global route then overflowed in the gcells over
the stores, where M2, M4 and M6 are blocked and no horizontal layer is left. Since every run taken as a
macro stops at M6, the queue now has no layer at all over a store, and every wire of the queue must
pass between the stores.

The stores are therefore laid out tall and narrow, with their inputs on the left edge and their
outputs on the right (``scp_rq_store`` below), and ``syn/store_row.tcl`` places the four in one row
across the middle of the core of the queue, lane 0 on the left, with equal channels between them and
at both ends. A placement blockage 2 um wide beside each pin edge keeps cells off the M4 pins. The
channel to the left of a store carries the write-bus and read data of its lane and the take signals,
and the channel to its right the head multiplexer of the lane, which also needs the read data of the
lane for its bypass. A core utilization of 30% at an aspect ratio of 0.6
(``scp_rq_queue_UTILIZATION`` and ``scp_rq_queue_ASPECT_RATIO``) gives a die of 237.7 um by 143.4 um,
channels of about 28 um and 26 um above and below the row for the control logic.

``make pnr-run UNIT=scp_rq_queue`` with this floorplan placed the stores as planned, and the grid
reached each through its M6 pins. The pin placer put 3,464 pins on all four edges and the clock pin on
the left edge, 98 um up. The 232 flops of the queue lie below the row in the middle. Before its repair
clock-tree synthesis left 2,290 endpoints with a worst hold slack of -246.5 ps and a total of
-240,723 ps, against -130.8 ps in the earlier floorplan. The flops of the queue were worst, and the
worst store data pin had -140.7 ps. The repair stopped at the buffer limit with 13,756 buffers and
-35.7 ps. The clock tree reached the four store clock pins from the left edge with 187 um of wire on
average, and the latency at the store clock pins grew with that wire. A second run
from clock-tree synthesis with 100% and without the insertion delay of the stores in the tree
(``-no_insertion_delay`` of ``clock_tree_synthesis``) started from -258.6 ps and a total of
-453,171 ps, because the store clock pins then wait for the flops of the queue, and it was stopped in
the repair.

The clock pin of the queue is now set in the middle of the top edge (``syn/clock_pin.tcl``, sourced
before the pins are placed), next to the clock pins of the stores, which lie near the top of their
left edges. The buffer limit is back at 80%. This floorplan has not been laid out, so
``scp_rq_queue`` has no routed layout, and ``scp_rq`` has not been started.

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
     - 11,085
     - 11,883 of 11,883
     - 0
     - 590.6 ps
     - 26.6 ps
     - 867.3 ps
     - 22.1 ps
   * - ``scp_shadow``
     - 33,365
     - 32,841 of 32,841
     - 0
     - 113.3 ps
     - 30.0 ps
     - 569.1 ps
     - 30.0 ps
   * - ``scp_perm_wbuf``
     - 2,156
     - 3,118 of 3,118
     - 0
     - 688.2 ps
     - 6.3 ps
     - 855.4 ps
     - 23.5 ps
   * - ``scp_rq_clip``
     - 989
     - 1,326 of 1,326
     - 0
     - 25.5 ps
     - 94.6 ps
     - 537.5 ps
     - 63.1 ps
   * - ``scp_rq_sum``
     - 1,130
     - 1,402 of 1,402
     - 0
     - 772.1 ps
     - 11.9 ps
     - 1,315.0 ps
     - 29.1 ps
   * - ``scp_perm_plan``
     - 1,487
     - 2,036 of 2,036
     - 0
     - 274.8 ps
     - 30.0 ps
     - 661.3 ps
     - 30.0 ps
   * - ``scp_rq_mul``
     - 6,840
     - 6,868 of 6,868
     - 0
     - 408.2 ps
     - 34.7 ps
     - 1,144.2 ps
     - 30.7 ps
   * - ``scp_rq_store``
     - 5,720
     - 7,386 of 7,386
     - 0
     - 1,302.0 ps
     - 20.3 ps
     - 1,553.4 ps
     - 17.3 ps
   * - ``scp_mac_sum``
     - 3,596
     - 4,559 of 4,559
     - 0
     - 270.4 ps
     - 104.0 ps
     - 615.6 ps
     - 66.8 ps
   * - ``scp_vrf_bank``
     - 4,998 and 8 macros
     - 11,956 of 11,956
     - 0
     - 47.7 ps
     - 48.9 ps
     - 552.5 ps
     - -0.5 ps
   * - ``scp_vrf_return``
     - 12,644
     - 16,838 of 16,838
     - 0
     - 307.5 ps
     - 140.8 ps
     - 636.3 ps
     - 82.1 ps

The figures of ``scp_issue`` are those of the version that decodes from a registered issue-queue head
(``make pnr-run UNIT=scp_issue`` and ``scripts/pnr_report.py`` on that run). Its worst setup path runs
from the vtype register ``vtype_r`` to the head class register ``head_class_r``, and its worst hold
path from ``i_issue_opb`` into the issue queue. Before the head was registered, the worst setup path
ran from the head pointer ``iq_head_r`` to the region registers of ``scp_issue_csr`` with 87.5 ps of
slack. The detailed route left 2,942 violations after the first iteration and none after the seventh.
It took 58 minutes and 5.9 GB on a loaded machine, of which 7 minutes went to pin access.

``scp_vrf_bank`` was laid out again at M6 with a hold margin of 5 ps after global routing. Its detailed
route left 2,729 violations after the first iteration, 625 after the second and none after the fourth,
in about 100 minutes and 8.2 GB on a machine loaded four to five times over. It missed hold at the fast
corner by 0.5 ps, on the path from ``write_data_r`` to a data pin of a register-file macro, where the
first run at M7 with no margin missed by 0.3 ps, so the margin is now 15 ps. ``scp_vrf_return`` gave
the same figures as before, and ``scp_mac_sum``, which now keeps only the result pick and the flags,
passes with its routing held to M6.

``scp_rq_store`` (``make pnr-run UNIT=scp_rq_store``, ``scp_unit_store`` with ``DEPTH`` 3) passes with
its routing held to M6. The run has a core aspect ratio of 4 and puts its 573 inputs on the left edge
and its 768 outputs on the right (``syn/store_pins.tcl``, which the flow sources before it places the
pins), all on M4, so the die is 24.5 um wide and 91.8 um high. The reason lies in the queue that takes
it, described below. Global routing used 50% of M2, 31% of M3, 22% of M4, 2% of M5 and almost none of
M6. The detailed route left 1,173 violations after the first iteration, 220, 108 and 2 after the next
three and none after the fifth, in 34 minutes and 4.8 GB on a machine loaded about three times over.
Its worst setup and hold paths all end at the data flops. The abstract blocks M1 to M6 and has its
power pins on M6. An earlier run with a square die and pins on all four edges passed as well, with a
detailed route of 67 minutes.

``scp_shadow`` passes with synthesis kept off ``AO221`` cells (``make pnr-run UNIT=scp_shadow`` and
``scripts/pnr_report.py``, 33,365 cells at 25% and a density of 0.45). Its detailed route left 11,716
violations after the first iteration, 5,166 of them M2 end-of-line keep-outs, and none after the
last, in 93 minutes and 13.2 GB on a machine loaded two to four times over. Global routing took 15
minutes. Before ``AO221`` was excluded, a run at the shared 40% was stopped in detailed
routing with 12,722 violations after the first iteration. A second run
(``make pnr-run UNIT=scp_shadow``, 31,747 cells at 25% and a density of 0.45) passed global routing
with a worst setup slack of 100.0 ps and a worst hold slack of 29.0 ps over both corners. Its global route took 46 minutes. The first detailed-routing
iteration took 85 minutes and left 15,704 violations, and the second was stopped after 48 minutes at
13 GB, with 90% of it done and 6,601 violations left.

Global routing of that run saw no congestion. No layer overflowed, M2 and M3 were a third used, M4 and
M5 about a tenth, and M6 and M7 hardly at all. Of the violations after the first iteration, 13,048 were
on M2, and 8,598 of those were end-of-line keep-outs, which arise where the router reaches cell pins
through short M2 stubs. The cells of ``scp_shadow`` are small AND-OR gates of the map, bound and
preselection multiplexers. The long nets come from the eight-port lookups of the tables. The 240 bound
flops and the 186 flops of the speculative map drive nets of 54 um and 46 um on average, and the bound
table with its flags accounts for about 11,000 of the 29,600 logic cells.

A third run padded every cell by one site on each side in detailed placement and was taken as far as
global routing (the flow's ``grt`` target with the settings of ``make pnr-run UNIT=scp_shadow``). It
placed 29,693 cells, after the flow had removed the buffers of synthesis, in a core of 117 um by 117 um.
Global routing again had no overflow, with 265,942 um of wire, and used 33.0% of M2, 31.2% of M3, 12.7%
of M4 and 9.3% of M5. After global routing the worst setup slack was 128.8 ps and the worst hold slack
26.9 ps over both corners. The cells have 0.51 signal pins per site of cell width against 0.38 in
``scp_issue``, but per unit area the pins are no denser. In squares of 5.4 um there are 14.1 signal
pins per um2 in the median and 18.4 at most, against 11.8 and 20.2 in ``scp_issue``, whose first
detailed-routing iteration left 2,942 violations for 11,085 cells.

The padding was checked on a square of 25 um from the middle of that placement (2,319 cells and the
2,610 nets between them), legalized once with the padding and once without, and routed alone with the
detailed router of the flow. The first iteration left 1,177 violations with the padding and 1,114
without, of which 732 and 735 were M2 end-of-line keep-outs. The padding therefore does not remove these
violations and has been taken out of the run again. Of the 735 keep-outs without padding, 555 lie
between two pins of the one cell under them, and 429 lie on ``AO221x1`` cells, 1.8 for each of the 239
in the square. ``AO32x1`` has 0.8 for each cell, and every other gate with more than 50 cells in the
square 0.4 or less. Synthesis maps 2,139 of the 31,747 cells of ``scp_shadow`` to ``AO221x1``, against
38 of 11,091 in ``scp_issue``, so these violations come from the pin access of that cell and not from
congestion. With every ``AO221x1`` of the square split into an ``AO22x1`` and an ``OR2x2`` in place,
legalized and routed alone again, the first iteration left 620 violations against 1,114, and 297 M2
keep-outs against 735. The run therefore keeps synthesis off ``AO221`` cells (``DONT_USE_CELLS`` in
``syn/config.mk``, which has to override the whole list of the platform). Without ``AO221`` cells,
``make synth UNIT=scp_shadow`` gives 33,365 cells against 31,747, and ``make sta UNIT=scp_shadow`` a
worst setup slack of 127.4 ps against 141.3 ps. This version has not been laid out.

Without the padding, a layer adjustment of 0.5 on M2 and 0.4 on M3 in global routing (0.25 on every
layer in the platform) left 956 violations in the same square, 684 of them keep-outs. On the whole
placement that adjustment moves a quarter of the M2 demand to M4 and M5 for 0.7% more wire, without
overflow. In the second iteration the padded square was down to 486 violations with 80% of it done, much
as the whole run without padding came down from 15,704 to 6,601 at 90%. The router therefore reduces the
violations of this design, but more slowly than in ``scp_issue``, which went from 2,942 to 306.

The worst setup path of ``scp_perm_wbuf`` ends at the output ``o_done_valid`` and its worst hold path
at the entry register ``entry_r``. Its layout took 41 minutes with the whole-block synthesis running
beside it. It ran before the constraints gained the virtual clock of the combinational runs, which
leaves a module with an ``i_clk`` port constrained exactly as before. Its folder was partly made again
afterwards, up to placement, so its figures come from the finished run's route log and corner report.

``scp_rq_mul`` holds the stage A register and passes (``make pnr-run UNIT=scp_rq_mul``, routed up to
M6). Its worst setup path runs from the input ``i_mul[22]`` to the partial-product flops, and its
worst hold path from ``i_enable`` to them. Global routing used 26% of M2, 22% of M3, 3% of M4, 1% of
M5 and none of M6. The detailed route left 904 violations after the first iteration, 64 and 29 after
the next two and none after the fourth, in 9 minutes and 4.4 GB, and the whole run took 17 minutes
on a loaded machine. An earlier run that routed up to M7 passed with nearly the same
figures. As a combinational module it had missed the 1,000 ps between its ports by 260.6 ps
at the slow corner, on the path from ``i_acc[5]`` to ``o_partial[29]``.

``scp_rq_sum`` holds the stage B register and passes (``make pnr-run UNIT=scp_rq_sum``, routed up to
M6). Its worst setup path runs from ``i_partial[33]`` to the product flops at both corners, and its
worst hold path from ``i_both_min``. The detailed route left 201 violations after the first iteration
and none after the fourth, and the whole run took about 10 minutes. Its combinational version had
passed with 31.9 ps of setup slack against 1,000 ps between its ports.

``scp_rq_clip`` (``make pnr-run UNIT=scp_rq_clip``, routed up to M6) passes with its worst setup path
from ``i_shift[0]`` to ``o_result`` and its worst hold path from ``i_mul_sat`` to ``o_sat``, both
from port to port against the 1,000 ps between ports. Its detailed route left 260 violations after
the first iteration and none after the fourth.

The run of the combinational ``scp_mac_sum`` (16,276 cells) was stopped in the timing repair after
global routing, where its worst setup slack at the slow corner stood at -262.1 ps, at the output
``o_result[236]``, against the same 1,000 ps budget. The version that holds the running total has
18,183 cells. Its run was stopped after 61 minutes, in the timing repair after clock-tree synthesis,
where the worst setup slack at the slow corner stood at -263.2 ps at ``o_result[88]``. After detailed
placement it had been -293.5 ps, on the path from the input ``i_first`` to the output
``o_result[184]``. Both paths run from port to port, so this run is not expected to pass while the
multiply-stage register sits in ``scp_mac_mul``.


``scp_vrf_bank`` was routed and failed hold at the fast corner by 0.3 ps, in a run before its hold
margin and its M6 limit. A run at the shared 40% and
2 um halo stopped in global routing with congestion, and the macro placer found no arrangement with a
10 um halo at 20%. With the floorplan in the table above (``make pnr-run UNIT=scp_vrf_bank``, 4,998
cells and eight macros) the detailed router left 2,659 violations after the first iteration and none
after the fourth, in 108 minutes and 8.6 GB. The failing hold path runs from the bank write-data
register ``write_data_r[0]`` straight into the write data of a register-file macro, whose hold time is
50 ps, the same path that has the worst hold slack of the whole-block synthesis. The hold repair of
the flow left it unfixed at the fast corner.

The bank was run again with the 5 ps margin of the repair after global routing and routing up to M7
(``make pnr-run UNIT=scp_vrf_bank``). The repair after clock-tree synthesis inserted 2,028 hold
buffers for 332 endpoints, and the repair after global routing found 18 endpoints within the margin and
inserted 20 buffers. The run was stopped in the first detailed-routing iteration, with 1,043
violations at 70% of it, once M7 was found to block the power grid of ``scp_vrf``. The run with
routing up to M6 waited 80 minutes for a layout slot and was withdrawn unstarted, so the bank has no
layout in its present configuration.

``scp_vrf_return`` (``make pnr-run UNIT=scp_vrf_return``, routed up to M6) passes, with a die 93.0 um
square. The repair after clock-tree synthesis and after global routing found no setup or hold
violation, and global routing used 0.5% of M6. The detailed router left 2,828 violations after the
first iteration, then 283, 103 and none after the fourth, in 58 minutes and 3.6 GB on a machine that
ran three other layout runs beside it. The worst setup path runs from ``i_bank[4]`` to
``o_data[529]`` and the worst hold path from ``i_bank_data[908]`` to ``o_data[140]``, both between
ports. Its abstract blocks M1 to M6 and has its power pins on M6. Placed alone in a test die with the
grid of ``syn/pdn_macros.tcl``, it takes 289 vias from M7 to its pins for each of VDD and VSS. The
``scp_vrf`` top has not been synthesized or laid out with its macro runs, because the bank it takes
has no abstract in its present configuration.
``scp_mask_fetch``, ``scp_perm_reduce``, ``scp_perm_fetch`` and ``scp_mac_mul`` have not been laid
out.

Three sub-modules were above 40,000 cells when synthesized alone and are now split. ``scp_mac_queue``
(66,087 cells) and ``scp_rq_queue`` (54,456) hold their operand data in four lane stores each
(``scp_unit_store``, 7,456 cells at ``DEPTH`` 4 and 5,720 at ``DEPTH`` 3), which leaves 6,098 and
9,670 cells in the queues. ``scp_perm_exec`` (41,286) holds its gather in ``scp_perm_gather`` (27,263
cells), which leaves 16,282. These counts come from the flow's synthesis of each run. None of the
queues and neither ``scp_perm_exec`` nor ``scp_perm_gather`` has been laid out, and a macro inside a
module that is itself a macro of its unit top has not been tried to the GDS merge.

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
the same test must pass on the unchanged tree. A test stopped by the wall-clock limit (900 s,
``MUTANT_TIMEOUT``), or a unit testbench run stopped by the 300 s limit of ``dv/unit/bench.py``, counts
as a time-out, not as a kill. A row whose test is ``eqy`` is run as an equivalence proof of the named
module with the other modules as black boxes.

A row is placed by its old text, because later edits move the drawn lines. The recorded line is used
while it still holds the text, then the only line of the file that does, then the nearest of several
copies. A row whose text is gone, or whose nearest copies are equally far from the recorded line, is
not run and fails the run. ``scripts/mutants.sh check`` lists the rows that have moved, that have
several copies and those that cannot be placed, so that a gone row can leave the table and be replaced
by a new draw after a merge.

The tests of the rows run once more on the working tree itself, which holds the unchanged design.
They share the top-level simulator that ``make test`` leaves in ``build/tb``, which is built again only
when its stamp (a digest of the sources and build arguments) no longer matches, and their results go to
``build/mutants/clean``. Every simulator is compiled through ccache (``OBJCACHE=ccache``), and the
mutants start once that simulator matches the sources, so that a mutant takes the Verilator output
files that its line leaves unchanged from the cache. The model is flattened into one root class, and
every output file includes its header through the precompiled header. A row that changes the set of
variables Verilator keeps therefore changes that header and recompiles all 74 files. Of the 14
top-level rows, m010, m014, m023 and m024 do so, and the other ten recompile 1 to 10 files.

Each row first builds its simulator or unit testbench on its own (``SCP_BUILD_ONLY=1`` stops the test
after the build), with no wall-clock limit, and a build that fails counts as no build. The test then
runs under the limit. Only a simulation can hang, while the build is the part of a row that grows with
the load and the number of cores, so the limit bounds the test alone. The lint that decides whether a
mutant builds runs beside the build. The rows run ``JOBS`` at a time (``MUTANT_JOBS``), and each
compiles on ``JOBS / MUTANT_JOBS`` jobs, at least one (``MUTANT_BUILD_JOBS``), so that the
single-threaded steps of one row (Verilator, the lint and the simulation) overlap the compiles of the
others. An equivalence proof has thousands of partitions, one for each matched bit, so it runs them on
``JOBS`` jobs (``MUTANT_PROOF_JOBS``). The proofs take longest and start first, then the top-level
rows, then the unit testbench rows.

A row runs against a unit testbench where one compiles the mutated file and catches the fault, because
that builds one unit instead of the whole top level. The ``scp_mask_elem`` rows m019 and m021 run
against ``dv/unit/rq``, which compiles ``scp_mask_elem`` with ``scp_rq``. No other row on a top-level
test lies in a file that a unit testbench compiles. The ALU rows m028 and m029 run against
``alu_smoke``, which catches both and took 11.6 s against 195 s for ``alu_cover_e16`` in the same run.
Each changed row was run with ``scripts/mutants.sh run`` on a copy of the tree with its new test and
was killed by a failed comparison with the reference model.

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
(38 to 142 s) are shorter than on a new cache.

The runs below were made on a machine shared with a whole-block synthesis and other builds, at load
averages of 18 to 65 on 8 cores, each from a new cache. They are far slower than CI on an idle machine
and show where the time goes rather than what CI takes.

.. list-table:: Mutant run times on a heavily loaded 8-core machine
   :header-rows: 1
   :widths: 30 35 35

   * - Run
     - Rows
     - Time
   * - ``make mutants JOBS=3`` on the tree before the changes below
     - all 28 rows that are not waived, every one killed or proved
     - 7,174 s (2.0 hours) at load averages of 5 to 65. The unchanged top level took about 17 minutes
       to build before the first mutant started. Proofs m017 2,079 s, m020 2,799 s and m031 5,306 s,
       which sets the length of the run. Top-level rows 84 to 854 s (m019 717 s and m021 620 s on
       ``alu_smoke``, m028 94 s and m029 122 s on ``alu_cover_e16`` near the end, when the load had
       fallen), unit testbench rows 38 to 781 s.
   * - ``scripts/mutants.sh run m019 m021 m028 m029`` with the new tests (``MUTANT_JOBS=2``), at a load
       average of about 38
     - m019 and m021 on ``dv/unit/rq``, m028 and m029 on ``alu_smoke``
     - 221 s, 224 s, 432 s and 593 s, 1,035 s for the run
   * - ``scripts/mutants.sh run m010`` with the unchanged run on the shared simulator
     - m010
     - The unchanged ``alu_smoke`` ran in 28 s with no build. The mutant reached the 900 s limit while
       its simulator was still compiling, at a load average of 40, and counts as a time-out. The same
       row was killed in 585 s in the run before the changes, at a load average of 28.

On this machine the row times follow the load and the state of the cache more than the test, so they
show no saving for m028 and m029, although ``alu_smoke`` runs in 11.6 s against 195 s. The proof of m031
is the longest item, and it is not changed here. ``make mutants`` after the changes and ``.ci/run``
have not been timed. In ``.ci/run`` the targets
``lint``, ``elab`` and ``formal`` now run side by side before ``make test``, because each spends most of
its time in one single-threaded tool. ``make test``, ``make coverage`` and ``make mutants`` follow one
after another as before. ``formal`` is kept apart from the simulations because its longest tasks already need most of
their ten-minute limit on a shared machine.

The runs below compare one row in the flow before and after the separate build step. Each row started
from a copy of a cache that held only the unchanged top level, which took 471 s to build with two
compile jobs at a load average of about 25. The top-level simulator has 83 compiles (74 Verilator
output files, the two precompiled headers and the Verilator runtime).

.. list-table:: Mutant row times before and after the separate build step, on the shared 8-core machine
   :header-rows: 1
   :widths: 30 35 35

   * - Row
     - Run
     - Time
   * - m014 (``alu_smoke``, 76 of 83 compiles miss the cache)
     - ``scripts/mutants.sh one`` with two compile jobs, old and new flow side by side, at load
       averages of 29 to 36
     - 419 s before, 425 s after (build 419 s, test 5 s), 368 CPU seconds in each flow
   * - m011 (``alu_smoke``, 3 of 83 compiles miss the cache)
     - The same, at load averages of 34 to 40
     - 190 s before, 193 s after (build 188 s, test 4 s), 76 CPU seconds in each flow
   * - m025 (``dv/unit/rq``, 16 of 16 compiles miss the cache)
     - The same
     - 178 s before, 177 s after (build 170 s, test 6 s), 83 CPU seconds in each flow
   * - m010, m024 and m023 before
     - ``scripts/mutants.sh one`` in the old flow with two compile jobs, each beside other runs, at load
       averages of about 20, 32 and 22
     - 336 s, 555 s (449 CPU seconds) and 295 s (439 CPU seconds)
   * - m010, m014, m023 and m024 after
     - ``SCP_JOBS=2 scripts/mutants.sh run m010 m014 m023 m024``, two rows at a time with one compile
       job each, as ``make mutants`` runs on a 2-core machine, at load averages of 21 to 34
     - 735 s (build 730 s), 749 s (build 741 s), 384 s (build 379 s) and 382 s (build 376 s), each test
       3 to 5 s, all killed. The run took 1,132 s and 1,592 CPU seconds with its unchanged tests.
   * - m031 (eqy, 8,501 partitions)
     - ``scripts/mutants.sh one`` with two proof jobs, at a load average of about 22
     - 1,242 s and 1,503 CPU seconds, equivalent

A row takes as long as before, because the split only starts pytest twice. The four rows that reached
the limit under load (m010, m014, m023 and m024) are the four that recompile the whole model, and
their tests take 3 to 5 s, so the compile was nearly all of the time that reached the limit. With the
build outside the limit, a slow or busy machine can no longer turn such a row into a time-out.

The table holds three rows for each of the ten units: ``scp_issue``, ``scp_shadow``, ``scp_seq``,
``scp_vrf``, ``scp_alu``, ``scp_mac``, ``scp_rq``, ``scp_perm``, ``scp_lsu`` and ``scp_mask`` (its
element-policy file). The rows are deliberate test bugs, never part of the design. Of the 30, 15 are in
control logic and 15 in datapath. Two ALU rows (m013 and m015) left the table because the rewritten ALU
no longer holds their lines, and two new rows (m028, m029) were drawn in their place. m002 is run
against ``custom_legality``, which sends the unassigned custom-2 operand forms.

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

Two rules of register release, one condition of the accumulator bound and the kill term of the
load-store drain-ahead copy are each removed by a one-line change to check that a test catches the loss. The changes are deliberate test bugs, applied only to a copy of the tree like the mutants, and
never part of the design. The matching Murphi counterexamples are described in the design review. Each
test was run with ``python3 -m pytest -q dv/tb/test_top.py -k CASE`` in the copy and passes on the
unchanged tree.

.. list-table::
   :header-rows: 1
   :widths: 16 34 20 30

   * - Rule removed
     - Change
     - Test
     - Result on the copy
   * - Writer condition
     - ``rtl/scp_seq_board.sv``: ``o_reg_written[p] = &eg_ready_r[p*EG_PER_REG+:EG_PER_REG];`` becomes
       ``o_reg_written[p] = 1'b1;``
     - ``release_writer_late``
     - Fails. The add writes the divide's register p16 first, and the divide's last write at cycle
       302 stops the simulation on ``a_write_once`` of ``scp_vrf``.
   * - Pointer moved back on a kill
     - ``rtl/scp_seq.sv``: ``if (tag_older(cmt_tag_r + 1'b1, rd_tag_nxt)) rd_tag_nxt = cmt_tag_r + 1'b1;``
       becomes
       ``if (1'b0) rd_tag_nxt = cmt_tag_r + 1'b1;``
     - ``release_kill_pointer``
     - Fails. The kill at cycle 367 stops the simulation on ``a_rd_inside`` of ``scp_seq``. On a
       second copy built without assertions (``--no-assert``) the reader's v16 differs from the model
       in 955 bytes from EG 2 on. Each of the other two runs, run alone, fails both ways as well.
       ``release_resume_prestart`` passes on the copy.
   * - Tail agnostic splat
     - ``rtl/scp_shadow.sv``: ``i_dec_uop.vstart == '0 && i_dec_uop.vtype.vta &&`` becomes
       ``i_dec_uop.vstart == '0 &&``
     - ``dot_overflow_trap``
     - Fails. The dot product at ``dot_last``, behind ``vmv.v.i v5, 0`` at vl 31 under tu, answers
       clear at cycle 299 where the model expects cause 25 at element 31.
   * - Kill term of the copy a load is drained ahead from
     - ``rtl/scp_lsu_table.sv``: ``!entry_killed[ahead_view.idx];`` becomes ``1'b1;`` (row
       ``ahead_copy_kill`` of ``dv/planted.tsv``, applied with ``scripts/planted.sh``)
     - the nine ``kill_ahead_sweep_*`` and ``kill_ahead_random_*`` tests, ``kill_ahead_reuse_issue``,
       ``kill_ahead_reuse_drain`` and ``kill_ahead_reuse_random``
     - Of the first nine, seven fail on ``ahead_copy_live`` of ``scp_lsu_table``
       (``kill_ahead_sweep_drain`` at 12,090 ns, ``kill_ahead_sweep_issue`` at 46,230 ns), and
       ``kill_ahead_sweep_drain_late`` and ``kill_ahead_sweep_hold`` pass. The three reuse tests fail on
       the same assertion (``kill_ahead_reuse_drain`` at 12,690 ns, ``kill_ahead_reuse_issue`` at
       50,970 ns, ``kill_ahead_reuse_random`` at 70,260 ns). On a copy built with ``--no-assert`` all
       twelve pass, so the stale copy was not seen in any register or memory result.

The stale copy of ``ahead_copy_kill`` was also looked for outside the suite. On the copy with
assertions, the simulator was told to go on after a failed assertion (``+verilator+error+limit``), and
programs of reuse episodes, of random episodes and of sweep episodes with a plain load between the late
load and the trap were run. ``ahead_copy_live`` failed 35 times, each time in the cycle after the cycle in
which ``seq_kill`` was valid, and never in two cycles in a row. Five of these programs, with three of the
failures, were run on the copy built with ``--no-assert`` and on the unchanged tree while every port and
the whole ``vrf_wbus``, data included, were recorded in every cycle. The two records were the same in
every cycle, and every program matched the model on both. In one of the three failures the load between
the late load and the trap had been written out of order until the cycle before the kill cycle.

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

Faults of reset and of the pending-release bitmap
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four more deliberate test bugs plant faults of reset and of the pending-release bitmap. They are rows
of ``dv/planted.tsv``, which ``scripts/planted.sh`` applies to a copy of the tree under
``build/planted``, and are never part of the design. Each was run against the unit benches of
``scp_shadow``, ``scp_seq`` and the pair and against ``reset_release_pending`` and
``release_bus_error_pending``, first as ``make test`` builds them, with assertions, and then on a copy
built with ``--no-assert`` (``scripts/planted.sh ID --no-assert``), which shows whether the two
top-level tests see the fault by their own checks.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Fault
     - Change
     - With assertions
     - Top-level tests without assertions
   * - Reset leaves the bitmap set (``reset_bitmap``)
     - ``pending_r <= '0;`` becomes ``pending_r <= pending_r;`` in ``rtl/scp_shadow.sv``
     - Both top-level tests and ``dv/unit/shadow_seq`` fail on ``a_owner_disjoint`` of ``scp_shadow``
       in the first cycle after reset, because the random initial state leaves bits set.
       ``dv/unit/shadow`` passes, because it starts from zero state.
     - Both tests stop on their watchdog (no response for 20,000 cycles).
   * - Reset leaves the reads-done pointer set (``reset_pointer``)
     - ``rd_tag_r <= '0;`` becomes ``rd_tag_r <= rd_tag_r;`` in ``rtl/scp_seq.sv``
     - Both top-level tests, ``dv/unit/seq`` and ``dv/unit/shadow_seq`` fail on ``a_rd_inside`` of
       ``scp_seq``.
     - ``release_bus_error_pending`` stops on its watchdog (no response for 20,000 cycles).
       ``reset_release_pending`` passes.
   * - Dropped bitmap bit (``bitmap_drop``)
     - ``pending_nxt = (pending_r | release_mask) & ~i_reg_written;`` becomes
       ``pending_nxt = release_mask & ~i_reg_written;``, so a register that waits more than one cycle
       for its writer leaves the bitmap and is lost
     - Both top-level tests, ``dv/unit/shadow`` and ``dv/unit/shadow_seq`` fail on ``a_owner_cover`` of
       ``scp_shadow``.
     - ``release_bus_error_pending`` fails its own check that a younger writer is given the load's
       registers (p24 to p31). ``reset_release_pending`` passes.
   * - Duplicated bitmap bit (``bitmap_duplicate``)
     - The same line becomes ``pending_nxt = pending_r | release_mask;``, so a drained register stays
       in the bitmap and is freed again after it is given out
     - Both top-level tests, ``dv/unit/shadow`` and ``dv/unit/shadow_seq`` fail on
       ``a_owner_disjoint`` of ``scp_shadow``.
     - Both tests stop on their watchdog (no response for 20,000 cycles).

Every fault is caught by a test of ``make test``, so no test was added. Without assertions
``reset_release_pending`` misses ``reset_pointer`` and ``bitmap_drop``, which is listed under Known
issues.

Formal proofs
-------------

``make formal`` proves properties of ``scp_shadow`` and ``scp_seq`` together with SymbiYosys. The
harness ``dv/formal/scp_window_proof.sv`` contains ``scp_window_env``, which connects the two units as
``scp_vpu`` does and stands in for decode and the functional units. The environment turns free choices
into legal stimulus: instructions for the ALU, the LSU or no unit, with aligned destination and source
groups of 1, 2, 4 or 8 registers and traps from decode or from a unit's status report, dispatch and
commit backpressure, and the reports and register-file writes that a unit could legally make. A unit
reports only entries dispatched to it, each report once, and reports done only after every EG of the
entry's group is written. Each EG of an entry's group is written once, on the bank of that register and
EG. A killed entry may still report until the units see the kill, one cycle after the trap response,
and may still write only in the trap-response cycle. The environment marks a load quiet by making it
unmasked with an agnostic tail, and a quiet load whose status is clear reads no register.

The environment keeps its own record of the window (tags, destination, source and superseded
registers, reports and pointers), of the committed map, and of the EGs written since each physical
register was last allocated. The properties compare the design with that record. Besides the ports,
they read the pool, speculative set, pending-release bitmap, maps and free-register preselection of
``scp_shadow``, and the window status, payload and pointers of ``scp_seq``, including the reads-done
pointer ``rd_tag_r``.

Sizes and method
~~~~~~~~~~~~~~~~

The proofs run at reduced sizes. ``make formal`` writes a copy of ``rtl/scp_pkg.sv`` to
``build/formal`` with 8 shadow slots (40 physical registers), a window of 4 entries and 4-bit tags, and
fails if the three constants are not found. The RTL of both units is read unchanged. The 32
architectural registers, four EGs per register, four banks and groups of up to 8 registers are kept, so
an 8-register group still needs every shadow slot. Neither module has a parameter, so the package copy
is the only way to set the sizes.

The ``order`` task is unbounded. It proves its properties by k-induction of length 1 (sby ``prove``
mode, depth 1, the ``smtbmc`` engine with Bitwuzla): the induction step assumes every property in one
cycle and proves them in the next, so they hold in every state reachable from reset, after any number
of cycles. The invariants that make them inductive are properties of their own and are listed below.

The ownership properties are split into core invariants and steps. The core invariants say who owns
each register (pool, committed map, superseded registers, speculative set, pending bitmap), how the
maps follow from the window, and which registers the window may still read or write. The steps say
how the pool, the preselection and the scoreboard move from one cycle to the next.

The steps are proved by k-induction of length 1 (Bitwuzla) in three tasks, ``owner_free``,
``owner_pool`` and ``owner_pick``, with the core invariants and the order properties assumed in every
cycle. The steps are numbered in the order of the table below, and each task proves its own steps
with the lower-numbered steps assumed in the same cycle and the higher-numbered ones in the cycle
before. Since every step is proved by one of the tasks, the first step to fail on any run would
contradict the task that proves it, so the split is sound. One task for all ten steps gave no result
in 5 minutes. Because the order properties are proved on their own, the steps hold in every cycle of
every run from reset on which the core invariants hold.

The ``owner_core`` task proves the core invariant ``pick_free`` by k-induction of length 1 (Bitwuzla)
with only the order properties assumed, so it holds in every state reachable from reset. The
``owner_known`` task proves ``writer_known`` the same way with ``owner_disjoint``,
``speculative_exact`` and ``unfinished_kept`` assumed in the same cycle and the steps ``scoreboard``
and ``alloc_free`` in the cycle before. The ``owner_all`` task proves ``owner_cover`` with
``arch_distinct`` and ``owner_disjoint`` assumed in the same cycle and ``speculative_exact``, ``maps``
and the steps ``release_once``, ``alloc_free``, ``rollback_exact`` and ``drain_next`` in the cycle
before. The ``owner_rank`` task proves ``pick_ordered`` with ``pick_free`` assumed in the same cycle
and the steps ``pick_follows_pool`` and ``pick_complete`` in the cycle before. Like the steps, these
three hold on every run on which the other core invariants hold. Every other core invariant is left to
the ``owner`` task, a bounded search from reset, 4 cycles deep, of every ownership property, core and
step, and the Verilator run below checks them all at the full sizes. Those core invariants are
therefore proved only to 4 cycles, and the deeper cases (release, reallocation and a kill with a
chained consumer) are reached by the covers below, not by a bounded proof. A bounded search from reset
stalls at cycle 5. With Yices that cycle alone took about 8 minutes, even with a 2-entry window and
groups of one register, and ABC's ``bmc3`` was stopped there after a minute. This is listed under
Known issues.

The harness can run the induction of any one core invariant (``SCP_OWNER_CORE``), with the
lower-numbered core invariants assumed in the same cycle and the higher-numbered ones and the steps in
the cycle before, which is sound for the reason given above. ``SCP_USE`` and ``SCP_STEP_USE`` drop the
others from the assumptions, so that the induction can be run with only the invariants it needs. The
runs in the table below were made to find the unreachable states that break the induction step. A run
that assumes too little returns a counterexample within 2 minutes, and the states found broke an
invariant that the run did not assume. With enough of the others assumed, ``writer_known``,
``owner_cover`` and ``pick_ordered`` were proved. The other runs reached no result within their limit,
so no counterexample was left to show a missing relation, and no strengthening invariant was added.
The whole set gave no result in 13 minutes with Yices, nor in 2 to 6 minutes with Bitwuzla for any one
invariant with every other property assumed.

.. list-table:: Induction runs of single core invariants, with the order properties assumed
   :header-rows: 1
   :widths: 20 40 14 26

   * - Invariant
     - Also assumed
     - Engine
     - Result
   * - ``pick_free``
     - nothing
     - Bitwuzla
     - proved (``owner_core``, see Results)
   * - ``pick_free`` and ``pick_ordered`` as one invariant
     - nothing
     - Bitwuzla
     - no result in 400 s
   * - ``unfinished_kept``
     - ``speculative_exact``, ``scoreboard``, ``alloc_free``
     - Bitwuzla
     - counterexample in 93 s, from a state whose pool and pending bitmap overlap
   * - ``unfinished_kept``
     - the same and ``owner_disjoint``
     - Bitwuzla
     - counterexample in 92 s, from a state whose 8-register group names a register twice
   * - ``unfinished_kept``
     - the same and ``group_distinct``
     - Bitwuzla
     - no result in 600 s
   * - ``writer_known``
     - ``owner_disjoint``, ``speculative_exact``, ``unfinished_kept``, ``scoreboard``, ``alloc_free``
     - Bitwuzla
     - proved (``owner_known``, see Results)
   * - ``owner_cover``
     - ``arch_distinct``, ``owner_disjoint``, ``speculative_exact``, ``maps``, ``release_once``,
       ``alloc_free``, ``rollback_exact``, ``drain_next``
     - Bitwuzla
     - proved (``owner_all``, see Results)
   * - ``pick_ordered``
     - ``pick_free``, ``pick_follows_pool``, ``pick_complete``
     - Bitwuzla
     - proved (``owner_rank``, see Results)
   * - ``arch_distinct``
     - ``owner_disjoint``, ``speculative_exact``, ``group_distinct``
     - Bitwuzla, Yices
     - no result in 400 s with either, nor with every group restricted to one register
   * - ``owner_disjoint``
     - ``arch_distinct``, ``owner_cover``, ``speculative_exact``, ``maps``, ``scoreboard``,
       ``release_once``, ``alloc_free``
     - Bitwuzla
     - no result in 600 s
   * - ``maps``
     - nothing
     - Bitwuzla
     - no result in 600 s
   * - every core invariant
     - every step
     - ABC ``pdr``
     - stopped after about 5 minutes with no invariant decided

The limits are wall times on a shared 8-core machine at a load average of 25 to 40, where each solver
process had between half and most of one core.

The ``cover`` task is a bounded search from reset, 10 cycles deep, which shows that each deep case the
harness claims is reachable in the reduced machine. The ``cover_deep`` task searches the same machine
11 cycles deep with every group restricted to one register (the harness caps LMUL at 1 when
``SCP_LMUL_MAX`` is 0), which keeps the search short enough to reach the longest case. Restricting the
stimulus only removes behaviour, so a case reached there is reachable in the machine of the
proofs. ``make formal`` fails if a cover is not reached.

Yosys reads only immediate assertions, so every property is written once, in a macro of
``dv/formal/scp_formal.svh``, which makes it an immediate assertion for the solver (``f_`` labels) and
a concurrent assertion for Verilator (``a_`` labels).

Properties
~~~~~~~~~~

.. list-table:: Properties of the ``order`` task, proved by induction
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Checked
   * - ``commit_known``, ``commit_trap``, ``arch_map``
     - No group becomes architectural while an older instruction may still trap. Only the oldest
       uncommitted entry commits, and only once it cannot trap any more (it goes to no unit, cannot
       trap, or its status has arrived). It kills exactly when its status or decode reports a trap. The
       committed map is the record's map, which changes only at those commits.
   * - ``reads_done_inside``, ``reads_done_reported``
     - The reads-done pointer stays inside the window and never passes an entry that has not reported
       its last read, unless it is a quiet load whose clear status has arrived. This holds for the
       entries renamed on reused tags after a kill has moved the pointer back.
   * - ``release_at_pointer``
     - The window releases registers only for the committed entry the pointer is passing, and exactly
       that entry's superseded registers.
   * - ``window_count``, ``rename_tag``, ``commit_pointer``, ``retire_in_order``, ``dispatch_in_order``,
       ``kill_follows``, ``kill_tag``
     - Rename is ready exactly when the window has room, and each entry gets the next tag. The commit
       candidate is the oldest uncommitted entry. Only the head retires, once it has committed, been
       passed by the pointer and reported its last read and completion. Each unit is offered its oldest
       undispatched entry. The kill reaches the units exactly one cycle after the trap response, with
       its tag.
   * - ``response_ready``, ``reads_done_advances``, ``retire_next``
     - Progress steps. An entry at the commit point that cannot trap any more presents its response (or,
       going to no unit, commits) in that cycle. A pointer at an entry that has made its last read moves
       on in the next cycle, and a head that may retire retires in the next cycle.
   * - ``env_pointers``, ``env_window``, ``env_records``, ``env_status``, ``env_order``,
       ``env_reports``, ``env_kill``, ``env_arch_map``
     - The design's window (pointers, the payload fields that the two units use, and report status)
       agrees with the environment's record.

.. list-table:: Core invariants of the ownership properties (``owner`` task, bounded at 4 cycles, and simulation)
   :header-rows: 1
   :widths: 26 74

   * - Property
     - Checked
   * - ``owner_disjoint``, ``owner_cover``, ``arch_distinct``
     - Every physical register is in exactly one of the free pool, the committed set, the superseded
       registers not yet released, the speculative set and the pending-release bitmap. The committed
       map names distinct registers. ``owner_cover`` is also proved by induction in ``owner_all``.
   * - ``speculative_exact``, ``group_distinct``, ``maps``
     - The speculative set is exactly the groups of the uncommitted entries, which are distinct and
       disjoint. The speculative map and the superseded registers of every uncommitted entry follow
       from the committed map and the uncommitted entries in program order.
   * - ``pick_free``
     - The set the preselected registers are taken from is a subset of the pool. Proved by induction
       in ``owner_core`` and searched in ``owner``.
   * - ``pick_ordered``
     - The preselected registers are the lowest of that set, in order. Proved by induction in
       ``owner_rank`` and searched in ``owner``.
   * - ``unfinished_kept``, ``writer_known``
     - A register whose writer has not written all its EGs is not free and belongs to that writer. A
       register that is not free is written, or its writer is in the window and has not finished it.
       ``writer_known`` is also proved by induction in ``owner_known``.
   * - ``read_kept``
     - A register that an entry may still read (a source, or the superseded register it merges) is
       neither free nor pending, is not given to a younger entry, and is not superseded by an older
       entry that has not released it, and its ready bits are only EGs written since it was allocated.

.. list-table:: Steps of the ownership properties, proved by induction from the core invariants
   :header-rows: 1
   :widths: 12 26 62

   * - Task
     - Steps, in order
     - Checked
   * - ``owner_free``
     - ``scoreboard``, ``release_once``, ``alloc_free``
     - No chained consumer is granted a read of an EG before the EG is written, because the ready
       bits are exactly the EGs written since each register was last allocated. A released register
       is superseded and not yet released, so it is freed once. A renamed group takes its registers
       from the pool.
   * - ``owner_pool``
     - ``rollback_exact``, ``alloc_leaves_pool``, ``drain_next``
     - A trap returns to the pool exactly the registers of the younger entries and those that drain
       in the same cycle. Renamed registers leave the pool. A pending register whose four EGs are
       written is free in the next cycle.
   * - ``owner_pick``
     - ``pick_follows_pool``, ``pick_complete``, ``wide_renamed``, ``idle_pool``
     - After a cycle without a rename the preselection holds the lowest registers of that cycle's
       pool, and all of them if there are fewer than 8. An 8-register instruction is renamed when 8
       registers are preselected, the window has room and no trap is at the commit point or was in
       the cycle before. With the window empty and nothing pending, every shadow slot is free.

The bounds of progress are composed from these steps and are not proved as one property. With units
that report status within U cycles of their last EG, the response leaves the window one cycle after
the status report or after the previous response is taken (``response_ready``), which leaves the rest
of the specification's 12 cycles to the units and ``scp_issue``. An 8-register instruction that finds
every shadow slot held waits for the older entries to commit, for the pointer to pass them at one
entry per cycle, for their superseded registers to drain and for one preselection cycle. With units
that finish each entry within U cycles and a window of W entries, this is at most W(U + 1) + 3
cycles. The pool steps of this sum are proved by induction, on the condition that the core
invariants hold.

.. list-table:: Covers (``cover`` task, 10 cycles, and ``cover_deep`` task, 11 cycles from reset)
   :header-rows: 1
   :widths: 26 58 16

   * - Cover
     - Deep case
     - Reached at cycle
   * - ``wide_after_full``
     - An 8-register instruction renamed after it was offered with every shadow slot held
     - 4
   * - ``chained_kill``
     - A kill while a younger consumer of the trapping instruction's destination is dispatched
     - 5
   * - ``quiet_pass``
     - The pointer passing a quiet load that has not reported its last read
     - 5
   * - ``release_retire``
     - A release in the cycle of a retirement
     - 6
   * - ``reallocated``
     - A released register given out again
     - 7
   * - ``pointer_back``
     - A kill that moves the reads-done pointer back
     - 7
   * - ``reuse_kill``
     - A kill while a dispatched consumer reads a register of the trapping instruction that was
       released earlier, given out again to it and partly written by it (``cover_deep`` only)
     - 10

Planted faults
~~~~~~~~~~~~~~

Each group of properties was shown to catch a planted fault. The faults are deliberate test bugs, rows
of ``dv/planted.tsv`` that ``scripts/planted.sh`` applies to a copy of the tree, and are never part of
the design. A fault of the ``order`` properties was run with
``scripts/planted.sh ID -- make formal FORMAL_TASKS=order FORMAL_SIM=``, a fault of the ownership
steps with the task of the step in ``FORMAL_TASKS``, and a fault of the core invariants with
``scripts/planted.sh ID -- python3 -m pytest -q dv/formal/sim_harness.py``.

.. list-table:: Planted faults against ``make formal``
   :header-rows: 1
   :widths: 18 42 40

   * - Fault
     - Change
     - Result on the copy
   * - ``commit_early``
     - In ``rtl/scp_shadow.sv`` a trappable candidate counts as known before its status arrives
       (``|| i_cand_st_valid);`` becomes ``|| 1'b1);``)
     - ``make formal`` fails: the ``order`` induction fails on ``commit_known``. The ``order`` task run
       on the copy as a bounded search (``bmc`` mode, 8 cycles) reaches the violation at cycle 2.
   * - ``pointer_kill``
     - In ``rtl/scp_seq.sv`` the kill no longer moves the reads-done pointer back
       (``if (tag_older(cmt_tag_r + 1'b1, rd_tag_nxt))`` becomes ``if (1'b0)``)
     - ``make formal`` fails: the ``order`` induction fails on ``reads_done_inside``. The same bounded
       search reaches the violation at cycle 6.
   * - ``ready_on_alloc``
     - In ``rtl/scp_seq_board.sv`` a renamed register is marked written instead of unwritten
       (``EG_PER_REG] = '0;`` becomes ``EG_PER_REG] = '1;``)
     - The Verilator run of ``make formal`` fails on ``a_scoreboard`` of the harness for every seed,
       within the first 10 cycles. ``make formal FORMAL_TASKS=owner_free FORMAL_SIM=`` fails on the
       copy: its base case passes and the induction finds a counterexample to ``scoreboard`` in about
       80 s.
   * - ``bitmap_duplicate``
     - The duplicated bitmap bit of Deliberate test bugs
     - The Verilator run fails on ``a_owner_disjoint`` of the harness for every seed, within the first
       152 cycles.
   * - ``drain_stuck``
     - In ``rtl/scp_shadow.sv`` a pending register no longer drains into the pool
       (``(pending_r | release_mask) & i_reg_written;`` becomes ``release_mask & i_reg_written;``)
     - ``owner_pool`` passes on the copy, because the dropped register breaks ``owner_cover``, a core
       invariant that the step tasks assume, and so every run that shows the fault is excluded. The
       Verilator run fails on ``a_drain_next`` for every seed, within the first 1,510 cycles. The
       ``owner`` search was not run on the copy. ``make formal FORMAL_TASKS=owner_all FORMAL_SIM=``
       fails on the copy: the induction finds a counterexample to ``owner_cover`` in 58 s.
   * - ``release_uncommitted``
     - In ``rtl/scp_seq.sv`` the pointer releases the superseded registers of an entry that has not
       committed (``committed_r[rd_idx] &&`` is removed from ``o_release``)
     - ``owner_free`` passes on the copy, because ``release_at_pointer``, an order property that the
       step tasks assume, excludes the release. ``make formal FORMAL_TASKS=order FORMAL_SIM=`` fails on
       the copy: the induction finds a counterexample to ``release_at_pointer`` in 48 s.

``owner_core`` was checked on a copy of the tree in which ``scp_shadow`` keeps the registers it has
just allocated in the preselection set (``pick_pool_r & ~alloc_mask : pool_r;`` becomes
``pick_pool_r : pool_r;``). ``make formal FORMAL_TASKS=owner_core FORMAL_SIM=`` fails on the copy: the
base case passes and the induction finds a counterexample to ``pick_free`` in 44 s. This fault is not
a row of ``dv/planted.tsv``, and ``pick_stale``, which is, leaves ``pick_free`` intact because the
pool shrinks only at a rename. ``scripts/planted.sh pick_stale -- make formal FORMAL_TASKS=owner_rank
FORMAL_SIM=`` fails instead: the induction finds a counterexample to ``pick_ordered`` in 45 s.

``owner_known`` was checked the same way on a copy in which a kill no longer returns the registers of
the killed entries to the pool (``pool_nxt = pool_nxt | speculative_nxt;`` becomes
``pool_nxt = pool_nxt;``). ``make formal FORMAL_TASKS=owner_known FORMAL_SIM=`` fails on the copy: the
induction finds a counterexample to ``writer_known`` in 84 s. The fault also breaks
``owner_cover``, which ``owner_known`` does not assume.

A step task therefore catches only a fault that leaves the core invariants and the order properties
intact, such as ``ready_on_alloc``. A fault that breaks a core invariant other than ``pick_free``,
``pick_ordered``, ``owner_cover`` or ``writer_known`` is left to the 4-cycle ``owner`` search and the
Verilator run, and one that breaks an order property to the ``order`` task.

Simulation of the properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/sim_harness.py``, run by ``make formal`` after the proofs, builds the harness with
Verilator at the full sizes of ``rtl/scp_pkg.sv`` (16 shadow slots, a window of 16), where
``scp_formal_sim`` draws the choices at random with traps kept rare. It runs 40,000 cycles for each of
three named seeds from random initial state, and checks the concurrent copies of every property of
both tasks and the RTL's own assertion sections in every cycle. A run fails unless renames, commits,
kills, retirements, releases and pointer passes over quiet loads ahead of their ``rdone`` all occurred.

.. list-table:: Results (``make formal``)
   :header-rows: 1
   :widths: 22 30 30 18

   * - Task
     - Mode
     - Result
     - Time
   * - ``order``
     - k-induction, length 1
     - pass
     - 57 s (108 s wall)
   * - ``owner``
     - bounded search, 4 cycles
     - pass
     - 73 s (120 s wall)
   * - ``owner_core``
     - k-induction, length 1, ``pick_free`` only
     - pass
     - 34 s (53 s wall)
   * - ``owner_known``
     - k-induction, length 1, ``writer_known`` only, three core invariants assumed
     - pass
     - 140 s (189 s wall)
   * - ``owner_all``
     - k-induction, length 1, ``owner_cover`` only, four core invariants assumed
     - pass
     - 154 s (189 s wall)
   * - ``owner_rank``
     - k-induction, length 1, ``pick_ordered`` only, ``pick_free`` assumed
     - pass
     - 172 s (197 s wall)
   * - ``owner_free``
     - k-induction, length 1, core invariants assumed
     - pass
     - 139 s (151 s wall)
   * - ``owner_pool``
     - k-induction, length 1, core invariants assumed
     - pass
     - 115 s (121 s wall)
   * - ``owner_pick``
     - k-induction, length 1, core invariants assumed
     - pass
     - 75 s (79 s wall)
   * - ``cover``
     - bounded search, 10 cycles
     - pass, every cover reached
     - 87 s (90 s wall)
   * - ``cover_deep``
     - bounded search, 11 cycles, groups of one register
     - pass, every cover reached
     - 165 s (167 s wall)
   * - ``sim_harness.py``
     - 3 seeds, 40,000 cycles each, full sizes
     - pass, 3 runs
     - 314 s with the build

Times are solver process times with the wall time in brackets, from one run of ``make formal JOBS=2``
on a shared 8-core machine at a load average of about 25, where two tasks and the Verilator run go in
parallel. The whole target took 869 s. No run with ``JOBS`` at 8, as in CI, was made for this version.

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
     - 343 of 352
     - 97.4%
     - 213 of 214
     - 99.5%
   * - ``scp_issue``
     - 266 of 277
     - 96.0%
     - 131 of 134
     - 97.8%
   * - ``scp_lsu``
     - 227 of 227
     - 100.0%
     - 532 of 538
     - 98.9%
   * - ``scp_mac``
     - 142 of 142
     - 100.0%
     - 108 of 108
     - 100.0%
   * - ``scp_mask``
     - 87 of 87
     - 100.0%
     - 50 of 50
     - 100.0%
   * - ``scp_perm``
     - 166 of 184
     - 90.2%
     - 152 of 154
     - 98.7%
   * - ``scp_pkg`` functions
     - 3 of 7
     - 42.9%
     - 0 of 0
     - 100.0%
   * - ``scp_rq``
     - 48 of 48
     - 100.0%
     - 75 of 76
     - 98.7%
   * - ``scp_seq``
     - 28 of 28
     - 100.0%
     - 52 of 52
     - 100.0%
   * - ``scp_shadow``
     - 32 of 32
     - 100.0%
     - 60 of 60
     - 100.0%
   * - ``scp_unit_*`` shared modules
     - 35 of 35
     - 100.0%
     - 16 of 16
     - 100.0%
   * - ``scp_vrf``
     - 34 of 34
     - 100.0%
     - 18 of 18
     - 100.0%
   * - Whole design
     - 1,412 of 1,454
     - 97.1%
     - 1,409 of 1,422
     - 99.1%

The exclusions remove 51 line and 62 branch points. All 24 cover points are hit in the 146 top-level
cases, so ``make coverage`` passes. The table was taken with those 146 cases, before the later changes
of the RTL and the suite. In the CI run of this version, with 170 top-level cases, ``make coverage``
reported 97.3% of the line points and 99.4% of the branch points of the whole design and hit all 24
cover points. The whole-design rows include the RAM wrapper (1 line point and 2 branch points), which
has no row of its own. ``dv/coverage_known`` lists misses accepted as known issues, each with its
reason. It is empty, and a listed miss that is met again fails the report.

Known issues
------------

This is the one list of failing tests, missed targets, weaknesses found and limitations accepted.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Issue
     - Reason
   * - Chaining misses 3 cycles where three LMUL 8 groups are in flight: 6 cycles behind a load at
       the window head and 64 with an instruction between (``alu_chain_timing_three_groups``),
       6 to 67 cycles in ``chain_random``.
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
       then on, which gives 6 cycles.
   * - A load producer chains in 4 or 5 cycles in ``chain_random`` at LMUL 1 with an instruction
       between and at LMUL 2, 4 and 8 (seeds 0xc4a10001 and 0xc4a10003, pairs ``chain_9`` to
       ``chain_15``), at memory latency 0 and 40.
     - An EG written by another unit is captured into the ALU operand queue at the end of its write
       cycle and selected in the next cycle, so the consumer is written in c3 at the earliest, and in c4
       when that write loses its bank to the load's fourth EG. The load's write request leaves the
       ``scp_lsu`` write buffer one cycle after its data is known, which costs the fifth cycle in some
       pairs. Only the unit's own write request is
       selected in its write cycle, because the grant of another unit's request would put the write
       arbitration back on the path into issue select.
   * - An indexed store in an idle unit answers 20 cycles after acceptance with 4 index EGs and 32
       with 16, so ``response_bound_indexed_store_idle`` cannot show the response bound met (expected
       failure).
     - The bound counts from the store's last source read, which no probe shows and which may come as
       late as its last W beat, well after the response. Only the acceptance is known to come before
       that read, and the response is more than 12 cycles after it. A unit-stride store answers 8
       cycles after acceptance and a strided one 11, and an indexed store right behind the load of its
       indices answers 12 cycles after the last index EG is written.
   * - A burst that the memory holds back still stops the reads once the 32 reorder slots are in use.
     - The slots of loads drained ahead of the late burst are freed only when the drain order reaches
       them, so the late burst holds them as well as its own. Loads that read old destination values or
       v0 (masked, vstart above 0, cut by a trap, or with a tail under ``tu``) drain only in program order.
   * - The value of a ``scpbuserr`` or ``scpbusaddr`` access that meets an erroring beat in flight is
       not defined by the interface specification, so the tests accept either order for it.
     - The specification names neither the cycle between acceptance and response in which a CSR access
       reads the status nor the delay from an error's handshake to its capture. An error handshaken
       from 8 cycles before a status access is accepted until its response rose is therefore allowed
       on either side of the access, as described under Test plan, and a unit that captured it on the
       wrong side within that window would pass.
   * - A copy taken for the out-of-order drain of a load killed in that cycle is caught only by the
       assertion ``ahead_copy_live`` of ``scp_lsu_table``. With the kill term of the copy removed
       (``ahead_copy_kill`` in Deliberate test bugs), the ``kill_ahead_*`` tests other than
       ``kill_ahead_sweep_drain_late`` and ``kill_ahead_sweep_hold`` fail on that assertion, and all
       twelve pass when built without assertions.
     - The stale copy is used in one cycle only, the cycle after the kill cycle. The out-of-order
       sequencer does not start a drain from it in that cycle, which agrees with the drain rules of
       *Scarp-VPU microarchitecture*, section Load-store unit: the owner register gives that sequencer
       the drain stage only after a cycle in which it could advance, and in the kill cycle its copy was
       still being read. In the five programs recorded the fault changed no port and no register-file
       write, data included, and in every other run no result differed from the model (Deliberate test
       bugs), so no program result shows it. The tests' own checks give no second line of defence for
       the kill term, and the rule rests on the assertion.
   * - The out-of-order drain gives the drain stage back at each beat of its own load that has not
       arrived, so on a memory that interleaves the beats of two IDs it loses a cycle per switch.
     - One sequencer owns the stage in a cycle, and the owner is chosen a cycle ahead to keep the
       choice off the read path.
   * - The convolution loop misses 85% on a memory that reorders bursts across IDs: 82.2% with the trap
       enables clear (``conv_throughput_reordering``) and 77.3% with them set
       (``conv_throughput_traps_reordering``), both expected failures.
     - A weight load is renamed only once the dot product two places ahead has read its weights, which
       the 16 shadow slots allow, and its AR leaves about 70 cycles before its data is needed. A burst
       that the memory holds back longer stalls the MAC, and the R channel runs dry behind the stall.
       With the trap enables set, each pixel end also waits 24 to 26 cycles for the response of
       ``scp.vrq``. Meeting the target would need the weight reads to start ahead of rename, or more
       registers for the weights than the four groups the loop has. See Convolution loop cycles. The
       pixel-end wait comes from the loop's schedule. The pipelined loop, which issues each requantize
       and store inside the next pixel, reaches 92.5% with the trap enables set where no due burst
       waits more than 16 cycles (``conv_pipelined_traps_bounded``). On the unbounded reordering
       memory it reaches 85.9% with them set (``conv_pipelined_traps_reordering``) and misses with
       them clear (next issue).
   * - The pipelined convolution loop misses 85% on a memory that reorders bursts across IDs with the
       trap enables clear: 84.1% (``conv_pipelined_reordering``, expected failure).
     - The late weight bursts of the issue above stretch the dot products that wait for them. Of the
       2,434 cycles, 207 are lost inside dot products and 68 between them, 54 of those put down to the
       weights and none to the scalar core. See Convolution loop cycles.
   * - Three back-to-back strided or indexed loads of 256 elements miss one element per cycle at
       latency 0 (``lsu_element_rate``: 0.960 strided, 0.955 indexed). Each load moves one element per
       cycle, with 16 (strided) or 18 (indexed) idle cycles between loads.
     - The element engine runs one access at a time. The next one starts from the table head after
       the last EG of the one before is written and that entry has retired.
   * - A multiply-add or dot product at SEW 8 or 32 that reads three register groups for every EG
       (``vmacc.vv``, ``vnmsac.vv``, ``vmadd.vv``, ``scp.vqdot*.vv``), or a masked multiply that reads v0
       beside its sources, can lose one cycle against the stated rate. Pairs with random registers run
       outside the suite wrote 16 EGs in 17 cycles (``vnmsac.vv`` at SEW 8 and LMUL 4,
       ``scp.vqdotu.vv`` at LMUL 4, masked ``vwmacc.vv`` at SEW 8 and LMUL 2) and left a gap of 2
       cycles behind a masked ``vmadd.vv``. ``mac_rate`` holds no such pair.
     - These ports read once per EG, so a port that loses a three-way bank tie after the first EG
       stays one EG behind, and the operand queue has no spare entry when the unit starts from idle
       (*Scarp-VPU microarchitecture*, section Multiply unit). Holding the first issue from idle for
       one cycle would give the queue that entry at one cycle of latency. Keeping the v0 EG across the
       destination EGs that share it would take v0 out of the tie for masked forms.
   * - Strided and indexed loads reach 0.338 and 0.336 elements per cycle at 40-cycle latency
       (``lsu_element_rate``).
     - Each element is a single narrow transfer with its own read ID, and 16 IDs cover about 45 cycles
       of round trip, two of them in the registers of the AXI ports.
   * - The unit-stride load stream at LMUL 8 misses one beat per cycle on a memory 100 cycles away
       that reorders bursts across IDs: 0.995 (``load_stream_rate_lat100_reordering``, expected
       failure).
     - From the seventh load on, each load waits 31 to 127 cycles after its acceptance for registers.
       The 16 shadow slots hold two LMUL 8 groups, and a superseded group is released only after the
       load that writes it has drained, which the reordering delays, so the bursts of the next load
       start too late to keep the R channel busy. The 16 read IDs are not the limit. At LMUL 4, and at
       both LMUL on a memory that answers in order, the stream reaches 1.000.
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
     - A chained permutation or mask consumer of an ALU producer waits one cycle longer than an ALU
       consumer.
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
   * - The whole block meets 400 MHz before layout by 42.7 ps of setup slack at the slow corner and
       1.7 ps of hold slack (``make synth``, then ``make sta``: 1,047,559 cells), less than a fiftieth
       of the period, and that netlist predates the dispatch from the tail register in
       ``scp_lsu_table`` and the kill handling of ``scp_lsu_elem``.
     - The worst path runs inside the load-store table from its store pointer through a chain of
       buffers that drive its fan-out. ``scp_lsu_table`` alone meets the clock by 193.5 ps with the
       newer dispatch, but the block has not been synthesized again with both changes. This was the
       fifth whole-block run (-716.9 ps, -507.0 ps, -82.0 ps, -1.6 ps, then +42.7 ps), and each takes
       two and a half to three and a half hours.
   * - ``scp_shadow`` alone meets the clock by 127.4 ps (``make synth UNIT=scp_shadow``, then
       ``make sta UNIT=scp_shadow``), less than a tenth of the period.
     - The rename decision reads only the registered bound flags, but the decoded vd drives the
       lookup of the superseded registers as well, and before placement its load is buffered as a
       chain of ten buffers on the way to the ``trappable`` bit of the renamed instruction.
   * - ``scp_lsu`` (234,433 cells), ``scp_alu`` (187,211), ``scp_mac`` (117,213), ``scp_rq``
       (114,541), ``scp_perm`` (113,925), ``scp_vrf`` (112,943), ``scp_seq`` (111,914) and ``scp_mask``
       (46,793) are each above 40,000 cells and have no layout of the whole unit, so ``make pnr``
       fails. Of their sub-modules, ``scp_rq_store``, ``scp_rq_mul``, ``scp_rq_sum``, ``scp_rq_clip``,
       ``scp_mac_sum`` and ``scp_vrf_return`` pass layout alone with the port delays counted from the
       ideal clock edge (``make pnr-run``), and so does ``scp_shadow``. ``scp_perm_plan`` and
       ``scp_perm_wbuf`` passed before the M6 limit of macro runs, and ``scp_vrf_bank`` failed hold at the fast corner by 0.3 ps there and by 0.5 ps at M6 with a hold
       margin of 5 ps. ``scp_rq_queue``, the first run that takes macros, has no routed layout. With
       its stores in one row it stopped in the hold repair after clock-tree synthesis at the buffer
       limit, and so did ``scp_mask_fetch``. Both runs counted their port delays from the ideal edge,
       which ``syn/constraint.sdc`` no longer does (Layout), and none of these runs has been laid out
       with the new reference.
     - They must be laid out by sub-module, since no unit has a size parameter at its top. Each ALU
       slot still holds two entries of three 256-bit operands, about 26,000 cells per slot.
       ``scp_mask_elem`` works out classes for 256 elements where ``scp_rq`` needs 32. Every piece of
       ``scp_seq``, ``scp_vrf``, the split operand queues and the split crossbar is under 30,000 cells,
       but most have not been laid out. ``scp_lsu_table`` is split into four banks of four entries
       (``scp_lsu_table_bank``, 20,081 cells alone) and 18,601 cells of its own, and meets the
       clock whole by 193.5 ps (``make synth UNIT=scp_lsu_table FLOW_VARIANT=whole``, then
       ``make sta``), but neither has been laid out. A unit top needs the results of its sub-module
       runs in the same build folder, and a run of 5,000 to 12,000 cells took about an hour on this
       machine beside the other work.

       No wire of ``scp_rq_queue`` can cross a store, because the store blocks M1 to M6 and the queue
       stops at M6, so the stores are tall, with pins on two facing edges, and stand in one row with
       channels between them. With the port delays counted from the ideal edge, an input that drives
       flops or macro data pins with no logic between needed hold buffers of about the clock latency
       of the run. Counting them from the clock at a flop of the run removed that need on the placed
       ``scp_mask_fetch``, but no run has been laid out that way yet. The detailed route of
       ``scp_shadow`` needs 13 GB and one and a half hours.
   * - Of the core ownership invariants of ``scp_shadow`` with ``scp_seq``, only ``pick_free`` is
       proved by induction from reset (``owner_core``), and ``writer_known``, ``owner_cover`` and
       ``pick_ordered`` by induction on the condition that some of the others hold (``owner_known``,
       ``owner_all``, ``owner_rank``). The others (``arch_distinct``, ``owner_disjoint``,
       ``speculative_exact``, ``group_distinct``, ``maps``, ``unfinished_kept`` and ``read_kept``) are
       proved only 4 cycles deep from reset (``owner``), which reaches no release, reallocation or
       kill. The ownership steps (scoreboard, release once, allocation, rollback and the pool progress
       steps) are proved by induction only on the condition that the core invariants hold. Every proof
       runs at reduced sizes (8 shadow slots, a window of 4 entries), and the progress bounds are
       composed from one-cycle steps rather than proved as one property.
     - The induction of ``arch_distinct``, ``owner_disjoint``, ``maps`` and ``unfinished_kept``, with
       the invariants each needs assumed, gave no result in 400 to 600 s with Bitwuzla or Yices, and
       ABC's ``pdr`` decided none of the core invariants in 5 minutes (Formal proofs).
       ``speculative_exact``, ``group_distinct`` and ``read_kept`` were not run alone. The runs with
       fewer invariants assumed found no missing relation. A bounded search stalls at cycle 5. The
       core invariants are checked by the Verilator run of ``make formal`` at full size and by the
       assertions of the RTL in every test, and ``reuse_kill`` shows the deep case reachable at 10
       cycles.
   * - Without assertions, ``reset_release_pending`` passes with a reset that leaves the reads-done
       pointer set and with a bitmap that drops a waiting register (``reset_pointer`` and
       ``bitmap_drop`` in Deliberate test bugs).
     - The test compares results and the registers given out after the reset, and both faults show
       only later, as a hang or a lost register. With assertions, as in ``make test``, it fails on
       ``a_rd_inside`` and ``a_owner_cover``, and ``release_bus_error_pending`` catches both without
       them.
   * - A planted off-by-one in the model's ``vslidedown`` was caught by ``perm_cover_e16`` but not by
       ``perm_cover_e8`` or ``random_stream_perm``.
     - The slide amounts of those streams do not reach the faulty case at every SEW.
   * - The pipeline model ``scp_commit_pipe`` of ``make model`` has no stores, so it never holds a
       window entry without a register.
     - With stores it has 2.6 million states and runs past the five-minute limit on a loaded machine.
       The store reads it leaves out are covered by ``release_store_backpressure``.
   * - ``make netlist-test`` and ``make netlist-reset`` pass on the whole-block netlist of this
       version's tree before the dispatch change of ``scp_lsu_table`` and the kill handling of
       ``scp_lsu_elem``, and have not been run with those two changes. On the netlist of an older
       version (1,052,105 cells) ``netlist_smoke`` stopped at 280 ns because the write-bus probe
       ``u_vrf.o_wbus`` carried X in its valid bits, and the source of that X was never found.
     - That netlist was not kept and could not be traced. Idle write and read requests carry X in their
       register number, EG and tag in several units, which the valid-qualified bank decode of
       ``scp_vrf`` covers. Both targets pass on the netlists of the three versions since, so no X
       reaches the checked outputs there. It is not shown that the decode would have cured the older
       netlist.
   * - QEMU stands in for Spike and departs from the specification in four places.
     - Masked instructions that also read v0 as data are legal in RVV 1.0 but rejected by QEMU,
       ``vmv.s.x`` with 0 < vstart < vl writes element 0 in QEMU, ``vmv.s.x`` under ta does not write
       the tail as ones in QEMU 10, and a source register used at two element widths is rejected by
       QEMU. The programs compared with QEMU avoid these cases.
   * - ``.ci/run`` and ``make mutants`` have not been timed on a 2-core machine. From the CPU times
       of the rows in Mutants, and the earlier times of the proofs of m017 and m020 taken as two busy
       jobs each, ``make mutants`` needs about 6,500 CPU seconds, close to an hour on 2 cores, which
       may leave too little of the 120-minute CI limit for ``make test``.
     - Each of the four rows that change the root class header of the model (m010, m014, m023 and
       m024) compiles the whole simulator, 370 to 450 CPU seconds, and the proof of m031 takes about
       1,500 CPU seconds for its 8,501 partitions. Another top-level row or a unit testbench row takes
       about 80 CPU seconds (m011, m025). See Mutants.
