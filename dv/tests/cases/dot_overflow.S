#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1

  li t1, 32
  vsetvli t0, t1, e32, m1, tu, mu
  li t2, 0x7f7f7f7f
  vmv.v.x v2, t2
  li t2, 0x7fff0000
  vmv.v.x v1, t2
  vmv.v.i v3, 0

  # overflow at the first element
  vmv.v.x v4, t2
  vsetivli t0, 1, e32, m1, tu, mu
  li s3, 0x7fffffff
  vmv.v.x v4, s3
  li t1, 32
  vsetvli t0, t1, e32, m1, tu, mu
dot_clean:
  SCP_VQDOT_VV(3, 2, 2, 1)
dot_first:
  SCP_VQDOT_VX(4, 2, t2, 1)

  # overflow at the last element, with the trap enabled again
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  vmv.v.x v5, s3
  li t1, 31
  vsetvli t0, t1, e32, m1, tu, mu
  vmv.v.i v5, 0
  li t1, 32
  vsetvli t0, t1, e32, m1, tu, mu
dot_last:
  SCP_VQDOTU_VX(5, 2, t2, 1)
  vadd.vv v6, v5, v4

  dump_and_exit

handler:
  log_trap
  li t0, SCP_CAUSE_DOT_OVERFLOW
  bne t3, t0, 1f
  # resume with the trap disabled, so the rest of the instruction wraps
  csrw SCP_CSR_SCPTRAP, x0
  mret
1:
  skip_trapped
  mret

  case_data
