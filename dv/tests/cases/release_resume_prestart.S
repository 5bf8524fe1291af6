#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, guard
  la s1, after_guard
  addi a1, s0, -64

  # both loads clear their address checks at once, and the first faults at element 16
  li t1, 32
  vsetvli t0, t1, e32, m1, tu, mu
trap_load:
  vle32.v v8, (a1)
  vle32.v v12, (s1)
  vadd.vv v13, v12, v8
  vadd.vv v14, v9, v10

  # once the handler has opened the page, these race the resumed load for registers
  vadd.vv v1, v2, v3
  vadd.vv v4, v5, v6
  vxor.vv v7, v1, v4
  vadd.vv v15, v8, v8
  vsub.vv v16, v8, v12
  vadd.vv v17, v7, v7
  vadd.vv v18, v16, v15
  vmv.v.i v8, 2
  vadd.vv v19, v8, v18

  dump_and_exit

handler:
  log_trap
  open_guard
  mret

  case_data
