#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s1, buffer
  li t1, SCP_SCPTRAP_DOTOVF | SCP_SCPTRAP_RQSAT
  csrw SCP_CSR_SCPTRAP, t1

  # a trap-enabled dot product behind a long load
  li t1, 256
  vsetvli t0, t1, e32, m8, ta, ma
  vle32.v v16, (s1)
  vsetvli t0, x0, e32, m1, ta, ma
  li t2, 0x7f7f7f7f
  vmv.v.x v2, t2
  li t2, 0x7fffffff
  vmv.v.x v1, t2
dot_trap:
  SCP_VQDOT_VX(1, 2, t2, 1)
  vadd.vv v3, v1, v1

  # a load trap with younger instructions in flight
  la s0, guard
  addi s0, s0, -96
  li t1, 128
  vsetvli t0, t1, e32, m4, ta, ma
  vle32.v v24, (s1)
load_trap:
  vle32.v v4, (s0)
  vadd.vv v8, v4, v4
  vadd.vv v12, v8, v24
  vsub.vv v16, v12, v4
  vxor.vv v20, v16, v8
  vadd.vi v28, v20, 1
  vor.vv v0, v28, v24

  dump_and_exit

handler:
  csrr t6, vstart
  log_trap
  li t0, SCP_CAUSE_LOAD_ACCESS
  bne t3, t0, 1f
  open_guard
  mret
1:
  skip_trapped
  mret

  case_data
