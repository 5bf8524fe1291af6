module scp_mask_elem
  import scp_pkg::*;
  import scp_unit_pkg::*;
(
    input  sew_e                 i_eew,
    input  logic                 i_vd_mask,
    input  logic     [GEG_W-1:0] i_eg,
    input  vlen_t                i_evl,
    input  vlen_t                i_vstart,
    input  logic                 i_cut_valid,
    input  vlen_t                i_cut,
    input  logic                 i_vm,
    input  eg_data_t             i_v0,
    input  logic                 i_vta,
    input  logic                 i_vma,
    output eg_data_t             o_new,
    output eg_data_t             o_ones,
    output logic                 o_active
);

  localparam int unsigned MAX_ELEMS = DLEN;
  localparam int unsigned DISTANCE_W = VL_W + 1;

  typedef logic [DISTANCE_W-1:0] distance_t;

  vlen_t                 base;
  logic  [MAX_ELEMS-1:0] below_vl;
  logic  [MAX_ELEMS-1:0] below_vstart;
  logic  [MAX_ELEMS-1:0] below_cut;
  logic  [MAX_ELEMS-1:0] mask_bits;
  logic  [MAX_ELEMS-1:0] element_new;
  logic  [MAX_ELEMS-1:0] element_ones;
  logic  [MAX_ELEMS-1:0] element_valid;

  // elements below a bound, counted from the first element of the eg
  function automatic logic [MAX_ELEMS-1:0] below(vlen_t bound, vlen_t first);
    distance_t distance;
    distance = {1'b0, bound} - {1'b0, first};
    for (int j = 0; j < MAX_ELEMS; j++) begin
      below[j] = !distance[DISTANCE_W-1] && (distance[DISTANCE_W-2:0] > VL_W'(j));
    end
  endfunction

  // first element and mask bits of the eg
  always_comb begin
    base = '0;
    mask_bits = '0;
    element_valid = '0;
    if (i_vd_mask) begin
      base = vlen_t'({i_eg[EG_W-1:0], 8'd0});
      mask_bits = i_v0;
      element_valid = '1;
    end else begin
      case (i_eew)
        SEW8: begin
          base = vlen_t'({i_eg, 5'd0});
          mask_bits[31:0] = i_v0[32*i_eg[2:0]+:32];
          element_valid[31:0] = '1;
        end
        SEW16: begin
          base = vlen_t'({i_eg, 4'd0});
          mask_bits[15:0] = i_v0[16*i_eg[3:0]+:16];
          element_valid[15:0] = '1;
        end
        default: begin
          base = vlen_t'({i_eg, 3'd0});
          mask_bits[7:0] = i_v0[8*i_eg[4:0]+:8];
          element_valid[7:0] = '1;
        end
      endcase
    end
  end

  assign below_vl = below(i_evl, base);
  assign below_vstart = below(i_vstart, base);
  assign below_cut = i_cut_valid ? below(i_cut, base) : '1;

  // element classes
  always_comb begin
    for (int j = 0; j < MAX_ELEMS; j++) begin
      element_new[j]  = 1'b0;
      element_ones[j] = 1'b0;
      if (below_cut[j] && !below_vstart[j]) begin
        if (!below_vl[j]) begin
          element_ones[j] = i_vta || i_vd_mask;
        end else if (!i_vm && !mask_bits[j]) begin
          element_ones[j] = i_vma;
        end else begin
          element_new[j] = 1'b1;
        end
      end
    end
  end

  assign o_active = |(element_new & element_valid);

  // spread elements over bits
  always_comb begin
    o_new  = '0;
    o_ones = '0;
    if (i_vd_mask) begin
      o_new  = element_new;
      o_ones = element_ones;
    end else begin
      o_new  = spread_flags(DLEN_B'(element_new), i_eew);
      o_ones = spread_flags(DLEN_B'(element_ones), i_eew);
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    assert ((o_new & o_ones) == '0);
  end
`endif

endmodule
