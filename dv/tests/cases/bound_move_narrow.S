#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s0, move_source
  la s5, buffer

  // copies of registers onto themselves pick the free pool, and with it the write banks of the load,
  // the multiply and the narrowing results
  vsetvli t1, zero, e8, m1, ta, ma
  .irp register, RENAME_MOVES
  vmv1r.v v\register, v\register
  .endr

  // a scalar load waits for o_idle, so the case starts on a quiet unit
  lw t3, 0(s5)

  vsetivli zero, 16, e16, m1, ta, mu
  vadd.vi v24, v16, 1
  vadd.vi v28, v18, 1
  vsetvli a4, zero, e16, m8, ta, mu
  vmul.vv v24, v16, v24
  vsetivli zero, 16, e16, m1, ta, mu
source_load:
  vle32.v v14, (s0)
move:
  vmv.x.s t0, v14
  vnclipu.wi v5, v14, 0
  vnsrl.wi v3, v14, 6
  vnsrl.wi v6, v14, 7
  vadd.vi v4, v15, 1

  dump_and_exit

  .data
  .balign 256
move_source:
  .word 0x8001c3a5, 0x7ffe0042, 0x12345678, 0xfedcba98, 0x0000ffff, 0xffff0000, 0x80000000, 0x7fffffff
  .word 0x00010001, 0xc0000003, 0x3ffffffd, 0x00008000, 0x55aa55aa, 0xaa55aa55, 0x0f0f0f0f, 0xf0f0f0f0

  case_data
