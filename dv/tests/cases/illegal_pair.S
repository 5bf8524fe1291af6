#include "case.h"

#ifndef WORD
#error WORD must give the illegal instruction word
#endif
#ifndef SECOND
#define SECOND WORD
#endif
#ifndef LEAD
#define LEAD 0
#endif

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t1, 32

#if DIVIDE
  vsetvli t0, t1, e32, m1, ta, ma
divide:
  vdivu.vv v1, v2, v3
divide_result:
  vmv.x.s t2, v1
#endif
  .rept LEAD
  vsetvli t0, t1, e32, m1, ta, ma
  .endr

  # every instruction behind the first illegal word is offered at once, one a cycle
first:
  .word WORD
second:
  .word SECOND
  csrwi vxrm, 3
  vsetvli t0, x0, e8, m2, ta, ma
  vadd.vv v8, v10, v12
  csrwi vstart, 2
  vadd.vv v14, v10, v12
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
