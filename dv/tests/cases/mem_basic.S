#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s0, pattern
  la s1, buffer

  # unit-stride e32, aligned and unaligned to the beat
  li t1, 40
  vsetvli t0, t1, e32, m2, tu, mu
  vle32.v v2, (s0)
  addi a1, s0, 36
  vle32.v v4, (a1)
  vadd.vv v6, v2, v4
  vse32.v v6, (s1)
  addi a1, s1, 260
  vse32.v v2, (a1)
  addi a1, s1, 1560
  vse32.v v6, (a1)

  # e8 at odd addresses, masked
  li t1, 77
  vsetvli t0, t1, e8, m1, tu, mu
  addi a1, s0, 3
  vle8.v v8, (a1)
  vmsltu.vx v0, v8, t1
  addi a1, s0, 501
  vle8.v v9, (a1), v0.t
  addi a1, s1, 1027
  vse8.v v9, (a1), v0.t

  # e16 at m8, crossing 4 KB
  li t1, 400
  vsetvli t0, t1, e16, m8, ta, ma
  vle16.v v16, (s0)
  li a1, 4096 - 150
  add a1, s1, a1
  vse16.v v16, (a1)
  vle16.v v24, (a1)
  vxor.vv v16, v16, v24

  # mask and whole-register accesses
  vsetvli t0, x0, e8, m1, ta, ma
  vmseq.vi v0, v9, 0
  li a1, 2000
  add a1, s1, a1
  vsm.v v0, (a1)
  vlm.v v1, (a1)
  vl2re32.v v10, (s0)
  li a1, 3000
  add a1, s1, a1
  vs2r.v v10, (a1)
  vl1re16.v v12, (a1)

  # fault-only-first with no fault
  li t1, 33
  vsetvli t0, t1, e32, m1, tu, mu
  vle32ff.v v13, (s0)
  csrr a2, vl

  # scalar reads of vector stores
  lw a3, 0(s1)
  lw a4, 260(s1)
  add a3, a3, a4
  sw a3, 4(s1)
  vle32.v v14, (s1)

  dump_and_exit

  case_data
