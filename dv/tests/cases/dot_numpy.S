#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  li s2, 0x80808080
  li s3, 0x7f80ff01
  li s4, 0x12fe807f
  li t1, 64
  vsetvli t0, t1, e32, m2, ta, ma
  vmv.v.x v20, s2

  li t1, 50
  vsetvli t0, t1, e32, m2, tu, mu
  SCP_VQDOT_VV(12, 8, 10, 1)
  SCP_VQDOTUS_VV(14, 8, 10, 1)
  SCP_VQDOTU_VV(16, 8, 10, 1)
  SCP_VQDOT_VX(18, 8, s3, 1)
  SCP_VQDOTUS_VX(22, 10, s4, 0)
  SCP_VQDOTU_VX(24, 10, s3, 1)

  # the most negative byte by itself in every form
  SCP_VQDOT_VV(26, 20, 20, 1)
  SCP_VQDOTUS_VV(28, 20, 20, 1)
  SCP_VQDOTU_VV(30, 20, 20, 1)
  SCP_VQDOT_VX(2, 20, s2, 0)
  SCP_VQDOTUS_VX(4, 20, s2, 1)
  SCP_VQDOTU_VX(6, 20, s2, 1)

  # accumulate onto a source, from inside EG 1
  li a7, 13
  csrw vstart, a7
  SCP_VQDOT_VV(12, 12, 8, 1)

  dump_and_exit

  case_data
