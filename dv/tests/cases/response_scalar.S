#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, buffer
  li s2, 12
  la s3, indices
  la s4, mask_late
  la s5, words
  la s6, accumulators
  li t2, 0x01010101
  li t4, 2
  vsetvli t0, x0, e32, m1, ta, ma
  vle32.v v4, (s3)

  # idle unit, sources written long before
  lw t3, 0(s5)
idle_store_unit:
  vse32.v v1, (s0)
  lw t3, 0(s5)
idle_store_strided:
  vsse32.v v2, (s0), s2
  lw t3, 0(s5)
idle_store_segment:
  vsseg2e32.v v6, (s0)
  lw t3, 0(s5)
idle_move:
  vmv.x.s a0, v5
  lw t3, 0(s5)
idle_count:
  vcpop.m a1, v0
  lw t3, 0(s5)
idle_first:
  vfirst.m a2, v0
  lw t3, 0(s5)
idle_csr_read:
  csrr a3, vl
  lw t3, 0(s5)
idle_csr_write:
  csrw vxrm, t4
  lw t3, 0(s5)
idle_vxsat_read:
  csrr a4, vxsat
  lw t3, 0(s5)
idle_vcsr_write:
  csrw vcsr, x0
  lw t3, 0(s5)
idle_region_write:
  csrw SCP_CSR_SCPRBASE(5), s0

  # each reader right behind the load that writes its source
  lw t3, 0(s5)
busy_load_data:
  vle32.v v8, (s5)
busy_store_unit:
  vse32.v v8, (s0)
  lw t3, 0(s5)
busy_load_strided:
  vle32.v v9, (s5)
busy_store_strided:
  vsse32.v v9, (s0), s2
  lw t3, 0(s5)
busy_load_index:
  vle32.v v10, (s3)
busy_store_indexed:
  vsuxei32.v v1, (s0), v10
  lw t3, 0(s5)
busy_load_segment:
  vle32.v v12, (s5)
busy_store_segment:
  vsseg2e32.v v12, (s0)
  lw t3, 0(s5)
busy_load_move:
  vle32.v v14, (s5)
busy_move:
  vmv.x.s a0, v14
  vsetvli t0, x0, e8, m8, ta, ma
  lw t3, 0(s5)
busy_load_mask:
  vlm.v v15, (s4)
busy_count:
  vcpop.m a1, v15
busy_first:
  vfirst.m a2, v15

  # every reader behind a dot product that answers after its last EG
  li t1, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t1
  li t4, 3
  vsetvli t0, x0, e32, m8, ta, ma
  lw t3, 0(s5)
late_load:
  vle32.v v16, (s6)
late_dot:
  SCP_VQDOT_VX(16, 24, t2, 1)
  vsetivli x0, 16, e32, m1, ta, ma
late_store_unit:
  vse32.v v1, (s0)
late_store_strided:
  vsse32.v v2, (s0), s2
late_store_indexed:
  vsuxei32.v v3, (s0), v4
late_store_segment:
  vsseg2e32.v v6, (s0)
late_move:
  vmv.x.s a0, v5
late_count:
  vcpop.m a1, v0
late_first:
  vfirst.m a2, v0
late_csr_read:
  csrr a3, vl
late_csr_write:
  csrw vxrm, t4
late_region_write:
  csrw SCP_CSR_SCPRBASE(5), s6

  lw t3, 0(s5)
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  .data
  .balign 64
indices:
  .set offset, 0
  .rept 32
  .word (offset * 7) % 64 * 8
  .set offset, offset + 1
  .endr
words:
  .set lfsr, 0x1d872b41
  .rept 32
  .set lfsr, (lfsr * 1103515245 + 12345) & 0x7fffffff
  .word lfsr
  .endr
  # the first set bit lies in the last mask EG, so vfirst.m reads all four
mask_late:
  .rept 100
  .byte 0
  .endr
  .byte 0x10
  .rept 27
  .byte 0x5a
  .endr
accumulators:
  .rept 256
  .word 0
  .endr

  case_data
