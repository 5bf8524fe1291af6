module scp_issue_cls
  import scp_pkg::*;
  import scp_issue_pkg::*;
(
    input  logic        [XLEN-1:0] i_insn,
    input  eew_log2_t              i_sew,
    output insn_class_t            o_class
);

  logic [6:0] opcode;

  assign opcode = i_insn[6:0];

  insn_class_t opv_class;
  insn_class_t mem_class;

  scp_issue_opv u_opv (
      .i_insn (i_insn),
      .i_sew  (i_sew),
      .o_class(opv_class)
  );

  scp_issue_mem u_mem (
      .i_insn (i_insn),
      .i_sew  (i_sew),
      .o_class(mem_class)
  );

  assign o_class = ((opcode == OPC_LOAD_FP) || (opcode == OPC_STORE_FP)) ? mem_class : opv_class;

endmodule
