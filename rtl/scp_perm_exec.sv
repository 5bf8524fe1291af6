module scp_perm_exec
  import scp_pkg::*;
  import scp_perm_pkg::*;
  import scp_unit_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_advance,
    input  perm_step_t                 i_step,
    input  eg_data_t   [      NRP-1:0] i_data,
    input  logic       [     XLEN-1:0] i_reduced,
    output eg_data_t                   o_data,
    output logic       [MAX_ELEMS-1:0] o_match,
    output logic       [          5:0] o_count
);

  typedef logic [XLEN-1:0] word_t;

  eg_data_t slide_data;
  eg_data_t gather_data;
  logic [MAX_ELEMS-1:0] gather_match;
  eg_data_t compress_data;
  logic [5:0] compress_count;

  word_t word;
  sew_e word_sew;
  step_kind_e kind_r;
  word_t word_r;
  sew_e word_sew_r;

  scp_perm_slide u_slide (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_step   (i_step),
      .i_low    (i_data[PORT_SRC]),
      .i_high   (i_data[PORT_AUX]),
      .o_data   (slide_data)
  );

  scp_perm_gather u_gather (
      .i_clk       (i_clk),
      .i_advance   (i_advance),
      .i_step      (i_step),
      .i_source    (i_data[PORT_SRC]),
      .i_index     (i_data[PORT_AUX]),
      .i_index_high(i_data[PORT_OLD]),
      .o_data      (gather_data),
      .o_match     (gather_match)
  );

  scp_perm_compress u_compress (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_step   (i_step),
      .i_source (i_data[PORT_SRC]),
      .i_select (i_data[PORT_AUX]),
      .o_data   (compress_data),
      .o_count  (compress_count)
  );

  // the word that a splat, vmv.s.x or reduction head writes to every element
  always_comb begin
    logic [4:0] element;
    logic [6:0] first_byte;
    word_t picked;
    element = 5'(i_step.scalar) & 5'((1 << elems_log2(i_step.sew)) - 1);
    first_byte = {2'b00, element} << byte_log2(i_step.sew);
    picked = word_t'(i_data[PORT_SRC] >> {first_byte, 3'd0});
    word_sew = i_step.sew;
    case (i_step.kind)
      KIND_SPLAT: word = i_step.low_valid ? picked : '0;
      KIND_RHEAD: begin
        word = i_reduced;
        word_sew = i_step.eew_vd;
      end
      default: word = i_step.scalar;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      kind_r     <= i_step.kind;
      word_r     <= word;
      word_sew_r <= word_sew;
    end
  end

  // result of the step
  always_comb begin
    o_match = '0;
    o_count = '0;
    case (kind_r)
      KIND_SLIDE: o_data = slide_data;
      KIND_SPLAT, KIND_MVSX, KIND_RHEAD: o_data = replicate(word_r, word_sew_r);
      KIND_SWEEP: begin
        o_data  = gather_data;
        o_match = gather_match;
      end
      KIND_CSRC: begin
        o_data  = compress_data;
        o_count = compress_count;
      end
      default: o_data = '0;
    endcase
  end

endmodule
