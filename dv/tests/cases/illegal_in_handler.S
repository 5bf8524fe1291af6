#include "case.h"

#ifndef WORD
#error WORD must give the illegal instruction word
#endif

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s1, buffer
  li t1, 8
  vsetvli t0, t1, e32, m1, ta, ma
  la a1, guard
  addi a1, a1, -20
trap_load:
  vle32.v v8, (a1)
  vadd.vv v9, v8, v8
  dump_and_exit

  # the first unit instruction of the load's handler is an illegal word, offered two cycles after the
  # load's trap response is taken
handler:
  csrr t3, mcause
  li t0, 2
  beq t3, t0, skip_illegal
  csrr s4, mepc
  csrr s5, mcause
  csrr s6, mtval
first_in_handler:
  .word WORD
  csrr t0, vstart
  sw s5, 0(s1)
  sw s6, 4(s1)
  sw t0, 8(s1)
  csrw mepc, s4
  open_guard
  mret
skip_illegal:
  log_trap
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

  case_data
