#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s0, guard
  la s1, buffer

#if VARIANT == 1
  csrwi vxrm, 1
#endif
#if VARIANT == 2
  vsetvli t0, x0, e8, m8, ta, ma
  li t1, 127
  vmv.v.x v16, t1
  csrwi vxsat, 0
#endif

  # a long divide, then enough adds to fill the window behind it
  li t1, 32
  vsetvli x0, t1, e32, m1, ta, ma
divide:
  vdivu.vv v1, v2, v3
  .rept 15
  vadd.vv v4, v5, v6
  .endr

#if VARIANT == 0
older_load:
  vle32.v v20, (s0)
close_region:
  csrw SCP_CSR_SCPRPERM(0), x0
younger_load:
  vle32.v v21, (s0)
#elif VARIANT == 1
older_load:
  vle32.v v20, (s0)
rounding_write:
  csrwi vxrm, 3
  vaadd.vv v22, v20, v20
#else
  vsetvli t0, x0, e8, m8, ta, ma
saturating_add:
  vsadd.vv v8, v16, v16
vxsat_read:
  csrr s3, vxsat
  sw s3, 0(s1)
#endif

  dump_and_exit

handler:
  log_trap
  csrr t0, vxrm
  sw t0, 4(s1)
  skip_trapped
  mret

  case_data
