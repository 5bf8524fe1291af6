#include "case.h"

  .text
  .globl _start
_start:
  init_vregs

  # e32 m1
  li t1, 29
  vsetvli t0, t1, e32, m1, tu, mu
  vadd.vv v1, v2, v3
  vsub.vv v4, v1, v5
  vand.vv v6, v4, v7
  vor.vi v7, v6, 9
  vxor.vx v9, v7, t1
  vsll.vi v10, v9, 3
  vsra.vx v11, v10, t1
  vmslt.vv v0, v2, v3
  vadd.vv v12, v1, v4, v0.t
  vmaxu.vv v13, v12, v2
  vmin.vx v14, v13, t0

  # e8 m2, agnostic
  li t1, 200
  vsetvli t0, t1, e8, m2, ta, ma
  vsaddu.vv v16, v18, v20
  vssub.vv v22, v16, v18
  vmseq.vi v0, v22, 0
  vmerge.vim v24, v22, 5, v0
  vaadd.vv v26, v24, v16

  # e16 m4 with vxrm 2
  csrwi vxrm, 2
  vsetvli t0, x0, e16, m4, tu, ma
  vsll.vi v8, v12, 1
  vssra.vi v12, v8, 3
  vnsrl.wi v4, v16, 4
  vwadd.vv v16, v8, v20
  vzext.vf2 v28, v4

  # vl = 0
  vsetivli t0, 0, e32, m1, tu, mu
  vadd.vv v30, v1, v1

  # tail of the group
  li t1, 3
  vsetvli t0, t1, e32, m2, tu, mu
  vrsub.vx v2, v6, t1
  vmv.x.s a5, v2

  dump_and_exit

  case_data
