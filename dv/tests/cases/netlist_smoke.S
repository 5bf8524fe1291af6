#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t1, SCP_SCPTRAP_RQSAT
  csrw SCP_CSR_SCPTRAP, t1
  csrwi vxrm, 0

  # a half multiplier, a shift of 4 and a zero point of 3 keep every output in range but one
  li t1, 64
  vsetvli x0, t1, e32, m2, tu, mu
  la a0, accumulators
  vle32.v v8, (a0)
  li t2, 0x40000000
  vmv.v.x v16, t2
  vmv.v.i v18, 4
  li s2, 3
  li s3, 0x01ff0102
dot:
  SCP_VQDOT_VX(8, 4, s3, 1)
requantize:
  .insn r4 SCP_OPCODE_CUSTOM2, SCP_FUNCT3_RQ, 1, x24, x16, x8, s2
  la a1, buffer
  vse8.v v24, (a1)

  dump_and_exit

handler:
  log_trap
  # resume with the trap disabled, so the saturation sets vxsat
  csrw SCP_CSR_SCPTRAP, x0
  mret

  .data
  .balign 64
accumulators:
  .set index, 0
  .rept 64
  .if index == FAULT_INDEX
  .word 0x7fff0000
  .else
  .word index * 8 - 1000
  .endif
  .set index, index + 1
  .endr

  case_data
