module scp_alu
  import scp_pkg::*;
  import scp_alu_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_disp_valid,
    output logic                             o_disp_ready,
    input  ruop_t                            i_disp_uop,
    output vrf_rreq_t [             NRP-1:0] o_rreq,
    input  logic      [             NRP-1:0] i_rgnt,
    input  logic      [             NRP-1:0] i_rvalid,
    input  eg_data_t  [             NRP-1:0] i_rdata,
    output vrf_wr_t                          o_wreq,
    input  logic                             i_wgnt,
    input  vrf_wr_t   [           NBANK-1:0] i_wbus,
    input  logic      [NPHYS*EG_PER_REG-1:0] i_eg_ready,
    input  kill_t                            i_kill,
    output unit_rpt_t                        o_rpt
);

  localparam int unsigned WB_DEPTH = 2;

  typedef struct packed {
    preg_t             preg;
    logic [EG_W-1:0]   eg;
    tag_t              tag;
    eg_data_t          data;
    logic [SLOT_W-1:0] slot;
    logic              last;
    logic              write;
  } wb_entry_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    alu_step_t         step;
    eg_data_t          old;
    eg_data_t          v0;
  } div_entry_t;

  // slots
  logic       [   ALU_SLOTS-1:0]                slot_valid;
  alu_slot_t  [   ALU_SLOTS-1:0]                slot_info;
  logic       [   ALU_SLOTS-1:0]                slot_ready;
  alu_step_t  [   ALU_SLOTS-1:0]                slot_step;
  eg_data_t   [   ALU_SLOTS-1:0][      NRP-1:0] slot_data;
  logic       [   ALU_SLOTS-1:0]                slot_captured;
  logic       [   ALU_SLOTS-1:0][      NRP-1:0] slot_req_valid;
  logic       [   ALU_SLOTS-1:0][      NRP-1:0] slot_req_entry;
  logic       [   ALU_SLOTS-1:0][      NRP-1:0] slot_req_chained;
  vrf_rreq_t  [   ALU_SLOTS-1:0][      NRP-1:0] slot_req;
  logic       [   ALU_SLOTS-1:0]                slot_load;
  logic       [   ALU_SLOTS-1:0]                slot_kill;
  logic       [   ALU_SLOTS-1:0]                slot_free;
  logic       [   ALU_SLOTS-1:0]                slot_pop;
  logic       [   ALU_SLOTS-1:0][      NRP-1:0] slot_grant;
  logic       [   ALU_SLOTS-1:0][ALU_SLOTS-1:0] slot_older;

  // read requests
  vrf_rreq_t  [         NRP-1:0]                rreq_r;
  vrf_rreq_t  [         NRP-1:0]                rreq_nxt;
  logic       [         NRP-1:0][   SLOT_W-1:0] rreq_slot_r;
  logic       [         NRP-1:0][   SLOT_W-1:0] rreq_slot_nxt;
  logic       [         NRP-1:0]                rreq_entry_r;
  logic       [         NRP-1:0]                rreq_entry_nxt;

  // issue
  logic       [   ALU_SLOTS-1:0]                issuable;
  logic       [   ALU_SLOTS-1:0]                in_divider;
  logic       [   ALU_SLOTS-1:0]                urgent;
  logic       [   ALU_SLOTS-1:0]                chosen;
  logic       [      SLOT_W-1:0]                issue_slot;
  logic                                         slot_issue;
  logic                                         div_issue;
  logic                                         div_complete;
  logic                                         compute;
  logic                                         wb_room;

  // compute stage
  logic       [      SLOT_W-1:0]                pipe_slot;
  // the pipe looks at a few fields of the slot and step
  /* verilator lint_off UNUSEDSIGNAL */
  alu_slot_t                                    pipe;
  alu_step_t                                    pipe_step;
  /* verilator lint_on UNUSEDSIGNAL */
  eg_data_t   [         NRP-1:0]                pipe_data;
  eg_data_t                                     src1_data;
  eg_data_t                                     op_a;
  eg_data_t                                     op_b;
  sew_e                                         op_width;
  eg_data_t                                     exec_res;
  logic       [MAX_EG_ELEMS-1:0]                exec_flag;
  logic       [MAX_EG_ELEMS-1:0]                exec_sat;
  logic       [MAX_EG_ELEMS-1:0]                v0_bits;
  eg_data_t                                     placed;
  eg_data_t                                     merged_new;
  eg_data_t                                     write_data;
  eg_data_t                                     keep_old;
  eg_data_t                                     policy_new;
  eg_data_t                                     policy_ones;
  logic                                         policy_active;
  logic                                         policy_vm;
  logic       [MAX_EG_ELEMS-1:0]                sat_active;
  eg_data_t                                     sat_base;
  logic                                         sat_any;

  eg_data_t   [   ALU_SLOTS-1:0]                partial_r;
  eg_data_t   [   ALU_SLOTS-1:0]                partial_nxt;
  logic       [   ALU_SLOTS-1:0]                vxsat_r;
  logic       [   ALU_SLOTS-1:0]                vxsat_nxt;

  // divider
  logic                                         div_ready;
  logic                                         div_finish;
  logic                                         div_hold;
  eg_data_t                                     div_result;
  eg_data_t                                     div_divisor;
  logic                                         div_valid_r;
  div_entry_t                                   div_entry_r;
  logic                                         div_killed;
  logic                                         result_valid_r;
  div_entry_t                                   result_entry_r;
  eg_data_t                                     result_data_r;
  logic                                         result_killed;

  // write buffer
  logic       [    WB_DEPTH-1:0]                wb_valid_r;
  wb_entry_t  [    WB_DEPTH-1:0]                wb_r;
  logic       [    WB_DEPTH-1:0]                wb_valid_nxt;
  wb_entry_t  [    WB_DEPTH-1:0]                wb_nxt;
  logic                                         wb_push;
  wb_entry_t                                    wb_new;
  logic                                         wb_pop;
  logic       [    WB_DEPTH-1:0]                wb_killed;

  // reports
  unit_rpt_t                                    rpt_nxt;
  unit_rpt_t                                    rpt_r;

  function automatic logic killed(tag_t tag);
    return i_kill.valid && tag_older(i_kill.tag, tag);
  endfunction

  // replicate the scalar operand at sew
  function automatic eg_data_t replicate(logic [XLEN-1:0] value, sew_e sew);
    eg_data_t out;
    case (sew)
      SEW8: out = {(DLEN / 8) {value[7:0]}};
      SEW16: out = {(DLEN / 16) {value[15:0]}};
      default: out = {(DLEN / 32) {value}};
    endcase
    return out;
  endfunction

  // widen part of an eg by 2 (shift 1) or 4 (shift 2) from element width sew
  function automatic eg_data_t extend(eg_data_t data, logic [1:0] part, sew_e sew,
                                      logic [1:0] shift, logic sign);
    eg_data_t out;
    out = '0;
    if (shift == 2'd2) begin
      for (int j = 0; j < 8; j++) begin
        logic [7:0] narrow;
        narrow = data[8*(8*part+j)+:8];
        out[32*j+:32] = {{24{sign & narrow[7]}}, narrow};
      end
    end else if (sew == SEW8) begin
      for (int j = 0; j < 16; j++) begin
        logic [7:0] narrow;
        narrow = data[8*(16*part[0]+j)+:8];
        out[16*j+:16] = {{8{sign & narrow[7]}}, narrow};
      end
    end else begin
      for (int j = 0; j < 8; j++) begin
        logic [15:0] narrow;
        narrow = data[16*(8*part[0]+j)+:16];
        out[32*j+:32] = {{16{sign & narrow[15]}}, narrow};
      end
    end
    return out;
  endfunction

  // slots
  always_comb begin
    slot_load = '0;
    for (int s = ALU_SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid[s]) slot_load = ALU_SLOTS'(1) << s;
    end
    if (!i_disp_valid) slot_load = '0;
    for (int s = 0; s < ALU_SLOTS; s++) begin
      slot_kill[s] = slot_valid[s] && killed(slot_info[s].tag);
      for (int t = 0; t < ALU_SLOTS; t++) begin
        slot_older[s][t] = tag_older(slot_info[s].tag, slot_info[t].tag);
      end
      for (int p = 0; p < NRP; p++) begin
        slot_grant[s][p] = rreq_r[p].valid && i_rgnt[p] && rreq_slot_r[p] == SLOT_W'(s);
      end
    end
  end

  assign o_disp_ready = !(&slot_valid);

  for (genvar s = 0; s < ALU_SLOTS; s++) begin : g_slot
    scp_alu_slot u_slot (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_load       (slot_load[s]),
        .i_uop        (i_disp_uop),
        .i_kill       (slot_kill[s]),
        .i_free       (slot_free[s]),
        .i_pop        (slot_pop[s]),
        .i_wbus       (i_wbus),
        .i_eg_ready   (i_eg_ready),
        .i_grant      (slot_grant[s]),
        .i_grant_entry(rreq_entry_r),
        .i_rdata      (i_rdata),
        .o_valid      (slot_valid[s]),
        .o_info       (slot_info[s]),
        .o_head_ready (slot_ready[s]),
        .o_head_step  (slot_step[s]),
        .o_head_data  (slot_data[s]),
        .o_captured   (slot_captured[s]),
        .o_req_valid  (slot_req_valid[s]),
        .o_req_entry  (slot_req_entry[s]),
        .o_req_chained(slot_req_chained[s]),
        .o_req        (slot_req[s])
    );
  end

  // read request per port, oldest first, except that an entry also waiting on the write bus goes
  // ahead. it must hold its other operands when the capture comes, or it loses its issue cycle.
  // vmv.x.s goes ahead as well because every younger response waits for its result.
  always_comb begin
    for (int p = 0; p < NRP; p++) begin
      rreq_nxt[p] = '0;
      rreq_slot_nxt[p] = '0;
      rreq_entry_nxt[p] = 1'b0;
      for (int s = 0; s < ALU_SLOTS; s++) begin
        logic beaten;
        beaten = 1'b0;
        for (int t = 0; t < ALU_SLOTS; t++) begin
          logic chained_first;
          logic same_rank;
          logic ahead;
          chained_first = slot_req_chained[t][p] && !slot_req_chained[s][p];
          same_rank = slot_req_chained[t][p] == slot_req_chained[s][p];
          ahead = chained_first || same_rank && slot_older[t][s];
          if (t != s && slot_req_valid[t][p] && ahead) beaten = 1'b1;
        end
        if (slot_req_valid[s][p] && !beaten) begin
          rreq_nxt[p] = slot_req[s][p];
          rreq_slot_nxt[p] = SLOT_W'(s);
          rreq_entry_nxt[p] = slot_req_entry[s][p];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rreq_r <= '0;
      rreq_slot_r <= '0;
      rreq_entry_r <= '0;
    end else begin
      rreq_r <= rreq_nxt;
      rreq_slot_r <= rreq_slot_nxt;
      rreq_entry_r <= rreq_entry_nxt;
    end
  end

  assign o_rreq = rreq_r;

  // issue: a slot that just captured an operand or holds vmv.x.s first, then the oldest
  assign wb_room = !wb_valid_r[1];
  assign div_killed = div_valid_r && killed(slot_info[div_entry_r.slot].tag);
  assign result_killed = result_valid_r && killed(slot_info[result_entry_r.slot].tag);
  assign div_complete = result_valid_r && !result_killed && wb_room;
  assign div_hold = result_valid_r && !result_killed && !div_complete;

  always_comb begin
    for (int s = 0; s < ALU_SLOTS; s++) begin
      in_divider[s] = div_valid_r && div_entry_r.slot == SLOT_W'(s) ||
          result_valid_r && result_entry_r.slot == SLOT_W'(s);
    end
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (is_div(slot_info[s].op) && slot_step[s].body) begin
        issuable[s] = slot_ready[s] && !slot_kill[s] && div_ready;
      end else begin
        issuable[s] = slot_ready[s] && !slot_kill[s] && wb_room && !div_complete;
        // a divide eg that skips the divider must not overtake one still inside it
        if (is_div(slot_info[s].op) && in_divider[s]) issuable[s] = 1'b0;
      end
      urgent[s] = issuable[s] && (slot_captured[s] || slot_info[s].kind == KIND_MVXS);
    end
    for (int s = 0; s < ALU_SLOTS; s++) begin
      chosen[s] = issuable[s];
      for (int t = 0; t < ALU_SLOTS; t++) begin
        if (t != s && slot_older[t][s] && (|urgent ? urgent[t] : issuable[t])) chosen[s] = 1'b0;
      end
      if (|urgent && !urgent[s]) chosen[s] = 1'b0;
    end
    issue_slot = '0;
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (chosen[s]) issue_slot = SLOT_W'(s);
    end
  end

  assign slot_issue = |chosen;
  assign slot_pop = chosen;
  assign div_issue = slot_issue && is_div(slot_info[issue_slot].op) && slot_step[issue_slot].body;
  assign compute = div_complete || (slot_issue && !div_issue);

  // operands of the pass
  always_comb begin
    if (div_complete) begin
      pipe_slot = result_entry_r.slot;
      pipe_step = result_entry_r.step;
      pipe_data[SRC_VS1] = '0;
      pipe_data[SRC_VS2] = result_data_r;
      pipe_data[SRC_OLD] = result_entry_r.old;
      pipe_data[SRC_V0] = result_entry_r.v0;
    end else begin
      pipe_slot = issue_slot;
      pipe_step = slot_step[issue_slot];
      pipe_data = slot_data[issue_slot];
    end
    pipe = slot_info[pipe_slot];
  end

  always_comb begin
    src1_data = pipe.src1_scalar ? replicate(pipe.scalar, pipe.sew) : pipe_data[SRC_VS1];
    op_a = pipe_data[SRC_VS2];
    op_b = src1_data;
    op_width = pipe.sew;
    case (pipe.kind)
      KIND_WIDE: begin
        op_width = sew_e'(pipe.sew + 1'b1);
        if (!pipe.wide_vs2)
          op_a = extend(pipe_data[SRC_VS2], {1'b0, pipe_step.half}, pipe.sew, 2'd1, pipe.op_signed);
        op_b = extend(src1_data, {1'b0, pipe_step.half}, pipe.sew, 2'd1, pipe.op_signed);
      end
      KIND_NARROW: begin
        op_width = sew_e'(pipe.sew + 1'b1);
        op_b = extend(src1_data, {1'b0, pipe_step.half}, pipe.sew, 2'd1, 1'b0);
      end
      KIND_EXT: begin
        op_a = extend(
          pipe_data[SRC_VS2],
          pipe_step.part,
          sew_e'(pipe.sew - pipe.ext_shift),
          pipe.ext_shift,
          pipe.op_signed
        );
      end
      default: ;
    endcase
  end

  // the offset is a whole number of element groups, so each width needs a narrow mux only
  always_comb begin
    case (pipe.sew)
      SEW8: v0_bits = pipe_data[SRC_V0][32*pipe_step.v0_offset[7:5]+:32];
      SEW16: v0_bits = MAX_EG_ELEMS'(pipe_data[SRC_V0][16*pipe_step.v0_offset[7:4]+:16]);
      default: v0_bits = MAX_EG_ELEMS'(pipe_data[SRC_V0][8*pipe_step.v0_offset[7:3]+:8]);
    endcase
  end

  scp_alu_exec u_exec (
      .i_op  (pipe.op),
      .i_width(op_width),
      .i_vxrm(pipe.vxrm),
      .i_vm  (pipe.vm),
      .i_a   (op_a),
      .i_b   (op_b),
      .i_v0  (v0_bits),
      .o_result(exec_res),
      .o_flag(exec_flag),
      .o_sat (exec_sat)
  );

  // element policy
  assign policy_vm = pipe.vm || pipe.op inside {ALU_ADC, ALU_SBC, ALU_MADC, ALU_MSBC, ALU_MERGE};

  scp_mask_elem u_policy (
      .i_eew      (pipe.eew_vd),
      .i_vd_mask  (pipe.vd_mask),
      .i_eg       (pipe_step.dest),
      .i_evl      (pipe.evl),
      .i_vstart   (pipe.vstart),
      .i_cut_valid(1'b0),
      .i_cut      ('0),
      .i_vm       (policy_vm),
      .i_v0       (pipe_data[SRC_V0]),
      .i_vta      (pipe.vta),
      .i_vma      (pipe.vma),
      .o_new      (policy_new),
      .o_ones     (policy_ones),
      .o_active   (policy_active)
  );

  // place partial results and merge
  always_comb begin
    case (pipe.kind)
      KIND_MASK: begin
        placed = '0;
        case (pipe.sew)
          SEW8: placed[32*pipe_step.v0_offset[7:5]+:32] = exec_flag;
          SEW16: placed[16*pipe_step.v0_offset[7:4]+:16] = exec_flag[15:0];
          default: placed[8*pipe_step.v0_offset[7:3]+:8] = exec_flag[7:0];
        endcase
      end
      KIND_NARROW:
      placed = pipe_step.half ? {exec_res[DLEN/2-1:0], {(DLEN / 2) {1'b0}}} :
          {{(DLEN / 2) {1'b0}}, exec_res[DLEN/2-1:0]};
      default: placed = exec_res;
    endcase
    merged_new = placed;
    if (pipe.kind == KIND_MASK || pipe.kind == KIND_NARROW)
      merged_new = placed | partial_r[pipe_slot];
    keep_old   = ~policy_new & ~policy_ones;
    write_data = (merged_new & policy_new) | (pipe_data[SRC_OLD] & keep_old) | policy_ones;
  end

  // saturation of active elements only
  always_comb begin
    sat_base = policy_new;
    if (pipe.kind == KIND_NARROW && pipe_step.half) sat_base = policy_new >> (DLEN / 2);
    sat_active = '0;
    for (int j = 0; j < MAX_EG_ELEMS; j++) begin
      case (pipe.sew)
        SEW8: sat_active[j] = sat_base[8*j];
        SEW16: sat_active[j] = j < 16 && sat_base[16*j];
        default: sat_active[j] = j < 8 && sat_base[32*j];
      endcase
    end
    sat_any = |(exec_sat & sat_active);
  end

  always_comb begin
    partial_nxt = partial_r;
    vxsat_nxt   = vxsat_r;
    if (compute) begin
      case (pipe.kind)
        KIND_MASK: partial_nxt[pipe_slot] = pipe_step.writes ? '0 : merged_new;
        KIND_NARROW: partial_nxt[pipe_slot] = pipe_step.writes ? '0 : placed;
        default: ;
      endcase
      vxsat_nxt[pipe_slot] = vxsat_r[pipe_slot] || sat_any;
    end
    for (int s = 0; s < ALU_SLOTS; s++) begin
      if (slot_load[s]) begin
        partial_nxt[s] = '0;
        vxsat_nxt[s]   = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vxsat_r <= '0;
    end else begin
      vxsat_r <= vxsat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    partial_r <= partial_nxt;
  end

  // divider beside the pipe
  assign div_divisor = slot_info[issue_slot].src1_scalar ? replicate(
      slot_info[issue_slot].scalar, slot_info[issue_slot].sew
  ) : slot_data[issue_slot][SRC_VS1];

  scp_alu_div u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_start   (div_issue),
      .i_op      (slot_info[issue_slot].op),
      .i_sew     (slot_info[issue_slot].sew),
      .i_dividend(slot_data[issue_slot][SRC_VS2]),
      .i_divisor (div_divisor),
      .i_flush   (div_killed),
      .i_hold    (div_hold),
      .o_ready   (div_ready),
      .o_finish  (div_finish),
      .o_result  (div_result)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_valid_r <= 1'b0;
      result_valid_r <= 1'b0;
    end else begin
      if (div_issue) begin
        div_valid_r <= 1'b1;
      end else if (div_killed || div_finish && !div_hold) begin
        div_valid_r <= 1'b0;
      end
      if (div_valid_r && !div_killed && div_finish && !div_hold) begin
        result_valid_r <= 1'b1;
      end else if (div_complete || result_killed) begin
        result_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (div_issue) begin
      div_entry_r.slot <= issue_slot;
      div_entry_r.step <= slot_step[issue_slot];
      div_entry_r.old  <= slot_data[issue_slot][SRC_OLD];
      div_entry_r.v0   <= slot_data[issue_slot][SRC_V0];
    end
    if (div_finish && !div_hold) begin
      result_entry_r <= div_entry_r;
      result_data_r  <= div_result;
    end
  end

  // write buffer
  always_comb begin
    wb_new.preg = pipe.pvd[pipe_step.dest[GEG_W-1:EG_W]];
    wb_new.eg = pipe_step.dest[EG_W-1:0];
    wb_new.tag = pipe.tag;
    wb_new.data = write_data;
    wb_new.slot = pipe_slot;
    wb_new.last = pipe_step.last;
    wb_new.write = pipe_step.writes;
    wb_push = compute && (pipe_step.writes || pipe.kind == KIND_MVXS);

    wb_pop = wb_valid_r[0] && (!wb_r[0].write || i_wgnt);
    for (int i = 0; i < WB_DEPTH; i++) begin
      wb_killed[i] = wb_valid_r[i] && killed(wb_r[i].tag);
    end

    wb_valid_nxt = '0;
    wb_nxt = wb_r;
    if (wb_valid_r[0] && !wb_pop && !wb_killed[0]) begin
      wb_valid_nxt[0] = 1'b1;
      if (wb_valid_r[1] && !wb_killed[1]) begin
        wb_valid_nxt[1] = 1'b1;
      end else if (wb_push) begin
        wb_valid_nxt[1] = 1'b1;
        wb_nxt[1] = wb_new;
      end
    end else if (wb_valid_r[1] && !wb_killed[1]) begin
      wb_valid_nxt[0] = 1'b1;
      wb_nxt[0] = wb_r[1];
      if (wb_push) begin
        wb_valid_nxt[1] = 1'b1;
        wb_nxt[1] = wb_new;
      end
    end else if (wb_push) begin
      wb_valid_nxt[0] = 1'b1;
      wb_nxt[0] = wb_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_valid_r <= '0;
    end else begin
      wb_valid_r <= wb_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_r <= wb_nxt;
  end

  assign o_wreq.valid = wb_valid_r[0] && wb_r[0].write;
  assign o_wreq.preg = wb_r[0].preg;
  assign o_wreq.eg = wb_r[0].eg;
  assign o_wreq.tag = wb_r[0].tag;
  assign o_wreq.data = wb_r[0].data;

  // reports, registered to keep the write grant off the path to the window
  always_comb begin
    slot_free = '0;
    rpt_nxt   = '0;
    if (slot_issue && slot_step[issue_slot].last) begin
      rpt_nxt.rdone_valid = 1'b1;
      rpt_nxt.rdone_tag   = slot_info[issue_slot].tag;
    end
    if (wb_pop && wb_r[0].last && !wb_killed[0]) begin
      rpt_nxt.done_valid = 1'b1;
      rpt_nxt.done_tag = wb_r[0].tag;
      rpt_nxt.done_vxsat = vxsat_r[wb_r[0].slot];
      slot_free[wb_r[0].slot] = 1'b1;
    end
    if (compute && pipe.kind == KIND_MVXS) begin
      rpt_nxt.st_valid = 1'b1;
      rpt_nxt.st_tag   = pipe.tag;
      case (pipe.sew)
        SEW8: rpt_nxt.st_data = {{24{pipe_data[SRC_VS2][7]}}, pipe_data[SRC_VS2][7:0]};
        SEW16: rpt_nxt.st_data = {{16{pipe_data[SRC_VS2][15]}}, pipe_data[SRC_VS2][15:0]};
        default: rpt_nxt.st_data = pipe_data[SRC_VS2][XLEN-1:0];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rpt_r <= '0;
    end else begin
      rpt_r <= rpt_nxt;
    end
  end

  assign o_rpt = rpt_r;

`ifndef SYNTHESIS
  a_disp_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_disp_valid && o_disp_ready |->
      alu_op_e'(i_disp_uop.u.op) inside {[ALU_ADD:ALU_MVXS]});
  a_wb_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_valid_r[1] |-> wb_valid_r[0]);
  a_wb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_push |->
      !(wb_valid_r[1] && !wb_killed[1] && wb_valid_r[0] && !wb_pop && !wb_killed[0]));
  logic wreq_waiting;
  logic [TAG_W+PREG_W+EG_W-1:0] wreq_target;
  assign wreq_waiting = o_wreq.valid && !i_wgnt && !killed(o_wreq.tag);
  assign wreq_target  = {o_wreq.tag, o_wreq.preg, o_wreq.eg};

  a_wreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wreq_waiting |=> o_wreq.valid && $stable(
      wreq_target
  ));
  for (genvar p = 0; p < NRP; p++) begin : g_read_return
    a_read_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rreq_r[p].valid && i_rgnt[p] |=>
        i_rvalid[p]);
  end
  a_active_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) compute && policy_active |->
      pipe_step.writes || pipe.kind inside {KIND_MASK, KIND_NARROW, KIND_MVXS});
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(chosen));
  a_issue_not_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_issue |-> !slot_kill[issue_slot]);
  a_div_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_issue |-> div_ready);
`endif

endmodule
