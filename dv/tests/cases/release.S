#include "case.h"

  .text
  .globl _start
_start:
  init_vregs

  # v8 is superseded while the divide still reads it
  vsetvli t0, x0, e32, m1, ta, ma
  vdivu.vv v10, v9, v8
  vadd.vv v11, v8, v8
  vmv.v.i v8, 0
  vadd.vv v12, v13, v14
  vadd.vv v15, v12, v12
  vmv.v.i v16, 5
  vadd.vv v17, v16, v12

  # the source of a store is superseded while the store waits for W
  la s1, buffer
  li t1, 256
  vsetvli t0, t1, e32, m8, ta, ma
  vse32.v v24, (s1)
  vmv.v.i v24, 9
  vadd.vv v16, v24, v24
  vse32.v v16, (s1)
  addi s2, s1, 1024
  vse32.v v24, (s2)
  vle32.v v0, (s1)

  dump_and_exit

  case_data
