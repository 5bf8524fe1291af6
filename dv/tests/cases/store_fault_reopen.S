#include "case.h"

// the trapping store: strided by default, SEGMENT for vssseg2e16, UNIT_SEGMENT for vsseg3e16
#define FAULT_BASE 0x50000
#define FAULT_LIMIT 0x50FE0
#define STORE_STRIDE 0x2A

  .text
  .globl _start
_start:
  install_handler
  init_vregs
#ifdef MASKED
  vsetvli t0, x0, e8, m1, ta, ma
  vor.vi v0, v0, 1
#endif

  # a long strided load keeps the element engine busy
  li a0, 0x40000
  li a1, 12
  li t1, 256
  vsetvli t0, t1, e32, m8, ta, ma
busy_load:
  vlse32.v v8, (a0), a1

  li a2, FAULT_BASE
  li a3, STORE_STRIDE
  li t1, 40
  vsetvli t0, t1, e16, m1, ta, ma
trap_store:
#if defined(SEGMENT)
  vssseg2e16.v v16, (a2), a3
#elif defined(UNIT_SEGMENT)
  vsseg3e16.v v16, (a2)
#elif defined(MASKED)
  vsse16.v v16, (a2), a3, v0.t
#else
  vsse16.v v16, (a2), a3
#endif
  vadd.vv v20, v8, v9
  dump_and_exit

handler:
  # open the region before any scalar store, which would wait for the unit to drain
  csrwi vstart, 0
  li t0, FAULT_BASE
  csrw SCP_CSR_SCPRBASE(4), t0
  li t0, FAULT_LIMIT
  csrw SCP_CSR_SCPRLIMIT(4), t0
  li t0, SCP_SCPRPERM_R | SCP_SCPRPERM_W
reopen:
  csrw SCP_CSR_SCPRPERM(4), t0
  log_trap
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

  case_data
