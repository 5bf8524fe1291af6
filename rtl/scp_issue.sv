module scp_issue
  import scp_pkg::*;
  import scp_issue_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_issue_valid,
    output logic                    o_issue_ready,
    input  logic      [   XLEN-1:0] i_issue_insn,
    input  logic      [   XLEN-1:0] i_issue_opa,
    input  logic      [   XLEN-1:0] i_issue_opb,
    output logic                    o_resp_valid,
    input  logic                    i_resp_ready,
    output logic                    o_resp_trap,
    output logic      [CAUSE_W-1:0] o_resp_cause,
    output logic      [   XLEN-1:0] o_resp_data,
    output logic                    o_dec_valid,
    input  logic                    i_dec_ready,
    output uop_t                    o_dec_uop,
    input  cmt_t                    i_cmt,
    output logic                    o_cmt_ready,
    input  rollback_t               i_rollback,
    input  logic                    i_win_unresp,
    input  logic                    i_sat_busy,
    input  logic                    i_vxsat_set,
    input  logic                    i_vxsat_pending,
    output logic                    o_vxsat_clear,
    output region_t   [NREGION-1:0] o_regions,
    input  buserr_t                 i_buserr,
    output logic                    o_irq_buserr,
    output logic                    o_busy
);

  localparam int unsigned IQ_PTR_W = $clog2(IQ_DEPTH);
  localparam int unsigned RQ_DEPTH = 4;
  localparam int unsigned RQ_PTR_W = $clog2(RQ_DEPTH);
  localparam int unsigned UNRESP_W = TAG_W;
  localparam int unsigned LQ_DEPTH = 4;
  localparam int unsigned LQ_PTR_W = $clog2(LQ_DEPTH);

  typedef struct packed {
    logic [XLEN-1:0] insn;
    logic [XLEN-1:0] opa;
    logic [XLEN-1:0] opb;
  } iq_entry_t;

  typedef struct packed {
    logic               trap;
    logic [CAUSE_W-1:0] cause;
    logic [XLEN-1:0]    data;
  } resp_t;

  // response given at decode, with the count of older instructions still to respond from the window
  typedef struct packed {
    logic                trap;
    logic [XLEN-1:0]     data;
    logic [UNRESP_W-1:0] ahead;
  } local_resp_t;

  logic rollback;

  assign rollback = i_rollback.valid;

  // issue queue
  iq_entry_t [IQ_DEPTH-1:0] iq_r;
  logic [IQ_PTR_W-1:0] iq_head_ptr;
  logic [IQ_PTR_W-1:0] iq_tail_ptr;
  logic iq_empty;
  logic iq_full;
  logic iq_push;
  logic iq_pop;
  logic block_r;
  logic release_r;
  logic iq_clear;

  assign o_issue_ready = i_rst_n && !block_r && !iq_full;
  assign iq_push = i_issue_valid && o_issue_ready;

  always_ff @(posedge i_clk) begin
    if (iq_push) iq_r[iq_tail_ptr] <= '{insn: i_issue_insn, opa: i_issue_opa, opb: i_issue_opb};
  end

  scp_issue_ptr #(
      .DEPTH(IQ_DEPTH)
  ) u_iq_ptr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(iq_clear),
      .i_push (iq_push),
      .i_pop  (iq_pop),
      .o_head (iq_head_ptr),
      .o_tail (iq_tail_ptr),
      .o_empty(iq_empty),
      .o_full (iq_full)
  );

  // Issue is blocked from a rollback, or from the decode of an illegal instruction, until the cycle
  // after the trap response is taken. Everything younger than the illegal instruction is flushed as
  // it is decoded, since its trap will discard it whatever the older instructions do.
  logic trap_taken;
  logic illegal_load;

  assign trap_taken = o_resp_valid && i_resp_ready && o_resp_trap;
  assign iq_clear   = rollback || illegal_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_r   <= 1'b0;
      release_r <= 1'b0;
    end else if (rollback || illegal_load) begin
      block_r   <= 1'b1;
      release_r <= 1'b0;
    end else if (release_r) begin
      block_r   <= 1'b0;
      release_r <= 1'b0;
    end else if (block_r && trap_taken) begin
      release_r <= 1'b1;
    end
  end

  // decode-time vector state
  vtype_t vtype_r;
  vlen_t vl_r;
  vlen_t vstart_r;

  // the head entry and its encoding class are loaded as the entry becomes the head, so decode starts
  // from flops rather than from the queue read and the class decode
  iq_entry_t head_r;
  insn_class_t head_class_r;
  logic head_valid;
  logic head_load;
  logic iq_single;
  logic [IQ_PTR_W-1:0] iq_second_ptr;
  iq_entry_t head_nxt;
  eew_log2_t head_sew;
  insn_class_t head_class_nxt;

  assign head_valid = !iq_empty;
  assign iq_second_ptr = iq_head_ptr + 1'b1;
  assign iq_single = head_valid && (iq_tail_ptr == iq_second_ptr);
  assign head_load = iq_pop || (iq_empty && iq_push);

  always_comb begin
    if (iq_empty || iq_single)
      head_nxt = '{insn: i_issue_insn, opa: i_issue_opa, opb: i_issue_opb};
    else head_nxt = iq_r[iq_second_ptr];
  end

  scp_issue_cls u_head_cls (
      .i_insn (head_nxt.insn),
      .i_sew  (head_sew),
      .o_class(head_class_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (head_load) begin
      head_r <= head_nxt;
      head_class_r <= head_class_nxt;
    end
  end

  vxrm_e vxrm;
  logic  rqsat_en;
  logic  dotovf_en;
  uop_t  vec_uop;
  logic  vec_legal;

  scp_issue_dec u_dec (
      .i_insn     (head_r.insn),
      .i_opa      (head_r.opa),
      .i_opb      (head_r.opb),
      .i_class    (head_class_r),
      .i_vtype    (vtype_r),
      .i_vl       (vl_r),
      .i_vstart   (vstart_r),
      .i_vxrm     (vxrm),
      .i_rqsat_en (rqsat_en),
      .i_dotovf_en(dotovf_en),
      .o_uop      (vec_uop),
      .o_legal    (vec_legal)
  );

  logic   vset_legal;
  vtype_t vset_vtype;
  vlen_t  vset_vl;

  scp_issue_vset u_vset (
      .i_insn (head_r.insn),
      .i_opa  (head_r.opa),
      .i_opb  (head_r.opb),
      .i_vl   (vl_r),
      .o_legal(vset_legal),
      .o_vtype(vset_vtype),
      .o_vl   (vset_vl)
  );

  logic csr_exec;
  logic csr_legal;
  logic csr_write;
  logic csr_wait_busy;
  logic [XLEN-1:0] csr_rdata;
  logic csr_vstart_we;
  vlen_t csr_vstart;

  scp_issue_csr u_csr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_insn         (head_r.insn),
      .i_opa          (head_r.opa),
      .i_exec         (csr_exec),
      .i_vtype        (vtype_r),
      .i_vl           (vl_r),
      .i_vstart       (vstart_r),
      .i_vxsat_set    (i_vxsat_set),
      .i_vxsat_pending(i_vxsat_pending),
      .o_vxsat_clear  (o_vxsat_clear),
      .i_buserr       (i_buserr),
      .o_legal        (csr_legal),
      .o_write        (csr_write),
      .o_wait_busy    (csr_wait_busy),
      .o_rdata        (csr_rdata),
      .o_vstart_we    (csr_vstart_we),
      .o_vstart       (csr_vstart),
      .o_vxrm         (vxrm),
      .o_rqsat_en     (rqsat_en),
      .o_dotovf_en    (dotovf_en),
      .o_regions      (o_regions),
      .o_irq_buserr   (o_irq_buserr)
  );

  // instruction classes
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic is_vset;
  logic is_vector;
  logic is_csr;

  assign opcode = head_r.insn[6:0];
  assign funct3 = head_r.insn[14:12];
  assign is_vset = (opcode == OPC_OP_V) && (funct3 == F3_OPCFG);
  assign is_vector = ((opcode == OPC_OP_V) && !is_vset) || (opcode == OPC_CUSTOM2) ||
      (opcode == OPC_LOAD_FP) || (opcode == OPC_STORE_FP);
  assign is_csr = (opcode == OPC_SYSTEM) && (funct3[1:0] != 2'b00);

  // the entry behind a vset{i}vl{i} is classed under the vtype that it sets
  always_comb begin
    if (head_valid && is_vset && vset_legal) head_sew = EEW8 + vset_vtype.vsew;
    else head_sew = EEW8 + vtype_r.vsew;
  end

  logic legal;

  always_comb begin
    if (is_vector) legal = vec_legal;
    else if (is_vset) legal = vset_legal;
    else if (is_csr) legal = csr_legal;
    else legal = 1'b0;
  end

  // ordering stalls
  logic dec_valid_r;
  uop_t dec_uop_r;
  logic [UNRESP_W-1:0] unresp_r;
  logic hold_r;
  logic older_unresp;
  logic older_sat;
  logic csr_stall;
  logic hold_stall;
  logic dec_open;
  logic dec_room;
  logic dec_load;
  logic dec_push;
  logic dec_take;
  logic local_resp;
  logic lq_full;
  logic lq_busy;

  assign older_unresp = dec_valid_r || (unresp_r != '0) || i_win_unresp || lq_busy;
  assign older_sat = older_unresp || i_sat_busy;
  assign csr_stall = is_csr && csr_legal && ((csr_write && older_unresp) ||
                                             (csr_wait_busy && older_sat));
  assign hold_stall = hold_r && older_unresp;

  // An instruction answered locally goes to the local queue and never to the decode register, so it
  // takes no window entry and does not wait for room in the window. Illegal instructions are among them.
  assign dec_take = dec_valid_r && i_dec_ready && !rollback;
  assign dec_open = head_valid && !csr_stall && !hold_stall && !rollback;
  assign dec_room = !dec_valid_r || i_dec_ready;
  assign dec_load = dec_open && (local_resp ? !lq_full : dec_room);
  assign dec_push = dec_load && !local_resp;
  assign iq_pop = dec_load;
  assign illegal_load = dec_load && !legal;

  // a CSR access always answers locally, so its write is gated here by the local-queue stall without
  // waiting for the vector legality checks behind local_resp
  assign csr_exec = dec_open && is_csr && !lq_full;

  // decoded uop
  uop_t uop;

  always_comb begin
    uop = vec_uop;
    if (!is_vector || !legal) begin
      uop.unit = UNIT_NONE;
      uop.rd_vs1 = 1'b0;
      uop.rd_vs2 = 1'b0;
      uop.rd_vs3 = 1'b0;
      uop.rd_vd = 1'b0;
      uop.wr_vd = 1'b0;
      uop.trappable = 1'b0;
      uop.result = 1'b0;
      uop.hold_vl = 1'b0;
      uop.ltrap = !legal;
      uop.lcause = legal ? '0 : CAUSE_ILLEGAL;
      if (!legal) uop.ldata = head_r.insn;
      else if (is_vset) uop.ldata = XLEN'(vset_vl);
      else uop.ldata = csr_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_valid_r <= 1'b0;
      hold_r <= 1'b0;
    end else if (rollback) begin
      dec_valid_r <= 1'b0;
      hold_r <= 1'b0;
    end else begin
      if (dec_push) dec_valid_r <= 1'b1;
      else if (dec_take) dec_valid_r <= 1'b0;
      if (dec_push) hold_r <= uop.hold_vl;
      else if (!older_unresp) hold_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_push) dec_uop_r <= uop;
  end

  // an instruction that goes to no unit is answered from decode, in order
  assign local_resp  = uop.unit == UNIT_NONE;

  assign o_dec_valid = dec_valid_r;
  assign o_dec_uop   = dec_uop_r;

  // instructions handed on and not yet responded to
  logic cmt_take;

  assign cmt_take = i_cmt.valid && o_cmt_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || rollback) begin
      unresp_r <= '0;
    end else begin
      unresp_r <= unresp_r + UNRESP_W'(dec_take) - UNRESP_W'(cmt_take);
    end
  end

  // local responses
  local_resp_t [LQ_DEPTH-1:0] lq_r;
  logic [LQ_PTR_W-1:0] lq_head_ptr;
  logic [LQ_PTR_W-1:0] lq_tail_ptr;
  logic lq_empty;
  logic lq_push;
  logic lq_pop;
  logic lq_first;
  logic [UNRESP_W-1:0] lq_ahead;

  assign lq_busy  = !lq_empty;
  assign lq_push  = dec_load && local_resp;
  assign lq_first = lq_busy && (lq_r[lq_head_ptr].ahead == '0);
  assign lq_ahead = unresp_r + UNRESP_W'(dec_valid_r) - UNRESP_W'(cmt_take);

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (cmt_take && lq_r[i].ahead != '0) lq_r[i].ahead <= lq_r[i].ahead - 1'b1;
    end
    if (lq_push) lq_r[lq_tail_ptr] <= '{trap: uop.ltrap, data: uop.ldata, ahead: lq_ahead};
  end

  scp_issue_ptr #(
      .DEPTH(LQ_DEPTH)
  ) u_lq_ptr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(rollback),
      .i_push (lq_push),
      .i_pop  (lq_pop),
      .o_head (lq_head_ptr),
      .o_tail (lq_tail_ptr),
      .o_empty(lq_empty),
      .o_full (lq_full)
  );

  // vtype, vl and vstart in program order
  logic  vset_load;
  logic  vector_load;
  vlen_t vstart_nxt;

  // dec_load taken apart by class, so that only vector_load waits for the legality checks
  assign vset_load = dec_open && is_vset && vset_legal && !lq_full;
  assign vector_load = dec_open && is_vector && vec_legal &&
      ((vec_uop.unit == UNIT_NONE) ? !lq_full : dec_room);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vtype_r <= VTYPE_RESET;
      vl_r <= '0;
    end else if (rollback) begin
      vtype_r <= i_rollback.vtype;
      vl_r <= i_rollback.vl;
    end else if (vset_load) begin
      vtype_r <= vset_vtype;
      vl_r <= vset_vl;
    end else if (cmt_take && i_cmt.vl_valid) begin
      vl_r <= i_cmt.vl;
    end
  end

  // the clear by a vector instruction is applied last, since it waits for the legality checks
  always_comb begin
    if (rollback) vstart_nxt = i_rollback.vstart;
    else if (vset_load) vstart_nxt = '0;
    else if (csr_vstart_we) vstart_nxt = csr_vstart;
    else vstart_nxt = vstart_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) vstart_r <= '0;
    else if (vector_load) vstart_r <= '0;
    else vstart_r <= vstart_nxt;
  end

  // response queue
  resp_t [RQ_DEPTH-1:0] rq_r;
  logic [RQ_PTR_W-1:0] rq_head_ptr;
  logic [RQ_PTR_W-1:0] rq_tail_ptr;
  logic rq_empty;
  logic rq_full;
  logic rq_pop;

  logic rq_room;
  logic rq_push;

  // a local response whose older instructions have all responded goes ahead of the window
  assign rq_room = !rq_full;
  assign o_cmt_ready = rq_room && !lq_first;
  assign lq_pop = rq_room && lq_first;
  assign rq_push = cmt_take || lq_pop;
  assign rq_pop = o_resp_valid && i_resp_ready;

  resp_t local_head;

  always_comb begin
    local_head.trap  = lq_r[lq_head_ptr].trap;
    local_head.cause = local_head.trap ? CAUSE_ILLEGAL : '0;
    local_head.data  = lq_r[lq_head_ptr].data;
  end

  // entries are reset so that the response outputs are known from reset on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rq_r <= '0;
    else if (cmt_take)
      rq_r[rq_tail_ptr] <= '{trap: i_cmt.trap, cause: i_cmt.cause, data: i_cmt.data};
    else if (lq_pop) rq_r[rq_tail_ptr] <= local_head;
  end

  scp_issue_ptr #(
      .DEPTH(RQ_DEPTH)
  ) u_rq_ptr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_push (rq_push),
      .i_pop  (rq_pop),
      .o_head (rq_head_ptr),
      .o_tail (rq_tail_ptr),
      .o_empty(rq_empty),
      .o_full (rq_full)
  );

  resp_t rq_head;

  assign rq_head = rq_r[rq_head_ptr];
  assign o_resp_valid = i_rst_n && !rq_empty;
  assign o_resp_trap = rq_head.trap;
  assign o_resp_cause = rq_head.cause;
  assign o_resp_data = rq_head.data;

  assign o_busy = head_valid || dec_valid_r || lq_busy || !rq_empty;

`ifndef SYNTHESIS
  eew_log2_t   check_sew;
  insn_class_t check_class;

  assign check_sew = EEW8 + vtype_r.vsew;

  scp_issue_cls u_check_cls (
      .i_insn (head_r.insn),
      .i_sew  (check_sew),
      .o_class(check_class)
  );

  // head register
  a_head_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid |-> head_r == iq_r[iq_head_ptr]);
  a_head_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid |-> head_class_r == check_class);

  // handshakes
  a_dec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_dec_valid && !i_dec_ready && !rollback |=> o_dec_valid && $stable(
      o_dec_uop
  ));
  a_resp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_resp_valid && !i_resp_ready |=> o_resp_valid && $stable(
      {o_resp_trap, o_resp_cause, o_resp_data}
  ));
  a_resp_clear_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_resp_valid && !o_resp_trap |-> o_resp_cause == '0);

  // queues
  a_lq_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lq_push |-> lq_ahead <= unresp_r + UNRESP_W'(dec_valid_r));
  a_rq_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cmt_take && lq_pop));

  // commits and rollback
  a_cmt_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmt.valid |-> unresp_r != '0);
  a_rollback_on_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rollback |-> cmt_take && i_cmt.trap);
  a_local_younger_than_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rollback |-> !lq_first);
  a_blocked_after_trap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rollback |=> !o_issue_ready);
  a_trap_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trap_taken |=> !o_issue_ready ##1 !block_r);

  // ordering
  a_csr_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      csr_exec && csr_legal && csr_write |-> !dec_valid_r && (unresp_r == '0) && !i_win_unresp &&
      !lq_busy);
  a_vl_update_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmt_take && i_cmt.vl_valid |-> !vset_load);
  a_vstart_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vstart_r < vlen_t'(VLEN));
  a_hold_vl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r && older_unresp |-> !dec_load);
  a_vstart_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vector_load |=> vstart_r == '0);
  a_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) block_r |-> !o_issue_ready);

  // decoded uops
  a_unit_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_load && (uop.unit != UNIT_NONE) |-> is_vector && vec_legal && !uop.ltrap);
  a_local_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_load && (uop.unit == UNIT_NONE) |-> !uop.wr_vd && !uop.rd_vd && !uop.trappable &&
      !uop.result && !uop.hold_vl);
  a_group_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_load && uop.wr_vd |-> (uop.nreg_vd != '0) && (uop.nreg_vd <= 4'(MAX_GRP)) &&
      ({1'b0, uop.vd} + {2'b00, uop.nreg_vd} <= 6'(NARCH)));
  a_trap_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_load && uop.ltrap |-> uop.lcause == CAUSE_ILLEGAL && uop.ldata == head_r.insn);
  a_unresp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unresp_r <= UNRESP_W'(WIN + 2));
  a_dec_window_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_valid_r |-> dec_uop_r.unit != UNIT_NONE && !dec_uop_r.ltrap);
  a_local_one_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lq_push |-> !dec_push && !lq_full);

  // illegal instructions
  logic check_illegal_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || rollback || trap_taken) check_illegal_r <= 1'b0;
    else if (illegal_load) check_illegal_r <= 1'b1;
  end

  a_illegal_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dec_load && !legal |-> lq_push && !dec_push && uop.ltrap);
  a_illegal_stops_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_illegal_r |-> !head_valid && !dec_load && block_r);
  a_illegal_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lq_pop && lq_r[lq_head_ptr].trap |-> (unresp_r == '0) && !dec_valid_r &&
      (lq_head_ptr + 1'b1 == lq_tail_ptr));
  a_illegal_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) illegal_load |=> $stable(
      {vstart_r, vl_r, vtype_r}
  ));
`endif

endmodule
