#ifndef KILL_AHEAD_H
#define KILL_AHEAD_H

#include "case.h"

// The handler finds the episode's snapshot in s6, the trapping instruction's AVL and vtype in s7 and
// s8, and in s9 the number of traps it takes before it disables the trap enable.

#define KILL_LATE_STRIDE 256
#define KILL_YOUNG_BYTES 4096
#define KILL_REUSE_BYTES 768
#define KILL_SNAPSHOT_BYTES (32 * 128 + 8 * 128 + 16)

// Dot-product bytes of 1 in v16 to v19, multipliers of 0.5 in v20 and v21, and shifts in v22 and v23
// whose low five bits are zero. Every byte pair of v16 to v23 with the operand in s2 has a positive
// product, so an accumulator at the top of int32 overflows at every LMUL.
.macro kill_prologue
  install_handler
  init_vregs
  li s2, 0x01010101
  vsetvli t0, x0, e32, m8, ta, ma
  vmv.v.x v16, s2
  li t0, 0x40000000
  vsetvli t1, x0, e32, m2, ta, ma
  vmv.v.x v20, t0
  li t0, 0x01010100
  vmv.v.x v22, t0
  li a6, 1024
  li s11, 32
.endm

// the vxsat read waits for every older instruction to complete
.macro kill_barrier
  csrr t3, vxsat
  mv t3, x0
.endm

.macro kill_snapshot
  kill_barrier
  mv a0, s6
  vs8r.v v0, (a0)
  addi a0, a0, 1024
  vs8r.v v8, (a0)
  addi a0, a0, 1024
  vs8r.v v16, (a0)
  addi a0, a0, 1024
  vs8r.v v24, (a0)
  addi a0, a0, 1024
  csrr t0, vl
  sw t0, 1024(a0)
  csrr t0, vtype
  sw t0, 1028(a0)
.endm

// Read the load destinations at once, into registers the killed loads have just given back, then
// resume the trapping instruction from vstart with its trap disabled and the guard page open. With
// early set, the read comes first and vstart is saved ahead of it, so the kill and the new writes
// are only a few cycles apart.
.macro kill_handler early=0
handler:
  .if \early
  csrr s4, vstart
  vsetvli t0, x0, e8, m8, ta, ma
  vadd.vi v0, v24, 1
  log_trap
  sw s4, 16(t2)
  .else
  log_trap
  csrr s4, vstart
  csrw vstart, x0
  vsetvli t0, x0, e8, m8, ta, ma
  vadd.vi v0, v24, 1
  .endif
  li t0, 4096
  add t0, t0, s6
  vs8r.v v24, (t0)
  addi s9, s9, -1
  bnez s9, 1f
  csrw SCP_CSR_SCPTRAP, x0
1:
  open_guard
  vsetvl x0, s7, s8
  csrw vstart, s4
  mret
.endm

// Clear vstart and load new data at once in the shape of the killed loads, so that they take the
// table entries, reorder slots and registers the killed loads gave back and can drain ahead of the
// late load. A chained add reads two of them before the trap is logged.
.macro kill_handler_reuse
handler:
  csrr s4, vstart
  csrw vstart, x0
  la t0, reuse_area
  vsetvli x0, a6, e32, m8, ta, ma
reuse_load_0:
  vle8.v v24, (t0)
  addi t1, t0, 256
reuse_load_1:
  vle8.v v26, (t1)
  addi t1, t0, 512
reuse_load_2:
  vle8.v v28, (t1)
  vsetvli x0, a6, e8, m2, ta, ma
reuse_add:
  vadd.vv v4, v24, v28
  log_trap
  sw s4, 16(t2)
  li t0, 4096
  add t0, t0, s6
  vs8r.v v24, (t0)
  addi s9, s9, -1
  bnez s9, 1f
  csrw SCP_CSR_SCPTRAP, x0
1:
  open_guard
  vsetvl x0, s7, s8
  csrw vstart, s4
  mret
.endm

// dot-product accumulators, each gaining a few, at the top of int32 at elements fault and second
.macro dot_accumulators label, fault, second=-1
\label:
  .set index, 0
  .rept 256
  .if index == \fault || index == \second
  .word 0x7fffffff
  .else
  .word index * 1000 - 100000
  .endif
  .set index, index + 1
  .endr
.endm

// accumulators of the requantize, which halves them, with one that saturates at element fault
.macro rq_accumulators label, fault
\label:
  .set index, 0
  .rept 256
  .if index == \fault
  .word 100000
  .else
  .word (index & 7) * 20
  .endif
  .set index, index + 1
  .endr
.endm

.macro kill_data episodes, reuse=0
  .data
  .balign 256
  .if \reuse
reuse_area:
  .set lfsr, 0x6A5B4C3D
  .rept KILL_REUSE_BYTES / 4
  .set lfsr, (lfsr * 1103515245 + 12345) & 0x7fffffff
  .word lfsr ^ 0x5c000000
  .endr
  .endif
late_area:
  .set lfsr, 0x1F2E3D4C
  .rept KILL_LATE_STRIDE / 4 * \episodes
  .set lfsr, (lfsr * 1103515245 + 12345) & 0x7fffffff
  .word lfsr ^ 0x33000000
  .endr
young_area:
  .rept KILL_YOUNG_BYTES / 4
  .set lfsr, (lfsr * 1103515245 + 12345) & 0x7fffffff
  .word lfsr ^ 0x0c000000
  .endr
store_area:
  .space 1024
.endm

#endif
