#ifndef SCP_VPU_H
#define SCP_VPU_H

#ifdef __ASSEMBLER__
#define SCP_U(value) value
#else
#define SCP_U(value) value##u
#endif

/* machine */
#define SCP_VLEN 1024
#define SCP_VLENB 128
#define SCP_ELEN 32
#define SCP_REGIONS 8

/* standard vector csrs */
#define SCP_CSR_VSTART 0x008
#define SCP_CSR_VXSAT 0x009
#define SCP_CSR_VXRM 0x00A
#define SCP_CSR_VCSR 0x00F
#define SCP_CSR_VL 0xC20
#define SCP_CSR_VTYPE 0xC21
#define SCP_CSR_VLENB 0xC22

/* custom csrs */
#define SCP_CSR_SCPTRAP 0x800
#define SCP_CSR_SCPBUSERR 0x801
#define SCP_CSR_SCPBUSADDR 0x802
#define SCP_CSR_SCPRBASE(i) (0x810 + (i))
#define SCP_CSR_SCPRLIMIT(i) (0x818 + (i))
#define SCP_CSR_SCPRPERM(i) (0x820 + (i))

/* vstart */
#define SCP_VSTART_MASK SCP_U(0x3FF)

/* vxrm and vcsr */
#define SCP_VXRM_RNU 0
#define SCP_VXRM_RNE 1
#define SCP_VXRM_RDN 2
#define SCP_VXRM_ROD 3
#define SCP_VXRM_MASK SCP_U(0x3)
#define SCP_VCSR_VXSAT_SHIFT 0
#define SCP_VCSR_VXSAT_MASK SCP_U(0x1)
#define SCP_VCSR_VXRM_SHIFT 1
#define SCP_VCSR_VXRM_MASK SCP_U(0x6)

/* vtype */
#define SCP_VTYPE_VLMUL_SHIFT 0
#define SCP_VTYPE_VLMUL_MASK SCP_U(0x7)
#define SCP_VTYPE_VSEW_SHIFT 3
#define SCP_VTYPE_VSEW_MASK SCP_U(0x38)
#define SCP_VTYPE_VTA SCP_U(0x40)
#define SCP_VTYPE_VMA SCP_U(0x80)
#define SCP_VTYPE_VILL SCP_U(0x80000000)
#define SCP_VTYPE_RESET SCP_U(0x80000000)

/* scptrap */
#define SCP_SCPTRAP_RQSAT SCP_U(0x1)
#define SCP_SCPTRAP_DOTOVF SCP_U(0x2)

/* scpbuserr, any write with bit 0 set clears the whole register */
#define SCP_SCPBUSERR_ERR SCP_U(0x1)
#define SCP_SCPBUSERR_WRITE SCP_U(0x2)
#define SCP_SCPBUSERR_RESP_SHIFT 2
#define SCP_SCPBUSERR_RESP_MASK SCP_U(0xC)
#define SCP_AXI_RESP_SLVERR 2
#define SCP_AXI_RESP_DECERR 3

/* regions */
#define SCP_REGION_ADDR_MASK SCP_U(0xFFFFFFE0)
#define SCP_REGION_GRANULE 32
#define SCP_SCPRPERM_R SCP_U(0x1)
#define SCP_SCPRPERM_W SCP_U(0x2)

/* trap causes */
#define SCP_CAUSE_ILLEGAL 2
#define SCP_CAUSE_LOAD_MISALIGNED 4
#define SCP_CAUSE_LOAD_ACCESS 5
#define SCP_CAUSE_STORE_MISALIGNED 6
#define SCP_CAUSE_STORE_ACCESS 7
#define SCP_CAUSE_RQ_SATURATION 24
#define SCP_CAUSE_DOT_OVERFLOW 25

/* custom instruction fields */
#define SCP_OPCODE_CUSTOM2 0x5B
#define SCP_FUNCT3_DOT_VV 0
#define SCP_FUNCT3_RQ 1
#define SCP_FUNCT3_DOT_VX 4
#define SCP_FUNCT6_VQDOT 0
#define SCP_FUNCT6_VQDOTUS 1
#define SCP_FUNCT6_VQDOTU 2

/*
 * Vector registers are bare numbers and are written as xN, because .insn takes only integer
 * register names and the field encoding is the same. In C each macro is a string for __asm__.
 */
#ifdef __ASSEMBLER__

#define SCP_VQDOT_VV(vd, vs2, vs1, vm) \
  .insn r SCP_OPCODE_CUSTOM2, SCP_FUNCT3_DOT_VV, (SCP_FUNCT6_VQDOT << 1) | (vm), x##vd, x##vs1, x##vs2
#define SCP_VQDOT_VX(vd, vs2, rs1, vm) \
  .insn r SCP_OPCODE_CUSTOM2, SCP_FUNCT3_DOT_VX, (SCP_FUNCT6_VQDOT << 1) | (vm), x##vd, rs1, x##vs2
#define SCP_VQDOTUS_VV(vd, vs2, vs1, vm) \
  .insn r SCP_OPCODE_CUSTOM2, SCP_FUNCT3_DOT_VV, (SCP_FUNCT6_VQDOTUS << 1) | (vm), x##vd, x##vs1, x##vs2
#define SCP_VQDOTUS_VX(vd, vs2, rs1, vm) \
  .insn r SCP_OPCODE_CUSTOM2, SCP_FUNCT3_DOT_VX, (SCP_FUNCT6_VQDOTUS << 1) | (vm), x##vd, rs1, x##vs2
#define SCP_VQDOTU_VV(vd, vs2, vs1, vm) \
  .insn r SCP_OPCODE_CUSTOM2, SCP_FUNCT3_DOT_VV, (SCP_FUNCT6_VQDOTU << 1) | (vm), x##vd, x##vs1, x##vs2
#define SCP_VQDOTU_VX(vd, vs2, rs1, vm) \
  .insn r SCP_OPCODE_CUSTOM2, SCP_FUNCT3_DOT_VX, (SCP_FUNCT6_VQDOTU << 1) | (vm), x##vd, rs1, x##vs2
#define SCP_VRQ(vd, vs2, vs1, rs3, vm) \
  .insn r4 SCP_OPCODE_CUSTOM2, SCP_FUNCT3_RQ, (vm), x##vd, x##vs1, x##vs2, rs3

#else

#include <stdint.h>

#define SCP_STRING(text) #text
#define SCP_EXPAND_STRING(text) SCP_STRING(text)

#define SCP_DOT_VV(funct6, vd, vs2, vs1, vm)                                              \
  ".insn r " SCP_EXPAND_STRING(SCP_OPCODE_CUSTOM2) ", " SCP_EXPAND_STRING(SCP_FUNCT3_DOT_VV) \
  ", (" SCP_EXPAND_STRING(funct6) " << 1) | " #vm ", x" #vd ", x" #vs1 ", x" #vs2
#define SCP_DOT_VX(funct6, vd, vs2, rs1, vm)                                              \
  ".insn r " SCP_EXPAND_STRING(SCP_OPCODE_CUSTOM2) ", " SCP_EXPAND_STRING(SCP_FUNCT3_DOT_VX) \
  ", (" SCP_EXPAND_STRING(funct6) " << 1) | " #vm ", x" #vd ", " #rs1 ", x" #vs2

#define SCP_VQDOT_VV(vd, vs2, vs1, vm) SCP_DOT_VV(SCP_FUNCT6_VQDOT, vd, vs2, vs1, vm)
#define SCP_VQDOT_VX(vd, vs2, rs1, vm) SCP_DOT_VX(SCP_FUNCT6_VQDOT, vd, vs2, rs1, vm)
#define SCP_VQDOTUS_VV(vd, vs2, vs1, vm) SCP_DOT_VV(SCP_FUNCT6_VQDOTUS, vd, vs2, vs1, vm)
#define SCP_VQDOTUS_VX(vd, vs2, rs1, vm) SCP_DOT_VX(SCP_FUNCT6_VQDOTUS, vd, vs2, rs1, vm)
#define SCP_VQDOTU_VV(vd, vs2, vs1, vm) SCP_DOT_VV(SCP_FUNCT6_VQDOTU, vd, vs2, vs1, vm)
#define SCP_VQDOTU_VX(vd, vs2, rs1, vm) SCP_DOT_VX(SCP_FUNCT6_VQDOTU, vd, vs2, rs1, vm)
#define SCP_VRQ(vd, vs2, vs1, rs3, vm)                                                \
  ".insn r4 " SCP_EXPAND_STRING(SCP_OPCODE_CUSTOM2) ", " SCP_EXPAND_STRING(SCP_FUNCT3_RQ) \
  ", " #vm ", x" #vd ", x" #vs1 ", x" #vs2 ", " #rs3

/* csr access */
#define SCP_CSR_READ(csr)                                                  \
  __extension__({                                                          \
    uint32_t scp_value_;                                                   \
    __asm__ volatile("csrr %0, %1" : "=r"(scp_value_) : "i"(csr));         \
    scp_value_;                                                            \
  })
#define SCP_CSR_WRITE(csr, value) \
  __asm__ volatile("csrw %0, %1" : : "i"(csr), "r"((uint32_t)(value)) : "memory")
#define SCP_CSR_SET(csr, value) \
  __asm__ volatile("csrs %0, %1" : : "i"(csr), "r"((uint32_t)(value)) : "memory")
#define SCP_CSR_CLEAR(csr, value) \
  __asm__ volatile("csrc %0, %1" : : "i"(csr), "r"((uint32_t)(value)) : "memory")

#endif

#endif
