module scp_perm_gather
  import scp_pkg::*;
  import scp_perm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_advance,
    // the gather uses a subset of the step fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  perm_step_t                 i_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  eg_data_t                   i_source,
    input  eg_data_t                   i_index,
    input  eg_data_t                   i_index_high,
    output eg_data_t                   o_data,
    output logic       [MAX_ELEMS-1:0] o_match
);

  typedef logic [XLEN-1:0] word_t;

  eg_data_t sweep_result;
  logic [MAX_ELEMS-1:0] sweep_match;
  eg_data_t data_r;
  logic [MAX_ELEMS-1:0] match_r;

  // elements of this source eg picked by the indices that point into it
  always_comb begin
    word_t [MAX_ELEMS-1:0] index;
    for (int j = 0; j < MAX_ELEMS; j++) begin
      if (i_step.op == PERM_RGATHEREI16) begin
        case (i_step.sew)
          SEW8:
          index[j] = j < 16 ? word_t'(i_index[16*(j%16)+:16]) :
              word_t'(i_index_high[16*(j%16)+:16]);
          SEW16: index[j] = word_t'(i_index[16*(j%16)+:16]);
          default: index[j] = word_t'(i_index[16*(8*i_step.index_half+j%8)+:16]);
        endcase
      end else begin
        case (i_step.sew)
          SEW8: index[j] = word_t'(i_index[8*j+:8]);
          SEW16: index[j] = word_t'(i_index[16*(j%16)+:16]);
          default: index[j] = i_index[32*(j%8)+:32];
        endcase
      end
    end

    sweep_result = '0;
    sweep_match  = '0;
    case (i_step.sew)
      SEW8: begin
        for (int j = 0; j < 32; j++) begin
          sweep_match[j] = index[j] < word_t'(i_step.vlmax) && index[j][9:5] == i_step.src;
          sweep_result[8*j+:8] = i_source[8*index[j][4:0]+:8];
        end
      end
      SEW16: begin
        for (int j = 0; j < 16; j++) begin
          sweep_match[j] = index[j] < word_t'(i_step.vlmax) && index[j][8:4] == i_step.src;
          sweep_result[16*j+:16] = i_source[16*index[j][3:0]+:16];
        end
      end
      default: begin
        for (int j = 0; j < 8; j++) begin
          sweep_match[j] = index[j] < word_t'(i_step.vlmax) && index[j][7:3] == i_step.src;
          sweep_result[32*j+:32] = i_source[32*index[j][2:0]+:32];
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      data_r  <= sweep_result;
      match_r <= sweep_match;
    end
  end

  assign o_data  = data_r;
  assign o_match = match_r;

endmodule
