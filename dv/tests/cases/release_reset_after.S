#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  la s0, after_guard

  # every region is disabled after reset, so the first instruction faults and runs again
first_load:
  vl8re32.v v8, (s0)
  init_vregs

  # each group is written twice, so that every physical register is given out again
  vsetvli t0, x0, e32, m8, ta, ma
  vadd.vv v0, v8, v16
  vxor.vv v8, v0, v24
  vsub.vv v16, v8, v0
  vadd.vv v24, v16, v8
  vmul.vv v0, v24, v8
  vand.vv v8, v0, v16
  vor.vv v16, v8, v24
  vadd.vv v24, v16, v0

  dump_and_exit

handler:
  log_trap
  csrw SCP_CSR_SCPRBASE(2), x0
  li t0, -32
  csrw SCP_CSR_SCPRLIMIT(2), t0
  li t0, SCP_SCPRPERM_R | SCP_SCPRPERM_W
  csrw SCP_CSR_SCPRPERM(2), t0
  mret

  case_data
