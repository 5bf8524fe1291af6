#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s1, buffer
  li t1, 1024
  add s3, s1, t1
  li t1, 64
  vsetvli t0, t1, e32, m2, ta, ma

  # the first beat of the buffer returns SLVERR
  vle32.v v4, (s1)
  csrr t0, vxsat
status_set:
  csrr t1, SCP_CSR_SCPBUSERR

  # every write whose bit 0 comes out clear leaves the status alone
  li t3, SCP_SCPBUSERR_ERR
  csrrc t1, SCP_CSR_SCPBUSERR, t3
  csrrci t1, SCP_CSR_SCPBUSERR, 1
  csrrw t1, SCP_CSR_SCPBUSERR, x0
  li t3, 0xe
  csrrw t1, SCP_CSR_SCPBUSERR, t3
  csrrwi t1, SCP_CSR_SCPBUSERR, 0x1e
  csrrs t1, SCP_CSR_SCPBUSERR, x0
  csrrc t1, SCP_CSR_SCPBUSERR, x0
  csrrsi t1, SCP_CSR_SCPBUSERR, 0
  csrrci t1, SCP_CSR_SCPBUSERR, 0
status_kept:
  csrr t1, SCP_CSR_SCPBUSERR
  csrr t2, SCP_CSR_SCPBUSADDR

  # csrrs writes old | x, and the set ERR makes bit 0 of that one
  li t3, SCP_SCPBUSERR_WRITE
  csrrs t1, SCP_CSR_SCPBUSERR, t3
status_cleared_by_set:
  csrr t1, SCP_CSR_SCPBUSERR
  csrr t2, SCP_CSR_SCPBUSADDR

  # DECERR at buffer + 1024, then SLVERR again, which must not replace it
  vle32.v v6, (s3)
  csrr t0, vxsat
  vle32.v v4, (s1)
  csrr t0, vxsat
status_sticky:
  csrr t1, SCP_CSR_SCPBUSERR
  csrr t2, SCP_CSR_SCPBUSADDR

  # the immediate forms of set and clear also write bit 0 as one
  csrrsi t1, SCP_CSR_SCPBUSERR, 4
status_cleared_by_seti:
  csrr t1, SCP_CSR_SCPBUSERR
  vle32.v v4, (s1)
  csrr t0, vxsat
  csrrci t1, SCP_CSR_SCPBUSERR, 2
status_cleared_by_cleari:
  csrr t1, SCP_CSR_SCPBUSERR
  vle32.v v6, (s3)
  csrr t0, vxsat
  li t3, 0xc
  csrrc t1, SCP_CSR_SCPBUSERR, t3
status_cleared_by_clear:
  csrr t1, SCP_CSR_SCPBUSERR

  # left set at the end, with o_irq_buserr high
  vle32.v v4, (s1)
  csrr t0, vxsat
status_left:
  csrr t1, SCP_CSR_SCPBUSERR
  exit_code 0

  case_data
