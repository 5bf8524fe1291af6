#include "case.h"

// Dot products with the overflow trap enabled, on accumulators whose bound is known at rename and on
// accumulators one step outside every rule that makes it known.

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  li s2, 0xffffffff
  li s3, 0x7fffffff
  li s4, 128
  vsetvli t0, s4, e32, m4, ta, ma
  vmv.v.x v16, s2

  # sixteen accumulations of the largest unsigned bytes onto a zeroed accumulator
  vmv.v.i v8, 0
bounded_first:
  SCP_VQDOTU_VX(8, 16, s2, 1)
  .rept 14
  SCP_VQDOTU_VX(8, 16, s2, 1)
  .endr
bounded_last:
  SCP_VQDOTU_VX(8, 16, s2, 1)

  # the largest splat that keeps the bound, and the smallest that loses it
  li s5, 262144
  vmv.v.x v8, s5
bounded_limit:
  SCP_VQDOTU_VX(8, 16, s2, 1)
  li s5, 262145
  vmv.v.x v8, s5
unbounded_limit:
  SCP_VQDOTU_VX(8, 16, s2, 1)

  # an agnostic tail is written as ones, so a short splat under ta keeps the bound
  vmv.v.x v8, s3
  li t1, 64
  vsetvli t0, t1, e32, m4, ta, ma
  vmv.v.i v8, 0
  vsetvli t0, s4, e32, m4, ta, ma
bounded_tail:
  SCP_VQDOTU_VX(8, 16, s2, 1)

  # a splat at SEW 16 is a large value at SEW 32
  vsetvli t0, s4, e16, m2, ta, ma
  li s5, 0x7fff
  vmv.v.x v8, s5
  vsetvli t0, s4, e32, m4, ta, ma
after_halfword_splat:
  SCP_VQDOTU_VX(8, 16, s2, 1)

  # prestart elements keep their old value
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  vmv.v.x v8, s3
  csrwi vstart, 3
  vmv.v.i v8, 0
after_prestart_splat:
  SCP_VQDOTU_VX(8, 16, s2, 1)

  # a merge takes the large elements of vs2 wherever v0 is clear
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  vmv.v.x v12, s3
  vmv.v.i v0, 0
  vmerge.vxm v8, v12, x0, v0
after_merge:
  SCP_VQDOTU_VX(8, 16, s2, 1)

  dump_and_exit

handler:
  log_trap
  li t0, SCP_CAUSE_DOT_OVERFLOW
  bne t3, t0, 1f
  # resume with the trap disabled, so the rest of the instruction wraps
  csrw SCP_CSR_SCPTRAP, x0
  mret
1:
  skip_trapped
  mret

  case_data
