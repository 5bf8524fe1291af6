#include "case.h"

#ifndef BUSY
#define BUSY 0
#endif

// vsetvl t0, t1, t2 with bit 25 set, which the encoding reserves
#define VSETVL_RESERVED ((0x41 << 25) | (7 << 20) | (6 << 15) | (7 << 12) | (5 << 7) | 0x57)
#define CSRRWI_VL ((SCP_CSR_VL << 20) | (3 << 15) | (5 << 12) | 0x73)
#define CSRRW_VTYPE ((SCP_CSR_VTYPE << 20) | (7 << 15) | (1 << 12) | 0x73)
#define CSRRS_VLENB ((SCP_CSR_VLENB << 20) | (7 << 15) | (2 << 12) | 0x73)
#define CSRRW_BUSADDR ((SCP_CSR_SCPBUSADDR << 20) | (7 << 15) | (1 << 12) | 0x73)

// a strided load answered at its address check and fifteen adds fill the window, and one more add
// waits in the decode register
.macro busy
#if BUSY
  li t1, 1024
  vsetvli t0, t1, e8, m8, ta, ma
  li a0, 0x10000
  li a1, 5
  vlse8.v v16, (a0), a1
  li t1, 32
  vsetvli x0, t1, e32, m1, ta, ma
  .rept 16
  vadd.vv v4, v5, v6
  .endr
#endif
.endm

.macro config_word label, word
  busy
  li t1, 5
  li t2, 0x09
  csrwi vstart, 3
\label:
  .word \word
  csrwi vstart, 0
.endm

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li t1, 64
  vsetvli t0, t1, e32, m4, ta, ma

  config_word vsetvl_reserved, VSETVL_RESERVED
  config_word write_vl, CSRRWI_VL
  config_word write_vtype, CSRRW_VTYPE
  config_word set_vlenb, CSRRS_VLENB
  config_word write_busaddr, CSRRW_BUSADDR
  dump_and_exit

  # vl, vtype and vstart as each trap left them
handler:
  log_trap
  la t3, traplog
  lw t3, 0(t3)
  slli t3, t3, 4
  la t4, buffer
  add t4, t4, t3
  csrr t0, vl
  sw t0, 0(t4)
  csrr t0, vtype
  sw t0, 4(t4)
  csrr t0, vstart
  sw t0, 8(t4)
  skip_trapped
  mret

  case_data
