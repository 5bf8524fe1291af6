#include "case.h"

// 0 vmul.vv e8 m4, 1 vmadd.vv e8 m4, 2 vwmacc.vv e8 m2, 3 vmul.vv e8 m8 with ta and ma
#ifndef FORM
#define FORM 0
#endif

.macro multiply vd
#if FORM == 0
  vmul.vv \vd, v4, v8, v0.t
#elif FORM == 1
  vmadd.vv \vd, v4, v8, v0.t
#elif FORM == 2
  vwmacc.vv \vd, v4, v8, v0.t
#else
  vmul.vv \vd, v8, v16, v0.t
#endif
.endm

.macro multiply_pair
#if FORM == 3
  multiply v8
  multiply v24
#else
  multiply v16
  multiply v20
#endif
.endm

  .text
  .globl _start
_start:
  init_vregs
#if FORM == 2
  li t1, 256
  vsetvli t0, t1, e8, m2, tu, mu
#elif FORM == 3
  li t1, 1024
  vsetvli t0, t1, e8, m8, ta, ma
#else
  li t1, 512
  vsetvli t0, t1, e8, m4, tu, mu
#endif

  # each scalar store waits for the unit to go idle
  la s0, buffer
  sw x0, 0(s0)
short_run:
  multiply_pair
  sw x0, 0(s0)
long_run:
  .rept 5
  multiply_pair
  .endr
  sw x0, 0(s0)
  dump_and_exit

  case_data
