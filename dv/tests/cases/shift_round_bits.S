#include "case.h"

// Every scaling and narrowing right shift amount against each bit position of the source, under
// each vxrm: an element holds one set bit, alone or with the round bit of its shift, so that each
// bit below the round bit decides the rounding of some element on its own (round to odd from the
// bit alone, round to nearest even from the bit beside a set round bit and a clear kept bit).
// The results and the vxsat of each clip are written out before the register dump.

// 2 * width * width elements: for shift s and bit p, 1 << p, then 1 << p | 1 << (s - 1)
.macro bit_values width, directive
  .set s, 0
  .rept \width
    .set p, 0
    .rept \width
      \directive 1 << p
      .if s
        \directive (1 << p) | (1 << (s - 1))
      .else
        \directive 1 << p
      .endif
      .set p, p + 1
    .endr
    .set s, s + 1
  .endr
.endm

// the shift s of each element of bit_values, as elements of the given size
.macro shift_values width, directive
  .set s, 0
  .rept \width
    .rept 2 * \width
      \directive s
    .endr
    .set s, s + 1
  .endr
.endm

// store v24 to the results and advance s0 by the given bytes
.macro keep bytes, store
  \store v24, (s0)
  li t0, \bytes
  add s0, s0, t0
.endm

// log vxsat after a clip, then clear it
.macro keep_vxsat
  csrr t1, vxsat
  sw t1, 0(s6)
  addi s6, s6, 4
  csrwi vxsat, 0
.endm

// the values into vs2 and their shift amounts into vs1
.macro operands values, shifts, vs2, vs1, load
  la a0, \values
  \load \vs2, (a0)
  la a0, \shifts
  \load \vs1, (a0)
.endm

// both scaling shifts of vs2 by vs1, each kept
.macro scaling_shifts vs2, vs1, bytes, store
  vssrl.vv v24, \vs2, \vs1
  keep \bytes, \store
  vssra.vv v24, \vs2, \vs1
  keep \bytes, \store
.endm

// both clips of v8 by vs1, each kept with its vxsat
.macro clips vs1, bytes, store
  vnclipu.wv v24, v8, \vs1
  keep \bytes, \store
  keep_vxsat
  vnclip.wv v24, v8, \vs1
  keep \bytes, \store
  keep_vxsat
.endm

  .text
  .globl _start
_start:
  init_vregs
  la s0, results
  la s6, saturation
  li s1, 0
each_vxrm:
  csrw vxrm, s1

  # SEW 8, 128 elements
  vsetvli t0, x0, e8, m1, ta, ma
  operands values8, shifts8, v1, v2, vle8.v
  scaling_shifts v1, v2, 128, vse8.v

  # SEW 16, 512 elements, and the clips of the same values to SEW 8
  vsetvli t0, x0, e16, m8, ta, ma
  operands values16, shifts16, v8, v16, vle16.v
  scaling_shifts v8, v16, 1024, vse16.v
  vsetvli t0, x0, e8, m4, ta, ma
  la a0, narrow_shifts16
  vle8.v v16, (a0)
  clips v16, 512, vse8.v

  # SEW 32, 2048 elements in eight passes of 256, and the clips to SEW 16
  la s3, values32
  la s4, shifts32
  la s5, narrow_shifts32
  li s2, 8
each_pass:
  vsetvli t0, x0, e32, m8, ta, ma
  vle32.v v8, (s3)
  vle32.v v16, (s4)
  scaling_shifts v8, v16, 1024, vse32.v
  vsetvli t0, x0, e16, m4, ta, ma
  vle16.v v16, (s5)
  clips v16, 512, vse16.v
  addi s3, s3, 1024
  addi s4, s4, 1024
  addi s5, s5, 512
  addi s2, s2, -1
  bnez s2, each_pass

  addi s1, s1, 1
  li t0, 4
  blt s1, t0, each_vxrm

  li a0, 1
  la a1, results
  sub a2, s0, a1
  li a7, 64
  ecall
  li a0, 1
  la a1, saturation
  sub a2, s6, a1
  li a7, 64
  ecall
  dump_and_exit

  case_data

  .data
  .balign 64
values8:
  bit_values 8, .byte
shifts8:
  shift_values 8, .byte
values16:
  bit_values 16, .half
shifts16:
  shift_values 16, .half
narrow_shifts16:
  shift_values 16, .byte
values32:
  bit_values 32, .word
shifts32:
  shift_values 32, .word
narrow_shifts32:
  shift_values 32, .half

  .bss
  .balign 64
results:
  .space 4 * (256 + 2048 + 1024 + 8 * 3072)
saturation:
  .space 4 * 18 * 4
