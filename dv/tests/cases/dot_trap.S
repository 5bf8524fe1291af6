#include "case.h"

#ifndef INACTIVE_INDEX
#define INACTIVE_INDEX 1000
#endif

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  la a0, masks
  vsetvli t0, x0, e8, m1, ta, ma
  vlm.v v0, (a0)

  # each element gains 508, which overflows only the accumulators at the top of int32
  li t1, 256
  vsetvli t0, t1, e32, m8, tu, mu
  la a0, accumulators
  vle32.v v8, (a0)
  li t2, 0x7f7f7f7f
  vmv.v.x v16, t2
  li t2, 0x01010101
dot:
#ifdef MASKED
  SCP_VQDOT_VX(8, 16, t2, 0)
#else
  SCP_VQDOT_VX(8, 16, t2, 1)
#endif
  vadd.vv v24, v8, v16

  dump_and_exit

handler:
  log_trap
  # resume with the trap disabled, so the rest of the group wraps
  csrw SCP_CSR_SCPTRAP, x0
  mret

  .data
  .balign 64
accumulators:
  .set index, 0
  .rept 256
  .if index == FAULT_INDEX || index == INACTIVE_INDEX
  .word 0x7fffffff
  .else
  .word index * 1000 - 100000
  .endif
  .set index, index + 1
  .endr
masks:
  .set index, 0
  .rept 32
  .if index == INACTIVE_INDEX / 8
  .byte 0xff & ~(1 << (INACTIVE_INDEX % 8))
  .else
  .byte 0xff
  .endif
  .set index, index + 1
  .endr

  case_data
