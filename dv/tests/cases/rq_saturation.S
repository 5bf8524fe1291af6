#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t1, SCP_SCPTRAP_RQSAT
  csrw SCP_CSR_SCPTRAP, t1
  csrwi vxrm, 0

  li t1, 32
  vsetvli t0, t1, e32, m1, tu, mu
  # accumulators, Q31 multipliers and shifts
  li t2, 1000
  vmv.v.x v8, t2
  li t2, 0x40000000
  vmv.v.x v10, t2
  vmv.v.i v11, 4
  li s1, 0

  # the most negative accumulator times the most negative multiplier saturates vsmul at element 0
  vsetivli t0, 1, e32, m1, tu, mu
  li t2, 0x80000000
  vmv.v.x v8, t2
  vmv.v.x v10, t2
  li t1, 32
  vsetvli t0, t1, e32, m1, tu, mu
rq_first:
  SCP_VRQ(12, 8, 10, s1, 1)

  # a large accumulator saturates the narrowing in the last element only
  li t1, SCP_SCPTRAP_RQSAT
  csrw SCP_CSR_SCPTRAP, t1
  li t2, 0x1000000
  vmv.v.x v14, t2
  li t1, 31
  vsetvli t0, t1, e32, m1, tu, mu
  li t2, 1000
  vmv.v.x v14, t2
  li t1, 32
  vsetvli t0, t1, e32, m1, tu, mu
  li s1, 3
rq_last:
  SCP_VRQ(16, 14, 10, s1, 1)
  csrwi vxrm, 3
  vadd.vv v17, v16, v16

  dump_and_exit

handler:
  log_trap
  li t0, SCP_CAUSE_RQ_SATURATION
  bne t3, t0, 1f
  # resume with the trap disabled, so the rest of the group saturates into vxsat
  csrw SCP_CSR_SCPTRAP, x0
  mret
1:
  skip_trapped
  mret

  case_data
