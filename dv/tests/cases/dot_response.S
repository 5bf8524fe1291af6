#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  li t1, 256
  vsetvli t0, t1, e32, m8, tu, mu
  la a0, accumulators
  vle32.v v8, (a0)
  li t2, 0x7f7f7f7f
  vmv.v.x v16, t2
  li t2, 0x01010101

  # a clear dot product and then a trapping one, each with the window full behind it of
  # scalar moves, which take no register
  csrr a4, vxsat
dot_clear:
  SCP_VQDOT_VX(24, 16, t2, 1)
  .rept 20
  vmv.x.s x0, v2
  .endr
dot_trap:
  SCP_VQDOT_VX(8, 16, t2, 1)
  .rept 20
  vmv.x.s x0, v3
  .endr

  dump_and_exit

handler:
  log_trap
  csrw SCP_CSR_SCPTRAP, x0
  mret

  .data
  .balign 64
accumulators:
  .rept 255
  .word 0
  .endr
  .word 0x7fffffff

  case_data
