#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la s1, pattern
  la s2, buffer

  # vill from a reserved vtype, which leaves vl at 0
  li t0, 0x80000000
  vsetvl t1, x0, t0

  # whole-register moves count vstart in bytes while vill is set
  vmv2r.v v2, v4
  csrwi vstart, 3
  vmv2r.v v2, v6
  li t0, 200
  csrw vstart, t0
  vmv4r.v v8, v12
  csrwi vstart, 0
  vmv8r.v v16, v24

  # whole-register loads and stores ignore vl and vtype
  vl1re16.v v1, (s1)
  vl2re32.v v4, (s1)
  csrwi vstart, 17
  vl1re32.v v6, (s1)
  vs2r.v v4, (s2)
  li t0, 40
  csrw vstart, t0
  addi t1, s2, 512
  vs1r.v v7, (t1)
  csrwi vstart, 9
  addi t1, s2, 1024
  vs4r.v v8, (t1)

  # anything that depends on vtype is illegal and leaves vstart as it was
  csrwi vstart, 5
illegal_add:
  vadd.vv v1, v2, v3
  csrwi vstart, 7
illegal_load:
  vle32.v v1, (s1)

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
