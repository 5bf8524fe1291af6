#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  csrr t0, vxsat

  # a divide at the head of the window and fifteen adds behind it, ahead of each probe
  vsetvli t0, x0, e8, m1, ta, ma
  vdivu.vv v1, v2, v3
  .rept 15
  vadd.vv v4, v5, v6
  .endr
probe:
  vsetvli t0, x0, e16, m1, ta, ma
  vadd.vv v7, v8, v9

  csrr t0, vxsat
  vdivu.vv v1, v2, v3
  .rept 15
  vadd.vv v4, v5, v6
  .endr
probe_read:
  csrr t2, vtype
  vadd.vv v7, v8, v9

  csrr t0, vxsat
  vdivu.vv v1, v2, v3
  .rept 15
  vadd.vv v4, v5, v6
  .endr
probe_write:
  csrwi vxrm, 2
  vaadd.vv v10, v8, v9

  dump_and_exit

  case_data
