#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1

  # only the last accumulator overflows, after the consumer has chained on the first 31 EGs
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
  li t2, 0x7fff0000
trap_dot:
  SCP_VQDOT_VX(8, 16, t2, 1)
  vadd.vv v24, v8, v8
  vxor.vv v0, v24, v16

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
