module scp_perm_slide
  import scp_pkg::*;
  import scp_perm_pkg::*;
  import scp_unit_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_advance,
    // the slide uses a subset of the step fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  perm_step_t i_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  eg_data_t   i_low,
    input  eg_data_t   i_high,
    output eg_data_t   o_data
);

  // elements of the eg below a bound, counted from element index base
  function automatic logic [MAX_ELEMS-1:0] below(vlen_t bound, vlen_t first);
    logic [VL_W:0] distance;
    distance = {1'b0, bound} - {1'b0, first};
    for (int j = 0; j < MAX_ELEMS; j++) begin
      below[j] = !distance[VL_W] && (distance[VL_W-1:0] > VL_W'(j));
    end
  endfunction

  vlen_t base;
  eg_data_t slide_result;
  eg_data_t data_r;

  assign base = vlen_t'(i_step.dest) << elems_log2(i_step.sew);

  // two adjacent source egs through a byte funnel
  always_comb begin
    logic [2*DLEN-1:0] window;
    logic [MAX_ELEMS-1:0] in_range;
    logic [MAX_ELEMS-1:0] at_insert;
    eg_data_t scalar_bytes;
    window   = {i_step.high_valid ? i_high : '0, i_step.low_valid ? i_low : '0};
    window   = window >> {i_step.byte_shift, 3'd0};
    in_range = below(i_step.limit, base);
    for (int j = 0; j < MAX_ELEMS; j++) begin
      at_insert[j] = i_step.insert && elem_idx_t'(j) == i_step.insert_elem;
    end
    scalar_bytes = replicate(i_step.scalar, i_step.sew);
    slide_result = window[DLEN-1:0] & spread_flags(in_range, i_step.sew);
    slide_result = (slide_result & ~spread_flags(at_insert, i_step.sew)) |
        (scalar_bytes & spread_flags(at_insert, i_step.sew));
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) data_r <= slide_result;
  end

  assign o_data = data_r;

endmodule
