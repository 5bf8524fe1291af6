module scp_perm_exec
  import scp_pkg::*;
  import scp_perm_pkg::*;
  import scp_unit_pkg::*;
(
    // the stage uses a subset of the step fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  perm_step_t                 i_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  eg_data_t   [      NRP-1:0] i_data,
    input  logic       [     XLEN-1:0] i_reduced,
    output eg_data_t                   o_data,
    output logic       [MAX_ELEMS-1:0] o_match,
    output logic       [          5:0] o_count
);

  typedef logic [XLEN-1:0] word_t;

  // elements of the eg below a bound, counted from element index base
  function automatic logic [MAX_ELEMS-1:0] below(vlen_t bound, vlen_t first);
    logic [VL_W:0] distance;
    distance = {1'b0, bound} - {1'b0, first};
    for (int j = 0; j < MAX_ELEMS; j++) begin
      below[j] = !distance[VL_W] && (distance[VL_W-1:0] > VL_W'(j));
    end
  endfunction

  // inclusive prefix counts of 32 flags
  function automatic logic [MAX_ELEMS-1:0][5:0] prefix_count(logic [MAX_ELEMS-1:0] flags);
    logic [MAX_ELEMS-1:0][5:0] level;
    for (int j = 0; j < MAX_ELEMS; j++) level[j] = 6'(flags[j]);
    for (int k = 1; k < MAX_ELEMS; k = k * 2) begin
      logic [MAX_ELEMS-1:0][5:0] next;
      for (int j = 0; j < MAX_ELEMS; j++) next[j] = j >= k ? level[j] + level[j-k] : level[j];
      level = next;
    end
    return level;
  endfunction

  vlen_t base;
  logic [1:0] blog2;
  logic [2:0] elog2;

  assign blog2 = byte_log2(i_step.sew);
  assign elog2 = elems_log2(i_step.sew);
  assign base  = vlen_t'(i_step.dest) << elog2;

  // slides: two adjacent source egs through a byte funnel
  eg_data_t slide_result;

  always_comb begin
    logic [2*DLEN-1:0] window;
    logic [MAX_ELEMS-1:0] in_range;
    logic [MAX_ELEMS-1:0] at_insert;
    eg_data_t scalar_bytes;
    window = {i_step.high_valid ? i_data[PORT_AUX] : '0, i_step.low_valid ? i_data[PORT_SRC] : '0};
    window = window >> {i_step.byte_shift, 3'd0};
    in_range = below(i_step.limit, base);
    for (int j = 0; j < MAX_ELEMS; j++) begin
      at_insert[j] = i_step.insert && elem_idx_t'(j) == i_step.insert_elem;
    end
    scalar_bytes = replicate(i_step.scalar, i_step.sew);
    slide_result = window[DLEN-1:0] & spread_flags(in_range, i_step.sew);
    slide_result = (slide_result & ~spread_flags(at_insert, i_step.sew)) |
        (scalar_bytes & spread_flags(at_insert, i_step.sew));
  end

  // gathers with one index for every element
  eg_data_t splat_result;

  always_comb begin
    logic [4:0] element;
    logic [6:0] first_byte;
    word_t picked;
    element = 5'(i_step.scalar) & 5'((1 << elog2) - 1);
    first_byte = {2'b00, element} << blog2;
    picked = word_t'(i_data[PORT_SRC] >> {first_byte, 3'd0});
    splat_result = i_step.low_valid ? replicate(picked, i_step.sew) : '0;
  end

  // indexed gather: elements of this source eg picked by the indices that point into it
  eg_data_t sweep_result;
  logic [MAX_ELEMS-1:0] sweep_match;

  always_comb begin
    word_t [MAX_ELEMS-1:0] index;
    for (int j = 0; j < MAX_ELEMS; j++) begin
      if (i_step.op == PERM_RGATHEREI16) begin
        case (i_step.sew)
          SEW8:
          index[j] = j < 16 ? word_t'(i_data[PORT_AUX][16*(j%16)+:16]) :
              word_t'(i_data[PORT_OLD][16*(j%16)+:16]);
          SEW16: index[j] = word_t'(i_data[PORT_AUX][16*(j%16)+:16]);
          default: index[j] = word_t'(i_data[PORT_AUX][16*(8*i_step.index_half+j%8)+:16]);
        endcase
      end else begin
        case (i_step.sew)
          SEW8: index[j] = word_t'(i_data[PORT_AUX][8*j+:8]);
          SEW16: index[j] = word_t'(i_data[PORT_AUX][16*(j%16)+:16]);
          default: index[j] = i_data[PORT_AUX][32*(j%8)+:32];
        endcase
      end
    end

    sweep_result = '0;
    sweep_match  = '0;
    case (i_step.sew)
      SEW8: begin
        for (int j = 0; j < 32; j++) begin
          sweep_match[j] = index[j] < word_t'(i_step.vlmax) && index[j][9:5] == i_step.src;
          sweep_result[8*j+:8] = i_data[PORT_SRC][8*index[j][4:0]+:8];
        end
      end
      SEW16: begin
        for (int j = 0; j < 16; j++) begin
          sweep_match[j] = index[j] < word_t'(i_step.vlmax) && index[j][8:4] == i_step.src;
          sweep_result[16*j+:16] = i_data[PORT_SRC][16*index[j][3:0]+:16];
        end
      end
      default: begin
        for (int j = 0; j < 8; j++) begin
          sweep_match[j] = index[j] < word_t'(i_step.vlmax) && index[j][7:3] == i_step.src;
          sweep_result[32*j+:32] = i_data[PORT_SRC][32*index[j][2:0]+:32];
        end
      end
    endcase
  end

  // compress: selected elements of one source eg packed to the bottom. Each element moves down by the
  // number of unselected elements below it, one bit of that distance per stage, lowest bit first, which
  // keeps the moving elements apart.
  eg_data_t packed_result;
  logic [5:0] packed_count;
  logic [DLEN_B-1:0] packed_valid;

  always_comb begin
    logic [MAX_ELEMS-1:0] selected;
    logic [MAX_ELEMS-1:0] body;
    logic [MAX_ELEMS-1:0][5:0] kept;
    logic [MAX_ELEMS-1:0][5:0] skipped;
    logic [DLEN_B-1:0] byte_valid;
    logic [DLEN_B-1:0][4:0] byte_distance;
    logic [DLEN_B-1:0][7:0] byte_data;
    // the planner gives the body elements of the eg as a count, which keeps the policy logic off
    // this path
    for (int j = 0; j < MAX_ELEMS; j++) body[j] = i_step.limit > vlen_t'(j);
    case (i_step.sew)
      SEW8: selected = i_data[PORT_AUX][32*i_step.src[2:0]+:32];
      SEW16: selected = MAX_ELEMS'(i_data[PORT_AUX][16*i_step.src[3:0]+:16]);
      default: selected = MAX_ELEMS'(i_data[PORT_AUX][8*i_step.src[4:0]+:8]);
    endcase
    selected = selected & body;
    kept = prefix_count(selected);
    skipped = prefix_count(~selected);
    packed_count = kept[MAX_ELEMS-1];

    for (int b = 0; b < DLEN_B; b++) begin
      logic [4:0] element;
      logic [5:0] gap;
      element = 5'(b >> blog2);
      gap = element == '0 ? '0 : skipped[element-1'b1];
      byte_valid[b] = selected[element];
      byte_distance[b] = 5'(gap << blog2);
      byte_data[b] = i_data[PORT_SRC][8*b+:8];
    end

    for (int stage = 0; stage < 5; stage++) begin
      logic [DLEN_B-1:0] moving;
      for (int b = 0; b < DLEN_B; b++) moving[b] = byte_valid[b] && byte_distance[b][stage];
      for (int b = 0; b < DLEN_B; b++) begin
        if (b + (1 << stage) < DLEN_B && moving[b+(1<<stage)]) begin
          byte_valid[b] = 1'b1;
          byte_distance[b] = byte_distance[b+(1<<stage)];
          byte_data[b] = byte_data[b+(1<<stage)];
        end else if (moving[b]) begin
          byte_valid[b] = 1'b0;
        end
      end
    end

    for (int b = 0; b < DLEN_B; b++) packed_result[8*b+:8] = byte_valid[b] ? byte_data[b] : '0;
    packed_valid = byte_valid;
  end

  // result of the step
  always_comb begin
    o_match = '0;
    o_count = '0;
    case (i_step.kind)
      KIND_SLIDE: o_data = slide_result;
      KIND_SPLAT: o_data = splat_result;
      KIND_MVSX: o_data = replicate(i_step.scalar, i_step.sew);
      KIND_RHEAD: o_data = replicate(i_reduced, i_step.eew_vd);
      KIND_SWEEP: begin
        o_data  = sweep_result;
        o_match = sweep_match;
      end
      KIND_CSRC: begin
        o_data  = packed_result;
        o_count = packed_count;
      end
      default: o_data = '0;
    endcase
  end

`ifndef SYNTHESIS
  // a collision in the shift network would drop a byte or leave a hole
  always_comb begin
    if (i_step.kind == KIND_CSRC) begin
      assert (packed_valid == DLEN_B'((33'd1 << ({packed_count, 2'b00} >> (2'd2 - blog2))) - 1'b1));
    end
  end
`endif

endmodule
