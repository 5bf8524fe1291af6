#include "case.h"

.macro in_place index, lmul, half, quarter, shifts, regs, count
  li t1, \count
  vsetvli x0, t1, e32, m8, ta, ma
  la a0, accumulators
  vle32.v v8, (a0)
  vsetvli x0, t1, e32, \lmul, ta, ma
  li t2, 0x40000000
  vmv.v.x v16, t2
  vmv.v.i v\shifts, 4
#ifdef UNFUSED
  vsmul.vv v8, v8, v16
  vssra.vv v8, v8, v\shifts
  vsadd.vx v8, v8, s2
  vsetvli x0, t1, e16, \half, ta, ma
  vnclip.wi v8, v8, 0
  vsetvli x0, t1, e8, \quarter, ta, ma
  vnclip.wi v8, v8, 0
#else
  SCP_VRQ(8, 8, 16, s2, 1)
#endif
  addi a0, s7, 256 * \index
  .if \regs == 2
  vs2r.v v8, (a0)
  .else
  vs1r.v v8, (a0)
  .endif
  csrr a3, vxsat
  sw a3, 768 + 4 * \index(s7)
  csrwi vxsat, 0
.endm

  .text
  .globl _start
_start:
  init_vregs
  la s7, results
  li s2, 3
  csrwi vxrm, 1

  # the trap enable is clear, so the saturations at elements 13 and 40 only set vxsat
  in_place 0, m2, m1, mf2, 18, 1, 61
  in_place 1, m4, m2, m1, 20, 1, 125
  in_place 2, m8, m4, m2, 24, 2, 253

  li a0, 1
  mv a1, s7
  li a2, 780
  li a7, 64
  ecall
  dump_and_exit

  .data
  .balign 64
accumulators:
  .set index, 0
  .rept 256
  .if index == 13
  .word 0x7fffffff
  .elseif index == 40
  .word 0x80000000
  .else
  .word index * 7 - 500
  .endif
  .set index, index + 1
  .endr

  .bss
  .balign 64
results:
  .space 780

  case_data
