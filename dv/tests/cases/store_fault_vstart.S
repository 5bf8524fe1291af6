#include "case.h"

// Element vstart of every store lands on FAULT_BASE, in a page that no region opens. Under SEGMENT
// the stores are vssseg2e16 placed two bytes lower, so field 0 is in the open page below and
// field 1 faults.
#define FAULT_BASE 0x50000
#ifdef SEGMENT
#define FIELD_OFFSET 2
#else
#define FIELD_OFFSET 0
#endif

.macro fault_case index, start, stride
  li a0, 0x40000
  li a1, 12
  li t1, 256
  vsetvli t0, t1, e32, m8, ta, ma
busy_\index:
  vlse32.v v8, (a0), a1

  li a2, FAULT_BASE - FIELD_OFFSET - \start * \stride
  li a3, \stride
  li t1, 40
  vsetvli t0, t1, e16, m1, ta, ma
  csrwi vstart, \start
fault_\index:
#ifdef SEGMENT
  vssseg2e16.v v16, (a2), a3
#else
  vsse16.v v16, (a2), a3
#endif
.endm

  .text
  .globl _start
_start:
  install_handler
  init_vregs

  fault_case 0, 4, 0
  fault_case 1, 17, 0
  fault_case 2, 4, 0x4000
  fault_case 3, 17, 0x1000
  fault_case 4, 4, -0x40
  vadd.vv v20, v8, v9
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
