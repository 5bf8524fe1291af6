module scp_lsu_drain
  import scp_pkg::*;
  import scp_lsu_pkg::*;
#(
    parameter int unsigned IDX_W = 3
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input kill_t                           i_kill,
    input logic                            i_fe_valid,
    input tag_t                            i_fe_tag,
    input logic  [MAX_GRP-1:0][PREG_W-1:0] i_fe_pvd_old,

    input  sew_e                                 i_fe_eew,
    input  logic                                 i_fe_vm,
    input  logic                                 i_fe_vma,
    input  logic                                 i_fe_vta,
    input  logic                                 i_fe_trap,
    input  logic       [    GEG_W:0]             i_fe_egs,
    input  logic       [   VL_W+1:0]             i_fe_new_lo,
    input  logic       [   VL_W+1:0]             i_fe_new_hi,
    output logic                                 o_fe_next,
    output logic                                 o_old_push,
    output logic                                 o_old_skip,
    input  logic                                 i_old_ready,
    output preg_t                                o_old_preg,
    output logic       [   EG_W-1:0]             o_old_eg,
    output logic                                 o_v0_push,
    input  logic                                 i_v0_ready,
    output logic       [   EG_W-1:0]             o_v0_eg,
    output tag_t                                 o_fe_tag,
    input  logic                                 i_dr_valid,
    input  logic       [  IDX_W-1:0]             i_dr_idx,
    input  tag_t                                 i_dr_tag,
    input  logic       [MAX_GRP-1:0][PREG_W-1:0] i_dr_pvd,
    input  sew_e                                 i_dr_eew,
    input  logic                                 i_dr_vm,
    input  logic                                 i_dr_vta,
    input  logic                                 i_dr_vma,
    input  vlen_t                                i_dr_vstart,
    input  vlen_t                                i_dr_vl,
    input  logic                                 i_dr_cut_valid,
    input  vlen_t                                i_dr_cut,
    input  logic       [    GEG_W:0]             i_dr_egs,
    input  logic       [        4:0]             i_dr_off,
    input  logic       [        2:0]             i_dr_beat0,
    input  logic                                 i_dr_empty,
    input  logic       [    GEG_W:0]             i_dr_first,
    input  logic       [    GEG_W:0]             i_dr_last,
    input  logic                                 i_dr_bare,
    output logic                                 o_dr_next,
    input  logic                                 i_ahead_valid,
    input  logic       [  IDX_W-1:0]             i_ahead_idx,
    input  tag_t                                 i_ahead_tag,
    input  logic       [MAX_GRP-1:0][PREG_W-1:0] i_ahead_pvd,
    input  sew_e                                 i_ahead_eew,
    input  logic                                 i_ahead_vta,
    input  logic                                 i_ahead_vma,
    input  vlen_t                                i_ahead_vl,
    input  logic       [    GEG_W:0]             i_ahead_egs,
    input  logic       [        4:0]             i_ahead_off,
    input  logic       [        2:0]             i_ahead_beat0,
    input  logic       [    GEG_W:0]             i_ahead_first,
    input  logic       [    GEG_W:0]             i_ahead_last,
    input  lsu_order_t                           i_ahead_order,
    output logic                                 o_ahead_next,
    output logic                                 o_ahead_busy,
    input  logic                                 i_old_valid,
    input  eg_data_t                             i_old_data,
    output logic                                 o_old_pop,
    input  logic                                 i_v0_valid,
    input  eg_data_t                             i_v0_data,
    output logic                                 o_v0_pop,
    output logic                                 o_rob_en,
    output logic       [        2:0]             o_rob_beat,
    input  logic                                 i_rob_ready,
    input  eg_data_t                             i_rob_data,
    output logic                                 o_ahead_rob_en,
    output logic                                 o_ahead_rob_sel,
    output lsu_order_t                           o_ahead_rob_order,
    output logic       [        2:0]             o_ahead_rob_beat,
    input  logic                                 i_ahead_rob_ready,
    output vrf_wr_t                              o_wreq,
    input  logic                                 i_wgnt,
    output logic                                 o_done_valid,
    output tag_t                                 o_done_tag,
    output logic       [  IDX_W-1:0]             o_done_idx,
    output logic                                 o_idle
);

  localparam int unsigned WB_DEPTH = 4;
  localparam int unsigned WB_IDX_W = $clog2(WB_DEPTH);
  localparam int unsigned WB_CNT_W = WB_IDX_W + 1;
  localparam int unsigned POS_W = GEG_W + 1;
  localparam int unsigned BYTE_W = VL_W + 2;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [WB_IDX_W-1:0] wb_idx_t;

  // old-value and mask fetch, one entry per destination eg
  pos_t fe_eg_r;
  logic [BYTE_W-1:0] fe_eg_lo;
  logic fe_old_unused;
  logic fe_killed;
  logic fe_advance;

  assign fe_killed = i_kill.valid && tag_older(i_kill.tag, i_fe_tag);
  assign fe_eg_lo = BYTE_W'({fe_eg_r, 5'd0});
  // Skip the old-value read wherever no element of the eg keeps its old value, so that a load
  // reporting its last read early never reads its superseded register afterwards.
  assign fe_old_unused = fe_eg_lo >= i_fe_new_lo && (i_fe_vm || i_fe_vma) &&
      (fe_eg_lo + BYTE_W'(DLEN_B) <= i_fe_new_hi || (i_fe_vta && !i_fe_trap));
  assign fe_advance = i_fe_valid && !fe_killed && i_old_ready && (i_fe_vm || i_v0_ready);
  assign o_fe_next = fe_advance && fe_eg_r == i_fe_egs - 1'b1;

  assign o_old_push = fe_advance;
  assign o_old_skip = fe_old_unused;
  assign o_old_preg = i_fe_pvd_old[fe_eg_r[GEG_W-1:EG_W]];
  assign o_old_eg = fe_eg_r[EG_W-1:0];
  assign o_v0_push = fe_advance && !i_fe_vm;
  assign o_fe_tag = i_fe_tag;

  always_comb begin
    case (i_fe_eew)
      SEW8: o_v0_eg = fe_eg_r[4:3];
      SEW16: o_v0_eg = {1'b0, fe_eg_r[4]};
      default: o_v0_eg = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fe_eg_r <= '0;
    end else if (fe_killed || o_fe_next) begin
      fe_eg_r <= '0;
    end else if (fe_advance) begin
      fe_eg_r <= fe_eg_r + 1'b1;
    end
  end

  // drain sequencer, one beat position per cycle
  pos_t pos_r;
  pos_t pos_end;
  logic dr_killed;
  logic dr_real;
  logic dr_emit;
  logic dr_ready;
  logic dr_advance;
  logic credit_ok;
  logic ahead_owner_r;
  pos_t dr_eg;

  logic a_valid_r;
  logic a_ahead_r;
  logic a_real_r;
  logic a_emit_r;
  logic a_last_r;
  logic [GEG_W-1:0] a_eg_r;
  preg_t a_preg_r;
  tag_t a_tag_r;
  logic [IDX_W-1:0] a_idx_r;
  logic [4:0] a_off_r;
  sew_e a_eew_r;
  logic a_vm_r;
  logic a_vta_r;
  logic a_vma_r;
  vlen_t a_vstart_r;
  vlen_t a_vl_r;
  logic a_cut_valid_r;
  vlen_t a_cut_r;
  eg_data_t a_old_r;
  eg_data_t a_v0_r;

  logic [WB_CNT_W-1:0] wb_count_r;
  logic [WB_DEPTH-1:0] wb_killed;

  assign dr_killed = i_kill.valid && tag_older(i_kill.tag, i_dr_tag);
  assign pos_end = i_dr_egs - pos_t'(i_dr_off == '0);
  assign dr_real = !i_dr_empty && pos_r >= i_dr_first && pos_r <= i_dr_last;
  assign dr_emit = i_dr_off == '0 || pos_r != '0;
  assign dr_eg = (i_dr_off == '0) ? pos_r : pos_r - 1'b1;
  assign credit_ok = WB_CNT_W'(a_valid_r) + wb_count_r < WB_CNT_W'(WB_DEPTH);
  assign dr_ready = i_dr_valid && !dr_killed && credit_ok && (!dr_real || i_rob_ready) &&
      (!dr_emit || i_dr_bare || (i_old_valid && (i_dr_vm || i_v0_valid)));
  assign dr_advance = !ahead_owner_r && dr_ready;
  assign o_dr_next = dr_advance && pos_r == pos_end;

  assign o_rob_en = dr_advance && dr_real;
  assign o_rob_beat = i_dr_beat0 + pos_r[2:0];
  assign o_old_pop = dr_advance && dr_emit && !i_dr_bare;
  assign o_v0_pop = dr_advance && dr_emit && !i_dr_vm && !i_dr_bare;

  // Loads that read no old value and no mask can also drain out of order, on a second sequencer.
  // The stage belongs to one sequencer per cycle, chosen a cycle ahead so that the reorder-buffer
  // address is selected by a register. The out-of-order sequencer keeps it until its load is written
  // or it stalls, which spends one switch cycle per load rather than one per late beat.
  pos_t ahead_pos_r;
  pos_t ahead_end;
  pos_t ahead_eg;
  lsu_order_t ahead_order_r;
  lsu_order_t ahead_order;
  logic [2:0] ahead_beat_r;
  logic [2:0] ahead_beat;
  logic ahead_killed;
  logic ahead_real;
  logic ahead_emit;
  logic ahead_ready;
  logic ahead_advance;

  assign ahead_killed = i_kill.valid && tag_older(i_kill.tag, i_ahead_tag);
  assign ahead_end = i_ahead_egs - pos_t'(i_ahead_off == '0);
  assign ahead_real = ahead_pos_r >= i_ahead_first && ahead_pos_r <= i_ahead_last;
  assign ahead_emit = i_ahead_off == '0 || ahead_pos_r != '0;
  assign ahead_eg = (i_ahead_off == '0) ? ahead_pos_r : ahead_pos_r - 1'b1;
  assign ahead_ready = i_ahead_valid && !ahead_killed && credit_ok &&
      (!ahead_real || i_ahead_rob_ready);
  assign ahead_advance = ahead_owner_r && ahead_ready;
  assign o_ahead_next = ahead_advance && ahead_pos_r == ahead_end;
  assign o_ahead_busy = ahead_pos_r != '0;

  // burst k of the load sits k places after its first burst in the drain order
  assign ahead_order = o_ahead_busy ? ahead_order_r : i_ahead_order;
  assign ahead_beat = o_ahead_busy ? ahead_beat_r : i_ahead_beat0;
  assign o_ahead_rob_en = ahead_advance && ahead_real;
  assign o_ahead_rob_sel = ahead_owner_r;
  assign o_ahead_rob_order = ahead_order;
  assign o_ahead_rob_beat = ahead_beat;

  always_ff @(posedge i_clk) begin
    if (ahead_advance) begin
      ahead_beat_r  <= ahead_beat + 1'b1;
      ahead_order_r <= ahead_order + LSU_ORDER_W'(ahead_beat == 3'd7);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
      ahead_pos_r <= '0;
      ahead_owner_r <= 1'b0;
      a_valid_r <= 1'b0;
    end else begin
      if (dr_killed || o_dr_next) begin
        pos_r <= '0;
      end else if (dr_advance) begin
        pos_r <= pos_r + 1'b1;
      end
      if (ahead_killed || o_ahead_next) begin
        ahead_pos_r <= '0;
      end else if (ahead_advance) begin
        ahead_pos_r <= ahead_pos_r + 1'b1;
      end
      a_valid_r <= dr_advance || ahead_advance;
      ahead_owner_r <= ahead_owner_r ? ahead_advance && !o_ahead_next : !dr_ready && ahead_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dr_advance || ahead_advance) begin
      a_ahead_r <= ahead_owner_r;
    end
    if (!ahead_owner_r && dr_advance) begin
      a_real_r <= dr_real;
      a_emit_r <= dr_emit;
      a_last_r <= pos_r == pos_end;
      a_eg_r <= dr_eg[GEG_W-1:0];
      a_preg_r <= i_dr_pvd[dr_eg[GEG_W-1:EG_W]];
      a_tag_r <= i_dr_tag;
      a_idx_r <= i_dr_idx;
      a_off_r <= i_dr_off;
      a_eew_r <= i_dr_eew;
      a_vm_r <= i_dr_vm;
      a_vta_r <= i_dr_vta;
      a_vma_r <= i_dr_vma;
      a_vstart_r <= i_dr_vstart;
      a_vl_r <= i_dr_vl;
      a_cut_valid_r <= i_dr_cut_valid;
      a_cut_r <= i_dr_cut;
      a_old_r <= i_dr_bare ? '0 : i_old_data;
      a_v0_r <= (i_dr_vm || i_dr_bare) ? '0 : i_v0_data;
    end else if (ahead_owner_r && ahead_advance) begin
      a_real_r <= ahead_real;
      a_emit_r <= ahead_emit;
      a_last_r <= ahead_pos_r == ahead_end;
      a_eg_r <= ahead_eg[GEG_W-1:0];
      a_preg_r <= i_ahead_pvd[ahead_eg[GEG_W-1:EG_W]];
      a_tag_r <= i_ahead_tag;
      a_idx_r <= i_ahead_idx;
      a_off_r <= i_ahead_off;
      a_eew_r <= i_ahead_eew;
      a_vm_r <= 1'b1;
      a_vta_r <= i_ahead_vta;
      a_vma_r <= i_ahead_vma;
      a_vstart_r <= '0;
      a_vl_r <= i_ahead_vl;
      a_cut_valid_r <= 1'b0;
      a_cut_r <= '0;
      a_old_r <= '0;
      a_v0_r <= '0;
    end
  end

  // rotate and merge
  eg_data_t beat;
  eg_data_t prev_r;
  eg_data_t ahead_prev_r;
  eg_data_t rotated;
  eg_data_t take_new;
  eg_data_t take_ones;
  eg_data_t merged;
  logic a_kill;
  logic eg_active_unused;

  assign beat = a_real_r ? i_rob_data : '0;
  assign rotated = (a_off_r == '0) ? beat :
      eg_data_t'({beat, a_ahead_r ? ahead_prev_r : prev_r} >> {a_off_r, 3'd0});

  always_ff @(posedge i_clk) begin
    if (a_valid_r && !a_ahead_r) begin
      prev_r <= beat;
    end
    if (a_valid_r && a_ahead_r) begin
      ahead_prev_r <= beat;
    end
  end

  scp_mask_elem u_elem (
      .i_eew      (a_eew_r),
      .i_vd_mask  (1'b0),
      .i_eg       (a_eg_r),
      .i_evl      (a_vl_r),
      .i_vstart   (a_vstart_r),
      .i_cut_valid(a_cut_valid_r),
      .i_cut      (a_cut_r),
      .i_vm       (a_vm_r),
      .i_v0       (a_v0_r),
      .i_vta      (a_vta_r),
      .i_vma      (a_vma_r),
      .o_new      (take_new),
      .o_ones     (take_ones),
      .o_active   (eg_active_unused)
  );

  assign merged = (rotated & take_new) | take_ones | (a_old_r & ~(take_new | take_ones));
  assign a_kill = i_kill.valid && tag_older(i_kill.tag, a_tag_r);

  // write buffer
  vrf_wr_t wb_r[WB_DEPTH];
  logic [WB_DEPTH-1:0] wb_last_r;
  logic [IDX_W-1:0] wb_idx_r[WB_DEPTH];
  logic [WB_DEPTH-1:0] wb_dead_r;
  wb_idx_t wb_head_r;
  wb_idx_t wb_tail;
  logic wb_push;
  logic wb_pop;
  logic wb_drop;

  assign wb_tail = wb_idx_t'(wb_head_r + wb_idx_t'(wb_count_r));
  assign wb_push = a_valid_r && a_emit_r && !a_kill;
  assign wb_pop  = wb_count_r != '0 && i_wgnt;

  // The out-of-order sequencer can put a younger load's egs ahead of an older load's, so killed
  // entries are not always the youngest. They are marked dead in place and dropped at the head, one
  // a cycle, to keep the older entries behind them.
  assign wb_drop = wb_count_r != '0 && wb_dead_r[wb_head_r];

  always_comb begin
    for (int i = 0; i < WB_DEPTH; i++) begin
      wb_killed[i] = WB_CNT_W'(i) < wb_count_r && i_kill.valid &&
          tag_older(i_kill.tag, wb_r[wb_idx_t'(wb_head_r+wb_idx_t'(i))].tag);
    end
  end

  always_comb begin
    o_wreq = wb_r[wb_head_r];
    o_wreq.valid = wb_count_r != '0 && !wb_dead_r[wb_head_r];
  end

  assign o_done_valid = wb_pop && wb_last_r[wb_head_r];
  assign o_done_tag   = wb_r[wb_head_r].tag;
  assign o_done_idx   = wb_idx_r[wb_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_head_r  <= '0;
      wb_count_r <= '0;
      wb_dead_r  <= '0;
    end else begin
      if (wb_pop || wb_drop) begin
        wb_head_r <= wb_head_r + 1'b1;
      end
      wb_count_r <= wb_count_r - WB_CNT_W'(wb_pop || wb_drop) + WB_CNT_W'(wb_push);
      for (int i = 0; i < WB_DEPTH; i++) begin
        if (wb_killed[i]) wb_dead_r[wb_idx_t'(wb_head_r+wb_idx_t'(i))] <= 1'b1;
      end
      if (wb_push) wb_dead_r[wb_tail] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_push) begin
      wb_r[wb_tail] <= '{
          valid: 1'b1,
          preg: a_preg_r,
          eg: a_eg_r[EG_W-1:0],
          tag: a_tag_r,
          data: merged
      };
      wb_last_r[wb_tail] <= a_last_r;
      wb_idx_r[wb_tail] <= a_idx_r;
    end
  end

  assign o_idle = !a_valid_r && wb_count_r == '0;

`ifndef SYNTHESIS
  tag_t kill_tag_r;
  logic [WB_DEPTH-1:0] wb_live_killed;

  always_ff @(posedge i_clk) begin
    kill_tag_r <= i_kill.tag;
  end

  always_comb begin
    for (int i = 0; i < WB_DEPTH; i++) begin
      wb_live_killed[i] = WB_CNT_W'(i) < wb_count_r &&
          !wb_dead_r[wb_idx_t'(wb_head_r+wb_idx_t'(i))] &&
          tag_older(kill_tag_r, wb_r[wb_idx_t'(wb_head_r+wb_idx_t'(i))].tag);
    end
  end

  // every write of a killed load is dropped, wherever it sits in the buffer
  wb_kill_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kill.valid |=> wb_live_killed == '0);

  wb_dead_not_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_drop |-> !i_wgnt);

  wb_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_count_r <= WB_CNT_W'(WB_DEPTH));

  wb_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_push |-> wb_count_r - WB_CNT_W'(wb_pop) < WB_CNT_W'(WB_DEPTH));

  wreq_stable_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wreq.valid && !i_wgnt && !i_kill.valid |=> o_wreq.valid && $stable(
      o_wreq.tag
  ));

  drain_eg_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dr_advance && dr_emit |-> dr_eg < i_dr_egs);

  ahead_eg_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ahead_advance && ahead_emit |-> ahead_eg < i_ahead_egs);

  one_sequencer_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dr_advance && ahead_advance));

  // the two sequencers never hold one load, so no eg is written twice
  sequencers_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dr_valid && i_ahead_valid && (pos_r != '0 || o_ahead_busy) |-> i_dr_idx != i_ahead_idx);

  ahead_keeps_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ahead_busy && !$past(
      ahead_killed
  ) && !i_kill.valid |-> i_ahead_valid && $stable(
      i_ahead_tag
  ));

  one_sequencer_per_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dr_valid && i_ahead_valid |-> i_dr_idx != i_ahead_idx);

  // the merge stage keeps the load of the sequencer that advanced, whichever owns the next cycle
  stage_keeps_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dr_advance || ahead_advance |=> a_valid_r && a_ahead_r == $past(
      ahead_owner_r
  ) && a_tag_r == $past(
      ahead_owner_r ? i_ahead_tag : i_dr_tag
  ) && a_idx_r == $past(
      ahead_owner_r ? i_ahead_idx : i_dr_idx
  ));
`endif

endmodule
