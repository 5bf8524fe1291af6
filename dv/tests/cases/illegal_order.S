#include "case.h"

#ifndef WORD
#error WORD must give the illegal instruction word
#endif

// csrrw x0, vl, t1: a write of a read-only CSR
#define WRITE_VL ((SCP_CSR_VL << 20) | (6 << 15) | (1 << 12) | 0x73)

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s1, buffer

#if VARIANT >= 3
  vsetvli t0, x0, e8, m8, ta, ma
  li t1, 127
  vmv.v.x v16, t1
  csrwi vxsat, 0
#endif

  # a long divide, then enough adds to fill the window behind it
  li t1, 32
  vsetvli x0, t1, e32, m1, ta, ma
divide:
  vdivu.vv v1, v2, v3
  .rept 15
  vadd.vv v4, v5, v6
  .endr

#if VARIANT == 0 || VARIANT == 2
waiting:
  csrwi vxrm, 2
#elif VARIANT == 1
waiting:
  csrwi vstart, 5
#else
  vsetvli t0, x0, e8, m8, ta, ma
saturating_add:
  vsadd.vv v8, v16, v16
#if VARIANT == 3
waiting:
  csrr s3, vxsat
#elif VARIANT == 4
waiting:
  csrwi vxsat, 0
#endif
#endif

illegal:
#if VARIANT == 2
  .word WRITE_VL
#else
  .word WORD
#endif
  csrwi vxrm, 1
  vadd.vv v8, v16, v24
  dump_and_exit

handler:
  log_trap
  csrr t0, vxrm
  sw t0, 0(s1)
  csrr t0, vxsat
  sw t0, 4(s1)
  csrr t0, vstart
  sw t0, 8(s1)
#if VARIANT == 5
  # the add that saturated is still running when the handler clears vxsat
  csrwi vxsat, 0
  csrr t0, vxsat
  sw t0, 12(s1)
#endif
  skip_trapped
  mret

  case_data
