#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs

  # the dot product overflows at its last element only
  vsetvli t0, x0, e32, m8, ta, ma
  li t2, 0x01010101
  vmv.v.x v0, t2
  li s3, 0x7fffffff
  vmv.v.x v8, s3
  li t2, 0x11223344
old_value:
  vmv.v.x v24, t2
  li t1, 254
  vsetvli t0, t1, e32, m8, tu, ma
  vmv.v.i v8, 0
  li t1, 255
  vsetvli t0, t1, e32, m8, ta, ma
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  la a1, after_guard
  la a2, pattern

  # The overflow is found after the dot product's last read, so the reads-done pointer moves on over
  # the read-done vsetvli entries before the kill. The handler then takes their tags.
slow_load:
  vle32.v v16, (a1)
trap_dot:
  SCP_VQDOT_VV(8, 0, 0, 1)
  vsetvli x0, x0, e32, m8, ta, ma
  vsetvli x0, x0, e32, m8, ta, ma
  vsetvli x0, x0, e32, m8, ta, ma
  vsetvli x0, x0, e32, m8, ta, ma
  vsetvli x0, x0, e32, m8, ta, ma

  dump_and_exit

  # The reader waits for the slow load while v24 is overwritten, so the old v24 registers must stay
  # out of the pool until it has read them, although two fresh groups are waiting for registers.
handler:
  csrw vstart, x0
reader:
  vadd.vv v16, v16, v24
overwrite:
  vmv.v.i v24, 5
fresh_load:
  vle32.v v8, (a2)
fresh_index:
  vid.v v0
  csrw SCP_CSR_SCPTRAP, x0
  mret

  case_data
