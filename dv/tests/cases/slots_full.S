#include "case.h"

  .text
  .globl _start
_start:
  init_vregs

  # two divides at m8 hold all 16 slots when the widening add arrives
  vsetvli t0, x0, e8, m8, ta, ma
divide:
  vdivu.vv v8, v16, v24
remainder:
  vremu.vv v16, v24, v8
  vsetvli t0, x0, e8, m4, ta, ma
widening:
  vwaddu.vv v24, v0, v4
  vadd.vv v0, v24, v28
  vsetvli t0, x0, e16, m4, tu, mu
  vwadd.vv v8, v16, v20
  vnsra.wi v4, v8, 1

  dump_and_exit

  case_data
