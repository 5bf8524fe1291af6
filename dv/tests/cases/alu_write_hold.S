#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s1, buffer
  addi a0, s1, 1024
  li a1, 2048
  add a1, s1, a1
  li a3, 4096
  add a3, s1, a3
  li s8, 0x3fc
  li s11, 288
  li x7, 655389235
  li x29, 1157626470

  # the assertion holds when any one of these instructions is removed
  vminu.vv v16, v24, v16
  vsrl.vv v16, v8, v8
  vadd.vv v16, v8, v8
  vaadd.vx v16, v16, x29
  vsetvli x0, s11, e32, m1, tu, mu
  vnmsac.vx v5, x7, v25
  vle32.v v4, (a0)
  vmxor.mm v0, v26, v0
  vsetvli x0, x0, e16, mf2, ta, ma
  vand.vx v26, v30, s8
  vsetvli x0, x0, e32, m1, tu, mu
  vsoxseg2ei16.v v28, (a1), v26, v0.t
  vle32.v v8, (a3), v0.t
  vmv.x.s t3, v26

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
