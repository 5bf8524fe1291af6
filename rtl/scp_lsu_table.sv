module scp_lsu_table
  import scp_pkg::*;
  import scp_lsu_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_disp_valid,
    output logic                        o_disp_ready,
    // only the memory fields of the uop are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ruop_t                       i_disp_uop,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kill_t                       i_kill,
    input  tag_t                        i_cmt_tag,
    output logic                        o_chk_valid,
    output lsu_idx_t                    o_chk_idx,
    output lsu_entry_t                  o_chk_entry,
    output lsu_group_t                  o_chk_pvs2,
    input  logic                        i_chk_advance,
    input  logic                        i_res_valid,
    input  lsu_idx_t                    i_res_idx,
    input  logic                        i_res_fault,
    input  logic                        i_res_trap,
    input  vlen_t                       i_res_cut,
    input  logic       [AXI_ADDR_W-1:0] i_res_last,
    input  logic                        i_res_empty,
    input  logic                        i_res_defer,
    input  lsu_kept_t                   i_res_kept,
    output logic                        o_res_early,
    output lsu_view_t                   o_ar_view,
    output logic                        o_ar_take,
    input  logic                        i_ar_next,
    input  logic                        i_ar_start,
    input  lsu_order_t                  i_ar_order,
    output lsu_view_t                   o_fe_view,
    output lsu_group_t                  o_fe_pvd_old,
    output logic                        o_fe_take,
    input  logic                        i_fe_next,
    output lsu_view_t                   o_dr_view,
    output lsu_group_t                  o_dr_pvd,
    output logic                        o_dr_take,
    output logic                        o_dr_bare,
    input  logic                        i_dr_next,
    output lsu_view_t                   o_ahead_view,
    output lsu_group_t                  o_ahead_pvd,
    output lsu_order_t                  o_ahead_order,
    output logic                        o_ahead_take,
    input  logic                        i_ahead_next,
    input  logic                        i_ahead_busy,
    input  logic                        i_ld_done_valid,
    input  lsu_idx_t                    i_ld_done_idx,
    output lsu_view_t                   o_st_view,
    output lsu_group_t                  o_st_pvd_old,
    output logic                        o_st_take,
    input  logic                        i_st_next,
    input  logic                        i_bdone,
    input  lsu_idx_t                    i_bdone_idx,
    input  logic                        i_el_free,
    input  logic                        i_ld_idle,
    input  logic                        i_st_idle,
    output lsu_idx_t                    o_head_idx,
    output tag_t                        o_head_tag,
    output logic                        o_el_start_r,
    output logic                        o_el_store_r,
    output lsu_entry_t                  o_el_entry_r,
    output lsu_regs_t                   o_el_regs_r,
    input  logic                        i_el_chk_take,
    input  logic                        i_el_chk_fault,
    input  logic                        i_el_chk_trap,
    input  vlen_t                       i_el_chk_elem,
    input  logic                        i_el_go,
    input  logic                        i_el_issued,
    input  logic                        i_el_bdone,
    input  logic                        i_el_ld_done,
    input  logic       [ LSU_DEPTH-1:0] i_rdone_sent,
    input  logic       [ LSU_DEPTH-1:0] i_done_sent,
    output logic       [ LSU_DEPTH-1:0] o_live,
    output logic       [ LSU_DEPTH-1:0] o_killed,
    output logic       [ LSU_DEPTH-1:0] o_checked,
    output logic       [ LSU_DEPTH-1:0] o_ld_done,
    output logic       [ LSU_DEPTH-1:0] o_store,
    output logic       [ LSU_DEPTH-1:0] o_vm,
    output tag_t       [ LSU_DEPTH-1:0] o_tags,
    output logic                        o_empty,
    output logic                        o_disp_take,
    output lsu_idx_t                    o_disp_idx
);

  localparam int unsigned DEPTH = LSU_DEPTH;
  localparam int unsigned BYTE_W = LSU_BYTE_W;

  typedef lsu_idx_t idx_t;
  typedef lsu_ptr_t ptr_t;
  typedef lsu_pos_t pos_t;
  typedef lsu_entry_t entry_t;
  typedef lsu_regs_t regs_t;
  typedef lsu_view_t view_t;

  logic [DEPTH-1:0] checked_r;
  logic [DEPTH-1:0] ld_done_r;
  logic [DEPTH-1:0] st_done_r;
  logic [DEPTH-1:0] b_done_r;
  logic [DEPTH-1:0] st_go_r;
  logic [DEPTH-1:0] responded_r;
  logic [DEPTH-1:0] el_started_r;
  logic [DEPTH-1:0] bare_r;
  logic [DEPTH-1:0] ahead_done_r;

  ptr_t             head_r;
  ptr_t             tail_r;
  ptr_t             chk_r;
  ptr_t             ar_r;
  ptr_t             fe_r;
  ptr_t             dr_r;
  ptr_t             st_r;
  ptr_t             ahead_r;
  ptr_t             count;
  ptr_t             keep;
  logic [DEPTH-1:0] entry_live;
  logic [DEPTH-1:0] entry_killed;
  ptr_t             entry_rel    [DEPTH];
  logic [DEPTH-1:0] entry_store;
  logic [DEPTH-1:0] entry_empty;
  logic [DEPTH-1:0] entry_vm;
  tag_t [DEPTH-1:0] entry_tags;

  function automatic view_t view_of(ptr_t ptr, ptr_t tail, entry_t e, logic checked);
    view_t v;
    v.present = ptr != tail;
    v.idx = idx_t'(ptr);
    v.e = e;
    v.checked = checked;
    v.off = e.base[4:0];
    v.beat_first = e.lo[AXI_ADDR_W-1:5];
    v.beat_last = e.last[AXI_ADDR_W-1:5];
    v.pos_first = pos_t'(e.lo[AXI_ADDR_W-1:5] - e.base[AXI_ADDR_W-1:5]);
    v.pos_last = pos_t'(e.last[AXI_ADDR_W-1:5] - e.base[AXI_ADDR_W-1:5]);
    v.byte_lo = BYTE_W'(e.vstart) << e.wshift;
    v.byte_hi = BYTE_W'(e.cut) << e.wshift;
    v.vl = (e.fault && !e.trap) ? e.cut : e.evl;
    return v;
  endfunction

  // each pipeline reads only its own fields of a view
  /* verilator lint_off UNUSEDSIGNAL */
  view_t chk_view;
  view_t ar_view;
  view_t fe_view;
  view_t dr_view;
  view_t st_view;
  view_t ahead_view;
  /* verilator lint_on UNUSEDSIGNAL */

  // entry banks, picked by the upper index bits
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_ENTRIES = DEPTH / BANKS;
  localparam int unsigned SLOT_W = $clog2(BANK_ENTRIES);
  localparam int unsigned BANK_W = LSU_IDX_W - SLOT_W;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [BANK_W-1:0] bank_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic slot_t slot_of(idx_t idx);
    return idx[SLOT_W-1:0];
  endfunction

  function automatic bank_t bank_of(idx_t idx);
    return idx[LSU_IDX_W-1:SLOT_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  entry_t                 bank_chk_entry  [BANKS];
  lsu_group_t             bank_chk_pvs2   [BANKS];
  entry_t                 bank_ar_entry   [BANKS];
  entry_t                 bank_fe_entry   [BANKS];
  lsu_group_t             bank_fe_pvd_old [BANKS];
  entry_t                 bank_dr_entry   [BANKS];
  lsu_group_t             bank_dr_pvd     [BANKS];
  entry_t                 bank_st_entry   [BANKS];
  lsu_group_t             bank_st_pvd_old [BANKS];
  entry_t                 bank_ahead_entry[BANKS];
  lsu_group_t             bank_ahead_pvd  [BANKS];
  lsu_order_t             bank_ahead_order[BANKS];
  entry_t                 bank_head_entry [BANKS];
  regs_t                  bank_head_regs  [BANKS];
  logic       [BANKS-1:0] bank_res_store;
  logic       [BANKS-1:0] bank_res_early;
  logic       [DEPTH-1:0] meets_ar;
  logic       [DEPTH-1:0] meets_st;

  idx_t                   chk_idx;
  idx_t                   ar_idx;
  idx_t                   fe_idx;
  idx_t                   dr_idx;
  idx_t                   st_idx;
  idx_t                   ahead_idx;
  lsu_group_t             chk_pvs2;
  lsu_group_t             ahead_pvd;
  lsu_order_t             ahead_order;
  regs_t                  head_regs;
  logic                   res_store;

  assign chk_idx = idx_t'(chk_r);
  assign ar_idx = idx_t'(ar_r);
  assign fe_idx = idx_t'(fe_r);
  assign dr_idx = idx_t'(dr_r);
  assign st_idx = idx_t'(st_r);
  assign ahead_idx = idx_t'(ahead_r);

  assign chk_view = view_of(chk_r, tail_r, bank_chk_entry[bank_of(chk_idx)], checked_r[chk_idx]);
  assign ar_view = view_of(ar_r, tail_r, bank_ar_entry[bank_of(ar_idx)], checked_r[ar_idx]);
  assign fe_view = view_of(fe_r, tail_r, bank_fe_entry[bank_of(fe_idx)], checked_r[fe_idx]);
  assign dr_view = view_of(dr_r, tail_r, bank_dr_entry[bank_of(dr_idx)], checked_r[dr_idx]);
  assign st_view = view_of(st_r, tail_r, bank_st_entry[bank_of(st_idx)], checked_r[st_idx]);
  assign ahead_view = view_of(
      ahead_r, tail_r, bank_ahead_entry[bank_of(ahead_idx)], checked_r[ahead_idx]
  );

  assign chk_pvs2 = bank_chk_pvs2[bank_of(chk_idx)];
  assign ahead_pvd = bank_ahead_pvd[bank_of(ahead_idx)];
  assign ahead_order = bank_ahead_order[bank_of(ahead_idx)];
  assign res_store = bank_res_store[bank_of(i_res_idx)];
  assign o_res_early = bank_res_early[bank_of(i_res_idx)];

  assign count = tail_r - head_r;

  // entry ages
  always_comb begin
    keep = '0;
    for (int j = 0; j < DEPTH; j++) begin
      entry_rel[j] = ptr_t'(idx_t'(idx_t'(j) - idx_t'(head_r)));
      entry_live[j] = entry_rel[j] < count;
      // Compare tags only while the entry has not responded. A responded load can wait here
      // behind an older store's B long after its window entry retired and its tag was reused.
      entry_killed[j] = entry_live[j] && !responded_r[j] && !st_go_r[j] && i_kill.valid &&
          tag_older(i_kill.tag, entry_tags[j]);
      if (entry_live[j] && !entry_killed[j]) begin
        keep = keep + 1'b1;
      end
    end
  end

  // ordering against older accesses
  logic ar_blocked;
  logic st_blocked;
  logic st_commit_ok;
  logic [DEPTH-1:0] before_ar;
  logic [DEPTH-1:0] before_st;
  logic [DEPTH-1:0] store_open;
  logic [DEPTH-1:0] load_open;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      before_ar[j]  = entry_live[j] && entry_rel[j] < ar_r - head_r;
      before_st[j]  = entry_live[j] && entry_rel[j] < st_r - head_r;
      store_open[j] = entry_store[j] && !b_done_r[j] && !entry_empty[j];
      load_open[j]  = !entry_store[j] && !ld_done_r[j] && !entry_empty[j];
    end
  end

  assign ar_blocked   = |(before_ar & store_open & meets_ar);
  assign st_blocked   = |(before_st & load_open & meets_st);

  assign st_commit_ok = !tag_older(i_cmt_tag, st_view.e.tag);

  // The checker works on a copy of its entry taken a cycle ahead, so that the table read and the
  // region compare sit in different cycles. The copy is not used in the cycle after the pointer moves.
  entry_t chk_entry_r;
  lsu_group_t chk_pvs2_r;
  idx_t chk_idx_r;
  logic chk_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_valid_r <= 1'b0;
    end else begin
      chk_valid_r <= chk_view.present && !entry_killed[chk_view.idx] && !i_chk_advance;
    end
  end

  always_ff @(posedge i_clk) begin
    chk_entry_r <= chk_view.e;
    chk_pvs2_r  <= chk_pvs2;
    chk_idx_r   <= chk_view.idx;
  end

  // pipeline starts
  assign o_ar_take = ar_view.present && ar_view.checked && !ar_view.e.store && !ar_view.e.empty &&
      !ar_view.e.elem && !ar_blocked;
  assign o_fe_take = fe_view.present && fe_view.checked && !fe_view.e.store && !fe_view.e.elem &&
      !bare_r[fe_view.idx];
  assign o_dr_take = dr_view.present && dr_view.checked && !dr_view.e.store && !dr_view.e.elem &&
      !ahead_done_r[dr_view.idx] && !(dr_r == ahead_r && i_ahead_busy);

  // out-of-order drain pointer
  // It stops at the first bare load past the drain pointer whose bursts have all been requested, and
  // never starts the load at the drain pointer, so no load is drained by both sequencers.
  logic       ahead_issued;
  logic       ahead_fits;
  logic       ahead_move;
  ptr_t       ahead_nxt;
  ptr_t       dr_nxt;
  logic       ahead_copy_valid_r;
  view_t      ahead_copy_r;
  lsu_group_t ahead_pvd_r;
  lsu_order_t ahead_first_r;

  assign ahead_issued = ahead_view.present && ahead_r - head_r < ar_r - head_r;
  assign ahead_fits = ahead_view.checked && !ahead_view.e.store && !ahead_view.e.elem &&
      !ahead_view.e.empty && bare_r[ahead_view.idx];
  assign ahead_move = ahead_view.present && ((ahead_r == dr_r && !i_ahead_busy) ||
      (ahead_issued && (!ahead_fits || ahead_done_r[ahead_view.idx])));

  // The sequencer works on a copy of its entry taken a cycle ahead, which keeps the table read off
  // its reorder-buffer lookup. A copy is used only while the pointer stays on its entry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_copy_valid_r <= 1'b0;
    end else begin
      ahead_copy_valid_r <= ahead_issued && ahead_fits && ahead_nxt == ahead_r &&
          !entry_killed[ahead_view.idx];
    end
  end

  always_ff @(posedge i_clk) begin
    ahead_copy_r  <= ahead_view;
    ahead_pvd_r   <= ahead_pvd;
    ahead_first_r <= ahead_order;
  end

  assign o_ahead_take = ahead_copy_valid_r && !ahead_done_r[ahead_copy_r.idx] &&
      (ahead_r != dr_r || i_ahead_busy);

  // store start
  logic st_kill_now;

  // a store killed in the cycle it would start never starts
  assign st_kill_now = i_kill.valid && tag_older(i_kill.tag, st_view.e.tag);
  assign o_st_take = st_view.present && st_view.checked && st_view.e.store && !st_view.e.elem &&
      (st_go_r[st_view.idx] || (st_commit_ok && !st_blocked && !st_kill_now));

  // element engine start, on the entry at the head once everything older has finished
  idx_t   head_idx;
  entry_t head_entry;
  logic   el_start;
  logic   el_start_r;
  logic   el_store_r;
  logic   head_kill;
  entry_t el_entry_r;
  regs_t  el_regs_r;

  assign head_idx = idx_t'(head_r);
  assign head_entry = bank_head_entry[bank_of(head_idx)];
  assign head_regs = bank_head_regs[bank_of(head_idx)];
  assign el_start = count != '0 && head_entry.elem && checked_r[head_idx] &&
      !entry_killed[head_idx] && !el_started_r[head_idx] && i_el_free && !el_start_r &&
      (head_entry.store ? i_st_idle : i_ld_idle);

  // The engine takes its access from a register one cycle after the start, to keep the table
  // read off its walk and address paths.
  assign head_kill = i_kill.valid && tag_older(i_kill.tag, head_entry.tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      el_store_r <= 1'b0;
      el_start_r <= 1'b0;
    end else begin
      el_start_r <= el_start && !head_kill;
      if (el_start) begin
        el_store_r <= head_entry.store;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (el_start) begin
      el_entry_r <= head_entry;
      el_regs_r  <= head_regs;
    end
  end

  // pointer moves: each pipeline passes over entries of the other kind
  logic head_retire;
  logic chk_move;
  logic ar_move;
  logic fe_move;
  logic dr_move;
  logic st_move;

  assign head_retire = count != '0 && checked_r[head_idx] && !entry_killed[head_idx] &&
      i_rdone_sent[head_idx] && i_done_sent[head_idx] && (head_entry.store ?
      (st_done_r[head_idx] && b_done_r[head_idx]) : ld_done_r[head_idx]);
  assign chk_move = i_chk_advance;
  assign ar_move = ar_view.present && ar_view.checked && (ar_view.e.elem ?
      (ar_view.e.store || ld_done_r[ar_view.idx]) :
      (ar_view.e.store || ar_view.e.empty || i_ar_next));
  assign fe_move = fe_view.present && fe_view.checked && (fe_view.e.elem ?
      (fe_view.e.store || ld_done_r[fe_view.idx]) :
      (fe_view.e.store || bare_r[fe_view.idx] || i_fe_next));
  assign dr_move = dr_view.present && dr_view.checked && (dr_view.e.elem ?
      (dr_view.e.store || ld_done_r[dr_view.idx]) :
      (dr_view.e.store || ahead_done_r[dr_view.idx] || i_dr_next));
  assign st_move = st_view.present && st_view.checked && (st_view.e.elem ?
      (!st_view.e.store || (st_done_r[st_view.idx] && b_done_r[st_view.idx])) :
      (!st_view.e.store || i_st_next));

  // The move comes late from the store and read pipelines, so both outcomes are clamped first and
  // the move selects between them last.
  function automatic ptr_t clamp(ptr_t ptr, logic move, ptr_t head, ptr_t kept, logic kill);
    ptr_t stay;
    ptr_t step;
    stay = ptr;
    step = ptr + 1'b1;
    if (kill && stay - head > kept) begin
      stay = head + kept;
    end
    if (kill && step - head > kept) begin
      step = head + kept;
    end
    return move ? step : stay;
  endfunction

  always_comb begin
    dr_nxt = clamp(dr_r, dr_move, head_r, keep, i_kill.valid);
    ahead_nxt = clamp(ahead_r, ahead_move, head_r, keep, i_kill.valid);
  end

  // dispatch
  entry_t disp_entry;
  logic disp_take;
  idx_t disp_idx;
  logic [AXI_ADDR_W:0] disp_lo;
  logic [AXI_ADDR_W:0] disp_end;
  logic signed [3:0] disp_emul;
  logic [AXI_ADDR_W-1:0] disp_field_bytes;

  assign o_disp_ready = count != ptr_t'(DEPTH) && i_rst_n;
  assign disp_take = i_disp_valid && o_disp_ready;

  // Dispatch writes at the tail register rather than at head plus kept entries, to keep the kill
  // off o_disp_idx. Nothing is dispatched in a kill cycle, since every load and store up to the
  // trapping instruction can trap and has responded, which it does only after its dispatch.
  assign disp_idx = idx_t'(tail_r);

  always_comb begin
    disp_entry = '0;
    disp_entry.tag = i_disp_uop.tag;
    disp_entry.store = i_disp_uop.u.op == OP_W'(LSU_STORE);
    disp_entry.ff = i_disp_uop.u.lsu_mode == LSU_FF;
    disp_entry.mask_layout = i_disp_uop.u.lsu_mode == LSU_MASK;
    disp_entry.eew = i_disp_uop.u.eew_vd;
    case (i_disp_uop.u.eew_vd)
      SEW8: disp_entry.wshift = 2'd0;
      SEW16: disp_entry.wshift = 2'd1;
      default: disp_entry.wshift = 2'd2;
    endcase
    disp_entry.base = i_disp_uop.u.scalar;
    disp_entry.vstart = i_disp_uop.u.vstart;
    disp_entry.evl = i_disp_uop.u.evl;
    disp_entry.vm = i_disp_uop.u.vm;
    disp_entry.vta = i_disp_uop.u.vtype.vta;
    disp_entry.vma = i_disp_uop.u.vtype.vma;
    disp_entry.egs = pos_t'({i_disp_uop.u.nreg_vd, 2'b00});
    disp_entry.pv0 = i_disp_uop.pv0;
    disp_lo = {1'b0, i_disp_uop.u.scalar} +
        (AXI_ADDR_W + 1)'(BYTE_W'(i_disp_uop.u.vstart) << disp_entry.wshift);
    disp_entry.lo = disp_lo[AXI_ADDR_W-1:0];
    disp_entry.lo_wrap = disp_lo[AXI_ADDR_W];
    disp_end = {1'b0, i_disp_uop.u.scalar} +
        (AXI_ADDR_W + 1)'(BYTE_W'(i_disp_uop.u.evl) << disp_entry.wshift) - 1'b1;
    disp_entry.last = disp_end[AXI_ADDR_W-1:0];
    disp_entry.wrap = disp_end[AXI_ADDR_W];
    disp_entry.cut = i_disp_uop.u.evl;
    disp_entry.empty = i_disp_uop.u.vstart >= i_disp_uop.u.evl;

    // strided, indexed and segment accesses go element by element
    disp_entry.indexed = i_disp_uop.u.lsu_mode == LSU_INDEXED_U ||
        i_disp_uop.u.lsu_mode == LSU_INDEXED_O;
    disp_entry.nf = i_disp_uop.u.nf;
    disp_entry.elem = disp_entry.indexed || i_disp_uop.u.lsu_mode == LSU_STRIDED ||
        ((i_disp_uop.u.lsu_mode == LSU_UNIT || i_disp_uop.u.lsu_mode == LSU_FF) &&
         i_disp_uop.u.nf != '0);
    case (i_disp_uop.u.eew_vs2)
      SEW8: disp_entry.ishift = 2'd0;
      SEW16: disp_entry.ishift = 2'd1;
      default: disp_entry.ishift = 2'd2;
    endcase
    disp_emul = $signed({i_disp_uop.u.vtype.vlmul[2], i_disp_uop.u.vtype.vlmul}) +
        $signed({2'b00, disp_entry.wshift}) - $signed({1'b0, i_disp_uop.u.vtype.vsew});
    disp_entry.rlog = (disp_emul > 4'sd0) ? 2'(disp_emul) : 2'd0;
    disp_field_bytes = AXI_ADDR_W'({1'b0, i_disp_uop.u.nf} + 4'd1) << disp_entry.wshift;
    disp_entry.stride = (i_disp_uop.u.lsu_mode == LSU_STRIDED) ? i_disp_uop.u.opb :
        disp_field_bytes;

    // base alignment, and for a strided access the stride's as well, known before the check
    disp_entry.aligned = (((disp_entry.elem ? disp_entry.stride : '0) | disp_entry.base) &
        ((AXI_ADDR_W'(1) << disp_entry.wshift) - 1'b1)) == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      chk_r <= '0;
      ar_r <= '0;
      fe_r <= '0;
      dr_r <= '0;
      st_r <= '0;
      ahead_r <= '0;
      checked_r <= '0;
      el_started_r <= '0;
      bare_r <= '0;
      ahead_done_r <= '0;
      ld_done_r <= '0;
      st_done_r <= '0;
      b_done_r <= '0;
      st_go_r <= '0;
      responded_r <= '0;
    end else begin
      head_r <= head_r + ptr_t'(head_retire);
      tail_r <= head_r + keep + ptr_t'(disp_take);
      chk_r <= clamp(chk_r, chk_move, head_r, keep, i_kill.valid);
      ar_r <= clamp(ar_r, ar_move, head_r, keep, i_kill.valid);
      fe_r <= clamp(fe_r, fe_move, head_r, keep, i_kill.valid);
      dr_r <= dr_nxt;
      st_r <= clamp(st_r, st_move, head_r, keep, i_kill.valid);
      ahead_r <= ahead_nxt;

      // responded, sampled while the tag is still live
      for (int j = 0; j < DEPTH; j++) begin
        if (entry_live[j] && tag_older(entry_tags[j], i_cmt_tag)) begin
          responded_r[j] <= 1'b1;
        end
      end

      // completion flags
      if (i_res_valid) begin
        checked_r[i_res_idx] <= 1'b1;
        if (res_store && i_res_empty) begin
          b_done_r[i_res_idx] <= 1'b1;
        end
      end
      if (i_ld_done_valid) begin
        ld_done_r[i_ld_done_idx] <= 1'b1;
      end
      if (i_res_valid) begin
        bare_r[i_res_idx] <= o_res_early;
      end
      if (i_ahead_next) begin
        ahead_done_r[ahead_copy_r.idx] <= 1'b1;
      end
      if (o_st_take) begin
        st_go_r[st_view.idx] <= 1'b1;
      end
      if (i_st_next) begin
        st_done_r[st_view.idx] <= 1'b1;
      end
      if (i_bdone) begin
        b_done_r[i_bdone_idx] <= 1'b1;
      end
      if (el_start) begin
        el_started_r[head_idx] <= 1'b1;
      end
      if (i_el_go) begin
        st_go_r[head_idx] <= 1'b1;
      end
      if (i_el_issued) begin
        st_done_r[head_idx] <= 1'b1;
      end
      if (i_el_bdone) begin
        b_done_r[head_idx] <= 1'b1;
      end
      if (i_el_ld_done) begin
        ld_done_r[head_idx] <= 1'b1;
      end
      if (disp_take) begin
        el_started_r[disp_idx] <= 1'b0;
        checked_r[disp_idx] <= 1'b0;
        ld_done_r[disp_idx] <= 1'b0;
        st_done_r[disp_idx] <= 1'b0;
        b_done_r[disp_idx] <= 1'b0;
        st_go_r[disp_idx] <= 1'b0;
        responded_r[disp_idx] <= 1'b0;
        bare_r[disp_idx] <= 1'b0;
        ahead_done_r[disp_idx] <= 1'b0;
      end
    end
  end

  // entry storage
  regs_t disp_regs;

  assign disp_regs = '{pvd: i_disp_uop.pvd, pvd_old: i_disp_uop.pvd_old, pvs2: i_disp_uop.pvs2};

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    scp_lsu_table_bank #(
        .ENTRIES(BANK_ENTRIES)
    ) u_bank (
        .i_clk         (i_clk),
        .i_disp_take   (disp_take && bank_of(disp_idx) == bank_t'(b)),
        .i_disp_slot   (slot_of(disp_idx)),
        .i_disp_entry  (disp_entry),
        .i_disp_regs   (disp_regs),
        .i_res_valid   (i_res_valid && bank_of(i_res_idx) == bank_t'(b)),
        .i_res_slot    (slot_of(i_res_idx)),
        .i_res_fault   (i_res_fault),
        .i_res_trap    (i_res_trap),
        .i_res_cut     (i_res_cut),
        .i_res_last    (i_res_last),
        .i_res_empty   (i_res_empty),
        .i_res_defer   (i_res_defer),
        .i_res_kept    (i_res_kept),
        .o_res_store   (bank_res_store[b]),
        .o_res_early   (bank_res_early[b]),
        .i_el_chk_take (i_el_chk_take && bank_of(head_idx) == bank_t'(b)),
        .i_el_chk_fault(i_el_chk_fault),
        .i_el_chk_trap (i_el_chk_trap),
        .i_el_chk_elem (i_el_chk_elem),
        .i_ar_start    (i_ar_start && bank_of(ar_idx) == bank_t'(b)),
        .i_ar_order    (i_ar_order),
        .i_chk_slot    (slot_of(chk_idx)),
        .o_chk_entry   (bank_chk_entry[b]),
        .o_chk_pvs2    (bank_chk_pvs2[b]),
        .i_ar_slot     (slot_of(ar_idx)),
        .o_ar_entry    (bank_ar_entry[b]),
        .i_fe_slot     (slot_of(fe_idx)),
        .o_fe_entry    (bank_fe_entry[b]),
        .o_fe_pvd_old  (bank_fe_pvd_old[b]),
        .i_dr_slot     (slot_of(dr_idx)),
        .o_dr_entry    (bank_dr_entry[b]),
        .o_dr_pvd      (bank_dr_pvd[b]),
        .i_st_slot     (slot_of(st_idx)),
        .o_st_entry    (bank_st_entry[b]),
        .o_st_pvd_old  (bank_st_pvd_old[b]),
        .i_ahead_slot  (slot_of(ahead_idx)),
        .o_ahead_entry (bank_ahead_entry[b]),
        .o_ahead_pvd   (bank_ahead_pvd[b]),
        .o_ahead_order (bank_ahead_order[b]),
        .i_head_slot   (slot_of(head_idx)),
        .o_head_entry  (bank_head_entry[b]),
        .o_head_regs   (bank_head_regs[b]),
        .i_ar_lo       (ar_view.e.lo),
        .i_ar_last     (ar_view.e.last),
        .i_ar_wide     (ar_view.e.wrap || ar_view.e.elem),
        .i_st_lo       (st_view.e.lo),
        .i_st_last     (st_view.e.last),
        .i_st_wide     (st_view.e.wrap || st_view.e.elem),
        .o_meets_ar    (meets_ar[b*BANK_ENTRIES+:BANK_ENTRIES]),
        .o_meets_st    (meets_st[b*BANK_ENTRIES+:BANK_ENTRIES]),
        .o_store       (entry_store[b*BANK_ENTRIES+:BANK_ENTRIES]),
        .o_empty       (entry_empty[b*BANK_ENTRIES+:BANK_ENTRIES]),
        .o_vm          (entry_vm[b*BANK_ENTRIES+:BANK_ENTRIES]),
        .o_tags        (entry_tags[b*BANK_ENTRIES+:BANK_ENTRIES])
    );
  end

  // outputs
  assign o_chk_valid = chk_valid_r;
  assign o_chk_idx = chk_idx_r;
  assign o_chk_entry = chk_entry_r;
  assign o_chk_pvs2 = chk_pvs2_r;
  assign o_disp_take = disp_take;
  assign o_disp_idx = disp_idx;
  assign o_empty = count == '0;
  assign o_head_idx = head_idx;
  assign o_head_tag = head_entry.tag;
  assign o_el_start_r = el_start_r;
  assign o_el_store_r = el_store_r;
  assign o_el_entry_r = el_entry_r;
  assign o_el_regs_r = el_regs_r;
  assign o_ar_view = ar_view;
  assign o_fe_view = fe_view;
  assign o_fe_pvd_old = bank_fe_pvd_old[bank_of(fe_idx)];
  assign o_dr_view = dr_view;
  assign o_dr_pvd = bank_dr_pvd[bank_of(dr_idx)];
  assign o_dr_bare = bare_r[dr_view.idx];
  assign o_ahead_view = ahead_copy_r;
  assign o_ahead_pvd = ahead_pvd_r;
  assign o_ahead_order = ahead_first_r;
  assign o_st_view = st_view;
  assign o_st_pvd_old = bank_st_pvd_old[bank_of(st_idx)];
  assign o_live = entry_live;
  assign o_killed = entry_killed;
  assign o_checked = checked_r;
  assign o_ld_done = ld_done_r;
  assign o_store = entry_store;
  assign o_vm = entry_vm;
  assign o_tags = entry_tags;

`ifndef SYNTHESIS
  pointers_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    chk_r - head_r <= count && ar_r - head_r <= count && fe_r - head_r <= count &&
      dr_r - head_r <= count && st_r - head_r <= count && ahead_r - head_r <= count);

  ahead_not_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dr_r - head_r <= ahead_r - head_r);

  // a load drained out of order is a plain unit-stride load that cannot trap
  ahead_plain_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ahead_take |-> ahead_copy_r.checked && !ahead_copy_r.e.trap && ahead_copy_r.e.vm &&
      ahead_copy_r.e.vstart == '0 && ahead_copy_r.e.egs != '0);

  ahead_copy_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ahead_take |-> ahead_copy_r.idx == idx_t'(ahead_r));

  drained_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dr_take |-> !ahead_done_r[dr_view.idx]);

  retire_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_retire && !head_entry.store && !head_entry.elem |->
      dr_r != head_r || dr_move);

  checks_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_r - head_r <= chk_r - head_r && fe_r - head_r <= chk_r - head_r &&
      dr_r - head_r <= chk_r - head_r && st_r - head_r <= chk_r - head_r);

  no_dispatch_on_kill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kill.valid |-> !disp_take);

  dispatch_after_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    disp_take |-> disp_idx == idx_t'(head_r + keep));

  check_copy_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_chk_valid |-> chk_idx_r == idx_t'(chk_r));

  // kill scope
  logic [DEPTH-1:0] kept_but_killed;
  logic [DEPTH-1:0] killed_but_kept;
  logic [DEPTH-1:0] tag_out_of_window;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      kept_but_killed[j] = entry_live[j] && entry_rel[j] < keep && entry_killed[j];
      killed_but_kept[j] = entry_live[j] && entry_rel[j] >= keep && !entry_killed[j];
      tag_out_of_window[j] = entry_live[j] && !responded_r[j] &&
          !tag_older(entry_tags[j], i_cmt_tag) && tag_t'(entry_tags[j] - i_kill.tag) >= tag_t'(WIN);
    end
  end

  kill_removes_suffix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kill.valid |-> kept_but_killed == '0 && killed_but_kept == '0);

  kill_compares_live_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_kill.valid |-> tag_out_of_window == '0);

  // out-of-order copies and marks
  logic [DEPTH-1:0] ahead_mark_past;
  logic [DEPTH-1:0] el_mark_past;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      ahead_mark_past[j] = entry_live[j] && entry_rel[j] > ahead_r - head_r && ahead_done_r[j];
      el_mark_past[j] = entry_live[j] && entry_rel[j] != '0 && el_started_r[j];
    end
  end

  ahead_copy_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ahead_copy_valid_r |-> entry_live[ahead_copy_r.idx] &&
      entry_tags[ahead_copy_r.idx] == ahead_copy_r.e.tag);

  ahead_unit_stride :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ahead_take |-> !ahead_copy_r.e.elem && !ahead_copy_r.e.store && !ahead_copy_r.e.empty &&
      bare_r[ahead_copy_r.idx]);

  ahead_mark_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ahead_next |-> entry_live[ahead_copy_r.idx] && !entry_killed[ahead_copy_r.idx] &&
      !ahead_done_r[ahead_copy_r.idx]);

  marks_clear_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ahead_mark_past == '0 && el_mark_past == '0);
`endif

endmodule
