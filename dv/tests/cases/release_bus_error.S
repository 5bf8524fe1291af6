#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  vsetvli t0, x0, e32, m8, ta, ma
  la a1, after_guard
  la s2, buffer
  csrr a4, vxsat

  # the load's registers wait for its data, and its third beat returns SLVERR
pending_load:
  vle32.v v8, (a1)
overwrite:
  vmv.v.i v8, 1

  # these writers need the load's registers back
  vadd.vv v16, v24, v0
  vadd.vv v24, v16, v0
  vxor.vv v0, v16, v24
  vsub.vv v16, v0, v24
  vadd.vv v24, v16, v8
  vand.vv v0, v24, v16
  csrr a4, vxsat
  csrr t1, SCP_CSR_SCPBUSERR
  csrr t2, SCP_CSR_SCPBUSADDR
  sw t1, 0(s2)
  sw t2, 4(s2)

  dump_and_exit

  case_data
