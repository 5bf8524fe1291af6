#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, guard
  addi s0, s0, -64

  # a trap kills a younger reader of v8 after v8 was superseded
  vsetvli t0, x0, e32, m1, ta, ma
  vdivu.vv v10, v9, v8
trap_load:
  vle32.v v20, (s0)
  vadd.vv v21, v8, v8
  vmv.v.i v8, 1
  vadd.vv v22, v8, v21
  vadd.vv v23, v8, v8

  dump_and_exit

handler:
  log_trap
  open_guard
  mret

  case_data
