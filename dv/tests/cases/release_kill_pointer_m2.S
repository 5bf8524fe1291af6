#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs

  # the dot product overflows at its last element only
  vsetvli t0, x0, e32, m2, ta, ma
  li t2, 0x01010101
  vmv.v.x v0, t2
  li s3, 0x7fffffff
  vmv.v.x v2, s3
  li t2, 0x11223344
old_value:
  vmv.v.x v6, t2
  li t1, 63
  vsetvli t0, t1, e32, m2, tu, ma
  vmv.v.i v2, 0
  li t1, 64
  vsetvli t0, t1, e32, m2, ta, ma
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  la a1, after_guard
  la a2, pattern

  # CSR reads and short adds behind the trap make their reads before the overflow is found
slow_load:
  vle32.v v4, (a1)
trap_dot:
  SCP_VQDOT_VV(2, 0, 0, 1)
  csrr t3, vl
  vadd.vi v14, v12, 1
  vsetvli x0, x0, e32, m2, ta, ma
  csrr t3, vl
  vadd.vi v12, v14, 4
  vadd.vi v14, v12, 5

  dump_and_exit

  # vstart is left at 63, so the reader reads only the last EG of v6, behind the slow load. The fresh
  # groups empty the pool.
handler:
reader:
  vadd.vv v4, v4, v6
overwrite:
  vmv.v.i v6, 5
fresh_load:
  vle32.v v8, (a2)
fresh_index:
  vid.v v10
fresh_product:
  vmul.vv v16, v0, v0
fresh_second_load:
  vle32.v v18, (a2)
fresh_second_index:
  vid.v v20
fresh_third_index:
  vid.v v22
fresh_second_product:
  vmul.vv v24, v0, v0
fresh_third_load:
  vle32.v v26, (a2)
fresh_fourth_index:
  vid.v v28
  csrw SCP_CSR_SCPTRAP, x0
  mret

  case_data
