package scp_issue_pkg;
  import scp_pkg::*;

  // how an operand field names registers
  typedef enum logic [2:0] {
    OPND_NONE,
    OPND_GRP,
    OPND_MASK,
    OPND_ELEM,
    OPND_WHOLE
  } opnd_e;

  // overlap allowed between the destination and a source
  typedef enum logic [1:0] {
    OVL_RULE,
    OVL_NONE,
    OVL_FREE
  } ovl_e;

  typedef enum logic [1:0] {
    SRC_VEC,
    SRC_X,
    SRC_SIMM,
    SRC_UIMM
  } src_e;

  typedef enum logic [2:0] {
    EVL_VL,
    EVL_WHOLE,
    EVL_MASK,
    EVL_MOVE,
    EVL_ONE
  } evl_e;

  typedef enum logic [1:0] {
    TRAP_NONE,
    TRAP_MEM,
    TRAP_DOT,
    TRAP_RQ
  } trap_e;

  // element widths are carried as log2 of the width in bits
  typedef logic [2:0] eew_log2_t;

  // what the encoding of one vector instruction implies, before vtype is applied
  typedef struct packed {
    logic            valid;
    unit_e           unit;
    logic [OP_W-1:0] op;
    opnd_e           vd_kind;
    eew_log2_t       vd_eew;
    logic            vd_write;
    logic            vd_read;
    opnd_e           vs1_kind;
    eew_log2_t       vs1_eew;
    ovl_e            vs1_ovl;
    opnd_e           vs2_kind;
    eew_log2_t       vs2_eew;
    ovl_e            vs2_ovl;
    src_e            src;
    logic            masked;
    logic            v0_excl;
    logic            vtype_dep;
    logic            vstart_zero;
    logic            keep_old;
    logic            tail_open;
    logic            always_run;
    logic            result;
    logic            empty_ones;
    trap_e           trap;
    evl_e            evl;
    lsu_mode_e       lsu_mode;
    logic [2:0]      nf;
    logic            hold_vl;
    logic            vrq;
  } insn_class_t;

  localparam eew_log2_t EEW8 = 3'd3;
  localparam eew_log2_t EEW16 = 3'd4;
  localparam eew_log2_t EEW32 = 3'd5;

  localparam insn_class_t CLASS_NONE = '{
      valid: 1'b0,
      unit: UNIT_NONE,
      op: '0,
      vd_kind: OPND_NONE,
      vd_eew: EEW8,
      vd_write: 1'b0,
      vd_read: 1'b0,
      vs1_kind: OPND_NONE,
      vs1_eew: EEW8,
      vs1_ovl: OVL_FREE,
      vs2_kind: OPND_NONE,
      vs2_eew: EEW8,
      vs2_ovl: OVL_FREE,
      src: SRC_VEC,
      masked: 1'b0,
      v0_excl: 1'b0,
      vtype_dep: 1'b1,
      vstart_zero: 1'b0,
      keep_old: 1'b0,
      tail_open: 1'b0,
      always_run: 1'b0,
      result: 1'b0,
      empty_ones: 1'b0,
      trap: TRAP_NONE,
      evl: EVL_VL,
      lsu_mode: LSU_UNIT,
      nf: 3'd0,
      hold_vl: 1'b0,
      vrq: 1'b0
  };

endpackage
