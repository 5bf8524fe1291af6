#include "case.h"

  .text
  .globl _start
_start:
  init_vregs

  # the divide reads its sources for about a thousand cycles
  vsetvli t0, x0, e32, m8, ta, ma
divide:
  vdivu.vv v16, v24, v8

  # the first two adds empty the pool, and the third waits for the divide's last read
  vsetvli t0, x0, e32, m4, ta, ma
  vadd.vv v0, v0, v4
  vadd.vv v0, v0, v4
third:
  vadd.vv v0, v0, v4
  vxor.vv v12, v0, v4

  dump_and_exit

  case_data
