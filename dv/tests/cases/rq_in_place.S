#include "case.h"

#if LMUL == 2
#define GROUP m2
#define SHIFTS v18
#define TOP v9
#elif LMUL == 4
#define GROUP m4
#define SHIFTS v20
#define TOP v11
#else
#define GROUP m8
#define SHIFTS v24
#define TOP v15
#endif

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t1, SCP_SCPTRAP_RQSAT
  csrw SCP_CSR_SCPTRAP, t1
  csrwi vxrm, 2

  # accumulators in v8, one-half multipliers in v16 and shifts of 4 in the group after them
  li t1, 32 * LMUL
  vsetvli x0, t1, e32, m8, ta, ma
  la a0, accumulators
  vle32.v v8, (a0)
  li t2, 0x40000000
  vmv.v.x v16, t2
  vsetvli x0, t1, e32, GROUP, tu, mu
  vmv.v.i SHIFTS, 4
  li s2, 3

  # vd is the lowest part of vs2
requantize:
  SCP_VRQ(8, 8, 16, s2, 1)

  # younger work for the trap to undo, the last write landing on accumulators that the resume reads
  vsetvli x0, t1, e8, m2, ta, ma
  vadd.vv v4, v8, v8
  vsetivli x0, 8, e8, m1, ta, ma
  vmv.v.i TOP, 7

  dump_and_exit

handler:
  log_trap
  # whole-register stores honour vstart, so it is cleared around the snapshot
  csrw vstart, x0
  la t0, snapshot
  vs8r.v v8, (t0)
  addi t0, t0, 1024
  vs2r.v v4, (t0)
  csrr t1, vtype
  sw t1, 256(t0)
  csrr t1, vl
  sw t1, 260(t0)
  csrr t1, vxsat
  sw t1, 264(t0)
  csrw vstart, t6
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
  .word index * 7 - 500
  .endif
  .set index, index + 1
  .endr

  .bss
  .balign 64
snapshot:
  .space 1024 + 256 + 16

  case_data
