#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  la s0, guard
  la s1, buffer

  # the first instruction after reset is a load, which faults because every region is disabled
first_load:
  vl2re32.v v2, (s0)
  vs2r.v v2, (s1)
  init_vregs
  li t1, 40
  vsetvli t0, t1, e32, m2, tu, mu
  addi a1, s0, 36
  vle32.v v4, (a1)
  vadd.vv v6, v4, v4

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
