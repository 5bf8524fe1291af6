#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s1, buffer
  li s2, 8

loop:
  # vector store then scalar load of the same word
  li t1, 24
  vsetvli t0, t1, e32, m1, tu, mu
  vadd.vx v3, v3, s2
  vse32.v v3, (s1)
  lw a3, 8(s1)

  # scalar store then vector load
  addi a3, a3, 1
  sw a3, 12(s1)
  vle32.v v4, (s1)
  vadd.vv v5, v5, v4

  # overlapping vector load after vector store
  addi a1, s1, 20
  vse32.v v5, (a1)
  vle32.v v6, (s1)
  addi s1, s1, 64
  addi s2, s2, -1
  bnez s2, loop

  dump_and_exit

  case_data
