# Scarp-VPU

Scarp-VPU is a RISC-V vector coprocessor for an edge inference SoC, written in SystemVerilog. It executes
the integer instructions of RVV 1.0 at SEW 8, 16 and 32 on 32 registers of 1,024 bits and a 256-bit
datapath, with precise traps through 16 shadow registers, a four-way int8 dot product (`scp.vqdot`,
`scp.vqdotus`, `scp.vqdotu`) and a fused requantize (`scp.vrq`) in the custom-2 opcode space. A scalar
core sends committed instructions over an issue port and gets one response per instruction, in program
order. Memory is reached through one 256-bit AXI4 master.

This is version 0.9. Release 1.0 needs a passing layout of every unit top with the unit budgets (see
Layout below).

## Block diagram

```
   issue port                         response port
   (insn, opa, opb)                   (trap, cause, data)
       |                                  ^
       v                                  |
 +-----------------------------------------------------+
 | scp_issue                                           |------> o_irq_buserr
 | issue queue, decode, legality checks, vtype, vl,    |
 | vstart, CSRs, local and response queues             |<-----------+
 +-----------------------------------------------------+            |
       | uop                              ^ response,               | regions (down),
       v                                  | rollback                | bus errors (up)
 +-----------------------------------------------------+            |
 | scp_shadow                                          |            |
 | maps, 16 shadow slots, free pool, commit, rollback  |            |
 +-----------------------------------------------------+            |
       | renamed uop                      ^ commit candidate,       |
       v                                  | release                 |
 +-----------------------------------------------------+            |
 | scp_seq                                             |            |
 | 16-entry window, EG scoreboard, dispatch, kill      |            |
 +-----------------------------------------------------+            |
       | dispatch, kill                   ^ reports                 |
       v                                  |                         v
 +---------+ +---------+ +---------+ +---------+ +---------+ +---------+
 | scp_alu | | scp_mac | | scp_rq  | |scp_perm | |scp_mask | | scp_lsu |<===> AXI4 master
 +---------+ +---------+ +---------+ +---------+ +---------+ +---------+      AR, R, AW, W, B
       | read requests (4 per unit),      ^ read data (4 per unit),
       v write request (1 per unit)       | write bus (1 per bank)
 +---------------------------------------------------------------------+
 | scp_vrf                                                             |
 | 48 x 1,024-bit registers, 4 banks of 2 read and 1 write ports,      |
 | oldest tag first                                                    |
 +---------------------------------------------------------------------+
```

## Features

| unit | contents |
|---|---|
| whole block | RVV 1.0 integer instructions at SEW 8, 16 and 32, LMUL 1/4 to 8 where SEW <= LMUL x 32, SEW, LMUL, vl, mask and tail policies, vxrm and both trap enables set at run time, chaining by element group, precise traps with rollback through the rename map, one clock, one synchronous active-low reset |
| scp_issue | four-entry issue queue, decode and legality checks, vtype, vl and vstart, the CSRs with the trap enables of `scptrap`, eight regions, bus-error status, in-order responses with the scalar results |
| scp_shadow, scp_seq | 16 shadow slots, 16-entry window, element-group scoreboard, dispatch, in-order commit, release at the reads-done pointer, single-cycle rollback, an 8-register destination that always proceeds when every slot is held |
| scp_vrf | 48 physical registers in four banks of fakeregfile_64x64 macros (two read ports, one write port per bank), oldest-first arbitration, a write bus per bank for operand capture |
| scp_alu | integer ALU instructions on SIMD-split 64-bit adders, fixed point with every vxrm mode, widening and narrowing, four instruction slots, iterative divider |
| scp_mac | 32 int8 multiply-accumulates per cycle on 9x9 signed multipliers with a carry-save tree, multiply-high, multiply-add and widening forms, vsmul, the three dot products with the overflow trap (cause 25) |
| scp_rq | `scp.vrq` in three stages from 17x17 partial products, vxsat or a trap at the first saturating element (cause 24) |
| scp_perm | reductions, slides, vrgather, vrgatherei16, vcompress, vmv.s.x |
| scp_mask | mask logic, vcpop, vfirst, vmsbf, vmsif, vmsof, viota, vid, the element policy shared by every unit |
| scp_lsu | unit-stride, mask, whole-register, fault-only-first, strided, indexed and segment accesses, eight region checks with precise faults, 16 reads of 8 beats and 8 writes outstanding, reorder buffer, imprecise bus-error interrupt |

## Documents

| document | contents |
|---|---|
| doc/interface.rst | the specification: ports, protocol, instruction set, CSRs, traps, ordering rules and rates |
| doc/microarchitecture.rst | units and the interfaces between them |
| doc/verification.rst | test plan, measured targets, coverage, mutants, proofs, synthesis, layout runs, known issues |
| doc/design_review.rst | faults found in the plan, their fixes and covering tests |
| sw/include/scp_vpu.h | CSR numbers and fields, cause codes, macros for the custom instructions |

## Running

The checks need Verilator 5, slang, Yosys, SymbiYosys with Yices and Bitwuzla, eqy, Verible, cocotb 2.1,
cocotbext-axi, NumPy, onnx, onnxruntime, pytest with pytest-xdist, `gcc-riscv64-unknown-elf` and
`qemu-user`. `make model` also needs rumur, and the gate-level and layout targets Icarus Verilog and
the OpenROAD flow (`FLOW_HOME`), which takes jemalloc (Debian `libjemalloc2`) where it is installed. `.ci/run` installs the Python and Debian packages, checks the other tools and runs the CI
targets.

```
make lint            # Verilator -Wall, slang, Verible
make test            # python3 -m pytest -n JOBS dv, then the cover points of the top-level tests
make coverage        # line, branch and cover-point coverage from the data of make test
make elab            # Yosys: no latch, loop, undriven or multiply driven net
make formal          # SymbiYosys proofs of scp_shadow with scp_seq, and a simulation of their properties
make mutants         # the deliberate test bugs of dv/mutants.tsv, each in a copy of the RTL
make model           # Murphi models of issue, decode answers, commit and load-store order (outside CI)
make synth           # OpenROAD flow synthesis, whole block or one run UNIT=<run> (outside CI)
make sta             # setup and hold at both corners of the synthesized netlist (outside CI)
make sta-block       # the block top over the unit layouts in LAYOUT_WORK (outside CI)
make netlist-test    # the synthesized netlist on one top-level case in Icarus (outside CI)
make netlist-reset   # the same netlist from X: control outputs known after reset (outside CI)
make pnr             # layout of every run in PNR_RUNS and the report of their figures (outside CI)
make pnr-run UNIT=<run>  # one layout run and its abstract (outside CI)
```

Spike, which the verification plan names, is not served by the package registries available to this
project, so the standard instructions are checked against QEMU (`qemu-riscv32` with `v=true,vlen=1024`
and agnostic elements written as ones), the nearest served implementation of RVV 1.0.

## Measured results

The targets are the customer's. The figures come from `make test`, each from the test named in
brackets, and misses are in the known-issues list of doc/verification.rst.

| target | required | measured |
|---|---|---|
| dependent ALU instruction, first EG after the producer's | 3 cycles | 2 (`alu_chain_timing`), 3 behind the other units (`alu_chain_timing_units`); missed with three LMUL 8 groups in flight, 6 to 67 (`alu_chain_timing_three_groups`, `chain_random`); 3 with a `vmv.x.s` issuable in the cycle of the consumer's first step (`alu_chain_timing_move`) |
| `scp.vrq`, first EG after the dot product's | 9 cycles | 8 (`rq_chain_timing`), 7 behind a dot product of four EGs (`rq_chain_after_short_dot`) |
| MAC use, 1x1 convolution, 64 channels, LMUL 4, 40-cycle memory | 85% | 89.6% in order (`conv_throughput`), 85.5% with the trap enables set (`conv_throughput_traps`); pipelined loop 94.0% and 93.8% (`conv_pipelined`, `conv_pipelined_traps`), 91.1% and 92.5% on a bounded reordering memory (`conv_pipelined_bounded`, `conv_pipelined_traps_bounded`); on an unbounded reordering memory missed with 84.6% and 77.3% (`conv_throughput_reordering`, `conv_throughput_traps_reordering`) and 84.1% (`conv_pipelined_reordering`), and met with 85.9% (`conv_pipelined_traps_reordering`) |
| clear-or-trap response after the reference event | 12 cycles | checked in every top-level test (Response bound check in doc/verification.rst) and met except in the cases of `BOUND_MISSES`: faulting masked strided stores checked element by element (16, `region_sweep_lat40`, and 42, `soak_dense_late_masked_store`) and masked strided, segment and indexed stores with no active element (40, `soak_mixed_late_clear_store`, `store_inactive_outside`); an illegal instruction behind a full window answers in 1 (`window_full_illegal`) |
| first handler instruction after a trap response | 8 cycles | 2 (every trap test) |
| `scp.vrq` within one LSB of onnxruntime's QLinearMatMul | 99.9% | 100% of 1,024 outputs, 1,023 exact (`rq_accuracy_onnx`) |
| unit-stride load stream, 40-cycle memory | 1 beat per cycle | 1.000 at LMUL 4 and 8 on the bounded reordering memory (`load_stream_rate_bounded_m4`, `load_stream_rate_bounded_m8`); 1.000 on the unbounded one for the tests' own streams on their seed only (`load_stream_rate_target`, `load_stream_rate`), see below |
| unit-stride load stream, 100-cycle memory | 1 beat per cycle | 1.000 in order (`load_stream_rate_lat100`); on the unbounded reordering memory, for the test's own stream on its seed, 1.000 at LMUL 4 and missed at LMUL 8 with 0.995 (`load_stream_rate_lat100_reordering`), see below |

The in-order memory answers each read burst a fixed latency after its AR, in AR order. The reordering
memories keep the fixed latency and serve the due bursts of different IDs in random order, the bursts of
one ID in order and the beats of each burst back to back. The bounded one first serves a burst that has
been due for 16 cycles, the oldest first. The unbounded one sets no limit on how long a due burst
waits. Its load-stream figures are those of the named tests' own short streams on their seed. Longer
streams fall below one beat per cycle on it, and three of the four convolution cases miss, so none of
these figures holds on a memory that can leave a burst waiting without bound.

`make synth` and `make sta` on the final RTL give 1,062,176 cells, meeting the 2,500 ps clock with
207.1 ps of setup slack at the slow corner and 1.7 ps of hold slack at the fast corner, and 754.2 ps and
47.6 ps on the reset paths. The figures are before placement, with the port constraints of the layout
runs (Synthesis and timing in doc/verification.rst). `make netlist-test` and `make netlist-reset`
pass on this netlist in Icarus. `make synth UNIT=scp_alu FLOW_VARIANT=whole` and
`make sta UNIT=scp_alu FLOW_VARIANT=whole` meet the port budgets of `scp_alu` with 172.1 ps of setup
slack.

## Layout

`make pnr` lays out each unit with the stock OpenROAD flow for ASAP7 from one `syn/config.mk` and
`syn/constraint.sdc` at 2,500 ps, with minimum and maximum delays on every port. A unit past about 35,000
cells is laid out by sub-module, and its top takes the pieces as macros. A run passes with every net
routed, no DRC violation and no negative slack at the slow and fast corners (doc/verification.rst,
Layout runs). The ports of each unit top have budgets that add up to one clock along every path between
units, and `make sta-block` times the block top over the unit layouts. The wires of the block top are
not timed.

| unit | pieces laid out | top |
|---|---|---|
| scp_issue | whole | passes with the unit budgets (WC setup 161.3 ps, BC hold 32.9 ps) |
| scp_shadow | whole, passed with the earlier port delays (750 ps on every port) | to be laid out again with the unit budgets |
| scp_vrf | `scp_vrf_bank` and `scp_vrf_return` pass | missed after two attempts, neither routed: global placement stayed congested, because every read return takes all 2,048 read-data bits on pins spread over its four edges |
| scp_mask | `scp_mask_fetch` passes at 40% utilization | passes with the unit budgets (WC setup 14.8 ps, BC hold 16.1 ps) |
| scp_rq | `scp_rq_mul`, `scp_rq_sum`, `scp_rq_clip` and `scp_rq_queue` (flat, with its stores, at 40% utilization) pass | missed after two attempts: the power grid left a 2 um channel between macros, and with a 5 um halo clock-tree synthesis left setup paths at -275.9 ps and hold paths at -108.6 ps |
| scp_mac | `scp_mac_sum` passes, the other pieces not laid out | not laid out |
| scp_perm | `scp_perm_plan`, `scp_perm_wbuf` and `scp_perm_fetch` pass, the other pieces not laid out | not laid out |
| scp_alu | `scp_alu_div` passes, `scp_alu_slot` passed global routing but is not routed, `scp_alu_exec` and `scp_alu_pipe` not laid out | not laid out |
| scp_seq | `scp_seq_board` passes at 12% utilization, `scp_seq_entry` (20% utilization for its 4,182 ports) not yet routed, the dispatch pieces and `scp_seq_window` not laid out | not laid out |
| scp_lsu | not laid out | not laid out |

## Checks run for this version

`.ci/run` ran on a clean clone of this version's RTL and tests (only documents changed after it), on
this machine with eight jobs, and passed in 24 minutes 24 seconds: `make lint`, `make elab` and
`make formal` (eleven proof tasks and the simulation of their properties) passed, `make test` gave 635
passed and 11 expected failures, each in the known-issues list of doc/verification.rst, `make coverage`
gave 97.4% of lines (1,454 of 1,493), 99.3% of branches (1,466 of 1,476) and 26 of 26 cover points,
and `make mutants` killed 26 of its 31 rows and proved 3 equivalent with eqy; the two waived rows are
not run, and none survived. `make model JOBS=2` passed on the RTL before the `vmv.x.s` result left the ALU from its slot,
each of its four Murphi models reporting no error, and was not run again, since none of them models the
ALU select or the `vxsat` wait. The fifth soak of doc/verification.rst
ran 390 fresh programs on the RTL before the fixes of design review findings 37 and 38, and saw no data
or assertion failure. Its late scalar results and `vxsat` and `vcsr` accesses are mended, and
`soak_bound_waits` runs eight of its seeds in `make test`. The sixth soak ran 960 programs of scalar
results behind chained work and busy write banks on the final RTL with no failure, and
`soak_scalar_write_banks` runs eight of its seeds. `make pnr` fails, because only the `scp_issue` and `scp_mask` tops have been laid out with the unit budgets
(Layout).

