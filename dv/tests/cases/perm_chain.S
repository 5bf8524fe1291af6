#include "case.h"

  .text
  .globl _start
_start:
#ifndef MASK_ONLY
  install_handler
#endif
  init_vregs
  la s0, guard
  la s1, buffer
  la s3, after_guard
  li a1, 5
  li a2, 1000

  # mask instructions right behind an ALU instruction and a load
  li t1, 100
  vsetvli t0, t1, e16, m2, tu, mu
  vmsltu.vx v1, v4, a2
chain_alu_cpop:
  vcpop.m a0, v1
  sw a0, 0(s1)
  vmsgtu.vx v3, v6, a2
chain_alu_iota:
  viota.m v28, v3
  vmor.mm v5, v1, v3
chain_alu_first:
  vfirst.m a0, v5
  sw a0, 4(s1)
  vmseq.vi v7, v8, 3
chain_alu_msif:
  vmsif.m v9, v7
  vmsgtu.vi v0, v20, 1
chain_alu_id:
  vid.v v22, v0.t
  vlm.v v11, (s3)
chain_load_msbf:
  vmsbf.m v13, v11
  vlm.v v15, (s3)
chain_load_mnand:
  vmnand.mm v17, v15, v1

#ifndef MASK_ONLY
  # permutations right behind an ALU instruction and a load
  vadd.vv v2, v4, v6
chain_alu_reduce:
  vredsum.vs v8, v2, v10
  vxor.vv v12, v14, v16
chain_alu_slide:
  vslidedown.vi v18, v12, 3
  vand.vx v20, v22, a2
chain_alu_gather:
  vrgather.vv v24, v26, v20
  vle16.v v4, (s3)
chain_load_reduce:
  vredmaxu.vs v9, v4, v10
  vle16.v v6, (s3)
chain_load_slide:
  vslide1up.vx v12, v6, a1
  vle16.v v14, (s3)
chain_load_compress:
  vcompress.vm v16, v14, v1

  # an older load traps at element 250 while a reduction is in flight behind it
  li t1, 256
  vsetvli t0, t1, e32, m8, tu, mu
  li t2, 250 * 4
  sub a1, s0, t2
trap_load:
  vle32.v v8, (a1)
reduce_in_flight:
  vredsum.vs v1, v16, v2
  vredmaxu.vs v3, v24, v4
  vadd.vv v24, v16, v16
  vslidedown.vx v16, v24, a2
#endif

  dump_and_exit

handler:
  log_trap
  csrr t0, mcause
  li t1, 2
  beq t0, t1, 1f
  open_guard
  mret
1:
  skip_trapped
  mret

  case_data
