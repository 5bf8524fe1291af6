#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  la s5, buffer
  vsetvli t0, x0, e8, m8, ta, ma

  # each access behind an add of 32 EGs that answers at once
  lw t3, 0(s5)
busy_add:
  vadd.vv v8, v16, v24
busy_vxsat_read:
  csrr a4, vxsat
  lw t3, 0(s5)
busy_saturating_add:
  vsadd.vv v8, v16, v24
busy_vcsr_write:
  csrw vcsr, x0

  lw t3, 0(s5)
  dump_and_exit

  case_data
