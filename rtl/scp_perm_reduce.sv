module scp_perm_reduce
  import scp_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  tag_t                  i_tag,
    input  perm_op_e              i_op,
    input  sew_e                  i_sew,
    input  sew_e                  i_start_sew,
    input  logic                  i_first,
    input  logic                  i_last,
    input  eg_data_t              i_data,
    input  logic     [DLEN_B-1:0] i_active,
    input  logic     [  XLEN-1:0] i_start,
    input  kill_t                 i_kill,
    input  logic                  i_take,
    output logic                  o_valid,
    output logic     [  XLEN-1:0] o_result
);

  localparam int unsigned NELEM = DLEN_B;
  localparam int unsigned LEVELS = $clog2(NELEM);

  typedef logic [XLEN-1:0] word_t;

  typedef struct packed {
    tag_t     tag;
    perm_op_e op;
    logic     first;
    logic     last;
    word_t    start;
  } ctrl_t;

  function automatic logic killed(tag_t tag);
    return i_kill.valid && tag_older(i_kill.tag, tag);
  endfunction

  function automatic logic signed_op(perm_op_e op);
    return op inside {PERM_REDMIN, PERM_REDMAX, PERM_WREDSUM};
  endfunction

  function automatic word_t extend(word_t value, sew_e sew, logic sign);
    case (sew)
      SEW8: return {{24{sign & value[7]}}, value[7:0]};
      SEW16: return {{16{sign & value[15]}}, value[15:0]};
      default: return value;
    endcase
  endfunction

  function automatic word_t identity(perm_op_e op);
    case (op)
      PERM_REDAND, PERM_REDMINU: return '1;
      PERM_REDMIN: return {1'b0, {(XLEN - 1) {1'b1}}};
      PERM_REDMAX: return {1'b1, {(XLEN - 1) {1'b0}}};
      default: return '0;
    endcase
  endfunction

  function automatic word_t combine(perm_op_e op, word_t a, word_t b);
    case (op)
      PERM_REDAND: return a & b;
      PERM_REDOR: return a | b;
      PERM_REDXOR: return a ^ b;
      PERM_REDMINU: return a < b ? a : b;
      PERM_REDMAXU: return a > b ? a : b;
      PERM_REDMIN: return $signed(a) < $signed(b) ? a : b;
      PERM_REDMAX: return $signed(a) > $signed(b) ? a : b;
      default: return a + b;
    endcase
  endfunction

  // input stage
  logic in_valid_r;
  ctrl_t in_ctrl_r;
  eg_data_t in_data_r;
  logic [NELEM-1:0] in_active_r;
  sew_e in_sew_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid && !killed(i_tag);
    end
  end

  always_ff @(posedge i_clk) begin
    in_ctrl_r <= '{
        tag: i_tag,
        op: i_op,
        first: i_first,
        last: i_last,
        start: extend(i_start, i_start_sew, signed_op(i_op))
    };
    in_data_r <= i_data;
    in_active_r <= i_active;
    in_sew_r <= i_sew;
  end

  // elements widened to 32 bits, inactive ones replaced by the identity of the operation
  word_t [NELEM-1:0] widened;

  always_comb begin
    for (int j = 0; j < NELEM; j++) begin
      word_t raw;
      case (in_sew_r)
        SEW8: raw = word_t'(in_data_r[8*j+:8]);
        SEW16: raw = word_t'(in_data_r[16*(j%16)+:16]);
        default: raw = in_data_r[32*(j%8)+:32];
      endcase
      widened[j] = in_active_r[j] ? extend(raw, in_sew_r, signed_op(in_ctrl_r.op)) :
          identity(in_ctrl_r.op);
    end
  end

  // one level of the tree per stage
  logic [LEVELS-1:0] level_valid_r;
  ctrl_t [LEVELS-1:0] level_ctrl_r;
  word_t [LEVELS-1:0][NELEM-1:0] level_r;
  word_t [LEVELS-1:0][NELEM-1:0] level_nxt;

  always_comb begin
    level_nxt = '0;
    for (int j = 0; j < NELEM / 2; j++) begin
      level_nxt[0][j] = combine(in_ctrl_r.op, widened[2*j], widened[2*j+1]);
    end
    for (int l = 1; l < LEVELS; l++) begin
      for (int j = 0; j < (NELEM >> (l + 1)); j++) begin
        level_nxt[l][j] = combine(level_ctrl_r[l-1].op, level_r[l-1][2*j], level_r[l-1][2*j+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_valid_r <= '0;
    end else begin
      level_valid_r[0] <= in_valid_r && !killed(in_ctrl_r.tag);
      for (int l = 1; l < LEVELS; l++) begin
        level_valid_r[l] <= level_valid_r[l-1] && !killed(level_ctrl_r[l-1].tag);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    level_ctrl_r[0] <= in_ctrl_r;
    level_r[0] <= level_nxt[0];
    for (int l = 1; l < LEVELS; l++) begin
      level_ctrl_r[l] <= level_ctrl_r[l-1];
      level_r[l] <= level_nxt[l];
    end
  end

  // accumulation across element groups
  logic  tree_valid;
  ctrl_t tree_ctrl;
  word_t tree_value;
  word_t acc_r;
  logic  result_valid_r;
  tag_t  result_tag_r;
  word_t base;

  assign tree_valid = level_valid_r[LEVELS-1] && !killed(level_ctrl_r[LEVELS-1].tag);
  assign tree_ctrl = level_ctrl_r[LEVELS-1];
  assign tree_value = level_r[LEVELS-1][0];
  assign base = tree_ctrl.first ? tree_ctrl.start : acc_r;

  always_ff @(posedge i_clk) begin
    if (tree_valid) acc_r <= combine(tree_ctrl.op, base, tree_value);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      result_tag_r   <= '0;
    end else begin
      if (tree_valid && tree_ctrl.last) begin
        result_valid_r <= 1'b1;
        result_tag_r   <= tree_ctrl.tag;
      end else if (i_take || result_valid_r && killed(result_tag_r)) begin
        result_valid_r <= 1'b0;
      end
    end
  end

  assign o_valid  = result_valid_r && !killed(result_tag_r);
  assign o_result = acc_r;

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid);
  a_result_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tree_valid && tree_ctrl.first |->
      !result_valid_r || killed(
      result_tag_r
  ));
`endif

endmodule
