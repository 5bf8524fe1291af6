#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s0, guard
  la s1, buffer

  # load, then a store to the same bytes that must not reach the load
  li t1, 64
  vsetvli t0, t1, e32, m2, tu, mu
  vle32.v v2, (s0)
  vadd.vi v4, v2, 1
  vse32.v v4, (s0)

  # store, then a load of the same bytes
  vle32.v v6, (s0)

  # overlapping parts at byte granularity, across a beat boundary
  li t1, 100
  vsetvli t0, t1, e8, m1, tu, mu
  addi a1, s0, 29
  vse8.v v9, (a1)
  addi a2, s0, 17
  vle8.v v10, (a2)
  vse8.v v11, (a2)
  vle8.v v12, (a1)

  # two stores to one range leave the younger data
  li t1, 32
  vsetvli t0, t1, e16, m1, ta, ma
  addi a1, s0, 512
  vse16.v v13, (a1)
  vse16.v v14, (a1)
  vle16.v v15, (a1)

  # whole-register store under a masked load of the same bytes
  vsetvli t0, x0, e32, m1, ta, mu
  addi a1, s0, 1024
  vle32.v v16, (a1), v0.t
  vs1r.v v17, (a1)
  vl1re32.v v18, (a1)

  # a masked store and load with one beat entirely inactive
  la a1, beat_masks
  vsetvli t0, x0, e8, m1, ta, ma
  vlm.v v0, (a1)
  li t1, 32
  vsetvli t0, t1, e32, m1, tu, mu
  li t2, 2048
  add a1, s0, t2
  vse32.v v19, (a1), v0.t
  vle32.v v20, (a1), v0.t
  vle32.v v21, (a1)

  dump_and_exit

  .data
  .balign 64
beat_masks:
  .byte 0xff, 0x00, 0xff, 0x0f

  case_data
