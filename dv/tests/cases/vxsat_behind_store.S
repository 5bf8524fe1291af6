#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s2, guard
  addi s2, s2, -48
  la s3, buffer
  li s4, 4
  li a5, 12
  vsetvli zero, a5, e16, m1, ta, ma

  # the store writes its 12 elements below the guard page as single transfers, and the access
  # behind it waits for their B responses
  vle32.v v16, (s3)
#if VARIANT == 3
  # a saturating add chained to the load finishes long after the store has answered
  vadd.vv v20, v16, v8
  vsadd.vv v21, v20, v20
#endif
store:
  vsse32.v v8, (s2), s4
  vredsum.vs v1, v2, v3
access:
#if VARIANT == 1
  csrwi vxsat, 0
#elif VARIANT == 2
  csrr a7, vcsr
#else
  csrr a7, vxsat
#endif
  sw a7, 0(s3)
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
