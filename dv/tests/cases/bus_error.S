#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s1, buffer
  la s2, results

  # the second beat of the load returns SLVERR
  li t1, 64
  vsetvli t0, t1, e32, m2, ta, ma
  vle32.v v4, (s1)
  vadd.vv v6, v4, v4
  csrr t0, vxsat
  csrr t1, SCP_CSR_SCPBUSERR
  csrr t2, SCP_CSR_SCPBUSADDR
  sw t1, 0(s2)
  sw t2, 4(s2)

  # write one to clear
  li t0, SCP_SCPBUSERR_ERR
  csrw SCP_CSR_SCPBUSERR, t0
  csrr t1, SCP_CSR_SCPBUSERR
  sw t1, 8(s2)

  # the store to the second page gets DECERR, which is left set
  li t0, 4096
  add t0, s1, t0
  vse32.v v6, (t0)
  # an overlapping load waits for the store's B response
  vle32.v v8, (t0)
  csrr t0, vxsat
  csrr t1, SCP_CSR_SCPBUSERR
  sw t1, 12(s2)

  dump_and_exit

  .data
  .balign 64
results:
  .space 16

  case_data
