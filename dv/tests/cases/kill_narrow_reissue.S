#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s1, buffer
  addi s2, s1, 1400
  li s3, 0x01010101
  li s4, 17
  csrr t0, vxsat

  # With the overflow trap enabled the dot product answers after its last EG, so the illegal word
  # behind it traps about 40 cycles after the segment load has sent its 16 element reads.
  vsetvli t0, x0, e32, m8, ta, ma
  li t0, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t0
  SCP_VQDOT_VX(8, 16, s3, 1)
older:
  .insn r SCP_OPCODE_CUSTOM2, 2, 0, x1, x2, x3
  vsetvli t0, s4, e32, m1, ta, ma
young:
  vlseg4e32.v v28, (s2)

  dump_and_exit

  # the killed reads return while the handler runs, and the segment load is sent again after it
handler:
  log_trap
  skip_trapped
  mret

  case_data
