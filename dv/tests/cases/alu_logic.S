#include "case.h"

  .text
  .globl _start
_start:
  init_vregs

  # e32, every form, undisturbed tail
  li t1, 29
  vsetvli t0, t1, e32, m1, tu, mu
  vand.vv v1, v2, v3
  vor.vv v4, v2, v3
  vxor.vv v5, v2, v3
  li t2, 0x0f0f00ff
  vand.vx v6, v2, t2
  vand.vi v7, v3, -6

  # e8 m2 under a mask
  li t1, 200
  vsetvli t0, t1, e8, m2, ta, mu
  vmslt.vv v0, v10, v12
  vand.vv v8, v10, v12
  vand.vv v14, v16, v18, v0.t
  vor.vx v20, v22, t2, v0.t

  # e16, agnostic mask policy
  li t1, 40
  vsetvli t0, t1, e16, m1, tu, ma
  vand.vx v24, v25, t2
  vand.vv v26, v27, v28, v0.t
  vxor.vi v29, v30, 5, v0.t

  dump_and_exit

  case_data
