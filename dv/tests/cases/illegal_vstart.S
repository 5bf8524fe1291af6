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
  vsetvli t0, x0, e32, m1, ta, ma

#if VARIANT == 0
  # a reduction is illegal at vstart 5
  csrwi vstart, 5
illegal:
  vredsum.vs v1, v2, v3
  vadd.vv v7, v5, v6
#elif VARIANT == 1
  # the add clears vstart, so the reduction behind it is legal
  csrwi vstart, 5
  vadd.vv v7, v5, v6
legal:
  vredsum.vs v1, v2, v3
#elif VARIANT == 2
  csrwi vstart, 5
illegal:
  .word WORD
  vadd.vv v7, v5, v6
#elif VARIANT == 3
  # vstart past vl: the reduction is still illegal, the add behind it updates nothing
  vsetivli zero, 4, e32, m1, ta, ma
  csrwi vstart, 8
illegal:
  vredsum.vs v1, v2, v3
  vadd.vv v7, v5, v6
#elif VARIANT == 4
  # at vl 0 a misaligned group is illegal, not an instruction with no element
  vsetivli zero, 0, e32, m2, ta, ma
illegal:
  vadd.vv v3, v4, v6
  vadd.vv v2, v4, v6
#elif VARIANT >= 6 && VARIANT <= 8
  # a strided load answered at its address check and fifteen adds fill the window, so the add that
  # clears vstart waits in the decode register while younger words are decoded
  li t1, 1024
  vsetvli t0, t1, e8, m8, ta, ma
  li a0, 0x10000
  li a1, 5
  vlse8.v v16, (a0), a1
  li t1, 32
  vsetvli x0, t1, e32, m1, ta, ma
  .rept 15
  vadd.vv v4, v5, v6
  .endr
  csrwi vstart, 5
clearing_add:
  vadd.vv v9, v5, v6
#if VARIANT == 6
younger:
  vredsum.vs v1, v2, v3
#elif VARIANT == 7
younger:
  vsetivli zero, 4, e32, m1, ta, ma
  vadd.vv v7, v5, v6
#else
younger:
illegal:
  .word WORD
  vadd.vv v7, v5, v6
#endif
#else
  # the load faults at element 5, and the handler runs a mask count at the restored vstart
  li t1, 8
  vsetvli t0, t1, e32, m1, ta, ma
  la a1, guard
  addi a1, a1, -20
trap_load:
  vle32.v v8, (a1)
  vadd.vv v9, v8, v8
#endif
  dump_and_exit

  # an illegal instruction is skipped with vstart left as it is
handler:
  log_trap
  csrr t3, mcause
  li t0, 2
  beq t3, t0, skip_illegal
  csrr s4, mepc
illegal_count:
  vcpop.m t2, v5
  csrr t0, vstart
  sw t0, 0(s1)
  csrw mepc, s4
  open_guard
  mret
skip_illegal:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

  case_data
