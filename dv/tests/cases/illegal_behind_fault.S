#include "case.h"

#ifndef WORD
#error WORD must give the illegal instruction word
#endif

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la a1, guard
  li t1, 8
  vsetvli t0, t1, e32, m1, ta, ma

  # the illegal word is decoded while the older load still waits for its address check, and the
  # load's fault must discard it
trap_load:
  vle32.v v8, (a1)
illegal:
  .word WORD
  vadd.vv v7, v5, v6
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
