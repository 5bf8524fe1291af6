#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s1, buffer
  la s2, results

  # one beat each: a store whose B response errs and a load whose R beat errs
  li t1, 8
  vsetvli t0, t1, e32, m1, ta, ma
  li t0, 2048
  add a1, s1, t0
  li t0, 1024
  add a2, s1, t0
  vse32.v v4, (a1)
  vle32.v v8, (a2)
  csrr t5, SCP_CSR_SCPBUSADDR

  # reads spread over the cycles in which both errors arrive
  li t6, 32
1:
  csrr t5, SCP_CSR_SCPBUSERR
  addi t6, t6, -1
  bnez t6, 1b

  lw t0, 0(s1)
  csrr a3, SCP_CSR_SCPBUSERR
  sw a3, 0(s2)
  csrr a3, SCP_CSR_SCPBUSADDR
  sw a3, 4(s2)
  csrwi SCP_CSR_SCPBUSERR, 1
  csrr a3, SCP_CSR_SCPBUSERR
  sw a3, 8(s2)

  dump_and_exit

  .data
  .balign 64
results:
  .space 12

  case_data
