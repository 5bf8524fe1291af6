#include "case.h"

.macro custom vd, vs2, vs1, high, vm, funct3
  .word ((\high) << 26) | ((\vm) << 25) | ((\vs2) << 20) | ((\vs1) << 15) | ((\funct3) << 12) | ((\vd) << 7) | SCP_OPCODE_CUSTOM2
.endm

// scp.vrq with rs3 = s2 (x18), bit 26 from bit0
.macro requantize vd, vs2, vs1, vm, bit26=0
  custom \vd, \vs2, \vs1, (18 << 1) | \bit26, \vm, SCP_FUNCT3_RQ
.endm

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li s2, 3

  # reserved encodings
  vsetvli t0, x0, e32, m4, ta, ma
illegal_bit26:
  requantize 1, 8, 12, 1, 1
illegal_funct3_2:
  custom 1, 8, 12, 0, 1, 2
illegal_funct3_7:
  custom 1, 8, 12, 0, 1, 7
illegal_dot_funct6_vv:
  custom 1, 8, 12, 3, 1, SCP_FUNCT3_DOT_VV
illegal_dot_funct6_vx:
  custom 1, 8, 12, 63, 1, SCP_FUNCT3_DOT_VX

  # register groups at LMUL 4
illegal_vs2_align:
  requantize 1, 6, 12, 1
illegal_vs1_align:
  requantize 1, 8, 14, 1
illegal_vs1_range:
  requantize 1, 8, 28, 1
illegal_vd_vs1:
  requantize 13, 8, 12, 1
illegal_vd_shift:
  requantize 17, 8, 12, 1
illegal_vd_vs2_high:
  requantize 9, 8, 12, 1
legal_vd_vs2_low:
  requantize 8, 8, 12, 1
illegal_masked_v0:
  requantize 0, 8, 12, 0
legal_masked:
  requantize 1, 8, 12, 0

  # register groups at LMUL 8
  vsetvli t0, x0, e32, m8, ta, ma
illegal_vd_odd:
  requantize 3, 8, 16, 1
illegal_vs1_range_m8:
  requantize 2, 0, 24, 1
legal_m8:
  requantize 2, 8, 16, 1

  # SEW other than 32
  vsetvli t0, x0, e16, m4, ta, ma
illegal_sew:
  requantize 1, 8, 12, 1

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
