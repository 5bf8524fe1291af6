#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li s2, 3

  vsetvli t0, x0, e32, m1, ta, ma
legal_m1:
  SCP_VRQ(8, 8, 16, s2, 1)

  vsetvli t0, x0, e32, m2, tu, mu
legal_m2:
  SCP_VRQ(8, 8, 16, s2, 1)
illegal_m2_upper:
  SCP_VRQ(9, 8, 16, s2, 1)

  vsetvli t0, x0, e32, m4, ta, mu
legal_m4:
  SCP_VRQ(8, 8, 16, s2, 1)
illegal_m4_second:
  SCP_VRQ(9, 8, 16, s2, 1)
illegal_m4_top:
  SCP_VRQ(11, 8, 16, s2, 1)

  vsetvli t0, x0, e32, m8, tu, ma
legal_m8:
  SCP_VRQ(8, 8, 16, s2, 1)
legal_m8_masked:
  SCP_VRQ(8, 8, 16, s2, 0)
illegal_m8_second_pair:
  SCP_VRQ(10, 8, 16, s2, 1)
illegal_m8_top_pair:
  SCP_VRQ(14, 8, 16, s2, 1)

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
