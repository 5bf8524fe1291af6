#include "case.h"

// first element in the guard page
#ifndef FAULT_INDEX
#define FAULT_INDEX 13
#endif
// vector length at e32 m2
#ifndef ELEMENTS
#define ELEMENTS 64
#endif

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, guard
  li t1, FAULT_INDEX * 4
  sub s0, s0, t1

  li t1, ELEMENTS
  vsetvli t0, t1, e32, m2, tu, mu
  vadd.vi v2, v4, 1
trap_load:
#ifdef STORE
  vse32.v v2, (s0)
#else
  vle32.v v2, (s0)
#endif
  vadd.vv v6, v2, v2
  vadd.vv v8, v6, v2
  vmv.v.i v4, 7
  csrwi vxrm, 3

  vsetvli t0, t1, e32, m2, tu, mu
  vle32.v v10, (s0)
  vor.vv v12, v10, v6
  dump_and_exit

handler:
  log_trap
#ifdef RESUME
  open_guard
#else
  skip_trapped
#endif
  mret

  case_data
