#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  # the older load spans two regions, so its elements are stepped and its response comes late,
  # while the trapping load fetches the EGs below its fault and its consumers chain on them
  la s1, guard
  addi s1, s1, -512
  li s0, 2048 - 1000
  add s0, s0, s1
  addi s0, s0, 512
  li t1, 1024
  vsetvli t0, t1, e8, m8, tu, mu
  vle8.v v24, (s1)
trap_load:
  vle8.v v8, (s0)
  vadd.vv v16, v8, v8
  vxor.vv v0, v16, v8

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
