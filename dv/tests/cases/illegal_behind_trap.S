#include "case.h"

#ifndef WORD
#error WORD must give the illegal instruction word
#endif
#ifndef ELEMENT
#define ELEMENT 20
#endif
#ifndef LEAD
#define LEAD 0
#endif

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la a1, guard

#if KIND == 0
  # faults at element 0 in the address check
  li t1, 8
  vsetvli t0, t1, e32, m1, ta, ma
lead:
  .rept LEAD
  vsetvli t0, t1, e32, m1, ta, ma
  .endr
trap:
  vle32.v v8, (a1)
#elif KIND == 1
  # a strided store whose element ELEMENT is the first in the guard page
  li t1, 32
  vsetvli t0, t1, e32, m1, ta, ma
  addi a1, a1, -4 * ELEMENT
  li a2, 4
trap:
  vsse32.v v8, (a1), a2
#elif KIND == 2
  # a dot product that overflows at element 200
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  li t1, 256
  vsetvli t0, t1, e32, m8, tu, mu
  la a0, accumulators
  vle32.v v8, (a0)
  li t2, 0x7f7f7f7f
  vmv.v.x v16, t2
  li t2, 0x01010101
trap:
  SCP_VQDOT_VX(8, 16, t2, 1)
#elif KIND == 4
  # a fault-only-first load that trims vl to ELEMENT
  li t1, 32
  vsetvli t0, t1, e32, m1, ta, ma
  addi a1, a1, -4 * ELEMENT
trap:
  vle32ff.v v8, (a1)
#elif KIND == 5
  # a fault-only-first load that faults at element 0
  li t1, 32
  vsetvli t0, t1, e32, m1, ta, ma
trap:
  vle32ff.v v8, (a1)
#else
  # a strided load whose element ELEMENT is the first in the guard page
  li t1, 32
  vsetvli t0, t1, e32, m1, ta, ma
  addi a1, a1, -4 * ELEMENT
  li a2, 4
trap:
  vlse32.v v8, (a1), a2
#endif

  .rept FILLERS
  vadd.vv v24, v16, v16
  .endr
illegal:
  .word WORD
  vadd.vv v24, v16, v16
  dump_and_exit

handler:
  log_trap
  csrw SCP_CSR_SCPTRAP, x0
  skip_trapped
  mret

  .data
  .balign 64
accumulators:
  .set index, 0
  .rept 256
  .if index == 200
  .word 0x7fffffff
  .else
  .word index * 1000 - 100000
  .endif
  .set index, index + 1
  .endr

  case_data
