#include "case.h"

#ifdef STORES
#define MASK vsm.v
#define WHOLE vs1r.v
#define UNIT16 vse16.v
#define UNIT32 vse32.v
#define STRIDED32 vsse32.v
#define STRIDED_SEGMENT2 vssseg2e32.v
#define INDEXED16 vsuxei16.v
#define INDEXED32 vsoxei32.v
#define SEGMENT3 vsseg3e32.v
#else
#define MASK vlm.v
#define WHOLE vl1re8.v
#define UNIT16 vle16.v
#define UNIT32 vle32.v
#define STRIDED32 vlse32.v
#define STRIDED_SEGMENT2 vlsseg2e32.v
#define INDEXED16 vluxei16.v
#define INDEXED32 vloxei32.v
#define SEGMENT3 vlseg3e32.v
#endif

.macro e32_vl8
  li t1, 8
  vsetvli t0, t1, e32, m1, tu, mu
.endm

.macro mask bits
  li t2, \bits
  vmv.v.x v0, t2
.endm

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s2, buffer

  # known data in the top 1 KB and from 0x200
  li t1, 1024
  vsetvli t0, t1, e8, m8, ta, ma
  li a1, -1024
  vse8.v v8, (a1)
  li a1, 0x200
  vse8.v v16, (a1)
  e32_vl8

#ifndef INDEXED_SEGMENT
  # unit-stride end crossing 2^32
  li a1, -16
unit_mid:
  UNIT32 v1, (a1)
  li a1, -28
unit_last:
  UNIT32 v2, (a1)
  li a1, -32
  UNIT32 v3, (a1)
  mask 0x0f
  li a1, -16
  UNIT32 v4, (a1), v0.t
  vsetvli t0, t1, e16, m1, tu, mu
  li a1, -6
unit_e16:
  UNIT16 v5, (a1)
  e32_vl8

  # whole-register and mask accesses crossing 2^32
  li a1, -64
whole_mid:
  WHOLE v18, (a1)
  li t1, 32
  vsetvli t0, t1, e8, m1, tu, mu
  li a1, -3
mask_last:
  MASK v19, (a1)
  e32_vl8

  # positive strides past 2^32
  li a2, 0x40
  li a1, 0xffffff10
strided_up_mid:
  STRIDED32 v6, (a1), a2
  li a1, 0xfffffe44
strided_up_last:
  STRIDED32 v7, (a1), a2
  mask 0xef
  li a1, 0xffffff10
strided_up_masked:
  STRIDED32 v9, (a1), a2, v0.t
  li a1, 0xfffffffc
strided_segment_first:
  STRIDED_SEGMENT2 v10, (a1), a2
  li a1, 0x200
  li a2, 0x3fffffc0
strided_far:
  STRIDED32 v12, (a1), a2

  # negative strides below 0
  li a1, 0x90000000
  li a2, -0x20000000
strided_down_mid:
  STRIDED32 v13, (a1), a2
  mask 0x1f
  STRIDED32 v14, (a1), a2, v0.t
  li a1, 0xd0000000
strided_down_last:
  STRIDED32 v15, (a1), a2
  li a1, 0x70000000
  li a2, 0x80000000
strided_most_negative:
  STRIDED32 v16, (a1), a2

  # the misalignment of the address modulo 2^32 comes first
  li a1, 0xfffffff0
  li a2, 0x12
strided_misaligned_past:
  STRIDED32 v17, (a1), a2

#else
  # large indices
  li a1, 0x200
  la t3, index_first
  vle32.v v20, (t3)
indexed_first:
  INDEXED32 v1, (a1), v20
  la t3, index_mid
  vle32.v v21, (t3)
indexed_mid:
  INDEXED32 v2, (a1), v21
  mask 0xef
  INDEXED32 v3, (a1), v21, v0.t
  la t3, index_last
  vle32.v v22, (t3)
indexed_last:
  INDEXED32 v4, (a1), v22

  # a 16-bit index of 0xff00 is zero-extended
  vsetvli t0, t1, e16, mf2, tu, mu
  la t3, index16
  vle16.v v23, (t3)
  e32_vl8
  li a1, 0xffff0100
indexed_zero_extend:
  INDEXED16 v5, (a1), v23

  # segments of three words whose last field reaches 2^32
  li a1, -8
segment_first:
  SEGMENT3 v6, (a1)
  li a1, -56
segment_mid:
  SEGMENT3 v9, (a1)
  mask 0x0f
  SEGMENT3 v12, (a1), v0.t
  li a1, -92
segment_last:
  SEGMENT3 v15, (a1)

#ifndef STORES
  # fault-only-first loads trimmed at 2^32 or faulting at segment 0
  li a1, -16
  vle32ff.v v18, (a1)
  csrr a3, vl
  sw a3, 0(s2)
  e32_vl8
  li a1, -4
ff_segment_first:
  vlseg2e32ff.v v24, (a1)
  csrr a3, vl
  sw a3, 4(s2)
  li a1, -12
  vlseg2e32ff.v v26, (a1)
  csrr a3, vl
  sw a3, 8(s2)
#endif
#endif

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  .data
  .balign 64
index_first:
  .word 0xffffff00, 0, 4, 8, 12, 16, 20, 24
index_mid:
  .word 0, 4, 0xfffffdf0, 12, 0xffffff20, 20, 24, 28
index_last:
  .word 0, 4, 8, 12, 16, 20, 24, 0xfffffffc
index16:
  .hword 0, 4, 8, 0xff00, 16, 20, 24, 28

  case_data
