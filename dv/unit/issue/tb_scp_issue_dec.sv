module tb_scp_issue_dec;
  import scp_pkg::*;
  import scp_issue_pkg::*;

  localparam int MAX_CASES = 65536;
  localparam int MAX_REPORTS = 20;

  // one case: instruction word, vtype byte and the expected verdict
  typedef struct packed {
    logic [31:0] insn;
    logic [15:0] unused;
    logic [7:0]  vtype;
    logic [6:0]  pad;
    logic        legal;
  } case_t;

  case_t              cases      [MAX_CASES];
  int                 case_count;
  string              case_file;

  logic        [31:0] insn;
  vtype_t             vtype;
  uop_t               uop;
  logic               legal;
  insn_class_t        insn_class;

  scp_issue_cls u_cls (
      .i_insn (insn),
      .i_sew  (3'd3 + vtype.vsew),
      .o_class(insn_class)
  );

  scp_issue_dec u_dut (
      .i_insn     (insn),
      .i_opa      (32'h0000_1000),
      .i_opb      (32'd0),
      .i_class    (insn_class),
      .i_vtype    (vtype),
      .i_vl       (vlen_t'(1)),
      .i_vstart   ('0),
      .i_vxrm     (vxrm_e'(0)),
      .i_rqsat_en (1'b0),
      .i_dotovf_en(1'b0),
      .o_uop      (uop),
      .o_legal    (legal)
  );

  initial begin
    int mismatches;

    if (!$value$plusargs("cases=%s", case_file)) $fatal(1, "no +cases file");
    if (!$value$plusargs("count=%d", case_count)) $fatal(1, "no +count");
    if (case_count <= 0 || case_count > MAX_CASES)
      $fatal(1, "case count %0d out of range", case_count);
    $readmemh(case_file, cases, 0, case_count - 1);

    mismatches = 0;
    for (int i = 0; i < case_count; i++) begin
      insn = cases[i].insn;
      vtype = '{
          vill: 1'b0,
          vma: cases[i].vtype[7],
          vta: cases[i].vtype[6],
          vsew: sew_e'(cases[i].vtype[5:3]),
          vlmul: cases[i].vtype[2:0]
      };
      #1;
      if (legal !== cases[i].legal) begin
        if (mismatches < MAX_REPORTS) begin
          $display("MISMATCH case %0d insn %08h vtype %02h: decoder %b, model %b", i, insn,
                   cases[i].vtype, legal, cases[i].legal);
        end
        mismatches++;
      end
    end

    $display("%0d cases, %0d mismatches", case_count, mismatches);
    if (mismatches == 0) $display("PASS");
    $finish;
  end

endmodule
