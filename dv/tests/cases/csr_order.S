#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs

  # vxsat write and read against an older saturating instruction
  vsetvli t0, x0, e8, m8, ta, ma
  li t1, 127
  vmv.v.x v8, t1
  vsadd.vv v16, v8, v8
  csrwi vxsat, 0
  csrr s3, vxsat
  vsadd.vv v16, v8, v16
  csrr s4, vxsat
  la t2, buffer
  sw s3, 0(t2)
  sw s4, 4(t2)

  # a load from the guard page, allowed by region 3, then region 3 is closed behind it
  la s0, guard
  li t1, 256
  vsetvli t0, t1, e32, m8, ta, ma
  vle32.v v24, (s0)
  csrw SCP_CSR_SCPRPERM(3), x0
  vadd.vv v0, v24, v24

  # a trapping load followed by younger rounding-mode and trap-enable writes
  addi s0, s0, -40 * 4
  li t1, 64
  vsetvli t0, t1, e32, m2, tu, mu
  csrwi vxrm, 1
trap_load:
  vle32.v v2, (s0)
  csrwi vxrm, 2
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  vaadd.vv v4, v2, v6

  dump_and_exit

handler:
  log_trap
  csrr t0, vxrm
  csrr t1, SCP_CSR_SCPTRAP
  la t2, buffer
  sw t0, 8(t2)
  sw t1, 12(t2)
  open_guard
  mret

  case_data
