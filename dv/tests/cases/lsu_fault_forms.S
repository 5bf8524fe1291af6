#include "case.h"

.macro close_regions
  csrw SCP_CSR_SCPRPERM(2), x0
.endm

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, guard
  la s1, after_guard
  la s2, buffer

  # strided load faulting at its first element, then at its last
  li t1, 16
  vsetvli t0, t1, e32, m1, tu, mu
  li a2, 64
strided_first:
  vlse32.v v1, (s0), a2
  close_regions
  li t2, 15 * 64
  sub a1, s0, t2
strided_last:
  vlse32.v v2, (a1), a2
  close_regions

  # byte-stride store running down into the guard page
  li t1, 40
  vsetvli t0, t1, e16, m1, tu, mu
  addi a1, s1, 8
  li a2, -6
strided_store:
  vsse16.v v3, (a1), a2
  close_regions

  # the third field of segment 3 is the first guard word
  li t1, 8
  vsetvli t0, t1, e32, m1, tu, mu
  addi a1, s0, -56
segment_mid:
  vlseg4e32.v v4, (a1)
  close_regions

  # strided segment store with the second field of segment 5 in the guard page
  li t1, 12
  vsetvli t0, t1, e16, m1, ta, mu
  li t2, 5 * 100 + 2
  sub a1, s0, t2
  li a2, 100
segment_store_mid:
  vssseg3e16.v v8, (a1), a2
  close_regions

  # element 5 of an indexed load is misaligned, inside a permitted region
  li t1, 16
  vsetvli t0, t1, e16, mf2, ta, ma
  la t3, offsets16
  vle16.v v12, (t3)
  li t4, 64
  vadd.vx v13, v12, t4
  vsetvli t0, t1, e32, m1, tu, mu
indexed_misaligned:
  vluxei16.v v14, (s2), v13
  close_regions

  # ordered indexed store whose element 6 reaches the guard page
  li t1, 12
  vsetvli t0, t1, e32, m1, tu, mu
  la t3, numbers32
  vle32.v v15, (t3)
  vsll.vi v16, v15, 2
  addi a1, s0, -64
indexed_store:
  vsoxei32.v v17, (a1), v16
  close_regions

  # indexed segment load with the second field of segment 3 in the guard page
  li t1, 8
  vsetvli t0, t1, e8, mf4, ta, ma
  la t3, numbers8
  vle8.v v18, (t3)
  vsll.vi v19, v18, 2
  vsetvli t0, t1, e32, m1, tu, mu
  addi a1, s0, -64
indexed_segment:
  vloxseg2ei8.v v20, (a1), v19
  close_regions

  # indexed load whose first element is the first guard word, then an ordered store whose last is
  li t1, 8
  vsetvli t0, t1, e32, m1, tu, mu
  la t3, offsets32
  vle32.v v16, (t3)
indexed_first:
  vluxei32.v v17, (s0), v16
  close_regions
  addi a1, s0, -28
indexed_last:
  vsoxei32.v v18, (a1), v16
  close_regions

  # segment store reaching the guard page in segment 0, strided segment load in segment 7
  addi a1, s0, -4
segment_first:
  vsseg2e32.v v20, (a1)
  close_regions
  li a2, 64
  li t2, 7 * 64 + 4
  sub a1, s0, t2
segment_last:
  vlsseg2e32.v v22, (a1), a2
  close_regions

  # misaligned base, misaligned stride, and misaligned elements that are masked off
  li t1, 8
  vsetvli t0, t1, e32, m1, tu, mu
  addi a1, s2, 2
  li a2, 8
strided_misaligned_base:
  vlse32.v v22, (a1), a2
  li a2, 6
strided_misaligned_stride:
  vlse32.v v23, (s2), a2
  li t1, 0x55
  vmv.v.x v0, t1
  vlse32.v v24, (s2), a2, v0.t
  vsetvli t0, t1, e16, m1, tu, mu
  li a2, 3
strided_store_misaligned:
  vsse16.v v25, (s2), a2

  # fault-only-first segment loads: trimmed at segment 5, at segment 4, then a trap at segment 0
  li t1, 16
  vsetvli t0, t1, e16, m1, tu, mu
  addi a1, s0, -30
  vlseg3e16ff.v v29, (a1)
  csrr a3, vl
  sw a3, 0(s2)
  vsetvli t0, t1, e16, m1, tu, mu
  addi a1, s0, -28
  vlseg3e16ff.v v29, (a1)
  csrr a3, vl
  sw a3, 4(s2)
  vsetvli t0, t1, e32, m1, ta, ma
ff_segment_first:
  vlseg2e32ff.v v30, (s0)
  csrr a3, vl
  sw a3, 8(s2)
  close_regions

  dump_and_exit

handler:
  log_trap
  csrr t0, mcause
  li t1, 2
  beq t0, t1, 1f
  li t1, 4
  beq t0, t1, 1f
  li t1, 6
  beq t0, t1, 1f
  open_guard
  mret
1:
  skip_trapped
  mret

  .data
  .balign 64
offsets16:
  .hword 0, 4, 8, 12, 16, 22, 24, 28, 32, 36, 40, 44, 48, 52, 56, 60
offsets32:
  .word 0, 4, 8, 12, 16, 20, 24, 28
numbers32:
  .word 0, 1, 2, 3, 4, 5, 17, 7, 8, 9, 10, 11
numbers8:
  .byte 0, 2, 4, 15, 8, 10, 12, 14

  case_data
