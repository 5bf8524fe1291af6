#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s0, guard

  # two divides at m8 hold all 16 slots when the eight-register load arrives
  vsetvli t0, x0, e8, m8, ta, ma
divide:
  vdivu.vv v8, v16, v24
  vremu.vv v16, v24, v8
load8:
  vl8re32.v v24, (s0)
  vadd.vv v0, v24, v8
  addi a1, s0, 96
  vl8re8.v v8, (a1)

  dump_and_exit

  case_data
