#include "case.h"

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  la a1, after_guard
  li a2, 12

  # indexed load whose data group overlaps an index group of smaller EEW and EMUL below 1
  li t1, 16
  vsetvli t0, t1, e32, m1, tu, mu
  vand.vi v4, v4, 12
illegal_index_overlap:
  vluxei8.v v4, (a1), v4
  vluxei8.v v8, (a1), v4

  # indexed segment load whose fields cover its index register
  vsetvli t0, t1, e16, m1, tu, mu
  vand.vi v5, v5, 12
illegal_segment_index:
  vloxseg2ei16.v v4, (a1), v5
  vloxseg2ei16.v v6, (a1), v5

  # more than eight registers of fields, and fields past v31
  vsetvli t0, t1, e32, m2, tu, mu
illegal_segment_size:
  vlseg8e32.v v8, (a1)
  vlseg4e32.v v8, (a1)
  vsetvli t0, t1, e32, m1, tu, mu
illegal_segment_end:
  vlseg4e32.v v30, (a1)
  vlseg4e32.v v28, (a1)

  # EMUL above 8, a misaligned group and a masked load into v0
  vsetvli t0, t1, e8, m4, tu, mu
illegal_strided_emul:
  vlse32.v v8, (a1), a2
  vlse16.v v8, (a1), a2
illegal_index_emul:
  vsuxei32.v v8, (a1), v16
  vsetvli t0, t1, e16, m2, tu, mu
illegal_segment_group:
  vlsseg2e16.v v3, (a1), a2
  vlsseg2e16.v v2, (a1), a2
illegal_strided_v0:
  vlse16.v v0, (a1), a2, v0.t
  vsse16.v v0, (a1), a2, v0.t

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
