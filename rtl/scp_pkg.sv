package scp_pkg;

  // machine sizes
  localparam int unsigned VLEN = 1024;
  localparam int unsigned DLEN = 256;
  localparam int unsigned ELEN = 32;
  localparam int unsigned XLEN = 32;
  localparam int unsigned NLANE = 4;
  localparam int unsigned LANE_W = 64;
  localparam int unsigned DLEN_B = DLEN / 8;
  localparam int unsigned EG_PER_REG = VLEN / DLEN;
  localparam int unsigned NARCH = 32;
  localparam int unsigned NSLOT = 16;
  localparam int unsigned NPHYS = NARCH + NSLOT;
  localparam int unsigned NBANK = 4;
  localparam int unsigned MAX_GRP = 8;
  localparam int unsigned WIN = 16;
  localparam int unsigned IQ_DEPTH = 4;

  localparam int unsigned AREG_W = 5;
  localparam int unsigned PREG_W = 6;
  localparam int unsigned EG_W = 2;
  localparam int unsigned GEG_W = 5;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned VL_W = 11;
  localparam int unsigned OP_W = 6;
  localparam int unsigned CAUSE_W = 5;

  // functional units and their register-file ports
  localparam int unsigned NUNIT = 6;
  localparam int unsigned NRP = 4;
  localparam int unsigned NRREQ = NUNIT * NRP;
  localparam int unsigned NVRF_RD = 2;

  // axi
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_MAX_RD = 16;
  localparam int unsigned AXI_MAX_WR = 8;
  localparam int unsigned AXI_MAX_BEATS = 8;
  localparam int unsigned NREGION = 8;

  typedef logic [PREG_W-1:0] preg_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [VL_W-1:0] vlen_t;
  typedef logic [DLEN-1:0] eg_data_t;

  typedef enum logic [2:0] {
    UNIT_NONE = 3'd7,
    UNIT_ALU  = 3'd0,
    UNIT_MAC  = 3'd1,
    UNIT_RQ   = 3'd2,
    UNIT_PERM = 3'd3,
    UNIT_MASK = 3'd4,
    UNIT_LSU  = 3'd5
  } unit_e;

  typedef enum logic [2:0] {
    SEW8  = 3'd0,
    SEW16 = 3'd1,
    SEW32 = 3'd2,
    SEW64 = 3'd3
  } sew_e;

  typedef struct packed {
    logic       vill;
    logic       vma;
    logic       vta;
    sew_e       vsew;
    logic [2:0] vlmul;
  } vtype_t;

  localparam vtype_t VTYPE_RESET = '{
      vill: 1'b1,
      vma: 1'b0,
      vta: 1'b0,
      vsew: SEW8,
      vlmul: 3'd0
  };

  typedef enum logic [1:0] {
    VXRM_RNU = 2'd0,
    VXRM_RNE = 2'd1,
    VXRM_RDN = 2'd2,
    VXRM_ROD = 2'd3
  } vxrm_e;

  // alu opcodes
  typedef enum logic [OP_W-1:0] {
    ALU_ADD,
    ALU_SUB,
    ALU_RSUB,
    ALU_AND,
    ALU_OR,
    ALU_XOR,
    ALU_SLL,
    ALU_SRL,
    ALU_SRA,
    ALU_MSEQ,
    ALU_MSNE,
    ALU_MSLTU,
    ALU_MSLT,
    ALU_MSLEU,
    ALU_MSLE,
    ALU_MSGTU,
    ALU_MSGT,
    ALU_MINU,
    ALU_MIN,
    ALU_MAXU,
    ALU_MAX,
    ALU_ADC,
    ALU_MADC,
    ALU_SBC,
    ALU_MSBC,
    ALU_MERGE,
    ALU_ZEXT,
    ALU_SEXT,
    ALU_WADDU,
    ALU_WADD,
    ALU_WSUBU,
    ALU_WSUB,
    ALU_WADDUW,
    ALU_WADDW,
    ALU_WSUBUW,
    ALU_WSUBW,
    ALU_NSRL,
    ALU_NSRA,
    ALU_SADDU,
    ALU_SADD,
    ALU_SSUBU,
    ALU_SSUB,
    ALU_AADDU,
    ALU_AADD,
    ALU_ASUBU,
    ALU_ASUB,
    ALU_SSRL,
    ALU_SSRA,
    ALU_NCLIPU,
    ALU_NCLIP,
    ALU_DIVU,
    ALU_DIV,
    ALU_REMU,
    ALU_REM,
    ALU_MVNR,
    ALU_MVXS
  } alu_op_e;

  // multiply unit opcodes
  typedef enum logic [OP_W-1:0] {
    MAC_MUL,
    MAC_MULH,
    MAC_MULHU,
    MAC_MULHSU,
    MAC_MACC,
    MAC_NMSAC,
    MAC_MADD,
    MAC_NMSUB,
    MAC_WMULU,
    MAC_WMUL,
    MAC_WMULSU,
    MAC_WMACCU,
    MAC_WMACC,
    MAC_WMACCSU,
    MAC_WMACCUS,
    MAC_SMUL,
    MAC_QDOT,
    MAC_QDOTUS,
    MAC_QDOTU
  } mac_op_e;

  typedef enum logic [OP_W-1:0] {RQ_REQUANT} rq_op_e;

  typedef enum logic [OP_W-1:0] {
    PERM_REDSUM,
    PERM_REDAND,
    PERM_REDOR,
    PERM_REDXOR,
    PERM_REDMINU,
    PERM_REDMIN,
    PERM_REDMAXU,
    PERM_REDMAX,
    PERM_WREDSUMU,
    PERM_WREDSUM,
    PERM_SLIDEUP,
    PERM_SLIDEDOWN,
    PERM_SLIDE1UP,
    PERM_SLIDE1DOWN,
    PERM_RGATHER,
    PERM_RGATHEREI16,
    PERM_COMPRESS,
    PERM_MVSX
  } perm_op_e;

  typedef enum logic [OP_W-1:0] {
    MASK_AND,
    MASK_NAND,
    MASK_ANDN,
    MASK_XOR,
    MASK_OR,
    MASK_NOR,
    MASK_ORN,
    MASK_XNOR,
    MASK_CPOP,
    MASK_FIRST,
    MASK_SBF,
    MASK_SIF,
    MASK_SOF,
    MASK_IOTA,
    MASK_ID
  } mask_op_e;

  typedef enum logic [OP_W-1:0] {
    LSU_LOAD,
    LSU_STORE
  } lsu_op_e;

  typedef enum logic [2:0] {
    LSU_UNIT,
    LSU_STRIDED,
    LSU_INDEXED_U,
    LSU_INDEXED_O,
    LSU_MASK,
    LSU_WHOLE,
    LSU_FF
  } lsu_mode_e;

  // decoded instruction, as it leaves scp_issue
  typedef struct packed {
    unit_e              unit;
    logic [OP_W-1:0]    op;
    vtype_t             vtype;
    vlen_t              vl;
    vlen_t              evl;
    vlen_t              vstart;
    vxrm_e              vxrm;
    logic               rqsat_en;
    logic               dotovf_en;
    logic               vm;
    logic [AREG_W-1:0]  vd;
    logic [AREG_W-1:0]  vs1;
    logic [AREG_W-1:0]  vs2;
    logic               src1_scalar;
    logic [XLEN-1:0]    scalar;
    logic [XLEN-1:0]    opb;
    logic               rd_vs1;
    logic               rd_vs2;
    logic               rd_vs3;
    logic               rd_vd;
    logic               wr_vd;
    logic [3:0]         nreg_vd;
    logic [3:0]         nreg_vs1;
    logic [3:0]         nreg_vs2;
    sew_e               eew_vd;
    sew_e               eew_vs1;
    sew_e               eew_vs2;
    logic               vd_mask;
    logic               vs1_mask;
    logic               vs2_mask;
    lsu_mode_e          lsu_mode;
    logic [2:0]         nf;
    logic               trappable;
    logic               result;
    logic               hold_vl;
    logic               ltrap;
    logic [CAUSE_W-1:0] lcause;
    logic [XLEN-1:0]    ldata;
  } uop_t;

  // renamed instruction, as it enters the window and the units
  typedef struct packed {
    uop_t                           u;
    tag_t                           tag;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd_old;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs1;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs2;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvs3;
    preg_t                          pv0;
  } ruop_t;

  // register-file read request, one per unit read port
  typedef struct packed {
    logic            valid;
    preg_t           preg;
    logic [EG_W-1:0] eg;
    tag_t            tag;
  } vrf_rreq_t;

  // register-file write request, and the write bus of a bank
  typedef struct packed {
    logic            valid;
    preg_t           preg;
    logic [EG_W-1:0] eg;
    tag_t            tag;
    eg_data_t        data;
  } vrf_wr_t;

  // per-unit events towards the window
  typedef struct packed {
    logic               rdone_valid;
    tag_t               rdone_tag;
    logic               done_valid;
    tag_t               done_tag;
    logic               done_vxsat;
    logic               st_valid;
    tag_t               st_tag;
    logic               st_trap;
    logic [CAUSE_W-1:0] st_cause;
    vlen_t              st_elem;
    logic [XLEN-1:0]    st_data;
    logic               st_vl_valid;
    vlen_t              st_vl;
  } unit_rpt_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
  } kill_t;

  // response leaving the window for the response queue
  typedef struct packed {
    logic               valid;
    logic               trap;
    logic [CAUSE_W-1:0] cause;
    logic [XLEN-1:0]    data;
    logic               vl_valid;
    vlen_t              vl;
  } cmt_t;

  // state restored in scp_issue by a trap
  typedef struct packed {
    logic   valid;
    vtype_t vtype;
    vlen_t  vl;
    vlen_t  vstart;
  } rollback_t;

  typedef struct packed {
    logic [XLEN-6:0] base;
    logic [XLEN-6:0] limit;
    logic            r;
    logic            w;
  } region_t;

  typedef struct packed {
    logic            valid;
    logic            write;
    logic [1:0]      resp;
    logic [XLEN-1:0] addr;
  } buserr_t;

  // csr numbers
  localparam logic [11:0] CSR_VSTART = 12'h008;
  localparam logic [11:0] CSR_VXSAT = 12'h009;
  localparam logic [11:0] CSR_VXRM = 12'h00A;
  localparam logic [11:0] CSR_VCSR = 12'h00F;
  localparam logic [11:0] CSR_VL = 12'hC20;
  localparam logic [11:0] CSR_VTYPE = 12'hC21;
  localparam logic [11:0] CSR_VLENB = 12'hC22;
  localparam logic [11:0] CSR_SCPTRAP = 12'h800;
  localparam logic [11:0] CSR_SCPBUSERR = 12'h801;
  localparam logic [11:0] CSR_SCPBUSADDR = 12'h802;
  localparam logic [11:0] CSR_SCPRBASE0 = 12'h810;
  localparam logic [11:0] CSR_SCPRLIMIT0 = 12'h818;
  localparam logic [11:0] CSR_SCPRPERM0 = 12'h820;

  // trap causes
  localparam logic [CAUSE_W-1:0] CAUSE_ILLEGAL = 5'd2;
  localparam logic [CAUSE_W-1:0] CAUSE_LD_MISALIGN = 5'd4;
  localparam logic [CAUSE_W-1:0] CAUSE_LD_ACCESS = 5'd5;
  localparam logic [CAUSE_W-1:0] CAUSE_ST_MISALIGN = 5'd6;
  localparam logic [CAUSE_W-1:0] CAUSE_ST_ACCESS = 5'd7;
  localparam logic [CAUSE_W-1:0] CAUSE_RQ_SAT = 5'd24;
  localparam logic [CAUSE_W-1:0] CAUSE_DOT_OVF = 5'd25;

  // major opcodes
  localparam logic [6:0] OPC_LOAD_FP = 7'h07;
  localparam logic [6:0] OPC_STORE_FP = 7'h27;
  localparam logic [6:0] OPC_OP_V = 7'h57;
  localparam logic [6:0] OPC_CUSTOM2 = 7'h5B;
  localparam logic [6:0] OPC_SYSTEM = 7'h73;

  // op-v funct3 operand forms
  localparam logic [2:0] F3_OPIVV = 3'b000;
  localparam logic [2:0] F3_OPFVV = 3'b001;
  localparam logic [2:0] F3_OPMVV = 3'b010;
  localparam logic [2:0] F3_OPIVI = 3'b011;
  localparam logic [2:0] F3_OPIVX = 3'b100;
  localparam logic [2:0] F3_OPFVF = 3'b101;
  localparam logic [2:0] F3_OPMVX = 3'b110;
  localparam logic [2:0] F3_OPCFG = 3'b111;

  // tag a is older than tag b; at most WIN + 1 tags are live, so the difference never wraps
  // The sign of a - b is formed from the top bits and a compare of the rest, written as a sum of
  // products, because a subtract maps to a ripple chain on the kill and write-arbitration paths.
  function automatic logic tag_older(tag_t a, tag_t b);
    logic lower;
    logic equal;
    lower = 1'b0;
    equal = 1'b1;
    for (int i = TAG_W - 2; i >= 0; i--) begin
      lower = lower | (equal && !a[i] && b[i]);
      equal = equal && (a[i] == b[i]);
    end
    return a[TAG_W-1] ^ b[TAG_W-1] ^ lower;
  endfunction

  // bank holding element group eg of physical register p
  function automatic logic [1:0] vrf_bank(preg_t p, logic [EG_W-1:0] eg);
    return 2'(p + preg_t'(eg));
  endfunction

  // elements per element group
  function automatic logic [5:0] eg_elems(sew_e sew);
    case (sew)
      SEW8: return 6'd32;
      SEW16: return 6'd16;
      default: return 6'd8;
    endcase
  endfunction

endpackage
