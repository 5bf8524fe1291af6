#include "case.h"

.macro vsmul_case sew, lmul, minimum, a, b, c, d, e, f, g, offset
  vsetvli t0, x0, e\sew, \lmul, tu, mu
  li t2, \minimum
  vmv.v.x v\a, t2
  csrwi vxsat, 0
  vsmul.vv v\b, v\a, v\a
  csrr a3, vxsat
  sw a3, \offset(s1)
  csrwi vxsat, 0
  vsmul.vv v\c, v\a, v\a, v0.t
  csrr a3, vxsat
  sw a3, \offset+4(s1)
  csrwi vxsat, 0
  vsmul.vx v\d, v\a, t2
  csrr a3, vxsat
  sw a3, \offset+8(s1)
  csrwi vxsat, 0
  vsmul.vx v\e, v\a, t2, v0.t
  csrr a3, vxsat
  sw a3, \offset+12(s1)

  # the most negative value only on inactive elements
  vmv.v.x v\f, t2
  vmerge.vim v\f, v\f, 1, v0
  csrwi vxsat, 0
  vsmul.vv v\g, v\f, v\f, v0.t
  csrr a3, vxsat
  sw a3, \offset+16(s1)
.endm

  .text
  .globl _start
_start:
  init_vregs
  la s1, buffer
  la a0, masks
  vsetvli t0, x0, e8, m1, ta, ma
  vlm.v v0, (a0)

  csrwi vxrm, 0
  vsmul_case 8, m1, 0x80, 1, 2, 3, 4, 5, 6, 7, 0
  csrwi vxrm, 1
  vsmul_case 16, m1, 0x8000, 8, 9, 10, 11, 12, 13, 14, 20
  csrwi vxrm, 3
  vsmul_case 32, m2, 0x80000000, 16, 18, 20, 22, 24, 26, 28, 40

  dump_and_exit

  .data
  .balign 64
masks:
  .rept 16
  .byte 0xa5, 0x3c
  .endr

  case_data
