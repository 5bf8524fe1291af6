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
store:
  vsse32.v v8, (s2), s4
  vredsum.vs v1, v2, v3
access:
#if VARIANT == 0
  csrr a7, vxsat
#elif VARIANT == 1
  csrwi vxsat, 0
#else
  csrr a7, vcsr
#endif
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
