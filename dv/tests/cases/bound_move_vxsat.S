#include "case.h"
#include "csr_access.h"

// a write of 0 behind a saturation and of 1 behind none, with a read of vcsr to see that it held
.macro access kind, flag
  csr_access \kind, \flag
  sw a7, 0(s5)
  csrr a7, vcsr
  sw a7, 4(s5)
  sw a6, 8(s5)
  addi s5, s5, 12
.endm

.macro saturating_add saturate, label
\label:
  .if \saturate
  vsadd.vv v2, v4, v4
  .else
  vsadd.vx v2, v4, zero
  .endif
.endm

// load, then the multiply that holds the write banks while the load's data comes back
.macro load_and_multiply label
  csrwi vxsat, 0
  vsetvli t0, x0, e32, m4, ta, ma
load_\label:
  vle32.v v8, (s6)
  vsetvli t0, x0, e16, m8, ta, ma
multiply_\label:
  vmul.vv v24, v8, v8
  vsetvli t0, x0, e32, m4, ta, ma
.endm

// the move reads the end of a chain on the load, and the access follows it
.macro move_behind kind, saturate
  load_and_multiply behind_\saturate\()_\kind
  vadd.vv v12, v8, v8
  vmslt.vx v6, v8, s3
  vsetvli t0, x0, e16, m2, ta, ma
  vnsra.wi v4, v12, 5
  vsetvli t0, x0, e8, m1, ta, ma
  vadd.vv v7, v4, v5
  vsetvli t0, x0, e16, m2, ta, ma
  saturating_add \saturate, add_behind_\saturate\()_\kind
move_behind_\saturate\()_\kind:
  vmv.x.s a6, v2
behind_\saturate\()_\kind:
  access \kind, 1 - \saturate
.endm

// the move reads the load, and the narrowings, a compare and the add chained to it come between
.macro move_ahead kind, saturate
  load_and_multiply ahead_\saturate\()_\kind
move_ahead_\saturate\()_\kind:
  vmv.x.s a6, v8
  vsetvli t0, x0, e16, m2, ta, ma
  vnsra.wi v4, v8, 3
  vnsrl.wi v6, v8, 16
  vnsra.wi v12, v8, 9
  vsetvli t0, x0, e8, m1, ta, ma
  vnsrl.wi v1, v4, 4
  vsetvli t0, x0, e16, m2, ta, ma
  vmsltu.vx v0, v6, s4
  saturating_add \saturate, add_ahead_\saturate\()_\kind
ahead_\saturate\()_\kind:
  access \kind, 1 - \saturate
.endm

// the move reads v31, which the multiply writes among its last EGs, with adds and a compare on either side
.macro move_tail kind, saturate
  load_and_multiply tail_\saturate\()_\kind
  vsetvli t0, x0, e16, m2, ta, ma
  vnsra.wi v4, v8, 3
  saturating_add \saturate, add_tail_\saturate\()_\kind
  vsetvli t0, x0, e8, m1, ta, ma
  vadd.vv v7, v4, v5
move_tail_\saturate\()_\kind:
  vmv.x.s a6, v31
  vsetvli t0, x0, e32, m4, ta, ma
  vadd.vv v12, v8, v8
  vmslt.vx v0, v12, s3
tail_\saturate\()_\kind:
  access \kind, 1 - \saturate
.endm

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li s3, 0x40000000
  li s4, 0x2000
  la s5, results
  la s6, after_guard
  lw t3, 0(s5)

  .irp kind, vxsat_read, vxsat_write, vcsr_read, vcsr_write
  .irp saturate, 0, 1
#if TAIL
  move_tail \kind, \saturate
#else
  move_behind \kind, \saturate
  move_ahead \kind, \saturate
#endif
  .endr
  .endr
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
  .bss
results:
  .space 12 * 16
