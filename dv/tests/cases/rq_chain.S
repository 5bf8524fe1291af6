#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  li s2, -7
  li t1, 128
  vsetvli x0, t1, e32, m4, ta, ma
  li t2, 0x40000000
  vmv.v.x v16, t2
  vmv.v.i v20, 12

  csrr a4, vxsat
dot:
  SCP_VQDOT_VV(8, 4, 12, 1)
requantize:
  SCP_VRQ(24, 8, 16, s2, 1)

  dump_and_exit

  case_data
