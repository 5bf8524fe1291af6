#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, guard
  la s2, buffer

  # saturation at e16 m8, then a clear and a read
  vsetvli t0, x0, e16, m8, ta, ma
  li t1, 0x7fff
  vmv.v.x v8, t1
  vsadd.vv v16, v8, v8
  csrwi vxsat, 0
  csrr a3, vxsat
  sw a3, 0(s2)

  # saturation at e32 m8 read through vcsr
  vsetvli t0, x0, e32, m8, ta, ma
  li t1, 0x80000000
  vmv.v.x v8, t1
  li t1, 1
  vmv.v.x v16, t1
  csrwi vxrm, 2
  vssub.vv v24, v8, v16
  csrr a3, vcsr
  sw a3, 4(s2)

  # narrowing clip that saturates, then vcsr takes vxrm 3 and clears vxsat
  vsetvli t0, x0, e16, m4, tu, mu
  vnclip.wi v4, v8, 0
  csrwi vcsr, 6
  csrr a3, vxsat
  sw a3, 8(s2)
  csrr a3, vxrm
  sw a3, 12(s2)

  # every element masked off
  vsetvli t0, x0, e8, m1, ta, mu
  vmv.v.i v0, 0
  vsetvli t0, x0, e8, m8, ta, mu
  li t1, 127
  vmv.v.x v8, t1
  vsadd.vv v16, v8, v8, v0.t
  csrr a3, vxsat
  sw a3, 16(s2)

  # only element 0 is in the body and it does not saturate
  vsetivli t0, 1, e8, m8, tu, mu
  vmv.v.i v8, 0
  vsadd.vv v16, v8, v8
  csrr a3, vxsat
  sw a3, 20(s2)

  # a swap reads the flag and clears it
  vsetvli t0, x0, e8, m8, ta, ma
  li t1, 200
  vmv.v.x v8, t1
  vsaddu.vv v16, v8, v8
  csrrwi a3, vxsat, 0
  sw a3, 24(s2)
  csrr a3, vxsat
  sw a3, 28(s2)

  # a saturating add discarded by an older trap, then run again after the handler
  li t1, 64
  vsetvli t0, t1, e32, m2, ta, ma
  li t1, 0x7fffffff
  vmv.v.x v8, t1
trap_load:
  vle32.v v2, (s0)
  vsadd.vv v10, v8, v8
  csrr a3, vxsat
  sw a3, 36(s2)

  dump_and_exit

handler:
  log_trap
  csrr t0, vxsat
  sw t0, 32(s2)
  skip_trapped
  mret

  case_data
