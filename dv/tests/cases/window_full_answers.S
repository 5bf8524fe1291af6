#include "case.h"

// the 24 probes: 0 vsetvli with AVL 0, 1 vadd.vi at vl 0, 2 csrr vtype
#ifndef KIND
#define KIND 0
#endif

  .text
  .globl _start
_start:
  init_vregs

  # 1,024 single-byte reads hold the window
  li t1, 1024
  vsetvli t0, t1, e8, m8, ta, ma
  li a0, 0x10000
  li a1, 5
busy_load:
  vlse8.v v8, (a0), a1
  li t1, 0
  vsetvli t0, t1, e8, m8, ta, ma

probes:
  .rept 24
#if KIND == 0
  vsetvli t0, t1, e8, m8, ta, ma
#elif KIND == 1
  vadd.vi v0, v24, 0
#else
  csrr t2, vtype
#endif
  .endr
probes_end:
  csrr t3, vl
  dump_and_exit

  case_data
