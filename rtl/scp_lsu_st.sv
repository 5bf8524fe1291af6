module scp_lsu_st
  import scp_pkg::*;
#(
    parameter int unsigned IDX_W = 3
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_valid,
    input  logic     [     IDX_W-1:0]             i_idx,
    input  tag_t                                  i_tag,
    input  logic     [   MAX_GRP-1:0][PREG_W-1:0] i_pvs3,
    input  preg_t                                 i_pv0,
    input  sew_e                                  i_eew,
    input  logic                                  i_vm,
    input  vlen_t                                 i_vstart,
    input  vlen_t                                 i_evl,
    input  logic                                  i_cut_valid,
    input  vlen_t                                 i_cut,
    input  logic     [       GEG_W:0]             i_egs,
    input  logic     [           4:0]             i_off,
    input  logic                                  i_empty,
    input  logic     [       GEG_W:0]             i_first,
    input  logic     [       GEG_W:0]             i_last,
    input  logic     [       GEG_W:0]             i_rd_first,
    input  logic     [       GEG_W:0]             i_rd_last,
    input  logic     [AXI_ADDR_W-6:0]             i_beat_first,
    input  logic     [AXI_ADDR_W-6:0]             i_beat_last,
    output logic                                  o_next,
    output logic                                  o_data_push,
    output logic                                  o_data_skip,
    input  logic                                  i_data_ready,
    output preg_t                                 o_data_preg,
    output logic     [      EG_W-1:0]             o_data_eg,
    output logic                                  o_v0_push,
    input  logic                                  i_v0_ready,
    output preg_t                                 o_v0_preg,
    output logic     [      EG_W-1:0]             o_v0_eg,
    input  logic                                  i_data_valid,
    input  eg_data_t                              i_data,
    output logic                                  o_data_pop,
    input  logic                                  i_v0_valid,
    input  eg_data_t                              i_v0,
    output logic                                  o_v0_pop,
    output logic                                  o_rd_done,
    output tag_t                                  o_rd_done_tag,
    output logic                                  o_bdone,
    output logic     [     IDX_W-1:0]             o_bdone_idx,
    output logic                                  o_berr_valid,
    output logic     [           1:0]             o_berr_resp,
    output logic     [AXI_ADDR_W-1:0]             o_berr_addr,
    output logic                                  o_idle,
    output logic                                  o_axi_awvalid,
    input  logic                                  i_axi_awready,
    output logic     [  AXI_ID_W-1:0]             o_axi_awid,
    output logic     [AXI_ADDR_W-1:0]             o_axi_awaddr,
    output logic     [           7:0]             o_axi_awlen,
    output logic     [           2:0]             o_axi_awsize,
    output logic     [           1:0]             o_axi_awburst,
    output logic                                  o_axi_wvalid,
    input  logic                                  i_axi_wready,
    output logic     [AXI_DATA_W-1:0]             o_axi_wdata,
    output logic     [AXI_STRB_W-1:0]             o_axi_wstrb,
    output logic                                  o_axi_wlast,
    input  logic                                  i_axi_bvalid,
    output logic                                  o_axi_bready,
    input  logic     [  AXI_ID_W-1:0]             i_axi_bid,
    input  logic     [           1:0]             i_axi_bresp
);

  localparam int unsigned GRAN_W = AXI_ADDR_W - 5;
  localparam int unsigned BEAT_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned POS_W = GEG_W + 1;
  localparam int unsigned WF_DEPTH = 4;
  localparam int unsigned WF_IDX_W = $clog2(WF_DEPTH);
  localparam int unsigned WF_CNT_W = WF_IDX_W + 1;
  localparam int unsigned BQ_DEPTH = AXI_MAX_WR;
  localparam int unsigned BQ_IDX_W = $clog2(BQ_DEPTH);
  localparam int unsigned BQ_CNT_W = BQ_IDX_W + 1;
  localparam logic [2:0] SIZE_BEAT = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [WF_IDX_W-1:0] wf_idx_t;
  typedef logic [BQ_IDX_W-1:0] bq_idx_t;



  // write address bursts
  logic aw_done_r;
  logic aw_started_r;
  logic [GRAN_W-1:0] aw_cur_r;
  logic [GRAN_W-1:0] aw_first;
  logic [GRAN_W-1:0] aw_end;
  logic aw_final;
  logic awvalid_r;
  logic aw_load;
  logic aw_fire;
  logic [BQ_CNT_W-1:0] bq_count_r;
  bq_idx_t bq_head_r;
  logic [BQ_DEPTH-1:0] bq_final_r;
  logic [IDX_W-1:0] bq_idx_r[BQ_DEPTH];
  logic [AXI_ADDR_W-1:0] bq_addr_r[BQ_DEPTH];
  logic b_fire;

  assign aw_first = aw_started_r ? aw_cur_r : i_beat_first;
  assign aw_final = aw_first[GRAN_W-1:BEAT_W] == i_beat_last[GRAN_W-1:BEAT_W];
  assign aw_end = aw_final ? i_beat_last : {aw_first[GRAN_W-1:BEAT_W], {BEAT_W{1'b1}}};
  assign aw_load = i_valid && !i_empty && !aw_done_r && (!awvalid_r || i_axi_awready) &&
      bq_count_r != BQ_CNT_W'(BQ_DEPTH);
  assign aw_fire = awvalid_r && i_axi_awready;
  assign b_fire = i_axi_bvalid && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      aw_started_r <= 1'b0;
      aw_cur_r <= '0;
      bq_count_r <= '0;
      bq_head_r <= '0;
    end else begin
      if (aw_fire) begin
        awvalid_r <= 1'b0;
      end
      if (aw_load) begin
        awvalid_r <= 1'b1;
        aw_started_r <= !aw_final;
        aw_cur_r <= aw_end + 1'b1;
      end
      if (o_next) begin
        aw_started_r <= 1'b0;
      end
      if (b_fire) begin
        bq_head_r <= bq_head_r + 1'b1;
      end
      bq_count_r <= bq_count_r + BQ_CNT_W'(aw_load) - BQ_CNT_W'(b_fire);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_axi_awaddr <= '0;
      o_axi_awlen  <= '0;
    end else if (aw_load) begin
      o_axi_awaddr <= {aw_first, 5'd0};
      o_axi_awlen  <= 8'(aw_end[BEAT_W-1:0] - aw_first[BEAT_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      bq_final_r[bq_idx_t'(bq_head_r+bq_idx_t'(bq_count_r))] <= aw_final;
      bq_idx_r[bq_idx_t'(bq_head_r+bq_idx_t'(bq_count_r))]   <= i_idx;
      bq_addr_r[bq_idx_t'(bq_head_r+bq_idx_t'(bq_count_r))]  <= {aw_first, 5'd0};
    end
  end

  assign o_axi_awvalid = awvalid_r && i_rst_n;
  assign o_axi_awid = '0;
  assign o_axi_awsize = SIZE_BEAT;
  assign o_axi_awburst = BURST_INCR;
  assign o_axi_bready = i_rst_n;

  // write responses
  assign o_bdone = b_fire && bq_final_r[bq_head_r];
  assign o_bdone_idx = bq_idx_r[bq_head_r];
  assign o_berr_valid = b_fire && i_axi_bresp[1];
  assign o_berr_resp = i_axi_bresp;
  assign o_berr_addr = bq_addr_r[bq_head_r];

  // store data fetch, one entry per source eg
  pos_t fe_eg_r;
  logic fe_done_r;
  logic fe_skip;
  logic fe_advance;
  logic fe_final;

  assign fe_skip = i_empty || fe_eg_r < i_rd_first || fe_eg_r > i_rd_last;
  assign fe_advance = i_valid && !fe_done_r && i_data_ready && (i_vm || i_v0_ready);
  assign fe_final = fe_eg_r == i_egs - 1'b1;
  assign o_data_push = fe_advance;
  assign o_data_skip = fe_skip;
  assign o_data_preg = i_pvs3[fe_eg_r[GEG_W-1:EG_W]];
  assign o_data_eg = fe_eg_r[EG_W-1:0];
  assign o_v0_push = fe_advance && !i_vm;
  assign o_v0_preg = i_pv0;

  always_comb begin
    case (i_eew)
      SEW8: o_v0_eg = fe_eg_r[4:3];
      SEW16: o_v0_eg = {1'b0, fe_eg_r[4]};
      default: o_v0_eg = '0;
    endcase
  end

  // beat sequencer
  pos_t pos_r;
  pos_t pos_end;
  logic pos_has_eg;
  logic pos_real;
  logic pos_advance;
  logic pos_final;
  logic [BEAT_W-1:0] pos_beat;
  logic [WF_CNT_W-1:0] wf_count_r;
  logic a_valid_r;
  logic seq_done_r;
  logic credit_ok;

  assign pos_end = i_egs - pos_t'(i_off == '0);
  assign pos_has_eg = pos_r < i_egs;
  assign pos_real = !i_empty && pos_r >= i_first && pos_r <= i_last;
  assign pos_beat = i_beat_first[BEAT_W-1:0] + BEAT_W'(pos_r - i_first);
  assign credit_ok = WF_CNT_W'(a_valid_r) + wf_count_r < WF_CNT_W'(WF_DEPTH);
  assign pos_advance = i_valid && !seq_done_r && credit_ok &&
      (!pos_has_eg || (i_data_valid && (i_vm || i_v0_valid)));
  assign pos_final = pos_advance && pos_r == pos_end;
  assign o_data_pop = pos_advance && pos_has_eg;
  assign o_v0_pop = pos_advance && pos_has_eg && !i_vm;

  // the burst generator can still be busy after the last beat position
  assign o_next = i_valid && (pos_final || seq_done_r) &&
      (aw_done_r || i_empty || (aw_load && aw_final));


  logic a_has_eg_r;
  logic a_real_r;
  logic a_wlast_r;
  logic a_last_pos_r;
  logic [GEG_W-1:0] a_eg_r;
  logic [4:0] a_off_r;
  sew_e a_eew_r;
  logic a_vm_r;
  vlen_t a_vstart_r;
  vlen_t a_evl_r;
  logic a_cut_valid_r;
  vlen_t a_cut_r;
  eg_data_t a_data_r;
  eg_data_t a_v0_r;


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fe_eg_r <= '0;
      fe_done_r <= 1'b0;
      pos_r <= '0;
      seq_done_r <= 1'b0;
      aw_done_r <= 1'b0;
      a_valid_r <= 1'b0;
    end else begin
      if (fe_advance) begin
        fe_eg_r   <= fe_eg_r + 1'b1;
        fe_done_r <= fe_final;
      end
      if (pos_advance) begin
        pos_r <= pos_r + 1'b1;
      end
      if (pos_final) begin
        seq_done_r <= 1'b1;
      end
      if (aw_load && aw_final) begin
        aw_done_r <= 1'b1;
      end
      if (o_next) begin
        fe_eg_r <= '0;
        fe_done_r <= 1'b0;
        pos_r <= '0;
        seq_done_r <= 1'b0;
        aw_done_r <= 1'b0;
      end
      a_valid_r <= pos_advance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pos_advance) begin
      a_has_eg_r <= pos_has_eg;
      a_real_r <= pos_real;
      a_wlast_r <= pos_beat == '1 || pos_r == i_last;
      a_last_pos_r <= pos_r == pos_end;
      a_eg_r <= pos_r[GEG_W-1:0];
      a_off_r <= i_off;
      a_eew_r <= i_eew;
      a_vm_r <= i_vm;
      a_vstart_r <= i_vstart;
      a_evl_r <= i_evl;
      a_cut_valid_r <= i_cut_valid;
      a_cut_r <= i_cut;
      a_data_r <= i_data;
      a_v0_r <= i_vm ? '0 : i_v0;
    end
  end

  // strobes from the element classes, then rotate into the beat
  eg_data_t take_new;
  eg_data_t ones_unused;
  logic active_unused;
  eg_data_t cur_data;
  logic [AXI_STRB_W-1:0] cur_strb;
  eg_data_t prev_data_r;
  logic [AXI_STRB_W-1:0] prev_strb_r;
  eg_data_t beat_data;
  logic [AXI_STRB_W-1:0] beat_strb;
  logic [4:0] back;

  scp_mask_elem u_elem (
      .i_eew      (a_eew_r),
      .i_vd_mask  (1'b0),
      .i_eg       (a_eg_r),
      .i_evl      (a_evl_r),
      .i_vstart   (a_vstart_r),
      .i_cut_valid(a_cut_valid_r),
      .i_cut      (a_cut_r),
      .i_vm       (a_vm_r),
      .i_v0       (a_v0_r),
      .i_vta      (1'b0),
      .i_vma      (1'b0),
      .o_new      (take_new),
      .o_ones     (ones_unused),
      .o_active   (active_unused)
  );

  always_comb begin
    cur_data = a_has_eg_r ? a_data_r : '0;
    cur_strb = '0;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      cur_strb[b] = a_has_eg_r && take_new[8*b];
    end
  end

  assign back = 5'(6'd32 - {1'b0, a_off_r});
  assign beat_data = (a_off_r == '0) ? cur_data :
      eg_data_t'({cur_data, prev_data_r} >> {back, 3'd0});
  assign beat_strb = (a_off_r == '0) ? cur_strb : AXI_STRB_W'({cur_strb, prev_strb_r} >> back);

  always_ff @(posedge i_clk) begin
    if (a_valid_r) begin
      prev_data_r <= cur_data;
    end
  end

  // the first beat of the next store takes no bytes from this one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_strb_r <= '0;
    end else if (a_valid_r) begin
      prev_strb_r <= a_last_pos_r ? '0 : cur_strb;
    end
  end

  // Write data queue. W beats leave as soon as they are formed, ahead of or with their AW,
  // because a slave may hold AWREADY until it sees WVALID. Both channels walk the bursts of
  // one store in the same order, and the limit of outstanding writes counts AWs only.
  eg_data_t wf_data_r[WF_DEPTH];
  logic [AXI_STRB_W-1:0] wf_strb_r[WF_DEPTH];
  logic [WF_DEPTH-1:0] wf_last_r;
  wf_idx_t wf_head_r;
  logic wf_push;
  logic w_fire;

  assign wf_push = a_valid_r && a_real_r;
  assign o_axi_wvalid = wf_count_r != '0 && i_rst_n;
  assign o_axi_wdata = wf_data_r[wf_head_r];
  assign o_axi_wstrb = wf_strb_r[wf_head_r];
  assign o_axi_wlast = wf_last_r[wf_head_r];
  assign w_fire = o_axi_wvalid && i_axi_wready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wf_head_r  <= '0;
      wf_count_r <= '0;
    end else begin
      if (w_fire) begin
        wf_head_r <= wf_head_r + 1'b1;
      end
      wf_count_r <= wf_count_r + WF_CNT_W'(wf_push) - WF_CNT_W'(w_fire);
    end
  end

  // reset so that the W payload is known from the first cycle after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < WF_DEPTH; i++) begin
        wf_data_r[i] <= '0;
        wf_strb_r[i] <= '0;
      end
      wf_last_r <= '0;
    end else if (wf_push) begin
      wf_data_r[wf_idx_t'(wf_head_r+wf_idx_t'(wf_count_r))] <= beat_data;
      wf_strb_r[wf_idx_t'(wf_head_r+wf_idx_t'(wf_count_r))] <= beat_strb;
      wf_last_r[wf_idx_t'(wf_head_r+wf_idx_t'(wf_count_r))] <= a_wlast_r;
    end
  end

  // reads finished
  assign o_rd_done = pos_final;
  assign o_rd_done_tag = i_tag;

  assign o_idle = !awvalid_r && bq_count_r == '0 && wf_count_r == '0 && !a_valid_r;

`ifndef SYNTHESIS
  logic [AXI_ID_W-1:0] bid_unused;
  assign bid_unused = i_axi_bid;

  aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      {o_axi_awaddr, o_axi_awlen}
  ));

  w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      {o_axi_wdata, o_axi_wstrb, o_axi_wlast}
  ));

  aw_len_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid |-> o_axi_awlen < 8'(AXI_MAX_BEATS));

  aw_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_awvalid |-> {1'b0, o_axi_awaddr[11:5]} + {1'b0, o_axi_awlen[6:0]} < 8'd128);

  writes_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bq_count_r <= BQ_CNT_W'(AXI_MAX_WR));

  b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> bq_count_r != '0);

  b_id_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> i_axi_bid == '0);

  w_never_waits_for_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wf_count_r != '0 |-> o_axi_wvalid);

  // burst lengths on AW and W, matched in order whichever channel runs ahead
  localparam int unsigned LOG_DEPTH = 16;
  typedef logic [$clog2(LOG_DEPTH)-1:0] log_idx_t;

  logic [7:0] aw_len_log_r[LOG_DEPTH];
  logic [7:0] w_len_log_r[LOG_DEPTH];
  log_idx_t aw_bursts_r;
  log_idx_t w_bursts_r;
  logic [7:0] w_beats_r;
  logic [7:0] aw_len_now;
  log_idx_t w_lead;
  logic aw_behind;
  logic w_behind;

  assign aw_len_now = 8'(aw_end[BEAT_W-1:0] - aw_first[BEAT_W-1:0]);
  assign w_lead = w_bursts_r - aw_bursts_r;
  assign aw_behind = w_lead != '0 && !w_lead[$bits(log_idx_t)-1];
  assign w_behind = w_lead[$bits(log_idx_t)-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_bursts_r <= '0;
      w_bursts_r  <= '0;
      w_beats_r   <= '0;
    end else begin
      if (aw_load) begin
        aw_len_log_r[aw_bursts_r] <= aw_len_now;
        aw_bursts_r <= aw_bursts_r + 1'b1;
      end
      if (w_fire) begin
        w_beats_r <= o_axi_wlast ? '0 : w_beats_r + 1'b1;
      end
      if (w_fire && o_axi_wlast) begin
        w_len_log_r[w_bursts_r] <= w_beats_r;
        w_bursts_r <= w_bursts_r + 1'b1;
      end
    end
  end

  aw_matches_earlier_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_load && aw_behind |-> aw_len_now == w_len_log_r[aw_bursts_r]);

  w_matches_earlier_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_fire && o_axi_wlast && w_behind |-> w_beats_r == aw_len_log_r[w_bursts_r]);

  aw_matches_same_cycle_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_load && w_fire && o_axi_wlast && w_lead == '0 |-> aw_len_now == w_beats_r);

  w_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_fire |-> w_beats_r < 8'(AXI_MAX_BEATS));

`endif

endmodule
