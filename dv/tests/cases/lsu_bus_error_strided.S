#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s1, buffer
  la s2, results

  # element 2 of the strided store gets SLVERR
  li t1, 16
  vsetvli t0, t1, e32, m1, ta, ma
  li a2, 64
  vsse32.v v4, (s1), a2
  # a younger load waits for every B response of a strided store
  vle32.v v8, (s1)
  csrr t0, vxsat
  csrr t1, SCP_CSR_SCPBUSERR
  csrr t2, SCP_CSR_SCPBUSADDR
  sw t1, 0(s2)
  sw t2, 4(s2)
  li t0, SCP_SCPBUSERR_ERR
  csrw SCP_CSR_SCPBUSERR, t0

  # element 7 of a byte store with a negative stride gets DECERR, and element 9 SLVERR after it
  li t1, 40
  vsetvli t0, t1, e8, m1, ta, ma
  li t0, 4096 + 200
  add a1, s1, t0
  li a2, -5
  vsse8.v v5, (a1), a2
  vle8.v v9, (s1)
  csrr t0, vxsat
  csrr t1, SCP_CSR_SCPBUSERR
  csrr t2, SCP_CSR_SCPBUSADDR
  sw t1, 8(s2)
  sw t2, 12(s2)
  li t0, SCP_SCPBUSERR_ERR
  csrw SCP_CSR_SCPBUSERR, t0

  # element 3 of a strided load gets SLVERR on R, and its data is used as received
  li t1, 16
  vsetvli t0, t1, e32, m1, ta, ma
  li a2, 64
  vlse32.v v10, (s1), a2
  vadd.vv v11, v10, v10
  csrr t0, vxsat
  csrr t1, SCP_CSR_SCPBUSERR
  csrr t2, SCP_CSR_SCPBUSADDR
  sw t1, 16(s2)
  sw t2, 20(s2)

  dump_and_exit

  .data
  .balign 64
results:
  .space 24

  case_data
