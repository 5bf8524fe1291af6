#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s0, guard
  la s1, buffer
  la s2, results

  # eight beats from the guard page, beat 2 with DECERR and beat 5 with SLVERR
  li t1, 64
  vsetvli t0, t1, e32, m2, ta, ma
  vle32.v v4, (s0)
  csrr t0, vxsat
  lw t0, 0(s1)
  csrr a3, SCP_CSR_SCPBUSERR
  sw a3, 0(s2)
  csrr a3, SCP_CSR_SCPBUSADDR
  sw a3, 4(s2)

  # a second error while ERR is set is not recorded
  addi a1, s0, 1024
  vl1re32.v v8, (a1)
  csrr t0, vxsat
  lw t0, 0(s1)
  csrr a3, SCP_CSR_SCPBUSERR
  sw a3, 8(s2)
  csrr a3, SCP_CSR_SCPBUSADDR
  sw a3, 12(s2)

  # a write with bit 0 clear has no effect, and one with bit 0 set clears
  csrwi SCP_CSR_SCPBUSERR, 0
  csrr a3, SCP_CSR_SCPBUSERR
  sw a3, 16(s2)
  csrwi SCP_CSR_SCPBUSERR, 1
  csrr a3, SCP_CSR_SCPBUSERR
  sw a3, 20(s2)
  csrr a3, SCP_CSR_SCPBUSADDR
  sw a3, 24(s2)

  # a store whose B response is SLVERR
  li t1, 2048
  add a1, s1, t1
  vs1r.v v4, (a1)
  lw t0, 0(s1)
  csrr a3, SCP_CSR_SCPBUSERR
  sw a3, 28(s2)
  csrr a3, SCP_CSR_SCPBUSADDR
  sw a3, 32(s2)

  dump_and_exit

  .data
  .balign 64
results:
  .space 36

  case_data
