#include "case.h"

  .text
  .globl _start
_start:
first_read:
  csrr t1, SCP_CSR_SCPBUSERR
  csrr t1, SCP_CSR_SCPBUSADDR
  csrr t1, SCP_CSR_SCPTRAP
  csrr t1, vxsat
  csrr t1, vxrm
  csrr t1, vcsr
  csrr t1, vstart
  csrr t1, vl
  csrr t1, vtype
  csrr t1, vlenb
  csrr t1, SCP_CSR_SCPRBASE(0)
  csrr t1, SCP_CSR_SCPRLIMIT(0)
  csrr t1, SCP_CSR_SCPRPERM(0)
  exit_code 0
