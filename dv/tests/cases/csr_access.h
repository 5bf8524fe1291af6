// one access to vxsat, vcsr or vxrm, its old value in a7
.macro csr_access kind, flag
  .ifc \kind,vxsat_read
  csrr a7, vxsat
  .endif
  .ifc \kind,vxsat_write
  csrrwi a7, vxsat, \flag
  .endif
  .ifc \kind,vcsr_read
  csrr a7, vcsr
  .endif
  .ifc \kind,vcsr_write
  csrrwi a7, vcsr, 4 + \flag
  .endif
  .ifc \kind,vxrm_read
  csrr a7, vxrm
  .endif
  .ifc \kind,vxrm_write
  csrrwi a7, vxrm, 1
  .endif
.endm
