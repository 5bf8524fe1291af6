#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs

  # a reduction and vmv.s.x followed by consumers, under tu and ta
  vsetvli t0, x0, e32, m1, tu, mu
  vredsum.vs v4, v8, v12
  vadd.vv v5, v4, v4
  li t1, 77
  vmv.s.x v6, t1
  vadd.vv v7, v6, v6
  vsetvli t0, x0, e32, m1, ta, ma
  vredsum.vs v4, v9, v12
  vadd.vv v5, v4, v5
  vmv.s.x v6, t1
  vadd.vv v7, v6, v7

  # vl = 0 updates no element
  vsetivli t0, 0, e32, m1, ta, ma
  vadd.vv v10, v1, v2
  vmv.v.i v11, 3
  li t1, 8
  vsetvli t0, t1, e32, m1, ta, ma
  vadd.vv v12, v10, v11

  # vstart at or past vl
  li t1, 5
  vsetvli t0, t1, e32, m1, tu, mu
  li t2, 6
  csrw vstart, t2
  vadd.vv v13, v1, v2
  vadd.vv v14, v13, v13

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
