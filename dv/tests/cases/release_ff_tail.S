#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, guard
  la s1, buffer
  addi a1, s0, -64

  # the first 16 elements lie below the closed guard page, so vl is trimmed to 16
  li t1, 32
  vsetvli t0, t1, e32, m1, tu, mu
trim_load:
  vle32ff.v v8, (a1)
  csrr a3, vl

  # allocations race the tail copy of v8
allocate:
  vadd.vv v1, v2, v3
  vadd.vv v4, v5, v6
  vxor.vv v7, v1, v4
  vsub.vv v11, v12, v13
  vadd.vv v14, v7, v11
  vsetvli t0, t1, e32, m1, tu, mu
tail_read:
  vadd.vv v9, v8, v8
  vxor.vv v10, v8, v1
  vmv.v.i v8, 5
  vadd.vv v15, v9, v10
  vsetvli t0, x0, e32, m4, ta, ma
  vadd.vv v16, v20, v24

  sw a3, 0(s1)
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
