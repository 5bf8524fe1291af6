#include "case.h"

#if LMUL == 8
#define OUTPUT x2
#else
#define OUTPUT x24
#endif

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t1, SCP_SCPTRAP_RQSAT
  csrw SCP_CSR_SCPTRAP, t1
  csrwi vxrm, 0

  # a half multiplier, a shift of 4 and a zero point of 3 keep every output in range but one
  li t1, 32 * LMUL
  vsetvli x0, t1, e32, m8, ta, ma
  la a0, accumulators
  vle32.v v8, (a0)
  li t2, 0x40000000
  vmv.v.x v16, t2
  vmv.v.i v24, 4
  li s2, 3
#if LMUL == 8
  vsetvli x0, t1, e32, m8, tu, mu
#else
  vsetvli x0, t1, e32, m4, tu, mu
  vmv.v.i v20, 4
#endif
  csrr a4, vxsat
requantize:
  .insn r4 SCP_OPCODE_CUSTOM2, SCP_FUNCT3_RQ, 1, OUTPUT, x16, x8, s2
#ifdef CONSUMER
  vsetvli x0, t1, e8, m2, ta, ma
  vadd.vv v4, v2, v2
  vxor.vv v6, v4, v2
#endif

  dump_and_exit

handler:
  log_trap
  # resume with the trap disabled, so the saturation sets vxsat
  csrw SCP_CSR_SCPTRAP, x0
  mret

  .data
  .balign 64
accumulators:
  .set index, 0
  .rept 256
  .if index == FAULT_INDEX
  .word 0x7fffffff
  .else
  .word index * 8 - 1000
  .endif
  .set index, index + 1
  .endr

  case_data
