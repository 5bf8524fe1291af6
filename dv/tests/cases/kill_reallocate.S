#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, guard
  la s1, after_guard
  li a1, -4 * FAULT_INDEX
  add a1, s0, a1
  li t1, 256
  csrr a4, vxsat

  # the load crosses into the closed guard page, so its fault is found beat by beat
  vsetvli t0, t1, e32, m8, ta, ma
trap_load:
  vle32.v v8, (a1)
killed:
  vadd.vv v16, v0, v24
  vxor.vv v0, v16, v24

  dump_and_exit

  # The handler's first instruction takes the killed adder's registers, and its consumer must wait
  # for the load data rather than take EGs the killed adder wrote. vstart is left at the fault, so the
  # load keeps its prestart and the trapping load runs again from element 0.
handler:
  vle32.v v16, (s1)
  vadd.vv v24, v16, v16
  log_trap
  open_guard
  mret

  case_data
