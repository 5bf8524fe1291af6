#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  vsetvli t0, x0, e32, m8, ta, ma
  la a1, after_guard
  csrr a4, vxsat

  # the load's registers are superseded at once and wait for its data in the pending state
pending_load:
  vle32.v v8, (a1)
overwrite:
  vmv.v.i v8, 1
  vadd.vv v16, v24, v0
  vadd.vv v24, v16, v0

  dump_and_exit

  case_data
