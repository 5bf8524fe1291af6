#include "case.h"

  .text
  .globl _start
_start:
  la s0, buffer
  la s1, results
  li t0, 1024
  add a0, s0, t0
  li t0, 2048
  add a1, s0, t0
  li t1, 8
  li t2, 0x01010101
  li t4, 256
  li t5, 1
  vsetvli t0, t1, e32, m1, ta, ma
  vmv.v.i v1, 5
  vsetvli t0, t4, e32, m8, ta, ma
  la t0, accumulators
  vle32.v v16, (t0)
  vmv.v.x v24, t2
  li t0, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t0
  lw t3, 0(s0)

  # one erring beat, then a clear that waits for a dot product answered after its last EG
  vsetvli x0, t1, e32, m1, ta, ma
#ifdef WRITE_ERROR
  vse32.v v1, (a1)
#else
  vle32.v v8, (a0)
#endif
  vsetvli x0, t4, e32, m8, ta, ma
  SCP_VQDOT_VX(16, 24, t2, 1)
clear:
  csrrw a2, SCP_CSR_SCPBUSERR, t5
  sw a2, 0(s1)

  # read the status well after the error has settled
  vmv.v.i v8, 0
  lw t3, 0(s0)
  csrr a3, SCP_CSR_SCPBUSERR
  csrr a4, SCP_CSR_SCPBUSADDR
  sw a3, 4(s1)
  sw a4, 8(s1)
  exit_code 0

  .data
  .balign 64
results:
  .space 16
accumulators:
  .rept 256
  .word 0
  .endr

  case_data
