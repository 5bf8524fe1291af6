#include "case.h"

.macro requantize index, lmul, half, quarter, avl, tail, inactive, vxrm, vd, vm, zero, regs, shift, wide, narrow
  li t1, \avl
  csrwi vxrm, \vxrm
  vsetvli x0, t1, e32, \lmul, \tail, \inactive
#ifdef UNFUSED
  .if \vm
  vsmul.vv v\wide, v8, v16
  vssra.vv v\wide, v\wide, v\shift
  vsadd.vx v\wide, v\wide, \zero
  vsetvli x0, t1, e16, \half, \tail, \inactive
  vnclip.wi v\narrow, v\wide, 0
  vsetvli x0, t1, e8, \quarter, \tail, \inactive
  vnclip.wi v\vd, v\narrow, 0
  .else
  vsmul.vv v\wide, v8, v16, v0.t
  vssra.vv v\wide, v\wide, v\shift, v0.t
  vsadd.vx v\wide, v\wide, \zero, v0.t
  vsetvli x0, t1, e16, \half, \tail, \inactive
  vnclip.wi v\narrow, v\wide, 0, v0.t
  vsetvli x0, t1, e8, \quarter, \tail, \inactive
  vnclip.wi v\vd, v\narrow, 0, v0.t
  .endif
#else
  .insn r4 SCP_OPCODE_CUSTOM2, SCP_FUNCT3_RQ, \vm, x\vd, x16, x8, \zero
#endif
  addi a0, s7, 256 * \index
  vs\regs\()r.v v\vd, (a0)
  csrr a3, vxsat
  sw a3, 4 * \index(s8)
  csrwi vxsat, 0
.endm

  .text
  .globl _start
_start:
  init_vregs
  la s7, results
  addi s8, s7, 1280
  li s2, 5
  li s3, -100
  li s4, 0x7fffff00
  li s5, 1000

  # accumulators, Q31 multipliers and shifts from the random pattern
  vsetvli x0, x0, e32, m8, ta, ma
  vsra.vi v8, v8, 10
  vsrl.vi v16, v16, 1

  # vs2 is v8 and vs1 is v16 throughout, and the shift group follows vs1
  requantize 0, m1, mf2, mf4, 32, tu, mu, 0, 11, 1, s2, 1, 17, 4, 5
  requantize 1, m1, mf2, mf4, 20, tu, mu, 1, 12, 0, s3, 1, 17, 4, 5
  requantize 2, m4, m2, m1, 128, ta, ma, 2, 1, 1, s4, 1, 20, 4, 2
  requantize 3, m4, m2, m1, 100, tu, mu, 3, 13, 0, s5, 1, 20, 4, 2
  requantize 4, m8, m4, m2, 256, ta, ma, 0, 2, 0, s2, 2, 24, 8, 4

  li a0, 1
  mv a1, s7
  li a2, 1300
  li a7, 64
  ecall
  dump_and_exit

  .bss
  .balign 64
results:
  .space 1300

  case_data
