#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, guard
  li a1, -4 * FAULT_INDEX
  add a1, s0, a1
  li a2, 256
  csrr a4, vxsat

  # the divide's register becomes releasable at its last write, since vmv.v.i supersedes it
  vsetivli x0, 8, e32, m1, ta, ma
writer:
  vdivu.vv v8, v9, v10
  vmv.v.i v8, 3

  # The load crosses into the closed guard page, so its fault is found beat by beat. The repeated
  # vsetvli moves its dispatch late enough for the last beats to meet the divide's last write.
  .rept 10
  vsetvli x0, a2, e32, m8, ta, ma
  .endr
trap_load:
  vle32.v v16, (a1)
  vsetivli x0, 8, e32, m1, ta, ma
killed:
  vadd.vv v24, v16, v11
  vadd.vv v25, v13, v14
  vxor.vv v26, v8, v25
  vadd.vv v27, v24, v26

  # the pool must hold every slot again
  vsetvli t0, x0, e32, m8, ta, ma
  vadd.vv v0, v8, v16
  vsub.vv v8, v16, v24
  vxor.vv v16, v0, v8

  dump_and_exit

handler:
  log_trap
  open_guard
  mret

  case_data
