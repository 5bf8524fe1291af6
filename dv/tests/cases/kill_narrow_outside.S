#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs

  # region 0 covers the buffer only, so the segment load at address 1400 faults
  la s1, buffer
  csrw SCP_CSR_SCPRBASE(0), s1
  li t1, 4064
  add t0, s1, t1
  csrw SCP_CSR_SCPRLIMIT(0), t0
  li s2, 1400
  li s3, 17
  li s4, 0x12345
  vsetvli t0, s3, e32, m1, ta, ma
  csrwi SCP_CSR_SCPTRAP, SCP_SCPTRAP_DOTOVF

  # The scalar illegal instruction sends the core through the handler first, so the vector words
  # below go out back to back. The illegal custom word traps behind the requantize and dot-product
  # chain while the segment load is in the unit.
scalar:
  .word 0
  SCP_VRQ(27, 16, 4, s1, 1)
  SCP_VRQ(16, 15, 27, s4, 1)
  SCP_VQDOT_VX(16, 0, x0, 1)
older:
  .insn r SCP_OPCODE_CUSTOM2, 2, 0, x1, x2, x3
young:
  vlseg4e32.v v28, (s2)

  csrw SCP_CSR_SCPRBASE(0), x0
  li t0, -32
  csrw SCP_CSR_SCPRLIMIT(0), t0
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
