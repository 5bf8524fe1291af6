#include "case.h"

// each episode runs between two idle points, and a trap resumes at the end of its episode
.macro episode name
  la t0, \name\()_end
  la t1, resume
  sw t0, 0(t1)
\name\():
.endm

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, buffer
  li t0, 2048
  add s6, s0, t0
  li s2, 8
  li t2, 0x01010101
  li t1, 32
  vsetvli t0, t1, e32, m1, ta, mu
  la a1, offsets
  vle32.v v4, (a1)
  vmv.v.x v24, t2
  la s4, guard
  addi s4, s4, -64
  la s5, guard
  li t0, 2048
  sub s5, s5, t0

  # a masked load whose fault depends on a v0 still being loaded
  la a1, mask_fault_table
  addi a2, s0, 256
  episode mask_fault
  vlm.v v0, (a1)
mask_fault_trap:
  vle32.v v8, (s4), v0.t
mask_fault_store:
  vse32.v v1, (a2)
mask_fault_end:
  lw t3, 0(s0)

  la a1, mask_clear_table
  addi a2, s0, 512
  episode mask_clear
  vlm.v v0, (a1)
  vle32.v v8, (s4), v0.t
mask_clear_store:
  vse32.v v1, (a2)
mask_clear_end:
  lw t3, 0(s0)

  # an indexed load whose fault depends on indices still being loaded
  la a1, index_fault_table
  addi a2, s0, 768
  episode index_fault
  vle32.v v12, (a1)
index_fault_trap:
  vluxei32.v v8, (s5), v12
index_fault_store:
  vsse32.v v1, (a2), s2
index_fault_end:
  lw t3, 0(s0)

  la a1, index_clear_table
  addi a2, s0, 1024
  episode index_clear
  vle32.v v12, (a1)
  vluxei32.v v8, (s5), v12
index_clear_store:
  vsse32.v v1, (a2), s2
index_clear_end:
  lw t3, 0(s0)

  # dot products with the trap enabled on accumulators still being loaded
  li t0, SCP_SCPTRAP_DOTOVF
  csrw SCP_CSR_SCPTRAP, t0
  la a1, accumulators_overflow
  addi a2, s0, 1280
  episode dot_overflow
  vle32.v v16, (a1)
dot_overflow_trap:
  SCP_VQDOT_VX(16, 24, t2, 1)
dot_overflow_store:
  vsuxei32.v v1, (a2), v4
dot_overflow_end:
  lw t3, 0(s0)

  la a1, accumulators_small
  addi a2, s0, 1536
  episode dot_clear
  vle32.v v16, (a1)
  SCP_VQDOT_VX(16, 24, t2, 1)
dot_clear_store:
  vsseg2e32.v v6, (a2)
dot_clear_end:
  lw t3, 0(s0)

  # an illegal instruction whose response waits behind such a dot product
  addi a2, s0, 1792
  episode illegal_late
  vle32.v v16, (a1)
  SCP_VQDOT_VX(16, 24, t2, 1)
illegal_late_trap:
  .insn r 0x57, 1, 1, x1, x3, x2
illegal_late_store:
  vse32.v v1, (a2)
illegal_late_end:
  lw t3, 0(s0)
  csrw SCP_CSR_SCPTRAP, x0

  mv a2, s6
  episode illegal
illegal_trap:
  .insn r 0x57, 1, 1, x1, x3, x2
illegal_store:
  vse32.v v1, (a2)
illegal_end:
  lw t3, 0(s0)

  # an older store that faults at element 16 after writing the elements below it
  addi a2, s6, 256
  episode store_fault
store_fault_trap:
  vse32.v v2, (s4)
store_fault_store:
  vse32.v v3, (a2)
store_fault_end:
  lw t3, 0(s0)

  # an unmasked load that faults at element 16
  addi a2, s6, 512
  episode load_fault
load_fault_trap:
  vle32.v v8, (s4)
load_fault_store:
  vse32.v v1, (a2)
load_fault_end:
  lw t3, 0(s0)

  # a strided load that fails its range check, behind a load at the head of the table
  la a1, accumulators_small
  addi a2, s6, 768
  episode strided_fault
  vle32.v v20, (a1)
strided_fault_trap:
  vlse32.v v8, (s4), s2
strided_fault_store:
  vse32.v v1, (a2)
strided_fault_end:
  lw t3, 0(s0)

  lw t3, 0(s0)
  dump_and_exit

handler:
  log_trap
  csrw vstart, x0
  la t0, resume
  lw t0, 0(t0)
  csrw mepc, t0
  mret

  .data
  .balign 64
resume:
  .word 0
offsets:
  .set index, 0
  .rept 32
  .word index * 4
  .set index, index + 1
  .endr
  # element 20 is active and lies in the guard page
mask_fault_table:
  .byte 0x0f, 0x00, 0x10, 0x00
mask_clear_table:
  .byte 0xff, 0xff, 0x00, 0x00
  .balign 64
  # element 25 points 64 bytes into the guard page
index_fault_table:
  .set index, 0
  .rept 32
  .if index == 25
  .word 2048 + 64
  .else
  .word index * 4
  .endif
  .set index, index + 1
  .endr
index_clear_table:
  .set index, 0
  .rept 32
  .word index * 4
  .set index, index + 1
  .endr
  # element 20 overflows by the four products of one
accumulators_overflow:
  .set index, 0
  .rept 32
  .if index == 20
  .word 0x7ffffffe
  .else
  .word index
  .endif
  .set index, index + 1
  .endr
accumulators_small:
  .set index, 0
  .rept 32
  .word index * 3
  .set index, index + 1
  .endr

  case_data
