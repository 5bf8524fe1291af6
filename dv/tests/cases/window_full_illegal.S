#include "case.h"

#ifndef WORD
#error WORD must give the illegal instruction word
#endif

  .text
  .globl _start
_start:
  install_handler
  init_vregs

  # 1,024 single-byte reads at the window head and fifteen mask counts behind them fill the window. The
  # counts write no vector register, so rename never waits for the pool.
  li t1, 1024
  vsetvli t0, t1, e8, m8, ta, ma
  li a0, 0x10000
  li a1, 5
busy_load:
  vlse8.v v8, (a0), a1
  vsetvli t0, x0, e8, m1, ta, ma
  .rept 15
  vcpop.m t2, v5
  .endr

illegal:
  .word WORD
  vadd.vv v7, v5, v6
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
