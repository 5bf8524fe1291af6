#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, guard
  la s2, buffer

  # fault-only-first trims vl at element 10
  li t1, 64
  vsetvli t0, t1, e32, m2, tu, mu
  addi a1, s0, -40
  vle32ff.v v2, (a1)
  csrr a3, vl
  sw a3, 0(s2)

  # an unaligned byte load trims at element 37
  li t1, 200
  vsetvli t0, t1, e8, m2, ta, ma
  addi a1, s0, -37
  vle8ff.v v4, (a1)
  csrr a3, vl
  sw a3, 4(s2)
  vadd.vi v6, v4, 1

  # element 0 faults, so the load traps and runs again once the handler opens the page
  li t1, 16
  vsetvli t0, t1, e16, m1, tu, mu
ff_trap:
  vle16ff.v v8, (s0)
  csrr a3, vl
  sw a3, 8(s2)
  csrw SCP_CSR_SCPRPERM(2), x0

  # elements that would fault are masked off
  la a1, masks
  vsetvli t0, x0, e8, m1, ta, ma
  vlm.v v0, (a1)
  li t1, 32
  vsetvli t0, t1, e32, m1, tu, mu
  addi a1, s0, -40
  vle32.v v9, (a1), v0.t
  vadd.vv v10, v9, v9, v0.t
  vse32.v v10, (a1), v0.t
  li t1, 24
  vsetvli t0, t1, e32, m1, ta, ma
  vle32ff.v v11, (a1), v0.t
  csrr a3, vl
  sw a3, 12(s2)

  dump_and_exit

handler:
  log_trap
  open_guard
  mret

  .data
  .balign 64
masks:
  .byte 0xff, 0x03, 0x00, 0x00, 0x00, 0x00, 0x00, 0x00

  case_data
