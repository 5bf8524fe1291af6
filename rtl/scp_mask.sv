module scp_mask
  import scp_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_disp_valid,
    output logic                             o_disp_ready,
    // the unit takes a few fields of the uop
    /* verilator lint_off UNUSEDSIGNAL */
    input  ruop_t                            i_disp_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    output vrf_rreq_t [             NRP-1:0] o_rreq,
    input  logic      [             NRP-1:0] i_rgnt,
    // the fetch queue keeps its own copy of each read, so the data-valid strobe is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [             NRP-1:0] i_rvalid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  eg_data_t  [             NRP-1:0] i_rdata,
    output vrf_wr_t                          o_wreq,
    input  logic                             i_wgnt,
    // operands are read once their eg is ready rather than captured from the write bus
    /* verilator lint_off UNUSEDSIGNAL */
    input  vrf_wr_t   [           NBANK-1:0] i_wbus,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [NPHYS*EG_PER_REG-1:0] i_eg_ready,
    input  kill_t                            i_kill,
    output unit_rpt_t                        o_rpt
);

  localparam int unsigned PORT_VS2 = 0;
  localparam int unsigned PORT_VS1 = 1;
  localparam int unsigned PORT_OLD = 2;
  localparam int unsigned PORT_V0 = 3;
  localparam int unsigned STEP_W = GEG_W + 1;
  localparam int unsigned MAX_ELEMS_EG = DLEN / 8;

  typedef logic [STEP_W-1:0] step_idx_t;

  // instruction being stepped
  typedef struct packed {
    tag_t                           tag;
    mask_op_e                       op;
    sew_e                           sew;
    logic                           vm;
    logic                           vta;
    logic                           vma;
    logic                           vd_mask;
    vlen_t                          evl;
    vlen_t                          vstart;
    logic                           rd_vd;
    step_idx_t                      steps;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd;
    logic [MAX_GRP-1:0][PREG_W-1:0] pvd_old;
    preg_t                          pvs1;
    preg_t                          pvs2;
    preg_t                          pv0;
  } inst_t;

  // one element group of work, as it waits in the fetch queue
  typedef struct packed {
    mask_op_e         op;
    sew_e             sew;
    logic             vm;
    logic             vta;
    logic             vma;
    logic             vd_mask;
    vlen_t            evl;
    vlen_t            vstart;
    logic [GEG_W-1:0] dest;
    preg_t            preg;
    logic             write;
    logic             first;
    logic             last;
  } step_t;

  localparam int unsigned STEP_INFO_W = $bits(step_t);

  // the fields of a step that the result stage needs
  typedef struct packed {
    mask_op_e         op;
    sew_e             sew;
    logic [GEG_W-1:0] dest;
    preg_t            preg;
    logic             write;
    logic             first;
    logic             last;
  } stage_t;

  function automatic logic killed(tag_t tag);
    return i_kill.valid && tag_older(i_kill.tag, tag);
  endfunction

  function automatic logic is_logic(mask_op_e op);
    return op inside {MASK_AND, MASK_NAND, MASK_ANDN, MASK_XOR, MASK_OR, MASK_NOR, MASK_ORN,
                      MASK_XNOR};
  endfunction

  function automatic logic is_scalar(mask_op_e op);
    return op inside {MASK_CPOP, MASK_FIRST};
  endfunction

  function automatic logic is_set_first(mask_op_e op);
    return op inside {MASK_SBF, MASK_SIF, MASK_SOF};
  endfunction

  // bit i is set when any of x[i:0] is
  function automatic eg_data_t prefix_or(eg_data_t x);
    eg_data_t y;
    y = x;
    for (int k = 1; k < DLEN; k = k * 2) y = y | (y << k);
    return y;
  endfunction

  function automatic logic [8:0] popcount(eg_data_t x);
    logic [127:0][1:0] l1;
    logic [ 63:0][2:0] l2;
    logic [ 31:0][3:0] l3;
    logic [ 15:0][4:0] l4;
    logic [  7:0][5:0] l5;
    logic [  3:0][6:0] l6;
    logic [  1:0][7:0] l7;
    for (int i = 0; i < 128; i++) l1[i] = {1'b0, x[2*i]} + {1'b0, x[2*i+1]};
    for (int i = 0; i < 64; i++) l2[i] = {1'b0, l1[2*i]} + {1'b0, l1[2*i+1]};
    for (int i = 0; i < 32; i++) l3[i] = {1'b0, l2[2*i]} + {1'b0, l2[2*i+1]};
    for (int i = 0; i < 16; i++) l4[i] = {1'b0, l3[2*i]} + {1'b0, l3[2*i+1]};
    for (int i = 0; i < 8; i++) l5[i] = {1'b0, l4[2*i]} + {1'b0, l4[2*i+1]};
    for (int i = 0; i < 4; i++) l6[i] = {1'b0, l5[2*i]} + {1'b0, l5[2*i+1]};
    for (int i = 0; i < 2; i++) l7[i] = {1'b0, l6[2*i]} + {1'b0, l6[2*i+1]};
    return {1'b0, l7[0]} + {1'b0, l7[1]};
  endfunction

  // dispatch
  logic inst_valid_r;
  inst_t inst_r;
  inst_t inst_new;
  step_idx_t step_r;
  logic accept;
  logic inst_killed;

  assign o_disp_ready = !inst_valid_r;
  assign accept = i_disp_valid && o_disp_ready;

  always_comb begin
    mask_op_e op;
    op = mask_op_e'(i_disp_uop.u.op);
    inst_new.tag = i_disp_uop.tag;
    inst_new.op = op;
    inst_new.sew = i_disp_uop.u.vtype.vsew;
    inst_new.vm = i_disp_uop.u.vm;
    inst_new.vta = i_disp_uop.u.vtype.vta;
    inst_new.vma = i_disp_uop.u.vtype.vma;
    inst_new.vd_mask = i_disp_uop.u.vd_mask;
    inst_new.evl = i_disp_uop.u.evl;
    inst_new.vstart = i_disp_uop.u.vstart;
    inst_new.rd_vd = i_disp_uop.u.rd_vd;
    inst_new.pvd = i_disp_uop.pvd;
    inst_new.pvd_old = i_disp_uop.pvd_old;
    inst_new.pvs1 = i_disp_uop.pvs1[0];
    inst_new.pvs2 = i_disp_uop.pvs2[0];
    inst_new.pv0 = i_disp_uop.pv0;
    if (is_scalar(op)) begin
      inst_new.steps = step_idx_t'((i_disp_uop.u.evl + vlen_t'(DLEN - 1)) >> 8);
    end else if (i_disp_uop.u.vd_mask) begin
      inst_new.steps = step_idx_t'(EG_PER_REG);
    end else begin
      inst_new.steps = step_idx_t'({i_disp_uop.u.nreg_vd, 2'b00});
    end
  end

  // step planner
  logic                        push;
  logic                        fetch_room;
  step_t                       plan;
  logic  [GEG_W-1:0]           dest;
  logic  [  NRP-1:0]           need;
  preg_t [  NRP-1:0]           read_preg;
  logic  [  NRP-1:0][EG_W-1:0] read_eg;
  logic                        body;
  vlen_t                       first_element;
  logic  [ EG_W-1:0]           element_eg;

  assign inst_killed = inst_valid_r && killed(inst_r.tag);
  assign push = inst_valid_r && !inst_killed && fetch_room;

  always_comb begin
    dest = GEG_W'(step_r);

    // mask eg that holds the mask bits of a destination eg of elements
    case (inst_r.sew)
      SEW8: element_eg = dest[4:3];
      SEW16: element_eg = {1'b0, dest[4]};
      default: element_eg = '0;
    endcase

    if (is_scalar(inst_r.op) || inst_r.vd_mask) begin
      first_element = vlen_t'({dest[EG_W-1:0], 8'd0});
    end else begin
      case (inst_r.sew)
        SEW8: first_element = vlen_t'({dest, 5'd0});
        SEW16: first_element = vlen_t'({dest, 4'd0});
        default: first_element = vlen_t'({dest, 3'd0});
      endcase
    end
    body = first_element < inst_r.evl;

    need = '0;
    read_preg[PORT_VS2] = inst_r.pvs2;
    read_preg[PORT_VS1] = inst_r.pvs1;
    read_preg[PORT_OLD] = inst_r.pvd_old[dest[GEG_W-1:EG_W]];
    read_preg[PORT_V0] = inst_r.pv0;
    read_eg[PORT_VS1] = dest[EG_W-1:0];
    read_eg[PORT_OLD] = dest[EG_W-1:0];
    if (inst_r.vd_mask || is_scalar(inst_r.op)) begin
      read_eg[PORT_VS2] = dest[EG_W-1:0];
      read_eg[PORT_V0]  = dest[EG_W-1:0];
    end else begin
      read_eg[PORT_VS2] = element_eg;
      read_eg[PORT_V0]  = element_eg;
    end
    need[PORT_VS2] = body && inst_r.op != MASK_ID;
    need[PORT_VS1] = body && is_logic(inst_r.op);
    need[PORT_OLD] = inst_r.rd_vd && !is_scalar(inst_r.op);
    need[PORT_V0] = body && !inst_r.vm;

    plan.op = inst_r.op;
    plan.sew = inst_r.sew;
    plan.vm = inst_r.vm;
    plan.vta = inst_r.vta;
    plan.vma = inst_r.vma;
    plan.vd_mask = inst_r.vd_mask || is_scalar(inst_r.op);
    plan.evl = inst_r.evl;
    plan.vstart = inst_r.vstart;
    plan.dest = dest;
    plan.preg = inst_r.pvd[dest[GEG_W-1:EG_W]];
    plan.write = !is_scalar(inst_r.op);
    plan.first = step_r == '0;
    plan.last = step_r == inst_r.steps - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inst_valid_r <= 1'b0;
      step_r <= '0;
    end else begin
      if (accept) begin
        inst_valid_r <= 1'b1;
        step_r <= '0;
      end else if (inst_killed || push && plan.last) begin
        inst_valid_r <= 1'b0;
      end else if (push) begin
        step_r <= step_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) inst_r <= inst_new;
  end

  // operand fetch
  logic                       head_valid;
  logic                       head_ready;
  tag_t                       head_tag;
  logic     [STEP_INFO_W-1:0] head_info;
  eg_data_t [        NRP-1:0] head_data;
  step_t                      head_step;
  stage_t                     stage_step_r;
  logic                       fetch_empty;
  logic                       pop;
  logic                       wb_room;

  scp_perm_fetch #(
      .INFO_W(STEP_INFO_W),
      .DEPTH (4)
  ) u_fetch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (push),
      .i_need      (need),
      .i_preg      (read_preg),
      .i_eg        (read_eg),
      .i_tag       (inst_r.tag),
      .i_info      (plan),
      .o_room      (fetch_room),
      .i_pop       (pop),
      .o_head_valid(head_valid),
      .o_head_ready(head_ready),
      .o_head_tag  (head_tag),
      .o_head_info (head_info),
      .o_head_data (head_data),
      .o_empty     (fetch_empty),
      .i_kill      (i_kill),
      .o_rreq      (o_rreq),
      .i_rgnt      (i_rgnt),
      .i_rdata     (i_rdata),
      .i_eg_ready  (i_eg_ready)
  );

  assign head_step = step_t'(head_info);
  assign pop = head_ready && wb_room;

  // element policy of the destination eg
  eg_data_t policy_new;
  eg_data_t policy_ones;
  logic     policy_active;

  scp_mask_elem u_policy (
      .i_eew      (head_step.sew),
      .i_vd_mask  (head_step.vd_mask),
      .i_eg       (head_step.dest),
      .i_evl      (head_step.evl),
      .i_vstart   (head_step.vstart),
      .i_cut_valid(1'b0),
      .i_cut      ('0),
      .i_vm       (head_step.vm),
      .i_v0       (head_data[PORT_V0]),
      .i_vta      (head_step.vta),
      .i_vma      (head_step.vma),
      .o_new      (policy_new),
      .o_ones     (policy_ones),
      .o_active   (policy_active)
  );

  eg_data_t logic_result;

  always_comb begin
    eg_data_t a;
    eg_data_t b;
    a = head_data[PORT_VS2];
    b = head_data[PORT_VS1];
    case (head_step.op)
      MASK_AND:  logic_result = a & b;
      MASK_NAND: logic_result = ~(a & b);
      MASK_ANDN: logic_result = a & ~b;
      MASK_XOR:  logic_result = a ^ b;
      MASK_OR:   logic_result = a | b;
      MASK_NOR:  logic_result = ~(a | b);
      MASK_ORN:  logic_result = a | ~b;
      default:   logic_result = ~(a ^ b);
    endcase
  end

  // policy stage
  // The policy and the old value are registered ahead of the prefix, count and merge logic, because
  // the queue head, the policy and a 256-bit prefix together take more than one cycle.
  logic     stage_valid_r;
  tag_t     stage_tag_r;
  eg_data_t stage_operand_r;
  eg_data_t stage_new_r;
  eg_data_t stage_kept_r;
  logic     stage_active_r;
  logic     stage_live;
  logic     advance;

  assign stage_live = stage_valid_r && !killed(stage_tag_r);
  assign advance = stage_live && wb_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
    end else if (wb_room) begin
      stage_valid_r <= pop;
    end else begin
      stage_valid_r <= stage_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      stage_step_r <= '{
          op: head_step.op,
          sew: head_step.sew,
          dest: head_step.dest,
          preg: head_step.preg,
          write: head_step.write,
          first: head_step.first,
          last: head_step.last
      };
      stage_tag_r <= head_tag;
      stage_operand_r <= is_logic(head_step.op) ? logic_result : head_data[PORT_VS2];
      stage_new_r <= policy_new;
      stage_kept_r <= (head_data[PORT_OLD] & ~policy_new & ~policy_ones) | policy_ones;
      stage_active_r <= policy_active;
    end
  end

  // running state across the element groups of one instruction
  vlen_t count_r, count_nxt;
  logic seen_r, seen_nxt;
  vlen_t first_index_r, first_index_nxt;
  vlen_t count_base;
  logic  seen_base;

  assign count_base = stage_step_r.first ? '0 : count_r;
  assign seen_base  = stage_step_r.first ? 1'b0 : seen_r;

  // mask-register operations
  eg_data_t source;
  eg_data_t found_or;
  eg_data_t found_before;
  eg_data_t set_result;
  logic [8:0] ones_count;
  logic [7:0] lowest;

  assign source = stage_operand_r & stage_new_r;
  assign found_or = prefix_or(source);
  assign found_before = found_or << 1;
  assign ones_count = popcount(source);

  always_comb begin
    logic [DLEN-1:0] lowest_bit;
    lowest_bit = found_or & ~found_before;
    lowest = '0;
    for (int i = 0; i < DLEN; i++) begin
      if (lowest_bit[i]) lowest = lowest | 8'(i);
    end
  end

  always_comb begin
    if (seen_base) begin
      set_result = '0;
    end else begin
      case (stage_step_r.op)
        MASK_SBF: set_result = ~found_or;
        MASK_SIF: set_result = ~found_before;
        default:  set_result = found_or & ~found_before;
      endcase
    end
  end

  // iota and id, at most 32 elements per eg
  logic [MAX_ELEMS_EG-1:0] iota_bits;
  logic [MAX_ELEMS_EG-1:0] element_new;
  logic [MAX_ELEMS_EG-1:0][5:0] iota_prefix;
  eg_data_t element_result;

  always_comb begin
    for (int j = 0; j < MAX_ELEMS_EG; j++) begin
      case (stage_step_r.sew)
        SEW8: begin
          element_new[j] = stage_new_r[8*j];
          iota_bits[j]   = stage_operand_r[32*stage_step_r.dest[2:0]+j];
        end
        SEW16: begin
          element_new[j] = j < 16 && stage_new_r[16*(j%16)];
          iota_bits[j]   = j < 16 && stage_operand_r[16*stage_step_r.dest[3:0]+(j%16)];
        end
        default: begin
          element_new[j] = j < 8 && stage_new_r[32*(j%8)];
          iota_bits[j]   = j < 8 && stage_operand_r[8*stage_step_r.dest[4:0]+(j%8)];
        end
      endcase
    end
  end

  // inclusive prefix counts, doubling the span at each level
  always_comb begin
    logic [MAX_ELEMS_EG-1:0][5:0] level;
    for (int j = 0; j < MAX_ELEMS_EG; j++) level[j] = 6'(iota_bits[j] && element_new[j]);
    for (int k = 1; k < MAX_ELEMS_EG; k = k * 2) begin
      logic [MAX_ELEMS_EG-1:0][5:0] next;
      for (int j = 0; j < MAX_ELEMS_EG; j++) begin
        next[j] = j >= k ? level[j] + level[j-k] : level[j];
      end
      level = next;
    end
    iota_prefix = level;
  end

  always_comb begin
    element_result = '0;
    for (int j = 0; j < MAX_ELEMS_EG; j++) begin
      vlen_t value;
      vlen_t position;
      position = j == 0 ? '0 : vlen_t'(iota_prefix[(j+MAX_ELEMS_EG-1)%MAX_ELEMS_EG]);
      case (stage_step_r.sew)
        SEW8: value = vlen_t'({stage_step_r.dest, 5'(j)});
        SEW16: value = vlen_t'({stage_step_r.dest, 4'(j)});
        default: value = vlen_t'({stage_step_r.dest, 3'(j)});
      endcase
      if (stage_step_r.op != MASK_ID) value = count_base + position;
      case (stage_step_r.sew)
        SEW8: element_result[8*j+:8] = value[7:0];
        SEW16: if (j < 16) element_result[16*j+:16] = 16'(value);
        default: if (j < 8) element_result[32*j+:32] = 32'(value);
      endcase
    end
  end

  // running state
  always_comb begin
    count_nxt = count_r;
    seen_nxt = seen_r;
    first_index_nxt = first_index_r;
    if (advance) begin
      case (stage_step_r.op)
        MASK_CPOP: count_nxt = count_base + vlen_t'(ones_count);
        MASK_IOTA: count_nxt = count_base + vlen_t'(iota_prefix[MAX_ELEMS_EG-1]);
        default:   ;
      endcase
      seen_nxt = seen_base || (|source);
      if (!seen_base) first_index_nxt = vlen_t'({stage_step_r.dest[EG_W-1:0], lowest});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      seen_r <= 1'b0;
      first_index_r <= '0;
    end else begin
      count_r <= count_nxt;
      seen_r <= seen_nxt;
      first_index_r <= first_index_nxt;
    end
  end

  // merge with the old value and the agnostic ones
  eg_data_t result;
  eg_data_t write_data;

  always_comb begin
    if (is_logic(stage_step_r.op)) result = stage_operand_r;
    else if (is_set_first(stage_step_r.op)) result = set_result;
    else result = element_result;
    write_data = (result & stage_new_r) | stage_kept_r;
  end

  // write buffer and reports
  logic [XLEN-1:0] scalar_data;

  assign scalar_data = stage_step_r.op == MASK_CPOP ? XLEN'(count_nxt) :
      seen_nxt ? XLEN'(first_index_nxt) : '1;

  scp_perm_report u_report (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_accept     (accept),
      .i_accept_uop (i_disp_uop),
      .i_rdone      (pop && head_step.last),
      .i_rdone_tag  (head_tag),
      .i_push       (advance && (stage_step_r.write || stage_step_r.last)),
      .i_preg       (stage_step_r.preg),
      .i_eg         (stage_step_r.dest[EG_W-1:0]),
      .i_tag        (stage_tag_r),
      .i_data       (write_data),
      .i_write      (stage_step_r.write),
      .i_last       (stage_step_r.last),
      .i_scalar     (advance && stage_step_r.last && is_scalar(stage_step_r.op)),
      .i_scalar_data(scalar_data),
      .o_room       (wb_room),
      .o_wreq       (o_wreq),
      .i_wgnt       (i_wgnt),
      .i_kill       (i_kill),
      .o_rpt        (o_rpt)
  );

`ifndef SYNTHESIS
  a_disp_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |->
      mask_op_e'(i_disp_uop.u.op) inside {[MASK_AND:MASK_ID]});
  a_pop_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> !killed(head_tag));
  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_empty |-> !head_valid);
  a_active_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance && stage_active_r |->
      stage_step_r.write || is_scalar(
      stage_step_r.op
  ));
`endif

endmodule
