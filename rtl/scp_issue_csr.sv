module scp_issue_csr
  import scp_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // the rd and opcode fields are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [   XLEN-1:0] i_insn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [   XLEN-1:0] i_opa,
    input  logic                  i_exec,
    input  vtype_t                i_vtype,
    input  vlen_t                 i_vl,
    input  vlen_t                 i_vstart,
    input  logic                  i_vxsat_set,
    input  logic                  i_vxsat_pending,
    input  buserr_t               i_buserr,
    output logic                  o_legal,
    output logic                  o_write,
    output logic                  o_wait_busy,
    output logic    [   XLEN-1:0] o_rdata,
    output logic                  o_vxsat_clear,
    output logic                  o_vstart_we,
    output vlen_t                 o_vstart,
    output vxrm_e                 o_vxrm,
    output logic                  o_rqsat_en,
    output logic                  o_dotovf_en,
    output region_t [NREGION-1:0] o_regions,
    output logic                  o_irq_buserr
);

  localparam logic [XLEN-1:0] VLENB = XLEN'(VLEN / 8);
  localparam int unsigned VSTART_W = 10;
  localparam int unsigned GRANULE_W = 5;

  // csr instruction fields
  logic [11:0] number;
  logic [ 4:0] source;
  logic [ 2:0] funct3;

  assign number = i_insn[31:20];
  assign source = i_insn[19:15];
  assign funct3 = i_insn[14:12];

  // state
  vxrm_e vxrm_r;
  logic vxsat_r;
  logic rqsat_en_r;
  logic dotovf_en_r;
  logic buserr_err_r;
  logic buserr_write_r;
  logic [1:0] buserr_resp_r;
  logic [XLEN-1:0] busaddr_r;
  region_t [NREGION-1:0] regions_r;

  // saturation of older instructions that have finished but not yet retired
  logic vxsat;

  assign vxsat = vxsat_r || i_vxsat_pending;

  // read
  logic known;
  logic read_only;
  logic [XLEN-1:0] rdata;
  logic [2:0] region;

  assign region = number[2:0];

  always_comb begin
    known = 1'b1;
    read_only = 1'b0;
    rdata = '0;
    case (number)
      CSR_VSTART: rdata[VL_W-1:0] = i_vstart;
      CSR_VXSAT: rdata[0] = vxsat;
      CSR_VXRM: rdata[1:0] = vxrm_r;
      CSR_VCSR: rdata[2:0] = {vxrm_r, vxsat};
      CSR_VL: begin
        rdata[VL_W-1:0] = i_vl;
        read_only = 1'b1;
      end
      CSR_VTYPE: begin
        rdata = {i_vtype.vill, 23'd0, i_vtype.vma, i_vtype.vta, i_vtype.vsew, i_vtype.vlmul};
        read_only = 1'b1;
      end
      CSR_VLENB: begin
        rdata = VLENB;
        read_only = 1'b1;
      end
      CSR_SCPTRAP: rdata[1:0] = {dotovf_en_r, rqsat_en_r};
      CSR_SCPBUSERR: rdata[3:0] = {buserr_resp_r, buserr_write_r, buserr_err_r};
      CSR_SCPBUSADDR: begin
        rdata = busaddr_r;
        read_only = 1'b1;
      end
      default: begin
        if (number[11:3] == CSR_SCPRBASE0[11:3]) begin
          rdata = {regions_r[region].base, GRANULE_W'(0)};
        end else if (number[11:3] == CSR_SCPRLIMIT0[11:3]) begin
          rdata = {regions_r[region].limit, GRANULE_W'(0)};
        end else if (number[11:3] == CSR_SCPRPERM0[11:3]) begin
          rdata[1:0] = {regions_r[region].w, regions_r[region].r};
        end else begin
          known = 1'b0;
        end
      end
    endcase
  end

  // write value
  logic [XLEN-1:0] operand;
  logic [XLEN-1:0] wdata;

  assign operand = funct3[2] ? {{(XLEN - 5) {1'b0}}, source} : i_opa;

  always_comb begin
    case (funct3[1:0])
      2'b01:   wdata = operand;
      2'b10:   wdata = rdata | operand;
      default: wdata = rdata & ~operand;
    endcase
  end

  assign o_write = (funct3[1:0] == 2'b01) || (source != 5'd0);
  assign o_legal = known && !(o_write && read_only) && (funct3[1:0] != 2'b00);
  assign o_wait_busy = (number == CSR_VXSAT) || (number == CSR_VCSR);
  assign o_rdata = rdata;

  logic write;

  assign write = i_exec && o_write && o_legal;

  assign o_vstart_we = write && (number == CSR_VSTART);
  assign o_vxsat_clear = write && o_wait_busy;
  assign o_vstart = vlen_t'(wdata[VSTART_W-1:0]);

  // vector fixed-point state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vxrm_r  <= VXRM_RNU;
      vxsat_r <= 1'b0;
    end else begin
      if (write && (number == CSR_VXRM)) vxrm_r <= vxrm_e'(wdata[1:0]);
      if (write && (number == CSR_VCSR)) vxrm_r <= vxrm_e'(wdata[2:1]);

      // an instruction retiring in the cycle of a software write is older than the write, so the
      // write replaces its saturation
      if (write && o_wait_busy) vxsat_r <= wdata[0];
      else if (i_vxsat_set) vxsat_r <= 1'b1;
    end
  end

  // trap enables and regions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rqsat_en_r  <= 1'b0;
      dotovf_en_r <= 1'b0;
      regions_r   <= '0;
    end else if (write) begin
      if (number == CSR_SCPTRAP) begin
        rqsat_en_r  <= wdata[0];
        dotovf_en_r <= wdata[1];
      end
      if (number[11:3] == CSR_SCPRBASE0[11:3]) regions_r[region].base <= wdata[XLEN-1:GRANULE_W];
      if (number[11:3] == CSR_SCPRLIMIT0[11:3]) regions_r[region].limit <= wdata[XLEN-1:GRANULE_W];
      if (number[11:3] == CSR_SCPRPERM0[11:3]) begin
        regions_r[region].r <= wdata[0];
        regions_r[region].w <= wdata[1];
      end
    end
  end

  // bus-error status: an error in the cycle of a clearing write is kept
  logic buserr_clear;
  logic buserr_err;

  assign buserr_clear = write && (number == CSR_SCPBUSERR) && wdata[0];
  assign buserr_err   = buserr_err_r && !buserr_clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buserr_err_r <= 1'b0;
      buserr_write_r <= 1'b0;
      buserr_resp_r <= 2'd0;
      busaddr_r <= '0;
    end else if (i_buserr.valid && !buserr_err) begin
      buserr_err_r <= 1'b1;
      buserr_write_r <= i_buserr.write;
      buserr_resp_r <= i_buserr.resp;
      busaddr_r <= i_buserr.addr;
    end else if (buserr_clear) begin
      buserr_err_r   <= 1'b0;
      buserr_write_r <= 1'b0;
      buserr_resp_r  <= 2'd0;
    end
  end

  assign o_vxrm = vxrm_r;
  assign o_rqsat_en = rqsat_en_r;
  assign o_dotovf_en = dotovf_en_r;
  assign o_regions = regions_r;
  assign o_irq_buserr = buserr_err_r;

`ifndef SYNTHESIS
  a_buserr_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      buserr_err_r && !buserr_clear |=> buserr_err_r && $stable(
      {buserr_write_r, buserr_resp_r, busaddr_r}
  ));
  a_buserr_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_buserr.valid && !buserr_err |=> buserr_err_r && (busaddr_r == $past(
      i_buserr.addr
  )));
  a_write_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> known && !read_only);
`endif

endmodule
