#include "case.h"

#define JOIN(a, b) a##b
#define NAME(a, b) JOIN(a, b)
#define ELEMENT NAME(e, SEW)

.macro keep vd, regs
  vs\regs\()r.v v\vd, (s7)
  addi s7, s7, 128 * \regs
.endm

// every destination is the lowest part of its vs2 group, and vs1 (v4) and the mask (v0) stay clear of it
.macro in_place lmul, avl, tail, inactive, vxrm, regs
  init_vregs
  csrwi vxrm, \vxrm
  li t1, \avl
  vsetvli x0, t1, ELEMENT, \lmul, \tail, \inactive
  vnsrl.wv v8, v8, v4
  keep 8, \regs
  vnsrl.wx v16, v16, s2, v0.t
  keep 16, \regs
  vnsrl.wi v24, v24, 5
  keep 24, \regs
  vnsra.wv v8, v8, v4, v0.t
  keep 8, \regs
  vnsra.wx v16, v16, s3
  keep 16, \regs
  vnsra.wi v24, v24, 31
  keep 24, \regs
  vnclipu.wv v8, v8, v4
  keep 8, \regs
  vnclipu.wx v16, v16, s2
  keep 16, \regs
  vnclipu.wi v24, v24, 0, v0.t
  keep 24, \regs
  vnclip.wv v8, v8, v4
  keep 8, \regs
  vnclip.wx v16, v16, s3, v0.t
  keep 16, \regs
  vnclip.wi v24, v24, 1
  keep 24, \regs
.endm

  .text
  .globl _start
_start:
  la s7, results
  li s2, 0x5a5a5a53
  li s3, 0

#if SEW == 8
  in_place mf4, 29, ta, ma, 0, 1
#endif
  in_place mf2, 1024 / 4 / SEW, tu, mu, 1, 1
  in_place m1, 1024 / SEW - 3, ta, mu, 2, 1
  in_place m2, 2048 / SEW, tu, ma, 3, 2
  in_place m4, 4096 / SEW - 17, tu, mu, 0, 4

  li a0, 1
  la a1, results
  sub a2, s7, a1
  li a7, 64
  ecall
  dump_and_exit

  .bss
  .balign 64
results:
  .space 12 * (1 + 1 + 1 + 2 + 4) * 128

  case_data
