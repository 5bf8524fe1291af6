#include "case.h"

  .text
  .globl _start
_start:
  init_vregs

  # a vxsat read waits for every older instruction to complete, so no consumer below waits for a
  # source other than its producer
  csrr a4, vxsat
  vsetvli t0, x0, e32, m1, ta, ma
chain_m1_producer:
  vadd.vv v1, v5, v9
chain_m1_consumer:
  vadd.vv v2, v1, v6
chain_m1_third:
  vsub.vv v3, v2, v1

  csrr a4, vxsat
  vsetvli t0, x0, e16, m2, tu, mu
chain_m2_producer:
  vxor.vv v10, v12, v14
  vadd.vv v16, v18, v20
chain_m2_consumer:
  vand.vv v22, v10, v18

  csrr a4, vxsat
  vsetvli t0, x0, e8, m4, ta, ma
chain_m4_producer:
  vsll.vi v4, v8, 2
chain_m4_consumer:
  vsaddu.vv v12, v4, v24

  csrr a4, vxsat
  vsetvli t0, x0, e32, m8, ta, ma
chain_m8_producer:
  vmax.vv v16, v24, v8
chain_m8_consumer:
  vadd.vi v0, v16, -3

  csrr a4, vxsat
  vsetvli t0, x0, e16, m1, tu, mu
chain_narrow_producer:
  vadd.vv v8, v10, v11
chain_narrow_consumer:
  vnsrl.wi v12, v8, 3

  # a load as the producer
  la s1, pattern
  csrr a4, vxsat
  vsetvli t0, x0, e32, m2, ta, ma
chain_load_producer:
  vle32.v v20, (s1)
chain_load_consumer:
  vadd.vv v22, v20, v26

  # every LMUL, with and without an add between, and behind a load at the window head
  la s2, pattern
  csrr a4, vxsat
  vsetvli t0, x0, e8, m1, ta, ma
pair_m1_producer:
  vadd.vv v1, v2, v0
pair_m1_consumer:
  vsub.vv v0, v1, v1
  csrr a4, vxsat
  vsetvli t0, x0, e8, m1, ta, ma
pair_m1_between_producer:
  vadd.vv v1, v2, v0
  vsub.vv v2, v0, v0
pair_m1_between_consumer:
  vsub.vv v0, v1, v1
  csrr a4, vxsat
  vsetvli t0, x0, e16, m2, ta, ma
pair_m2_producer:
  vxor.vv v2, v4, v0
pair_m2_consumer:
  vadd.vv v0, v2, v2
  csrr a4, vxsat
  vsetvli t0, x0, e16, m2, ta, ma
pair_m2_between_producer:
  vxor.vv v2, v4, v0
  vsub.vv v4, v0, v0
pair_m2_between_consumer:
  vadd.vv v0, v2, v2
  csrr a4, vxsat
  vsetvli t0, x0, e32, m4, ta, ma
pair_m4_producer:
  vmax.vv v4, v8, v0
pair_m4_consumer:
  vand.vv v0, v4, v4
  csrr a4, vxsat
  vsetvli t0, x0, e32, m4, ta, ma
pair_m4_between_producer:
  vmax.vv v4, v8, v0
  vsub.vv v8, v0, v0
pair_m4_between_consumer:
  vand.vv v0, v4, v4
  csrr a4, vxsat
  vsetvli t0, x0, e32, m8, ta, ma
pair_m8_producer:
  vsaddu.vv v8, v16, v0
pair_m8_consumer:
  vor.vv v0, v8, v8
  csrr a4, vxsat
  vsetvli t0, x0, e32, m8, ta, ma
pair_m8_between_producer:
  vsaddu.vv v8, v16, v0
  vsub.vv v16, v0, v0
pair_m8_between_consumer:
  vor.vv v0, v8, v8
  csrr a4, vxsat
  vsetvli t0, x0, e8, m1, ta, ma
  vle8.v v3, (s2)
pair_m1_head_producer:
  vadd.vv v1, v2, v0
pair_m1_head_consumer:
  vsub.vv v0, v1, v1
  csrr a4, vxsat
  vsetvli t0, x0, e8, m1, ta, ma
  vle8.v v3, (s2)
pair_m1_between_head_producer:
  vadd.vv v1, v2, v0
  vsub.vv v2, v0, v0
pair_m1_between_head_consumer:
  vsub.vv v0, v1, v1
  csrr a4, vxsat
  vsetvli t0, x0, e16, m2, ta, ma
  vle16.v v6, (s2)
pair_m2_head_producer:
  vxor.vv v2, v4, v0
pair_m2_head_consumer:
  vadd.vv v0, v2, v2
  csrr a4, vxsat
  vsetvli t0, x0, e16, m2, ta, ma
  vle16.v v6, (s2)
pair_m2_between_head_producer:
  vxor.vv v2, v4, v0
  vsub.vv v4, v0, v0
pair_m2_between_head_consumer:
  vadd.vv v0, v2, v2
  csrr a4, vxsat
  vsetvli t0, x0, e32, m4, ta, ma
  vle32.v v12, (s2)
pair_m4_head_producer:
  vmax.vv v4, v8, v0
pair_m4_head_consumer:
  vand.vv v0, v4, v4
  csrr a4, vxsat
  vsetvli t0, x0, e32, m4, ta, ma
  vle32.v v12, (s2)
pair_m4_between_head_producer:
  vmax.vv v4, v8, v0
  vsub.vv v8, v0, v0
pair_m4_between_head_consumer:
  vand.vv v0, v4, v4
  csrr a4, vxsat
  vsetvli t0, x0, e32, m8, ta, ma
  vle32.v v24, (s2)
pair_m8_head_producer:
  vsaddu.vv v8, v16, v0
pair_m8_head_consumer:
  vor.vv v0, v8, v8
  csrr a4, vxsat
  vsetvli t0, x0, e32, m8, ta, ma
  vle32.v v24, (s2)
pair_m8_between_head_producer:
  vsaddu.vv v8, v16, v0
  vsub.vv v16, v0, v0
pair_m8_between_head_consumer:
  vor.vv v0, v8, v8

  dump_and_exit

  case_data
