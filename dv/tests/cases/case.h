#ifndef CASE_H
#define CASE_H

#include "scp_vpu.h"

#define DUMP_BYTES (32 * 128 + 5 * 4)

.macro init_vregs
  vsetvli t0, x0, e8, m8, ta, ma
  la a0, pattern
  vl8re8.v v0, (a0)
  addi a0, a0, 128
  vl8re8.v v8, (a0)
  addi a0, a0, 128
  vl8re8.v v16, (a0)
  addi a0, a0, 128
  vl8re8.v v24, (a0)
.endm

.macro dump_and_exit
  la a0, dump
  vs8r.v v0, (a0)
  addi a0, a0, 1024
  vs8r.v v8, (a0)
  addi a0, a0, 1024
  vs8r.v v16, (a0)
  addi a0, a0, 1024
  vs8r.v v24, (a0)
  addi a0, a0, 1024
  csrr t0, vl
  sw t0, 0(a0)
  csrr t0, vtype
  sw t0, 4(a0)
  csrr t0, vxsat
  sw t0, 8(a0)
  csrr t0, vxrm
  sw t0, 12(a0)
  csrr t0, vstart
  sw t0, 16(a0)
  li a0, 1
  la a1, dump
  li a2, DUMP_BYTES
  li a7, 64
  ecall
  li a0, 0
  li a7, 93
  ecall
.endm

.macro install_handler
  la t0, handler
  csrw mtvec, t0
.endm

// log mcause, mtval, mepc offset and vstart, four words per trap
.macro log_trap
  csrr t6, vstart
  csrr t3, mcause
  csrr t4, mtval
  csrr t5, mepc
  la t2, traplog
  lw t1, 0(t2)
  addi t0, t1, 1
  sw t0, 0(t2)
  slli t1, t1, 4
  add t2, t2, t1
  sw t3, 4(t2)
  sw t4, 8(t2)
  la t0, _start
  sub t5, t5, t0
  sw t5, 12(t2)
  sw t6, 16(t2)
.endm

// skip the trapping instruction and start the next one from element 0
.macro skip_trapped
  csrw vstart, x0
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
.endm

// give region 2 read and write access to the guard page
.macro open_guard
  la t0, guard
  csrw SCP_CSR_SCPRBASE(2), t0
  li t1, 4096 - 32
  add t0, t0, t1
  csrw SCP_CSR_SCPRLIMIT(2), t0
  li t0, SCP_SCPRPERM_R | SCP_SCPRPERM_W
  csrw SCP_CSR_SCPRPERM(2), t0
.endm

.macro exit_code code
  li a0, \code
  li a7, 93
  ecall
.endm

.macro case_data
  .data
  .balign 64
pattern:
  .set lfsr, 0x2545F491
  .rept 1536
  .set lfsr, (lfsr * 1103515245 + 12345) & 0x7fffffff
  .byte (lfsr >> 16) & 0xff
  .endr
  .balign 4096
guard:
  .rept 1024
  .set lfsr, (lfsr * 1103515245 + 12345) & 0x7fffffff
  .word lfsr ^ 0x5a000000
  .endr
after_guard:
  .rept 256
  .set lfsr, (lfsr * 1103515245 + 12345) & 0x7fffffff
  .word lfsr
  .endr
  .bss
  .balign 64
dump:
  .space DUMP_BYTES
traplog:
  .space 4 + 16 * 16
  .balign 64
buffer:
  .space 8192
.endm

#endif
