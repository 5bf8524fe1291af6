#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, buffer
  la s3, indices
  la s4, indices_fault_one
  la s6, indices_fault_group
  la s5, words
  li s1, 128

  # store data, and the indices of the stores in an idle unit
  vsetvli t0, x0, e32, m1, ta, ma
data_one:
  vle32.v v1, (s5)
data_two:
  vle32.v v2, (s5)
data_three:
  vle32.v v3, (s5)
index_one:
  vle32.v v4, (s3)
index_one_fault:
  vle32.v v5, (s4)
  vsetvli t0, s1, e32, m4, ta, ma
data_group:
  vle32.v v16, (s5)
index_group:
  vle32.v v8, (s3)
index_group_fault:
  vle32.v v12, (s6)
  vsetvli t0, x0, e32, m1, ta, ma

#ifndef BEHIND_LOAD
  # idle unit, index and data written long before
  lw t3, 0(s5)
idle_unordered:
  vsuxei32.v v1, (s0), v4
  lw t3, 0(s5)
idle_unordered_fault:
  vsuxei32.v v1, (s0), v5
  lw t3, 0(s5)
idle_ordered:
  vsoxei32.v v1, (s0), v4
  lw t3, 0(s5)
idle_ordered_fault:
  vsoxei32.v v1, (s0), v5
  lw t3, 0(s5)
idle_segment:
  vsuxseg2ei32.v v2, (s0), v4
  lw t3, 0(s5)
idle_segment_fault:
  vsuxseg2ei32.v v2, (s0), v5
  vsetvli t0, s1, e32, m4, ta, ma
  lw t3, 0(s5)
idle_group:
  vsuxei32.v v16, (s0), v8
  lw t3, 0(s5)
idle_group_fault:
  vsuxei32.v v16, (s0), v12
#else
  # each store right behind the load of its indices
  lw t3, 0(s5)
busy_index_unordered:
  vle32.v v4, (s3)
busy_unordered:
  vsuxei32.v v1, (s0), v4
  lw t3, 0(s5)
busy_index_unordered_fault:
  vle32.v v5, (s4)
busy_unordered_fault:
  vsuxei32.v v1, (s0), v5
  lw t3, 0(s5)
busy_index_ordered:
  vle32.v v4, (s3)
busy_ordered:
  vsoxei32.v v1, (s0), v4
  lw t3, 0(s5)
busy_index_ordered_fault:
  vle32.v v5, (s4)
busy_ordered_fault:
  vsoxei32.v v1, (s0), v5
  lw t3, 0(s5)
busy_index_segment:
  vle32.v v4, (s3)
busy_segment:
  vsuxseg2ei32.v v2, (s0), v4
  lw t3, 0(s5)
busy_index_segment_fault:
  vle32.v v5, (s4)
busy_segment_fault:
  vsuxseg2ei32.v v2, (s0), v5
  vsetvli t0, s1, e32, m4, ta, ma
  lw t3, 0(s5)
busy_index_group:
  vle32.v v8, (s3)
busy_group:
  vsuxei32.v v16, (s0), v8
  lw t3, 0(s5)
busy_index_group_fault:
  vle32.v v12, (s6)
busy_group_fault:
  vsuxei32.v v16, (s0), v12
#endif

  lw t3, 0(s5)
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

  # element 27 of 32 and element 121 of 128 point into the hole that the test leaves between its
  # regions, 4,160 bytes past the buffer
indices_fault_one:
  .set offset, 0
  .rept 32
  .if offset == 27
  .word 4096 + 64
  .else
  .word (offset * 7) % 128 * 8
  .endif
  .set offset, offset + 1
  .endr
indices_fault_group:
  .set offset, 0
  .rept 128
  .if offset == 121
  .word 4096 + 64
  .else
  .word (offset * 7) % 128 * 8
  .endif
  .set offset, offset + 1
  .endr
words:
  .set lfsr, 0x3b9ac9ff
  .rept 128
  .set lfsr, (lfsr * 1103515245 + 12345) & 0x7fffffff
  .word lfsr
  .endr

  case_data
