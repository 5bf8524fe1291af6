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
  li s5, 256
  la a1, store_area

  # a clear dot product and then a trapping one, each with the window full behind it of
  # stores, which take a window entry but no register and wait for the dot product's response
  csrr a4, vxsat
dot_clear:
  SCP_VQDOT_VX(24, 16, t2, 1)
  vsetivli x0, 8, e32, m1, ta, ma
  .rept 19
  vse32.v v2, (a1)
  .endr
  # every store above finishes before the next dot product, so its window is full of younger ones
  csrr a5, vxsat
  vsetvli x0, s5, e32, m8, tu, mu
dot_trap:
  SCP_VQDOT_VX(8, 16, t2, 1)
  vsetivli x0, 8, e32, m1, ta, ma
  .rept 19
  vse32.v v4, (a1)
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
store_area:
  .rept 8
  .word 0
  .endr

  case_data
