# Scarp-VPU

Scarp-VPU is a RISC-V vector coprocessor for an edge inference SoC, written in SystemVerilog. It has 32
vector registers of 1,024 bits and a 256-bit datapath in four 64-bit lanes, executes the integer
instructions of the RISC-V "V" extension 1.0 at element widths 8, 16 and 32, and keeps traps precise
by renaming every destination into one of 16 shadow registers that become architectural only when every
older instruction is clear. Two custom instructions sit in the custom-2 opcode space: a four-way int8
dot product accumulating into int32 (`scp.vqdot`, `scp.vqdotus`, `scp.vqdotu`) and a fused requantize
(`scp.vrq`). A scalar core sends committed instructions over an issue port and gets one response per
instruction, in program order. Memory is reached through one 256-bit AXI4 master.

This is version 0.9 of the block. Release 1.0 waits for a layout of every unit, listed in the known
issues of doc/verification.rst, and for a whole-block synthesis of the final tree.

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
| whole block | 32 vector registers of 1,024 bits, a 256-bit datapath in four 64-bit lanes, the integer instructions of RVV 1.0 at SEW 8, 16 and 32 with LMUL 1/4 to 8 where SEW <= LMUL x 32 (no 64-bit elements, no floating point), SEW, LMUL, vl, mask and tail policies, vxrm and both trap enables set at run time, chaining by element group, precise traps that undo every younger instruction through the rename map without copying data back, one clear-or-trap response per instruction in program order, one clock and one synchronous active-low reset |
| scp_issue | four-entry issue queue, decode and legality checks of the whole integer subset and both custom instructions, vtype, vl and vstart, vset{i}vl{i}, the CSRs with the trap enables of `scptrap`, the eight regions and the bus-error status, in-order responses that carry the scalar results (new vl, CSR reads, vmv.x.s, vcpop.m, vfirst.m), with vset{i}vl{i}, CSR accesses and instructions that update no element answered from decode |
| scp_shadow, scp_seq | rename into 16 shadow slots, 16-entry window, element-group scoreboard, per-unit dispatch, in-order commit, release of superseded registers at the reads-done pointer through a 48-bit pending bitmap, an 8-register destination (a widening instruction at LMUL 4, or any destination at LMUL 8) that always proceeds when every slot is held, single-cycle rollback with a registered kill, accumulator bounds that answer a dot product at commit when it cannot overflow |
| scp_vrf | 48 physical registers in four banks, each two fakeregfile_64x64 macros per 64-bit lane (two read ports, one write port), oldest-first arbitration of bank conflicts, a write bus per bank that operand queues capture from |
| scp_alu | every integer ALU instruction at SEW 8, 16 and 32 on one SIMD-split datapath per lane, fixed point with all vxrm modes, widening and narrowing, four instruction slots with write-bus capture, iterative divider |
| scp_mac | 32 int8 multiply-accumulates per cycle on 32 signed 9x9 multipliers with a carry-save tree: multiplies, multiply-high, multiply-adds, widening forms, vsmul, the three dot products with the accumulator overflow trap at the first offending element (cause 25) |
| scp_rq | scp.vrq in three stages (four 17x17 partial products, compound rounding add, shift, zero point, saturation and narrowing), vxsat on saturation or, with its trap enabled, a trap at the first saturating element (cause 24) |
| scp_perm | reductions, slides, vrgather, vrgatherei16, vcompress, vmv.s.x |
| scp_mask | mask logic, vcpop, vfirst, vmsbf, vmsif, vmsof, viota, vid, and the element policy shared by every unit |
| scp_lsu | unit-stride, mask, whole-register, fault-only-first, strided, ordered and unordered indexed and segment loads and stores at 32-bit physical addresses, eight region checks with precise access and misalignment faults that set vstart, 16 read bursts of up to 8 beats outstanding into a 256-beat reorder buffer, plain loads drained ahead of an older load that waits for a burst, 8 writes outstanding, imprecise bus-error interrupt |

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, protocol, instruction set, CSRs, traps, ordering rules and rates: the specification |
| doc/microarchitecture.rst | units and the interfaces between them |
| doc/verification.rst | test plan, measured targets, mutants, proofs, coverage and the known-issues list |
| doc/design_review.rst | faults found in the plan, their fixes and the tests that cover them |
| sw/include/scp_vpu.h | CSR numbers and fields, cause codes, macros for the custom instructions |

## Running

The checks need Verilator 5, slang, Yosys, SymbiYosys with Yices and Bitwuzla, eqy, Verible, cocotb 2.1,
cocotbext-axi, NumPy, onnx, onnxruntime, pytest with pytest-xdist, `gcc-riscv64-unknown-elf` and
`qemu-user`. The gate-level checks also need Icarus Verilog and the OpenROAD flow (`FLOW_HOME`).
`.ci/run` installs the Python and Debian packages, checks that the other tools are on PATH, and runs
the CI targets.

```
make lint           # Verilator -Wall, slang, Verible
make test           # python3 -m pytest -n JOBS dv, then the cover points of the top-level tests
make coverage       # line, branch and cover-point coverage from the data make test leaves
make elab           # Yosys: no latch, loop, undriven or multiply driven net
make formal         # SymbiYosys induction proof of scp_shadow with scp_seq, and a simulation of its properties
make mutants        # the deliberate test bugs of dv/mutants.tsv, each in a copy of the RTL against its test or eqy
make model          # Murphi models of commit, release and rollback, and of load-store ordering (outside CI)
make synth          # OpenROAD flow synthesis for ASAP7, whole block or one layout run UNIT=<run> (outside CI)
make sta            # slow-corner timing of the synthesized netlist (outside CI)
make netlist-test   # the synth netlist on one top-level case, Icarus with ASAP7 cell models (outside CI)
make netlist-reset  # the same netlist from X: control outputs known in and after reset (outside CI)
make pnr            # layout of every run in PNR_RUNS, then the report of their figures (outside CI)
make pnr-run UNIT=<run>  # the layout of one run and its abstract, without the report (outside CI)
```

The standard instructions are checked against QEMU (`qemu-riscv32` with `v=true,vlen=1024` and
agnostic elements written as ones) as the independent implementation. Spike, which the verification
plan names, is not served by the package registries available to this project, and QEMU is the nearest
served implementation of RVV 1.0.

## Measured results

The figures below come from `make test` (the cocotb test named in brackets) on the RTL of this commit.
The targets are the customer's; misses are in the known-issues list of doc/verification.rst.

| target | required | measured |
|---|---|---|
| dependent ALU instruction writes its first EG after the producer's first EG | 3 cycles | 2 cycles for ALU producers at LMUL 1 to 8 with and without an instruction between and behind a 40-cycle load at the window head up to LMUL 4, 3 for a narrowing consumer and for a load producer (`alu_chain_timing`); missed with three LMUL 8 groups in flight, which need 24 registers against 16 shadow slots: 6 cycles behind a head load and 64 with an instruction between (`alu_chain_timing_three_groups`), 6 to 67 in `chain_random`; load producers take 3 to 5 cycles in `chain_random`; 3 cycles behind producers on the multiply, requantize, permutation and mask units (`alu_chain_timing_units`) |
| fused requantize writes its first EG after the dot product's first EG | 9 cycles | 8 cycles (`rq_chain_timing`) |
| MAC use in the 1x1 convolution loop, 64 channels, LMUL 4, 40-cycle memory latency | 85% | memory answering in order: 89.9% with both trap enables clear (`conv_throughput`), 85.6% with them set (`conv_throughput_traps`); memory reordering bursts across IDs: missed, 82.2% with them clear (`conv_throughput_reordering`), 77.3% with them set (`conv_throughput_traps_reordering`); loop with each pixel's requantize and store issued inside the next pixel, in order: 94.0% with them clear (`conv_pipelined`), 93.8% with them set (`conv_pipelined_traps`); the same loop on a reordering memory that takes a burst due for 16 cycles first: 91.1% with them clear (`conv_pipelined_bounded`), 92.5% with them set (`conv_pipelined_traps_bounded`); the same loop on the reordering memory without that bound: missed, 84.1% with them clear (`conv_pipelined_reordering`), 85.9% with them set (`conv_pipelined_traps_reordering`) |
| clear-or-trap response after the instruction's last EG | 12 cycles | at most 4 cycles in every top-level test |
| first handler instruction accepted after a trap response | 8 cycles | 2 cycles (every trap test) |
| fused requantize within one LSB of onnxruntime's QLinearMatMul | 99.9% of outputs | 100% of 1,024 outputs, 1,023 exact (`rq_accuracy_onnx`) |
| unit-stride load stream at 40-cycle memory latency | 1 beat per cycle | 1.000 beats per cycle at LMUL 4 and at LMUL 8 on a memory that reorders bursts across IDs, with the memory seeds of `load_stream_rate_target` and `load_stream_rate`, and on a reordering memory that takes a burst due for 16 cycles first (`load_stream_rate_bounded_m4`, `load_stream_rate_bounded_m8`) |
| unit-stride load stream at 100-cycle memory latency, 16 reads of 8 beats outstanding | 1 beat per cycle | 1.000 beats per cycle at LMUL 4 and at LMUL 8 on a memory that answers in order (`load_stream_rate_lat100`); on a memory that reorders bursts across IDs 1.000 at LMUL 4 and missed at LMUL 8, 0.995 (`load_stream_rate_lat100_reordering`) |

Strided and indexed loads move 1.0 element per cycle within one access at memory latency 0, and 0.960
(strided) and 0.955 (indexed) over three back-to-back loads; at 40-cycle latency the 16 read IDs limit
them to 0.338 and 0.336 (`lsu_element_rate`).

The whole block was synthesized with `make synth` on this version's tree before the two last RTL
changes, the dispatch from the tail register in `scp_lsu_table` and the kill handling of
`scp_lsu_elem` (1,047,559 cells, each unit mapped on its own, 3 hours 25 minutes on a shared 8-core
machine), and timed with `make sta`. It meets the 2,500 ps clock with 42.7 ps of setup slack at the
slow corner and 1.7 ps of hold slack, and has no failing endpoint. The worst path runs inside the
load-store table from its store pointer `st_r` through its own increment, and the next unit pairs have
132.2 ps (`scp_mask` to the ALU read requests), 205.3 ps (`scp_mac` to the ALU read requests) and
211.1 ps (inside `scp_mac`). The `scp_issue` path that missed by 1.6 ps in the synthesis of the
previous version is no longer among the worst. `make netlist-test` (`netlist_smoke`, 457 s in Icarus)
and `make netlist-reset` pass on this netlist.

Each unit was synthesized alone with `make synth UNIT=scp_<unit>` and timed with
`make sta UNIT=scp_<unit>`, with 750 ps of external delay on its ports. The figures of `scp_rq` and
`scp_perm` were taken after the split of their queues and crossbar but before the stage registers moved
into the datapath modules and `scp_perm` and `scp_mask` shared their report logic. Those of `scp_lsu`
and `scp_alu` come from the trees with the new read-port select and read requests, before the
load-store table was split and before the ALU execute register moved into `scp_alu_exec`, and that of
`scp_mac` from the tree with the running total in the multiply stage, before the multiplicand reuse of
the widening forms. `scp_issue` and `scp_shadow` were synthesized on this tree, `scp_shadow` without
`AO221` cells as its layout run needs, and `scp_mask`, `scp_vrf` and `scp_seq` on earlier trees.

| unit | cells | worst setup slack alone |
|---|---|---|
| scp_alu | 187,211 | +360.4 ps |
| scp_mac | 107,085 | +89.5 ps |
| scp_rq | 114,541 | +426.1 ps |
| scp_vrf | 112,943 | +161.6 ps |
| scp_perm | 113,925 | +583.7 ps |
| scp_seq | 111,914 | +1,015.5 ps |
| scp_mask | 46,793 | +430.7 ps |
| scp_lsu | 234,433 | +295.7 ps |
| scp_shadow | 33,365 | +127.4 ps |
| scp_issue | 11,091 | +1,131.1 ps |

## Layout

`make pnr` lays out each run in `PNR_RUNS` with the stock OpenROAD flow for ASAP7 (`FLOW_HOME` must
point to the flow), one after another and each in its own folder under `build/syn`, then prints every
run's figures with `scripts/pnr_report.py`. Every run takes `syn/config.mk` and `syn/constraint.sdc`.
A run may have a floorplan of its own in `syn/config.mk` (utilization, aspect ratio, placement
density, macro halo or a fixed macro arrangement, pin sides and top routing layer), but no constraint
of its own.
A run passes when every signal net is routed, the detailed router leaves no DRC violation, and the worst
setup and hold slack are not negative at the slow (WC) and the fast (BC) corner. The report fails on a
missing report or section, and `make pnr` fails while the top of a unit has not passed layout
(`PNR_PENDING`). `make pnr PNR_RUNS=scp_issue PNR_PENDING=` lays out one run alone, and so does
`make pnr-run UNIT=scp_issue` without the report. `make synth UNIT=<run>` synthesizes a run as its
layout does, and `make sta UNIT=<run>` times that netlist with the timing models of the run's macros.
A unit synthesized whole, as in the unit table above, is `make synth UNIT=scp_<unit> FLOW_VARIANT=whole`.
The constraints and the figures of each run are in doc/verification.rst.

The flow's memory and run time grow with the cell count, so a unit above 40,000 cells is laid out in
parts. No unit has a size parameter at its top, because lanes, slots and queue depths are constants of
the packages, which the flow cannot override. Such a unit is therefore laid out by sub-module. Each
large sub-module is a run of its own with the parameters of its instance, a sub-module instantiated
several times with the same parameters is laid out once, and the unit's own top is laid out last with
those runs as macros. `PNR_RUNS` lists every macro's run before the run that takes it, and the unit
tops last.

A macro is a Liberty cell named after its module, so a unit top must never take one module with two
parameter sets. Where a unit needs several, each set has a thin module of its own that only sets the
parameters. `scp_seq_disp_alu` to `scp_seq_disp_lsu` set `UNIT` of `scp_seq_disp` for each functional
unit. `scp_lsu_fetch_entry` sets `MARK_W` of `scp_lsu_fetch` for the four operand fetches of
`scp_lsu`, and `scp_lsu_fetch_elem` sets it for the three of the element engine.

| unit | cells, synthesized | method | layout |
|---|---|---|---|
| scp_issue | 11,091 | whole | passes |
| scp_shadow | 33,365 | whole | passes |
| scp_mask | 46,793 | `scp_mask_fetch` (`scp_perm_fetch` with `INFO_W` 49, 23,196 cells) alone, then `scp_mask` (23,636 cells of its own) | `scp_mask_fetch` stopped in the hold repair after clock-tree synthesis with the port delays counted from the ideal edge |
| scp_perm | about 112,900 | `scp_perm_plan` (1,487 cells), `scp_perm_fetch` (25,792), `scp_perm_reduce` (25,486), `scp_perm_gather` (27,263) and `scp_perm_wbuf` (2,156) alone, `scp_perm_exec` (16,282 cells of its own) with the gather, then `scp_perm` | `scp_perm_plan` and `scp_perm_wbuf` pass |
| scp_rq | 129,784 | one of the four `scp_rq_store` (`scp_unit_store` with `DEPTH` 3, 5,720 cells) and one each of the eight `scp_rq_mul` (6,840), `scp_rq_sum` (1,130) and `scp_rq_clip` (989) alone, `scp_rq_queue` (9,670 cells of its own) with the stores, then `scp_rq` | `scp_rq_store`, `scp_rq_mul`, `scp_rq_clip` and `scp_rq_sum` pass, `scp_rq_queue` not yet routed |
| scp_mac | 147,808 | `scp_mac_mul` (43,695 cells, with the multiply-stage register and the running total), `scp_mac_sum` (3,573) and one of the four `scp_mac_store` (`scp_unit_store` with `DEPTH` 4, 7,456 cells) alone, `scp_mac_queue` (6,098 cells of its own) with the stores, then `scp_mac` | `scp_mac_sum` passes |
| scp_alu | 182,380 | one of the four `scp_alu_slot` (about 26,000 cells each), `scp_alu_exec` (its four lanes and the execute register in front of them, 32,146 cells) and `scp_alu_div` (11,859) alone, `scp_alu_pipe` (17,822 cells of its own) with `scp_alu_exec`, then `scp_alu` (18,882 cells of its own) | not yet laid out |
| scp_lsu | 233,961 | one of the four `scp_lsu_fetch_entry` (4,738 to 6,017 cells), `scp_lsu_table_bank` (20,081 cells, four instances), `scp_lsu_check` (27,427), `scp_lsu_rob` (12,804 and eight macros), `scp_lsu_drain` (19,197) and `scp_lsu_st` (18,933) alone, one of the three `scp_lsu_fetch_elem` (4,816 to 5,892), `scp_lsu_elem_addr` (13,292) and `scp_lsu_elem_bus` (14,791) alone, `scp_lsu_elem` (10,672 cells of its own) with them, `scp_lsu_table` (18,601 cells of its own) with the banks, then `scp_lsu` (about 12,900 cells of its own) | not yet laid out |
| scp_seq | 111,914 | `scp_seq_window` (29,959 cells), `scp_seq_entry` (12,246 cells, two instances), `scp_seq_disp_alu` to `scp_seq_disp_lsu` (7,398 to 11,176 cells) and `scp_seq_board` (1,916) alone, then `scp_seq` (2,646 cells of its own) | not yet laid out |
| scp_vrf | 112,943 | `scp_vrf_bank` (4,998 cells and 8 macros in its layout run, four instances) and `scp_vrf_return` (12,644 cells, six instances) alone, then `scp_vrf` (19,411 cells of its own) | `scp_vrf_return` passes, `scp_vrf_bank` misses hold at the fast corner by 0.5 ps, the top not yet laid out |

The cell counts of the `scp_alu` and `scp_lsu` pieces are those of their modules in the last
whole-block synthesis, except `scp_lsu_table_bank` and `scp_lsu_table`, which come from
`make synth UNIT=scp_lsu_table_bank` and `make synth UNIT=scp_lsu_table FLOW_VARIANT=whole`. The table
had 66,838 cells as one module in that whole-block synthesis and is now four banks of four entries and the ordering logic around
them. Its worst path between ports, from `i_res_idx` to `o_res_early`, takes 565.8 ps of the 1,000 ps
of a sub-module run (`make sta UNIT=scp_lsu_table FLOW_VARIANT=whole`), and its worst setup slack is
193.5 ps.

The runs that have finished give these figures in `make pnr` (cells as synthesized, slack in ps).

| run | cells | nets routed | DRC | WC setup | WC hold | BC setup | BC hold | result |
|---|---|---|---|---|---|---|---|---|
| scp_issue | 11,085 | 11,883 of 11,883 | 0 | 590.6 | 26.6 | 867.3 | 22.1 | pass |
| scp_shadow | 33,365 | 32,841 of 32,841 | 0 | 113.3 | 30.0 | 569.1 | 30.0 | pass |
| scp_perm_wbuf | 2,156 | 3,118 of 3,118 | 0 | 688.2 | 6.3 | 855.4 | 23.5 | pass |
| scp_rq_clip | 989 | 1,326 of 1,326 | 0 | 25.5 | 94.6 | 537.5 | 63.1 | pass |
| scp_rq_sum | 1,130 | 1,402 of 1,402 | 0 | 772.1 | 11.9 | 1,315.0 | 29.1 | pass |
| scp_perm_plan | 1,487 | 2,036 of 2,036 | 0 | 274.8 | 30.0 | 661.3 | 30.0 | pass |
| scp_rq_mul | 6,840 | 6,868 of 6,868 | 0 | 408.2 | 34.7 | 1,144.2 | 30.7 | pass |
| scp_rq_store | 5,720 | 7,386 of 7,386 | 0 | 1,302.0 | 20.3 | 1,553.4 | 17.3 | pass |
| scp_mac_sum | 3,596 | 4,559 of 4,559 | 0 | 270.4 | 104.0 | 615.6 | 66.8 | pass |
| scp_vrf_bank | 4,998 and 8 macros | 11,956 of 11,956 | 0 | 47.7 | 48.9 | 552.5 | -0.5 | fail (BC hold) |
| scp_vrf_return | 12,644 | 16,838 of 16,838 | 0 | 307.5 | 140.8 | 636.3 | 82.1 | pass |

The figures of `scp_rq_store`, `scp_rq_mul`, `scp_rq_sum`, `scp_rq_clip` and `scp_vrf_return` come
from `make pnr-run UNIT=<run>` and `scripts/pnr_report.py` on each run alone, routed up to M6 as a run
taken as a macro must be, because its abstract blocks every layer it uses and the run that takes it
reaches the macro's M6 power pins from M7 stripes. `scp_vrf_bank` and `scp_mac_sum` were laid out the
same way. The bank missed hold at the fast corner by 0.3 ps with no hold margin after global routing
and by 0.5 ps with 5 ps, on the path from its write data flops to a macro data pin, so its margin is now
15 ps and it has not been laid out with it.

Every figure in the table was taken with the port delays counted from the ideal clock edge. With that
reference, an input that reaches a flop with no logic between needs hold buffers for the whole clock
latency of the run. `scp_mask_fetch` stopped in the hold repair after clock-tree synthesis at the
repair's buffer limit, with a worst hold slack of -203.6 ps on its 4,549 data flops and a clock latency
of 191 to 342 ps, and `scp_rq_queue` stopped there too. The run that takes a macro balances its own flops
against the macro's insertion delay, so `syn/constraint.sdc` now counts the port delays from the clock
at one flop of the run. On the placed `scp_mask_fetch` this gave a worst hold slack of 33.2 ps after
clock-tree synthesis (doc/verification.rst). The runs in the table must be laid out again with it.

`scp_rq_queue` has no routed layout. The abstract of a store blocks M1 to M6 and the queue stops at
M6, so no wire of the queue can cross a store. Each store is therefore laid out 24.5 um wide and
91.8 um high, with its inputs on the left edge and its outputs on the right, and the queue places the
four in one row with channels of about 28 um beside every pin edge (`syn/store_row.tcl`). Its inputs
reach the data pins of the stores with no logic between, so hold after clock-tree synthesis needs a
buffer chain on nearly every such pin. The first run with the row stopped at the repair's buffer
limit, because the clock pin was on the left edge and the clock reached the stores over a long wire.
The clock pin is now set in the middle of the top edge (`syn/clock_pin.tcl`), and this has not been
laid out (doc/verification.rst).

A sub-module run is constrained like the block, so a path from port to port has 1,000 ps and a path
that starts or ends at a flop has 1,750 ps. The datapath sub-modules `scp_rq_mul`, `scp_rq_sum` and
`scp_mac_mul` therefore hold the pipeline register that follows them in their unit, and `scp_alu_exec`
holds the execute register in front of its lanes.
`scp_rq_mul` passes with the stage A register inside and missed by 260.6 ps without it, and
`scp_rq_sum` passes with the stage B register inside. `scp_mac_mul` now also carries the
running total in the sum and carry rows of its stage register and ends in the final adder, so
`scp_mac_sum` keeps only the result pick and the flags, with one path of 364.2 ps between ports.
`scp_mac_queue` and `scp_rq_queue` hold their operand data in four lane
stores each, and `scp_perm_exec` holds its gather in a module of its own. These are laid out first,
and the module around them takes them as macros (`scp_mac_queue_MACROS` and the like in
`syn/config.mk`). Every unit top is set up in `syn/config.mk` to take its sub-module runs as
macros and is listed in `PNR_RUNS`, but none has been laid out. The black box of a macro run was
checked on `scp_rq_queue` with an abstract of `scp_rq_store` through synthesis, timing and the
floorplan, which needed a power grid of its own for runs that take macros (`syn/pdn_macros.tcl`).
`scp_rq_queue` is the first run with macros to reach macro placement and clock-tree synthesis, and
no run with macros has been routed.

## What was run

CI (`.ci/run`) runs `make lint`, `make elab` and `make formal` side by side, then `make test`,
`make coverage` and `make mutants`, on a clean checkout. `make test` runs the reference model's
self-tests against QEMU and NumPy, the unit testbenches of scp_issue decode, scp_shadow, scp_seq, scp_rq,
the scp_shadow and scp_seq pair and the RAM wrapper, and the top-level tests, with assertions on and
random initial state. Failing tests stay in the suite as expected failures, each listed in the
known-issues list. On the code of this version `.ci/run` passed on a clean clone with an empty HOME in
50 minutes on 8 cores, beside three layout runs and a whole-block synthesis at lower priority: 570
tests passed and 8 failed as expected, 24 of 24 cover points were hit, `make coverage` reported 97.3%
of lines and 99.4% of branches, `make formal` passed its eleven tasks and the simulation of its
properties, and `make mutants` killed 25 of the 30 deliberate faults, found 3 equivalent by eqy and kept
the 2 waived rows. That run included the four soak tests on a memory that interleaves the R beats of
different IDs (`soak_dense_interleave`, `soak_dense_buserr`, `soak_mixed_interleave`,
`soak_kill_interleave`), whose generators also ran 910 fresh seeds outside CI and found no fault in the
RTL (Seed soak in doc/verification.rst), and the feature tests that compare every register write with
the model (`write_log_*`). Later commits changed only documents, `syn/` and one stream generator of
the soak, whose programs were checked to be unchanged for 120 seeds.

`make formal` proves the commit order and the reads-done pointer of scp_shadow with scp_seq by
induction at reduced sizes, proves the ownership steps (scoreboard, release once, allocation, rollback
and the pool steps) by induction on the condition that the core ownership invariants hold, proves
`pick_free` by induction and `writer_known`, `owner_cover` and `pick_ordered` by induction on the
condition that some of the others hold, checks the other core invariants by a bounded search of 4
cycles only, reaches a kill with a reader of a reused register in a cover of 11 cycles, and runs every
property at full size in a Verilator simulation. `make model` runs the Murphi models outside CI.

`make pnr` fails until every unit has a layout. Of the runs laid out with the port delays counted
from the ideal clock edge, `scp_issue`, `scp_shadow`, `scp_vrf_return`, `scp_rq_store`, `scp_rq_mul`,
`scp_rq_sum`, `scp_rq_clip` and `scp_mac_sum` pass. `scp_perm_plan` and `scp_perm_wbuf` passed in the
configuration before the M6 limit of macro runs, and `scp_vrf_bank` fails hold at the fast corner by
0.5 ps. No unit top and no run that takes macros has a routed layout, and no run has been laid out
with the port delays counted from the clock at a flop of the run. `make netlist-test` and `make netlist-reset` run the top-level cases
`netlist_smoke` and `netlist_reset` on the synthesized netlist in Icarus, and both pass on the
whole-block netlist of this version's tree before the last two RTL changes (10.2 GB in Icarus).
