#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, buffer
  addi s0, s0, 2

  # every active element is misaligned; the first five are masked off
  li t1, 24
  vsetvli t0, t1, e32, m1, tu, mu
  vmv.v.i v0, 0
  li t2, 0xFFFFFFE0
  vsetivli t0, 1, e32, m1, tu, mu
  vmv.v.x v0, t2
  li t1, 24
  vsetvli t0, t1, e32, m1, tu, mu
load_masked:
  vle32.v v4, (s0), v0.t
store_masked:
  vse32.v v5, (s0), v0.t
load_unmasked:
  vle32.v v6, (s0)
  # aligned again
  addi s0, s0, 2
  vle32.v v7, (s0), v0.t

  # e16 at an odd address
  vsetvli t0, t1, e16, m1, tu, mu
  addi s0, s0, 1
load_half:
  vle16.v v8, (s0)

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
