#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s1, buffer

  # page boundary at least 2 KB inside the buffer
  li t2, 2048 + 4095
  add s2, s1, t2
  li t2, -4096
  and s2, s2, t2

  # e32 m1, aligned
  li t1, 32
  vsetvli t0, t1, e32, m1, ta, ma
  vse32.v v1, (s1)
  vle32.v v2, (s1)

  # e8 m2 at an odd base
  li t1, 201
  vsetvli t0, t1, e8, m2, tu, mu
  addi a1, s1, 1027
  vse8.v v4, (a1)
  vle8.v v6, (a1)

  # e16 m4 across the page boundary
  li t1, 230
  vsetvli t0, t1, e16, m4, ta, ma
  addi a1, s2, -198
  vse16.v v8, (a1)
  vle16.v v12, (a1)

  # two e32 m8 stores in flight before their loads
  vsetvli t0, x0, e32, m8, ta, ma
  addi a1, s2, -1004
  vse32.v v16, (a1)
  addi a2, s2, 36
  vse32.v v24, (a2)
  vle32.v v8, (a1)
  vle32.v v16, (a2)

  # short stores back to back, read back as one group
  li t1, 9
  vsetvli t0, t1, e16, m1, ta, ma
  li t2, 3000
  add a1, s1, t2
  mv a3, a1
  .rept 10
  vse16.v v3, (a1)
  addi a1, a1, 66
  vadd.vi v3, v3, 1
  .endr
  li t1, 660
  vsetvli t0, t1, e8, m8, ta, ma
  vle8.v v24, (a3)

  # scalar read of the last vector store
  lw a4, 0(a3)
  sw a4, 4(s1)
  vsetvli t0, x0, e32, m1, ta, ma
  vle32.v v5, (s1)

  dump_and_exit

  case_data
