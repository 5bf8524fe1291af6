#include "case.h"

  .text
  .globl _start
_start:
  init_vregs
  li s4, -3

  # producers on the other units, each pair behind a vxsat read that empties the unit
  csrr a4, vxsat
  vsetvli t0, x0, e8, m4, ta, ma
mul_producer:
  vmul.vv v8, v16, v24
mul_consumer:
  vadd.vv v12, v8, v20

  csrr a4, vxsat
  vsetvli t0, x0, e32, m4, ta, ma
dot_producer:
  SCP_VQDOT_VV(8, 16, 24, 1)
dot_consumer:
  vadd.vv v12, v8, v20

  csrr a4, vxsat
  vsetvli t0, x0, e32, m4, ta, ma
rq_producer:
  SCP_VRQ(4, 8, 16, s4, 1)
  vsetvli t0, x0, e8, m1, ta, ma
rq_consumer:
  vxor.vv v5, v4, v6

  csrr a4, vxsat
  vsetvli t0, x0, e32, m4, ta, ma
slide_producer:
  vslidedown.vi v8, v16, 3
slide_consumer:
  vadd.vv v12, v8, v20

  csrr a4, vxsat
  vsetvli t0, x0, e16, m2, tu, mu
gather_producer:
  vrgather.vi v8, v16, 5
gather_consumer:
  vsub.vv v12, v8, v20

  csrr a4, vxsat
  vsetvli t0, x0, e32, m4, ta, ma
id_producer:
  vid.v v8
id_consumer:
  vadd.vv v12, v8, v20

  csrr a4, vxsat
  vsetvli t0, x0, e8, m2, ta, ma
iota_producer:
  viota.m v8, v3
iota_consumer:
  vadd.vv v12, v8, v20

  csrr a4, vxsat
  vsetvli t0, x0, e8, m1, ta, ma
mask_producer:
  vmand.mm v1, v2, v3
mask_consumer:
  vadd.vv v5, v1, v6

  dump_and_exit

  case_data
