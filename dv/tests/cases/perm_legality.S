#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s1, buffer
  li a1, 3
  li a3, -77
  li t1, 64
  li s2, 5

#if defined(MASK_RULES)
  # mask destinations overlapping their source or v0
  vsetvli t0, t1, e16, m2, tu, mu
illegal_iota:
  viota.m v20, v21
illegal_iota_v0:
  viota.m v0, v3, v0.t
illegal_msbf:
  vmsbf.m v3, v3
illegal_msif_v0:
  vmsif.m v0, v3, v0.t

  # vstart other than zero; the handler logs vstart before it clears it
  vsetvli t0, t1, e32, m1, tu, mu
  csrw vstart, s2
illegal_cpop_vstart:
  vcpop.m a0, v2
  csrw vstart, s2
illegal_first_vstart:
  vfirst.m a0, v2
  csrw vstart, s2
illegal_msof_vstart:
  vmsof.m v1, v2
  csrw vstart, s2
illegal_iota_vstart:
  viota.m v4, v2

  # legal with vstart, and vcpop.m with vl = 0
  csrw vstart, s2
  vid.v v9
  csrw vstart, s2
  vmand.mm v10, v11, v12
  csrw vstart, s2
  vmxnor.mm v13, v11, v12
  vsetivli t0, 0, e32, m1, ta, ma
  vcpop.m a0, v21
  sw a0, 0(s1)
  vid.v v14

#elif defined(VSTART_RULE)
  # vstart other than zero; the handler logs vstart before it clears it
  vsetvli t0, t1, e32, m1, tu, mu
  csrw vstart, s2
illegal_reduce_vstart:
  vredsum.vs v1, v2, v3
  csrw vstart, s2
illegal_compress_vstart:
  vcompress.vm v4, v6, v2

  # legal with vstart: slides and gathers keep the prestart elements
  csrw vstart, s2
  vslidedown.vx v5, v6, a1
  csrw vstart, s2
  vslideup.vi v7, v8, 2
  csrw vstart, s2
  vrgather.vx v11, v12, a1

  # vmv.s.x under ta, with element 0 below vstart, and with vl = 0
  vsetvli t0, t1, e32, m1, ta, ma
  vmv.s.x v13, a3
  vadd.vv v14, v13, v13
  vsetvli t0, t1, e16, m1, tu, mu
  li s2, 1
  csrw vstart, s2
  vmv.s.x v15, a3
  vsetvli t0, t1, e8, m1, ta, ma
  csrw vstart, s2
  vmv.s.x v16, a3
  vsetivli t0, 0, e32, m1, ta, ma
  vmv.s.x v17, a3
  vredsum.vs v18, v19, v20

#else
  # destinations overlapping a source the instruction still reads
  vsetvli t0, t1, e16, m2, tu, mu
illegal_slideup:
  vslideup.vx v4, v4, a1
illegal_slide1up:
  vslide1up.vx v8, v8, a3
illegal_gather_index:
  vrgather.vv v10, v12, v10
illegal_gather_source:
  vrgather.vv v12, v12, v14
illegal_gatherei16:
  vrgatherei16.vv v2, v4, v2
illegal_compress_source:
  vcompress.vm v14, v14, v1
illegal_compress_mask:
  vcompress.vm v16, v18, v17
illegal_slidedown_v0:
  vslidedown.vi v0, v4, 2, v0.t
illegal_group:
  vrgather.vv v3, v4, v6
  vrgather.vv v22, v24, v26

  # widening reduction at SEW 32
  vsetvli t0, t1, e32, m1, tu, mu
illegal_wreduce:
  vwredsum.vs v1, v2, v3
#endif

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
