module scp_perm
  import scp_pkg::*;
  import scp_perm_pkg::*;
  import scp_unit_pkg::*;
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

  localparam int unsigned STEP_INFO_W = $bits(perm_step_t);

  function automatic logic killed(tag_t tag);
    return i_kill.valid && tag_older(i_kill.tag, tag);
  endfunction

  // dispatch: derive the offsets and counts once per instruction
  logic inst_valid_r;
  logic scalar_index_r;
  perm_inst_t inst_r;
  perm_inst_t inst_new;
  logic accept;
  logic inst_killed;
  eg_count_t emitted_r;
  logic sweep_done_r;

  assign o_disp_ready = !inst_valid_r;
  assign accept = i_disp_valid && o_disp_ready;

  always_comb begin
    perm_op_e op;
    sew_e sew;
    logic [2:0] elog2;
    logic signed [3:0] lmul_log2;
    logic [3:0] vlmax_log2;
    logic [XLEN-1:0] offset;
    vlen_t near;
    vlen_t element_mask;

    op = perm_op_e'(i_disp_uop.u.op);
    sew = i_disp_uop.u.vtype.vsew;
    elog2 = elems_log2(sew);
    case (i_disp_uop.u.vtype.vlmul)
      3'b001:  lmul_log2 = 4'sd1;
      3'b010:  lmul_log2 = 4'sd2;
      3'b011:  lmul_log2 = 4'sd3;
      3'b101:  lmul_log2 = -4'sd3;
      3'b110:  lmul_log2 = -4'sd2;
      3'b111:  lmul_log2 = -4'sd1;
      default: lmul_log2 = 4'sd0;
    endcase
    vlmax_log2 = 4'(4'sd7 + lmul_log2 - 4'($unsigned(sew)));
    element_mask = (vlen_t'(1) << elog2) - 1'b1;

    inst_new.tag = i_disp_uop.tag;
    inst_new.op = op;
    inst_new.sew = sew;
    inst_new.eew_vd = i_disp_uop.u.eew_vd;
    inst_new.vm = i_disp_uop.u.vm;
    inst_new.vta = i_disp_uop.u.vtype.vta;
    inst_new.vma = i_disp_uop.u.vtype.vma;
    inst_new.rd_vd = i_disp_uop.u.rd_vd;
    inst_new.evl = i_disp_uop.u.evl;
    inst_new.vstart = i_disp_uop.u.vstart;
    inst_new.scalar = i_disp_uop.u.scalar;
    inst_new.vlmax = vlen_t'(1) << vlmax_log2;
    inst_new.pvd = i_disp_uop.pvd;
    inst_new.pvd_old = i_disp_uop.pvd_old;
    inst_new.pvs1 = i_disp_uop.pvs1;
    inst_new.pvs2 = i_disp_uop.pvs2;
    inst_new.pv0 = i_disp_uop.pv0;

    // offsets of slides; vslide1up and vslide1down move by one
    offset = is_slide1(op) ? XLEN'(1) : i_disp_uop.u.scalar;
    inst_new.beyond = offset >= XLEN'(inst_new.vlmax);
    near = vlen_t'(offset);
    inst_new.eg_shift = 5'(near >> elog2);
    inst_new.elem_shift = elem_idx_t'(near & element_mask);
    if (op == PERM_SLIDEUP) begin
      if (inst_new.beyond || near >= i_disp_uop.u.evl) inst_new.slide_start = i_disp_uop.u.evl;
      else if (near > i_disp_uop.u.vstart) inst_new.slide_start = near;
      else inst_new.slide_start = i_disp_uop.u.vstart;
    end else begin
      inst_new.slide_start = i_disp_uop.u.vstart;
    end
    if (op == PERM_SLIDEDOWN) begin
      inst_new.slide_limit = inst_new.beyond ? '0 : inst_new.vlmax - near;
    end else begin
      inst_new.slide_limit = inst_new.vlmax;
    end
    inst_new.insert_at = op == PERM_SLIDE1DOWN ? i_disp_uop.u.evl - 1'b1 : '0;

    // element-group counts
    inst_new.src_egs   = eg_count_t'({i_disp_uop.u.nreg_vs2, 2'b00});
    inst_new.dest_egs  = eg_count_t'({i_disp_uop.u.nreg_vd, 2'b00});
    inst_new.sweep_egs = eg_count_t'(inst_new.vlmax >> elog2);
    if (inst_new.sweep_egs == '0) inst_new.sweep_egs = eg_count_t'(1);
    inst_new.body_egs = eg_count_t'((i_disp_uop.u.evl + element_mask) >> elog2);
  end

  // step planner
  phase_e phase_r, phase_nxt;
  eg_count_t dest_r, dest_nxt;
  eg_count_t sweep_r, sweep_nxt;
  logic push;
  logic fetch_room;
  perm_step_t plan;
  logic [NRP-1:0] need;
  preg_t [NRP-1:0] read_preg;
  logic [NRP-1:0][EG_W-1:0] read_eg;

  assign inst_killed = inst_valid_r && killed(inst_r.tag);
  assign push = inst_valid_r && !inst_killed && fetch_room && phase_r != PHASE_WAIT;

  scp_perm_plan u_plan (
      .i_inst        (inst_r),
      .i_scalar_index(scalar_index_r),
      .i_phase       (phase_r),
      .i_dest        (dest_r),
      .i_sweep       (sweep_r),
      .o_step        (plan),
      .o_need        (need),
      .o_preg        (read_preg),
      .o_eg          (read_eg),
      .o_phase       (phase_nxt),
      .o_dest        (dest_nxt),
      .o_sweep       (sweep_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inst_valid_r <= 1'b0;
      phase_r <= PHASE_TAIL;
      dest_r <= '0;
      sweep_r <= '0;
    end else begin
      if (accept) begin
        inst_valid_r <= 1'b1;
        sweep_r <= '0;
        if (is_reduction(inst_new.op) || inst_new.op == PERM_MVSX) begin
          phase_r <= PHASE_TAIL;
          dest_r  <= eg_count_t'(1);
        end else if (inst_new.op == PERM_COMPRESS) begin
          phase_r <= PHASE_SRC;
          dest_r  <= '0;
        end else begin
          phase_r <= PHASE_DEST;
          dest_r  <= '0;
        end
      end else if (inst_killed || push && plan.last) begin
        inst_valid_r <= 1'b0;
      end else if (phase_r == PHASE_WAIT && sweep_done_r) begin
        // compress resumes at the first destination eg the sweep has not written
        phase_r <= PHASE_DEST;
        dest_r  <= emitted_r < inst_r.dest_egs ? emitted_r : inst_r.dest_egs - 1'b1;
      end else if (push) begin
        phase_r <= phase_nxt;
        dest_r  <= dest_nxt;
        sweep_r <= sweep_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      inst_r <= inst_new;
      scalar_index_r <= i_disp_uop.u.src1_scalar;
    end
  end

  // operand fetch
  logic head_valid;
  logic head_ready;
  tag_t head_tag;
  logic [STEP_INFO_W-1:0] head_info;
  eg_data_t [NRP-1:0] head_data;
  perm_step_t step;
  logic fetch_empty;
  logic pop;
  logic advance;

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

  assign step = perm_step_t'(head_info);

  // element policy of the step
  eg_data_t policy_new;
  eg_data_t policy_ones;
  logic policy_active;

  scp_mask_elem u_policy (
      .i_eew      (step.policy_eew),
      .i_vd_mask  (1'b0),
      .i_eg       (step.policy_eg),
      .i_evl      (step.policy_evl),
      .i_vstart   (step.policy_vstart),
      .i_cut_valid(1'b0),
      .i_cut      ('0),
      .i_vm       (step.policy_vm),
      .i_v0       (head_data[PORT_V0]),
      .i_vta      (step.vta),
      .i_vma      (step.vma),
      .o_new      (policy_new),
      .o_ones     (policy_ones),
      .o_active   (policy_active)
  );

  // reduction tree beside the pipe
  logic red_valid;
  logic [XLEN-1:0] red_result;
  logic red_take;

  assign red_take = pop && step.kind == KIND_RHEAD;

  scp_perm_reduce u_reduce (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (pop && step.kind == KIND_RSRC),
      .i_tag      (head_tag),
      .i_op       (step.op),
      .i_sew      (step.sew),
      .i_start_sew(step.eew_vd),
      .i_first    (step.sweep_first),
      .i_last     (step.sweep_last),
      .i_data     (head_data[PORT_SRC]),
      .i_active   (gather_flags(policy_new, step.sew)),
      .i_start    (head_data[PORT_AUX][XLEN-1:0]),
      .i_kill     (i_kill),
      .i_take     (red_take),
      .o_valid    (red_valid),
      .o_result   (red_result)
  );

  // first stage: the step's datapath, registered inside the crossbar
  eg_data_t b_data;
  logic [MAX_ELEMS-1:0] b_match;
  logic [5:0] b_count;

  scp_perm_exec u_exec (
      .i_clk    (i_clk),
      .i_advance(advance),
      .i_step   (step),
      .i_data   (head_data),
      .i_reduced(red_result),
      .o_data   (b_data),
      .o_match  (b_match),
      .o_count  (b_count)
  );

  logic wb_room;

  assign advance = wb_room;
  assign pop = advance && head_ready && (step.kind != KIND_RHEAD || red_valid);

  // second stage registers
  logic b_valid_r;
  tag_t b_tag_r;
  // the second stage looks at a few fields of the step
  /* verilator lint_off UNUSEDSIGNAL */
  perm_step_t b_step_r;
  /* verilator lint_on UNUSEDSIGNAL */
  eg_data_t b_new_r;
  eg_data_t b_ones_r;
  eg_data_t b_old_r;
  logic b_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (advance) begin
      b_valid_r <= pop;
    end else if (b_valid_r && killed(b_tag_r)) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      b_tag_r  <= head_tag;
      b_step_r <= step;
      b_new_r  <= policy_new;
      b_ones_r <= policy_ones;
      b_old_r  <= head_data[PORT_OLD];
    end
  end

  assign b_fire = b_valid_r && !killed(b_tag_r) && advance;

  // second stage: gather accumulation
  eg_data_t gather_r;
  eg_data_t gather_nxt;

  always_comb begin
    eg_data_t taken;
    eg_data_t start;
    taken = spread_flags(b_match, b_step_r.sew);
    start = b_step_r.sweep_first ? '0 : gather_r;
    gather_nxt = (start & ~taken) | (b_data & taken);
  end

  always_ff @(posedge i_clk) begin
    if (b_fire && b_step_r.kind == KIND_SWEEP) gather_r <= gather_nxt;
  end

  // second stage: compress packing
  eg_data_t packed_r;
  elem_idx_t fill_r;
  eg_data_t packed_nxt;
  elem_idx_t fill_nxt;
  eg_count_t emitted_nxt;
  eg_data_t emit_data;
  logic [GEG_W-1:0] emit_index;
  logic emit;

  always_comb begin
    logic [2*DLEN-1:0] window;
    eg_data_t held;
    elem_idx_t fill;
    eg_count_t emitted;
    logic [5:0] total;
    logic [5:0] per_eg;
    held = b_step_r.sweep_first ? '0 : packed_r;
    fill = b_step_r.sweep_first ? '0 : fill_r;
    emitted = b_step_r.sweep_first ? '0 : emitted_r;
    per_eg = 6'd1 << elems_log2(b_step_r.sew);
    window = {{DLEN{1'b0}}, held} |
        ({{DLEN{1'b0}}, b_data} << {6'({fill, 2'b00} >> (2'd2 - byte_log2(b_step_r.sew))), 3'd0});
    total = 6'(fill) + b_count;
    emit = total >= per_eg;
    emit_index = GEG_W'(emitted);
    emit_data = window[DLEN-1:0];
    packed_nxt = emit ? window[2*DLEN-1:DLEN] : window[DLEN-1:0];
    fill_nxt = elem_idx_t'(emit ? total - per_eg : total);
    emitted_nxt = emitted + eg_count_t'(emit);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r <= '0;
      emitted_r <= '0;
    end else if (b_fire && b_step_r.kind == KIND_CSRC) begin
      fill_r <= fill_nxt;
      emitted_r <= emitted_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_fire && b_step_r.kind == KIND_CSRC) packed_r <= packed_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_done_r <= 1'b0;
    end else if (b_fire && b_step_r.kind == KIND_CSRC && b_step_r.sweep_last) begin
      sweep_done_r <= 1'b1;
    end else if (accept || phase_r == PHASE_WAIT) begin
      sweep_done_r <= 1'b0;
    end
  end

  // second stage: merge and write
  logic wb_push;
  logic wb_write;
  preg_t wb_preg;
  logic [EG_W-1:0] wb_eg;
  eg_data_t wb_data;

  always_comb begin
    eg_data_t fresh;
    eg_data_t keep_new;
    eg_data_t keep_ones;
    logic [MAX_ELEMS-1:0] filled;
    for (int j = 0; j < MAX_ELEMS; j++) filled[j] = elem_idx_t'(j) < fill_r;
    fresh = b_data;
    keep_new = b_new_r;
    keep_ones = b_ones_r;
    wb_write = b_step_r.write;
    wb_preg = b_step_r.pvd[b_step_r.dest[GEG_W-1:EG_W]];
    wb_eg = b_step_r.dest[EG_W-1:0];

    case (b_step_r.kind)
      KIND_GWRITE: fresh = gather_r;
      KIND_SWEEP: fresh = gather_nxt;
      KIND_CSRC: begin
        wb_write = emit;
        wb_preg = b_step_r.pvd[emit_index[GEG_W-1:EG_W]];
        wb_eg = emit_index[EG_W-1:0];
        fresh = emit_data;
        keep_new = '1;
        keep_ones = '0;
      end
      KIND_CDEST: begin
        fresh = packed_r;
        if (eg_count_t'(b_step_r.dest) < emitted_r) begin
          wb_write = 1'b0;
          keep_new = '0;
        end else if (eg_count_t'(b_step_r.dest) == emitted_r) begin
          keep_new = spread_flags(filled, b_step_r.sew);
        end else begin
          keep_new = '0;
        end
        keep_ones = b_step_r.vta ? ~keep_new : '0;
      end
      default: ;
    endcase

    wb_data = (fresh & keep_new) | (b_old_r & ~keep_new & ~keep_ones) | keep_ones;
    wb_push = b_fire && (wb_write || b_step_r.last);
  end

  scp_perm_report u_report (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_accept     (accept),
      .i_accept_uop (i_disp_uop),
      .i_rdone      (pop && step.last),
      .i_rdone_tag  (head_tag),
      .i_push       (wb_push),
      .i_preg       (wb_preg),
      .i_eg         (wb_eg),
      .i_tag        (b_tag_r),
      .i_data       (wb_data),
      .i_write      (wb_write),
      .i_last       (b_step_r.last),
      .i_scalar     (1'b0),
      .i_scalar_data('0),
      .o_room       (wb_room),
      .o_wreq       (o_wreq),
      .i_wgnt       (i_wgnt),
      .i_kill       (i_kill),
      .o_rpt        (o_rpt)
  );

`ifndef SYNTHESIS
  a_disp_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |->
      perm_op_e'(i_disp_uop.u.op) inside {[PERM_REDSUM:PERM_MVSX]});
  a_pop_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> !killed(head_tag));
  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_empty |-> !head_valid);
  a_active_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop && policy_active |->
      step.write || step.kind inside {KIND_RSRC, KIND_CSRC, KIND_SWEEP});
  a_compress_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire && b_step_r.kind == KIND_CSRC |->
      emitted_nxt <= eg_count_t'(MAX_GRP * EG_PER_REG));
`endif

endmodule
