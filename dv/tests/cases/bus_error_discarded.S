#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s1, buffer
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1

  # only the last accumulator overflows, long after the younger load has read its data
  li t1, 256
  vsetvli t0, t1, e32, m8, tu, mu
  li t3, 0x7fffffff
  vmv.v.x v8, t3
  li t1, 255
  vsetvli t0, t1, e32, m8, tu, mu
  vmv.v.i v8, 0
  li t1, 256
  vsetvli t0, t1, e32, m8, tu, mu
  li t2, 0x7f7f7f7f
  vmv.v.x v16, t2

  # an empty unit gives the load its registers at once, so it reads while the dot product runs
  csrr t0, vxsat
  li t2, 0x7fff0000
trap_dot:
  SCP_VQDOT_VX(8, 16, t2, 1)
discarded_load:
  vle32.v v24, (s1)
  vadd.vv v0, v24, v16

  csrr t0, vxsat
  csrr t0, SCP_CSR_SCPBUSERR
  dump_and_exit

handler:
  log_trap
handler_status:
  csrr t0, SCP_CSR_SCPBUSERR
  csrr t1, SCP_CSR_SCPBUSADDR
  skip_trapped
  mret

  case_data
