#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s1, buffer
  li a6, 256
  vsetvli t0, a6, e32, m8, ta, ma
  la t3, offsets
  vle32.v v24, (t3)

  # the scalar load waits for o_idle, so no earlier read is counted
  lw t0, 0(s1)
#ifdef INDEXED
  addi a1, s1, 4
stream_start:
  vluxei32.v v0, (s1), v24
  vloxei32.v v8, (a1), v24
  vluxei32.v v16, (s1), v24
#else
  li a2, 20
  addi a1, s1, 4
stream_start:
  vlse32.v v0, (s1), a2
  vlse32.v v8, (a1), a2
  vlse32.v v16, (s1), a2
#endif

  dump_and_exit

  .data
  .balign 64
offsets:
  .set offset, 0
  .rept 256
  .word offset
  .set offset, offset + 16
  .endr

  case_data
