#include "case.h"

#ifndef FILLER
#define FILLER 40
#endif

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la a0, buffer
  la a1, pattern
  li s2, 32
  vsetvli t0, s2, e32, m1, ta, ma

held_store:
  vse32.v v1, (a0)
  vle32.v v2, (a1)

  # enough window instructions to wrap the tags past the store
  .rept FILLER
  vadd.vv v4, v4, v5
  .endr

overlap_load:
  vle32.v v3, (a0)

  # odd destination at m2
  vsetvli t0, s2, e32, m2, ta, ma
illegal:
  vadd.vv v7, v8, v10

  vsetvli t0, s2, e32, m1, ta, ma
  addi a2, a0, 512
  vse32.v v3, (a2)
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
