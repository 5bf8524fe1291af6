module scp_perm_compress
  import scp_pkg::*;
  import scp_perm_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_advance,
    // the compress uses a subset of the step fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  perm_step_t       i_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  eg_data_t         i_source,
    input  eg_data_t         i_select,
    output eg_data_t         o_data,
    output logic       [5:0] o_count
);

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

  logic [1:0] blog2;
  eg_data_t packed_result;
  logic [5:0] packed_count;
  logic [DLEN_B-1:0] packed_valid;
  eg_data_t data_r;
  logic [5:0] count_r;

  assign blog2 = byte_log2(i_step.sew);

  // selected elements of one source eg packed to the bottom. Each element moves down by the number
  // of unselected elements below it, one bit of that distance per stage, lowest bit first, which
  // keeps the moving elements apart.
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
      SEW8: selected = i_select[32*i_step.src[2:0]+:32];
      SEW16: selected = MAX_ELEMS'(i_select[16*i_step.src[3:0]+:16]);
      default: selected = MAX_ELEMS'(i_select[8*i_step.src[4:0]+:8]);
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
      byte_data[b] = i_source[8*b+:8];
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

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      data_r  <= packed_result;
      count_r <= packed_count;
    end
  end

  assign o_data  = data_r;
  assign o_count = count_r;

`ifndef SYNTHESIS
  // a collision in the shift network would drop a byte or leave a hole
  always_comb begin
    if (i_step.kind == KIND_CSRC) begin
      assert (packed_valid == DLEN_B'((33'd1 << ({packed_count, 2'b00} >> (2'd2 - blog2))) - 1'b1));
    end
  end
`endif

endmodule
