#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  la s0, guard
  li a2, 12
  vsetivli t0, 16, e32, m1, tu, mu
first_load:
  vlse32.v v2, (s0), a2
  init_vregs
  la s1, buffer
  vsetivli t0, 16, e32, m1, tu, mu
  li a2, -20
  addi a1, s0, 400
  vlse32.v v3, (a1), a2
  li a2, 20
  vsse32.v v3, (s1), a2
  vadd.vv v4, v3, v2

  dump_and_exit

handler:
  log_trap
  csrr t0, mcause
  li t1, 2
  beq t0, t1, 1f
  csrw SCP_CSR_SCPRBASE(2), x0
  li t0, -32
  csrw SCP_CSR_SCPRLIMIT(2), t0
  li t0, SCP_SCPRPERM_R | SCP_SCPRPERM_W
  csrw SCP_CSR_SCPRPERM(2), t0
  mret
1:
  skip_trapped
  mret

  case_data
