#include "case.h"

// vd in the upper part of vs2 breaks section 5.2 for every narrowing form
.macro forms base, tag, vd, vs2
illegal_\base\()_wv_\tag:
  \base\().wv v\vd, v\vs2, v4
illegal_\base\()_wx_\tag:
  \base\().wx v\vd, v\vs2, s2
illegal_\base\()_wi_\tag:
  \base\().wi v\vd, v\vs2, 3
.endm

.macro upper_part tag, vd, vs2
  forms vnsrl, \tag, \vd, \vs2
  forms vnsra, \tag, \vd, \vs2
  forms vnclipu, \tag, \vd, \vs2
  forms vnclip, \tag, \vd, \vs2
.endm

  .text
  .globl _start
_start:
  install_handler
  init_vregs
  li s2, 2

  vsetvli t0, x0, e8, m1, ta, ma
  upper_part e8_m1, 9, 8
  vsetvli t0, x0, e8, m2, tu, mu
  upper_part e8_m2, 10, 8
  vsetvli t0, x0, e8, m4, ta, mu
  upper_part e8_m4, 12, 8
  vsetvli t0, x0, e16, m1, tu, ma
  upper_part e16_m1, 17, 16
  vsetvli t0, x0, e16, m2, ta, mu
  upper_part e16_m2, 18, 16
  vsetvli t0, x0, e16, m4, ta, ma
  upper_part e16_m4, 20, 16

  # a source EMUL of 16 is illegal even where the destination sits at the bottom of the source
  vsetvli t0, x0, e8, m8, ta, ma
  upper_part e8_m8, 16, 16

  dump_and_exit

handler:
  log_trap
  skip_trapped
  mret

  case_data
