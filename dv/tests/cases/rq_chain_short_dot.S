#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  li s2, -7
  li t1, 32
  vsetvli x0, t1, e32, m1, ta, ma
  li t2, 0x40000000
  vmv.v.x v16, t2
  vmv.v.i v17, 12

dot:
  SCP_VQDOT_VV(8, 4, 12, 1)
requantize:
  SCP_VRQ(24, 8, 16, s2, 1)

  # independent ALU fillers ahead of the multiply
fillers:
  vadd.vv v1, v2, v3
#if FILLERS > 1
  vadd.vv v5, v6, v7
#endif
#if FILLERS > 2
  vxor.vv v9, v10, v11
#endif
#if FILLERS > 3
  vsub.vv v13, v14, v15
#endif
#if FILLERS > 4
  vadd.vv v18, v19, v20
#endif
#if FILLERS > 5
  vand.vv v21, v22, v23
#endif
#if FILLERS > 6
  vor.vv v25, v26, v27
#endif
#if FILLERS > 7
  vadd.vv v29, v30, v31
#endif
multiply:
  vmul.vv v28, v12, v4

  dump_and_exit

  case_data
