#include "case.h"

  .text
  .globl _start
_start:
  init_vregs

  # the move supersedes the divide's register and commits while the divide still computes
  vsetvli t0, x0, e32, m1, ta, ma
divide:
  vdivu.vv v1, v2, v3
  vmv.v.i v1, 0

  # Hold the other 15 slots behind an m8 divide. It waits for the divider and reads for a long
  # time, so the pointer stops at it and no register superseded from here on is released.
  vsetvli t0, x0, e8, m8, ta, ma
  vdivu.vv v8, v16, v24
  vsetvli t0, x0, e8, m4, ta, ma
  vmv.v.i v16, 1
  vsetvli t0, x0, e8, m2, ta, ma
  vmv.v.i v20, 2
  vsetvli t0, x0, e8, m1, ta, ma
  vmv.v.i v22, 3

  # only the divide's register can be given to the add
  vsetvli t0, x0, e32, m1, ta, ma
add:
  vadd.vv v4, v5, v6

  dump_and_exit

  case_data
