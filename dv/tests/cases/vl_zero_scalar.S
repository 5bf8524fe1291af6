#include "case.h"

  .text
  .globl _start
_start:
  install_handler

  # vtype.vill is set out of reset
reset_vadd:
  vadd.vv v1, v2, v3

  init_vregs
  la s1, buffer
  vsetivli t0, 0, e8, m1, ta, ma
first_at_zero:
  vfirst.m s3, v4
move_at_zero:
  vmv.x.s s4, v5
  sw s3, 0(s1)
  sw s4, 4(s1)

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
