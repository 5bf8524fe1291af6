#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, guard
  addi s3, s0, -1024
  la s5, pattern
  li s1, 32

  # offsets 64 bytes apart, so elements 16 to 31 fall in the closed guard page
  vsetvli t0, s1, e16, mf2, ta, ma
  vid.v v30
  vsll.vi v30, v30, 6
  vsrl.vi v28, v30, 2

  vsetvli t0, s1, e32, m1, tu, mu
  vmclr.m v0

  # every element inactive
  lw t3, 0(s5)
store_none_active:
  vsoxseg2ei16.v v2, (s3), v30, v0.t

  # elements 0 to 15 active, all below the guard page
  li t1, 0xffff
  vmv.s.x v0, t1
  lw t3, 0(s5)
store_low_active:
  vsoxseg2ei16.v v2, (s3), v30, v0.t

  # only element 0 active
  li t1, 1
  vmv.s.x v0, t1
  lw t3, 0(s5)
store_first_active:
  vsoxseg2ei16.v v2, (s3), v30, v0.t

  # strided at 64 bytes with every element inactive, elements 16 to 31 in the guard page
  vmclr.m v0
  li t4, 64
  lw t3, 0(s5)
store_strided_none_active:
  vsse32.v v2, (s3), t4, v0.t

  # unit-stride segment store with every element inactive, reaching 192 bytes into the guard page
  addi s4, s0, -64
  lw t3, 0(s5)
store_segment_none_active:
  vsseg2e32.v v2, (s4), v0.t

  # every element inactive, every offset below the guard page
  lw t3, 0(s5)
store_none_active_inside:
  vsoxseg2ei16.v v2, (s3), v28, v0.t

  # from vstart 20 with every element inactive, elements 20 to 31 in the guard page
  csrwi vstart, 20
  lw t3, 0(s5)
store_resumed_none_active:
  vsoxseg2ei16.v v2, (s3), v30, v0.t

  # unmasked, every offset below the guard page
  lw t3, 0(s5)
store_inside:
  vsoxseg2ei16.v v2, (s3), v28

  lw t3, 0(s5)
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
