#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  la s0, guard
  vsetivli t0, 16, e32, m1, tu, mu
#ifdef INDEXED
  vmv.v.i v2, 12
first_access:
  vluxei32.v v3, (s0), v2
#else
first_access:
  vlseg3e32.v v3, (s0)
#endif
  init_vregs
  la s1, buffer
  vsetivli t0, 16, e32, m1, tu, mu
#ifdef INDEXED
  la t3, offsets
  vle32.v v6, (t3)
  vsoxei32.v v3, (s1), v6
  vloxei32.v v7, (s1), v6
  vadd.vv v8, v7, v3
#else
  vsseg3e32.v v8, (s1)
  addi a1, s1, 4
  vlseg3e32.v v12, (a1)
  vadd.vv v16, v12, v3
#endif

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

  .data
  .balign 64
offsets:
  .word 0, 8, 16, 24, 32, 40, 48, 56, 64, 72, 80, 88, 96, 104, 112, 120

  case_data
