#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s1, after_guard
  la s2, buffer
  li s3, 8
  li s4, -7

  # indices inside the 1 KB after the guard page
  li t1, 64
  vsetvli t0, t1, e32, m2, ta, ma
  vid.v v4
  vsll.vi v4, v4, 4
  li t1, 256
  vsetvli t0, t1, e32, m8, ta, ma
  li t2, 0x40000000
  vmv.v.x v16, t2
  li t2, 31
  vmv.v.x v24, t2

  # loads and a store inside one permitting region, each alone in the unit, since the core waits
  # for every response before a scalar instruction
  csrr a4, vxsat
  mv a5, a4
early_load:
  vle32.v v8, (s1)
  csrr a4, vxsat
  mv a5, a4
  li t1, 16
  vsetvli t0, t1, e32, m1, ta, ma
early_strided:
  vlse32.v v10, (s1), s3
  csrr a4, vxsat
  mv a5, a4
early_indexed:
  vluxei32.v v12, (s1), v4
  csrr a4, vxsat
  mv a5, a4
early_store:
  vse32.v v10, (s2)
  csrr a4, vxsat
  mv a5, a4

  # instructions that cannot trap and return no scalar result
early_divide:
  vdivu.vv v14, v10, v12
  csrr a4, vxsat
  mv a5, a4
  li t1, 256
  vsetvli t0, t1, e32, m8, ta, ma
  li t2, 0x01010101
early_dot:
  SCP_VQDOT_VX(8, 16, t2, 1)
  csrr a4, vxsat
  mv a5, a4
early_requantize:
  SCP_VRQ(0, 8, 16, s4, 1)
  csrr a4, vxsat
  mv a5, a4

  # with its trap enabled the requantize answers only after its last EG
  li t1, SCP_SCPTRAP_RQSAT
  csrw SCP_CSR_SCPTRAP, t1
late_requantize:
  SCP_VRQ(4, 8, 16, s4, 1)
  csrr a4, vxsat
  mv a5, a4

  dump_and_exit

  case_data
