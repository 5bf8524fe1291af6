#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s1, after_guard
  li s2, 0x807f01fe
  li t1, 128
  vsetvli t0, t1, e32, m4, ta, ma

  csrr a4, vxsat
load_producer:
  vle32.v v4, (s1)
dot_after_load:
  SCP_VQDOT_VV(8, 4, 12, 1)

  csrr a4, vxsat
alu_producer:
  vadd.vv v4, v16, v20
dot_after_alu:
  SCP_VQDOTUS_VX(8, 4, s2, 1)

  # four dot products on one accumulator group
  csrr a4, vxsat
back_to_back:
  SCP_VQDOT_VV(24, 16, 20, 1)
  SCP_VQDOT_VV(24, 12, 16, 1)
  SCP_VQDOTU_VX(24, 20, s2, 1)
  SCP_VQDOTUS_VV(24, 4, 12, 1)

  dump_and_exit

  case_data
