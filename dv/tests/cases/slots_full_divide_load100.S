#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s1, after_guard

  # behind a divide: the add supersedes a divide source, so no slot is free until the divide's last read
  vsetvli t0, x0, e32, m8, ta, ma
divide:
  vdivu.vv v8, v16, v24
  vadd.vv v16, v0, v0
  vsetvli t0, x0, e16, m4, ta, ma
widening_divide:
  vwaddu.vv v24, v0, v4
  vadd.vv v4, v24, v28

  # behind a load at 100 cycles: both adds read the load, so their superseded registers wait for its data
  csrr a4, vxsat
  vsetvli t0, x0, e32, m8, ta, ma
load:
  vle32.v v8, (s1)
  vadd.vv v16, v8, v0
  vxor.vv v24, v8, v0
  vsetvli t0, x0, e16, m4, tu, mu
widening_load:
  vwaddu.vv v0, v16, v20
  vnsrl.wi v12, v0, 3

  dump_and_exit

  case_data
