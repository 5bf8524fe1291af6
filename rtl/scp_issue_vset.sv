module scp_issue_vset
  import scp_pkg::*;
(
    // the opcode and funct3 fields are checked by scp_issue
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic   [XLEN-1:0] i_insn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [XLEN-1:0] i_opa,
    input  logic   [XLEN-1:0] i_opb,
    input  vlen_t             i_vl,
    output logic              o_legal,
    output vtype_t            o_vtype,
    output vlen_t             o_vl
);

  localparam int unsigned VTYPE_FIELDS_W = 8;

  logic [4:0] rs1;
  logic [4:0] rd;
  logic       form_vsetvli;
  logic       form_vsetivli;

  assign rs1 = i_insn[19:15];
  assign rd = i_insn[11:7];
  assign form_vsetvli = !i_insn[31];
  assign form_vsetivli = i_insn[31:30] == 2'b11;
  assign o_legal = !i_insn[31] || i_insn[30] || (i_insn[29:25] == 5'd0);

  // requested vtype and its reserved bits
  logic [VTYPE_FIELDS_W-1:0] fields;
  logic                      reserved;

  always_comb begin
    if (form_vsetvli) begin
      fields   = i_insn[27:20];
      reserved = i_insn[30:28] != 3'd0;
    end else if (form_vsetivli) begin
      fields   = i_insn[27:20];
      reserved = i_insn[29:28] != 2'd0;
    end else begin
      fields   = i_opb[VTYPE_FIELDS_W-1:0];
      reserved = i_opb[XLEN-1:VTYPE_FIELDS_W] != '0;
    end
  end

  logic [2:0] vlmul;
  logic [2:0] vsew;
  logic       vill;

  assign vlmul = fields[2:0];
  assign vsew = fields[5:3];
  assign vill = reserved || (vsew > 3'd2) || (vlmul == 3'b100) || (vlmul == 3'b101) ||
      ((vlmul == 3'b110) && (vsew != 3'd0)) || ((vlmul == 3'b111) && (vsew == 3'd2));

  // vlmax = lmul * vlen / sew, at least 2^5 here
  logic  [3:0] vlmax_log2;
  logic  [3:0] sew_offset;
  vlen_t       vlmax;

  assign sew_offset = {2'b00, vsew[1:0]};

  always_comb begin
    case (vlmul)
      3'b001:  vlmax_log2 = 4'd8 - sew_offset;
      3'b010:  vlmax_log2 = 4'd9 - sew_offset;
      3'b011:  vlmax_log2 = 4'd10 - sew_offset;
      3'b110:  vlmax_log2 = 4'd5 - sew_offset;
      3'b111:  vlmax_log2 = 4'd6 - sew_offset;
      default: vlmax_log2 = 4'd7 - sew_offset;
    endcase
  end

  assign vlmax = vlen_t'(1) << vlmax_log2;

  // application vector length
  logic [XLEN-1:0] avl;
  logic            avl_vlmax;

  always_comb begin
    avl_vlmax = 1'b0;
    if (form_vsetivli) avl = {{(XLEN - 5) {1'b0}}, rs1};
    else if (rs1 != 5'd0) avl = i_opa;
    else if (rd != 5'd0) begin
      avl = '0;
      avl_vlmax = 1'b1;
    end else avl = {{(XLEN - VL_W) {1'b0}}, i_vl};
  end

  always_comb begin
    o_vtype = '0;
    o_vl = '0;
    if (vill) begin
      o_vtype.vill = 1'b1;
    end else begin
      o_vtype.vma = fields[7];
      o_vtype.vta = fields[6];
      o_vtype.vsew = sew_e'(vsew);
      o_vtype.vlmul = vlmul;
      o_vl = (avl_vlmax || (avl > {{(XLEN - VL_W) {1'b0}}, vlmax})) ? vlmax : avl[VL_W-1:0];
    end
  end

endmodule
