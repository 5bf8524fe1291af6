#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li s1, 3

  # vd overlaps vs2 above its lowest register
  vsetvli t0, x0, e32, m4, ta, ma
illegal_rq_overlap:
  SCP_VRQ(5, 4, 8, s1, 1)
  # vd is the lowest register of vs2, which is allowed
legal_rq_overlap:
  SCP_VRQ(4, 4, 8, s1, 1)
  # masked with vd overlapping v0
illegal_dot_masked:
  SCP_VQDOT_VV(0, 4, 8, 0)
illegal_rq_masked:
  SCP_VRQ(0, 12, 16, s1, 0)
  # SEW other than 32
  vsetvli t0, x0, e16, m1, ta, ma
illegal_dot_sew:
  SCP_VQDOTU_VV(2, 3, 4, 1)
  vsetvli t0, x0, e32, m1, ta, ma
legal_dot:
  SCP_VQDOTUS_VX(2, 3, s1, 1)
  # custom-2 operand forms that are not assigned
illegal_custom_funct3_2:
  .insn r 0x5B, 2, 0, x2, x3, x4
illegal_custom_funct3_7:
  .insn r 0x5B, 7, 0, x2, x3, x4

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
