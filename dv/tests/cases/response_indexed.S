#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, buffer
  la s3, indices
  li t1, 128
  vsetvli t0, t1, e32, m4, ta, ma
  vle32.v v8, (s3)
  vsetvli t0, x0, e32, m1, ta, ma
  vle32.v v4, (s3)

  # idle unit, index and data written long before
  lw t3, 0(s3)
idle_unordered:
  vsuxei32.v v3, (s0), v4
  lw t3, 0(s3)
idle_ordered:
  vsoxei32.v v3, (s0), v4
  lw t3, 0(s3)
idle_segment:
  vsuxseg2ei32.v v2, (s0), v4
  vsetvli t0, t1, e32, m4, ta, ma
  lw t3, 0(s3)
idle_group:
  vsuxei32.v v12, (s0), v8

  lw t3, 0(s3)
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  .data
  .balign 64
indices:
  .set offset, 0
  .rept 128
  .word (offset * 7) % 128 * 8
  .set offset, offset + 1
  .endr

  case_data
