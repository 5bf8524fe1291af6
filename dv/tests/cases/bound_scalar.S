#include "case.h"

.macro result kind, source
  .ifc \kind,move
  vmv.x.s a7, \source
  .endif
  .ifc \kind,count
  vcpop.m a7, \source
  .endif
  .ifc \kind,first
  vfirst.m a7, \source
  .endif
  sw a7, 0(s5)
  addi s5, s5, 4
.endm

// each fault-only-first load starts 12 elements below the guard page, so it trims vl to 12
.macro behind_trim kind
  li a5, 32
  vsetvli zero, a5, e32, m2, ta, ma
trim_idle_\kind:
  vle32ff.v v24, (s2)
idle_\kind:
  result \kind, v6

  vsetvli zero, a5, e32, m2, ta, ma
trim_load_\kind:
source_load_\kind:
  vle32ff.v v24, (s2)
load_\kind:
  result \kind, v24
.endm

// the result depends on a divide through one chained instruction, with the trimming load between
.macro behind_chain kind, lmul, sew, avl, base, load, divide, left, right, trimmed, chained
  li a5, \avl
  vsetvli zero, a5, e\sew, m\lmul, ta, ma
  vdivu.vv \divide, \left, \right
trim_chain_m\lmul\()_\kind:
  \load \trimmed, (\base)
source_chain_m\lmul\()_\kind:
  .ifc \kind,move
  vadd.vv \chained, \divide, \left
  .else
  vmsltu.vv \chained, \divide, \right
  .endif
chain_m\lmul\()_\kind:
  result \kind, \chained
.endm

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s2, guard
  addi s3, s2, -24
  addi s4, s2, -12
  addi s2, s2, -48
  la s5, buffer
  lw t3, 0(s5)

  .irp kind, move, count, first
  behind_trim \kind
  behind_chain \kind, 2, 32, 32, s2, vle32ff.v, v12, v10, v14, v24, v16
  behind_chain \kind, 4, 16, 128, s3, vle16ff.v, v12, v16, v20, v24, v4
  behind_chain \kind, 8, 8, 512, s4, vle8ff.v, v16, v8, v24, v0, v8
  .endr
  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
