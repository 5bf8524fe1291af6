#include "case.h"

#ifndef VARIANT
#define VARIANT 0
#endif

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t3, 16

#if VARIANT == 0
  # 1,024 single-byte reads at the window head and fifteen mask counts behind them fill the window, so
  # the add waits in the decode register while the vsetvli behind it is answered from decode
  li t1, 1024
  vsetvli t0, t1, e8, m8, ta, ma
  li a0, 0x10000
  li a1, 5
busy_load:
  vlse8.v v8, (a0), a1
  vsetvli t0, x0, e8, m1, ta, ma
  .rept 15
  vcpop.m t2, v5
  .endr
older:
  vadd.vv v7, v5, v6
probe:
  vsetvli t0, t3, e8, m1, ta, ma
  vadd.vv v4, v5, v6
#else
  # a dot product that overflows late, with a vsetvli behind it that decode applies before the trap
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  li t1, 256
  vsetvli t0, t1, e32, m8, tu, mu
  la a0, accumulators
  vle32.v v8, (a0)
  li t2, 0x7f7f7f7f
  vmv.v.x v16, t2
  li t2, 0x01010101
dot:
  SCP_VQDOT_VX(8, 16, t2, 1)
younger_vset:
  vsetvli t0, t3, e8, m1, ta, ma
  vadd.vv v24, v8, v16
#endif
  dump_and_exit

handler:
  log_trap
  csrr t4, vl
  csrr t5, vtype
  la t6, buffer
  sw t4, 0(t6)
  sw t5, 4(t6)
  csrw SCP_CSR_SCPTRAP, x0
  mret

  .data
  .balign 64
accumulators:
  .set index, 0
  .rept 256
  .if index == 200
  .word 0x7fffffff
  .else
  .word index * 1000 - 100000
  .endif
  .set index, index + 1
  .endr

  case_data
