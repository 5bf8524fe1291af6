#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s2, guard
  addi s2, s2, -48
  li a5, 32
  vsetvli zero, a5, e32, m2, ta, ma

  # the adds chain behind a long divide, and the fault-only-first load between them trims vl to 12
divide:
  vdivu.vv v12, v10, v14
trim:
  vle32ff.v v24, (s2)
  vadd.vv v10, v12, v14
  vaadd.vv v14, v10, v12
  vadd.vv v10, v12, v14
move:
  vmv.x.s a7, v10
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
