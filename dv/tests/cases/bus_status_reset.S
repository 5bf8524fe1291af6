#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s1, buffer
  csrwi vxrm, 3
  li t0, SCP_SCPTRAP_RQSAT | SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t0
  li t1, 256
  vsetvli t0, t1, e8, m2, ta, mu
  li t1, 127
  vmv.v.x v8, t1
  vsadd.vv v8, v8, v8

  # the first beat of the buffer returns SLVERR, and the later loads keep the bus busy
  li t1, 256
  vsetvli t0, t1, e32, m8, ta, ma
  vle32.v v8, (s1)
  csrr t0, vxsat
traffic:
  .rept 8
  vle32.v v16, (s1)
  vle32.v v24, (s1)
  .endr
  csrr t0, vxsat
  exit_code 0

  case_data
