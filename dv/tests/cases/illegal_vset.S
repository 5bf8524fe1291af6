#include "case.h"

#ifndef BUSY
#define BUSY 0
#endif

// a long divide and sixteen adds, so the next window instruction waits in the decode register
.macro busy
#if BUSY
  li t1, 32
  vsetvli x0, t1, e32, m1, ta, ma
  vdivu.vv v1, v2, v3
  .rept 16
  vadd.vv v4, v5, v6
  .endr
#endif
.endm

  .text
  .globl _start
_start:
  install_handler
  init_vregs

  # each vsetvli is followed at once by an instruction that its new vtype makes legal or illegal
  busy
  vsetvli t0, x0, e32, m1, ta, ma
widen_e32:
  vwadd.vv v12, v2, v3
  busy
  vsetvli t0, x0, e16, m1, ta, ma
  vwadd.vv v12, v2, v3
  busy
  vsetvli t0, x0, e64, m1, ta, ma
add_vill:
  vadd.vv v7, v5, v6
  busy
  vsetvli t0, x0, e8, m4, ta, ma
  vadd.vv v8, v16, v20
  busy
  vsetvli t0, x0, e8, m8, ta, ma
add_misaligned:
  vadd.vv v4, v16, v24
  busy
  vsetvli t0, x0, e8, m4, ta, ma
  vwadd.vv v8, v16, v20
  busy
  vsetvli t0, x0, e8, m8, ta, ma
widen_m8:
  vwadd.vv v0, v16, v24
  busy
  vsetvli t0, x0, e16, mf2, ta, ma
  vzext.vf2 v9, v10
  busy
  vsetvli t0, x0, e32, mf2, ta, ma
add_mf2:
  vadd.vv v9, v10, v11
  busy
  li t1, 8
  vsetvli t0, t1, e32, m1, ta, ma
  vadd.vv v9, v10, v11
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
