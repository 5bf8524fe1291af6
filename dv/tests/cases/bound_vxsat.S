#include "case.h"
#include "csr_access.h"

// writes set the flag behind stores and loads and clear it behind saturating instructions
.macro access kind, flag
  csr_access \kind, \flag
  sw a7, 0(s5)
  addi s5, s5, 4
.endm

// two stores of 1 KB take the eight write bursts that may be outstanding
.macro fill_writes
  vsetvli t0, x0, e32, m8, ta, ma
  vse32.v v16, (s7)
  vse32.v v24, (s8)
.endm

.macro behind_stores kind, place, fill
  .if \fill
  fill_writes
  .endif
  vsetvli zero, a5, e16, m1, ta, ma
before_unit_\place\()_\kind:
  vse16.v v8, (s0)
unit_\place\()_\kind:
  access \kind, 1

  .if \fill
  fill_writes
  .endif
  vsetvli zero, a5, e16, m1, ta, ma
before_strided_\place\()_\kind:
  vsse16.v v9, (s0), s2
strided_\place\()_\kind:
  access \kind, 1

  .if \fill
  fill_writes
  .endif
  vsetvli zero, a5, e16, m1, ta, ma
before_indexed_\place\()_\kind:
  vsuxei16.v v10, (s0), v5
indexed_\place\()_\kind:
  access \kind, 1

  .if \fill
  fill_writes
  .endif
  vsetvli zero, a6, e16, m1, ta, ma
before_segment_\place\()_\kind:
  vsseg2e16.v v12, (s0)
segment_\place\()_\kind:
  access \kind, 1

  .if \fill
  fill_writes
  .endif
  vsetvli zero, a5, e16, m1, ta, ma
before_masked_\place\()_\kind:
  vse16.v v14, (s0), v0.t
masked_\place\()_\kind:
  access \kind, 1
.endm

.macro behind_others kind
  vsetvli t0, x0, e32, m8, ta, ma
before_load_\kind:
  vle32.v v16, (s6)
load_\kind:
  access \kind, 1

  csrwi vxsat, 0
  vsetvli t0, x0, e8, m8, ta, ma
before_add_\kind:
  vsadd.vv v8, v16, v24
add_\kind:
  access \kind, 0

  csrwi vxsat, 0
  vsetvli t0, x0, e8, m4, ta, ma
  vmv.v.x v4, s3
  lw t3, 0(s5)
before_multiply_\kind:
  vsmul.vv v12, v4, v4
multiply_\kind:
  access \kind, 0

  csrwi vxsat, 0
  vsetvli t0, x0, e32, m4, ta, ma
before_requantize_\kind:
  SCP_VRQ(1, 24, 16, s4, 1)
requantize_\kind:
  access \kind, 0
.endm

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, buffer
  li s2, 12
  li s3, -128
  li s4, 3
  la s5, results
  la s6, after_guard

#if STORES
  // strided, indexed and segment stores make 12 single transfers, four more than may be outstanding
  li a5, 12
  li a6, 6
  li t1, 2048
  add s7, s0, t1
  addi s8, s7, 1024

  // distinct indices, so that the unordered store has one outcome
  li t1, 16
  vsetvli zero, t1, e16, m1, ta, ma
  vid.v v5
  li t1, 15
  vrsub.vx v5, v5, t1
  vsll.vi v5, v5, 4
  lw t3, 0(s5)

  .irp kind, vxsat_read, vxsat_write, vcsr_read, vcsr_write, vxrm_read, vxrm_write
  behind_stores \kind, direct, 0
  behind_stores \kind, full, 1
  .endr
#else
  lw t3, 0(s5)
  .irp kind, vxsat_read, vxsat_write, vcsr_read, vcsr_write
  behind_others \kind
  .endr
#endif
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
  .bss
results:
  .space 4 * 64
