module scp_lsu_rob
  import scp_pkg::*;
  import scp_lsu_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_ar_valid,
    input  tag_t                        i_ar_tag,
    input  logic       [AXI_ADDR_W-6:0] i_ar_first,
    input  logic       [AXI_ADDR_W-6:0] i_ar_last,
    output logic                        o_ar_next,
    output logic                        o_ar_start,
    output lsu_order_t                  o_ar_order,
    output logic                        o_axi_arvalid,
    input  logic                        i_axi_arready,
    output logic       [  AXI_ID_W-1:0] o_axi_arid,
    output logic       [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic       [           7:0] o_axi_arlen,
    output logic       [           2:0] o_axi_arsize,
    output logic       [           1:0] o_axi_arburst,
    input  logic                        i_axi_rvalid,
    output logic                        o_axi_rready,
    input  logic       [  AXI_ID_W-1:0] i_axi_rid,
    input  logic       [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic       [           1:0] i_axi_rresp,
    input  logic                        i_axi_rlast,
    input  logic                        i_rd_en,
    input  logic       [           2:0] i_rd_beat,
    output logic                        o_rd_ready,
    output eg_data_t                    o_rd_data,
    input  logic                        i_ahead_en,
    input  logic                        i_ahead_sel,
    input  lsu_order_t                  i_ahead_order,
    input  logic       [           2:0] i_ahead_beat,
    output logic                        o_ahead_ready,
    input  kill_t                       i_kill,
    output logic                        o_rerr_valid,
    output logic       [           1:0] o_rerr_resp,
    output logic       [AXI_ADDR_W-1:0] o_rerr_addr,
    output logic                        o_idle
);

  // Slots outnumber read IDs, so a burst that returns late holds only its own slot's rows while
  // every ID keeps cycling through the memory.
  localparam int unsigned NSLOTS = 2 * AXI_MAX_RD;
  localparam int unsigned NIDS = AXI_MAX_RD;
  localparam int unsigned SLOT_W = LSU_ORDER_W;
  localparam int unsigned ID_W = $clog2(NIDS);
  localparam int unsigned BEAT_W = $clog2(AXI_MAX_BEATS);
  localparam int unsigned ROWS = NSLOTS * AXI_MAX_BEATS;
  localparam int unsigned GRAN_W = AXI_ADDR_W - 5;
  localparam int unsigned CHUNK_W = GRAN_W - BEAT_W;
  localparam int unsigned CNT_W = SLOT_W + 1;
  localparam logic [2:0] SIZE_BEAT = 3'd5;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [ID_W-1:0] id_t;
  typedef logic [BEAT_W-1:0] beat_t;

  // slots
  logic  [ NSLOTS-1:0] busy_r;
  logic  [ NSLOTS-1:0] orphan_r;
  logic  [ NSLOTS-1:0] complete_r;
  logic  [ NSLOTS-1:0] drained_r;
  tag_t                slot_tag_r    [NSLOTS];
  beat_t               slot_end_r    [NSLOTS];
  beat_t               slot_next_r   [NSLOTS];
  logic  [CHUNK_W-1:0] slot_chunk_r  [NSLOTS];
  logic  [   ROWS-1:0] row_valid_r;

  // read IDs
  logic  [   NIDS-1:0] id_busy_r;
  slot_t               id_slot_r     [  NIDS];

  // drain order
  slot_t               order_r       [NSLOTS];
  slot_t               order_head_r;
  logic  [  CNT_W-1:0] order_count_r;
  logic  [  CNT_W-1:0] order_killed;
  logic  [  CNT_W-1:0] order_keep;
  slot_t               head_slot;
  slot_t               ahead_slot;
  logic                head_drained;

  // burst generator
  logic                started_r;
  logic  [ GRAN_W-1:0] cur_r;
  logic  [ GRAN_W-1:0] burst_first;
  logic  [ GRAN_W-1:0] burst_end;
  logic                burst_final;
  logic                arvalid_r;
  logic                ar_load;
  logic                ar_killed;
  logic                free_found;
  slot_t               free_slot;
  logic                id_found;
  id_t                 free_id;

  logic                rd_pop;
  logic                r_beat;
  logic                r_done;
  id_t                 r_id;
  slot_t               r_slot;
  logic  [ NSLOTS-1:0] slot_killed;
  logic  [ NSLOTS-1:0] slot_free;

  // free slot and id
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = NSLOTS - 1; s >= 0; s--) begin
      if (!busy_r[s]) begin
        free_found = 1'b1;
        free_slot  = slot_t'(s);
      end
    end
  end

  always_comb begin
    id_found = 1'b0;
    free_id  = '0;
    for (int i = NIDS - 1; i >= 0; i--) begin
      if (!id_busy_r[i]) begin
        id_found = 1'b1;
        free_id  = id_t'(i);
      end
    end
  end

  // next burst, cut at 256-byte chunks so that no burst crosses 4 KB
  assign burst_first = started_r ? cur_r : i_ar_first;
  assign burst_final = burst_first[GRAN_W-1:BEAT_W] == i_ar_last[GRAN_W-1:BEAT_W];
  assign burst_end = burst_final ? i_ar_last : {burst_first[GRAN_W-1:BEAT_W], {BEAT_W{1'b1}}};
  assign ar_killed = i_kill.valid && tag_older(i_kill.tag, i_ar_tag);
  assign ar_load = i_ar_valid && !ar_killed && (!arvalid_r || i_axi_arready) && free_found &&
      id_found;
  assign o_ar_next = ar_load && burst_final;
  assign o_ar_start = ar_load && !started_r;
  assign o_ar_order = order_head_r + slot_t'(order_keep);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      cur_r <= '0;
      arvalid_r <= 1'b0;
    end else begin
      if (arvalid_r && i_axi_arready) begin
        arvalid_r <= 1'b0;
      end
      if (ar_load) begin
        arvalid_r <= 1'b1;
        started_r <= !burst_final;
        cur_r <= burst_end + 1'b1;
      end
      if (ar_killed) begin
        started_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_axi_arid   <= '0;
      o_axi_araddr <= '0;
      o_axi_arlen  <= '0;
    end else if (ar_load) begin
      o_axi_arid   <= AXI_ID_W'(free_id);
      o_axi_araddr <= {burst_first, 5'd0};
      o_axi_arlen  <= 8'(burst_end[BEAT_W-1:0] - burst_first[BEAT_W-1:0]);
    end
  end

  assign o_axi_arvalid = arvalid_r && i_rst_n;
  assign o_axi_arsize = SIZE_BEAT;
  assign o_axi_arburst = BURST_INCR;

  // read data, never back-pressured since every burst owns its slot
  assign o_axi_rready = i_rst_n;
  assign r_beat = i_axi_rvalid && i_rst_n;
  assign r_id = id_t'(i_axi_rid);
  assign r_slot = id_slot_r[r_id];
  assign r_done = r_beat && i_axi_rlast;

  // drain side
  // A slot drained ahead of older loads keeps its place in the drain order until it reaches the
  // head, where it leaves without a read. The in-order drain waits behind it meanwhile.
  assign head_slot = order_r[order_head_r];
  assign ahead_slot = order_r[i_ahead_order];
  assign head_drained = order_count_r != '0 && drained_r[head_slot] && !slot_killed[head_slot];
  assign o_rd_ready = order_count_r != '0 && !drained_r[head_slot] &&
      row_valid_r[{head_slot, i_rd_beat}];
  assign o_ahead_ready = row_valid_r[{ahead_slot, i_ahead_beat}];
  assign rd_pop = (i_rd_en && i_rd_beat == slot_end_r[head_slot]) || head_drained;

  // kill, which removes the youngest slots of the drain order
  always_comb begin
    order_killed = '0;
    for (int s = 0; s < NSLOTS; s++) begin
      slot_killed[s] = i_kill.valid && busy_r[s] && !orphan_r[s] &&
          tag_older(i_kill.tag, slot_tag_r[s]);
      slot_free[s] = (rd_pop && head_slot == slot_t'(s)) ||
          ((orphan_r[s] || slot_killed[s]) && (complete_r[s] || (r_done && r_slot == slot_t'(s))));
      order_killed = order_killed + CNT_W'(slot_killed[s]);
    end
  end

  assign order_keep = order_count_r - order_killed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      orphan_r <= '0;
      complete_r <= '0;
      drained_r <= '0;
      row_valid_r <= '0;
      id_busy_r <= '0;
      order_head_r <= '0;
      order_count_r <= '0;
      for (int s = 0; s < NSLOTS; s++) begin
        slot_next_r[s] <= '0;
      end
    end else begin
      orphan_r <= orphan_r | slot_killed;

      // allocation
      if (ar_load) begin
        busy_r[free_slot] <= 1'b1;
        orphan_r[free_slot] <= 1'b0;
        complete_r[free_slot] <= 1'b0;
        drained_r[free_slot] <= 1'b0;
        slot_next_r[free_slot] <= burst_first[BEAT_W-1:0];
        order_r[slot_t'(order_head_r+slot_t'(order_keep))] <= free_slot;
        id_busy_r[free_id] <= 1'b1;
      end

      // fill
      if (r_beat) begin
        row_valid_r[{r_slot, slot_next_r[r_slot]}] <= 1'b1;
        slot_next_r[r_slot] <= slot_next_r[r_slot] + 1'b1;
        if (i_axi_rlast) begin
          complete_r[r_slot] <= 1'b1;
          id_busy_r[r_id] <= 1'b0;
        end
      end

      if (i_ahead_en && i_ahead_beat == slot_end_r[ahead_slot]) begin
        drained_r[ahead_slot] <= 1'b1;
      end

      // release
      for (int s = 0; s < NSLOTS; s++) begin
        if (slot_free[s]) begin
          busy_r[s] <= 1'b0;
          orphan_r[s] <= 1'b0;
          row_valid_r[s*AXI_MAX_BEATS+:AXI_MAX_BEATS] <= '0;
        end
      end

      if (rd_pop) begin
        order_head_r <= order_head_r + 1'b1;
      end
      order_count_r <= order_keep + CNT_W'(ar_load) - CNT_W'(rd_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      slot_tag_r[free_slot]   <= i_ar_tag;
      slot_end_r[free_slot]   <= burst_end[BEAT_W-1:0];
      slot_chunk_r[free_slot] <= burst_first[GRAN_W-1:BEAT_W];
      id_slot_r[free_id]      <= free_slot;
    end
  end

  // reorder buffer
  scp_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(AXI_DATA_W)
  ) u_ram (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_read_enable (i_rd_en || i_ahead_en),
      .i_read_addr   (i_ahead_sel ? {ahead_slot, i_ahead_beat} : {head_slot, i_rd_beat}),
      .o_read_data   (o_rd_data),
      .i_write_enable(r_beat),
      .i_write_addr  ({r_slot, slot_next_r[r_slot]}),
      .i_write_data  (i_axi_rdata),
      .i_write_mask  ('1)
  );

  // bus errors
  assign o_rerr_valid = r_beat && i_axi_rresp[1];
  assign o_rerr_resp = i_axi_rresp;
  assign o_rerr_addr = {slot_chunk_r[r_slot], slot_next_r[r_slot], 5'd0};

  assign o_idle = busy_r == '0 && !arvalid_r;

`ifndef SYNTHESIS
  logic [CNT_W-1:0] order_live;

  always_comb begin
    order_live = '0;
    for (int s = 0; s < NSLOTS; s++) begin
      order_live = order_live + CNT_W'(busy_r[s] && !orphan_r[s]);
    end
  end

  ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      {o_axi_arid, o_axi_araddr, o_axi_arlen}
  ));

  ar_len_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> o_axi_arlen < 8'(AXI_MAX_BEATS));

  ar_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> {1'b0, o_axi_araddr[11:5]} + {1'b0, o_axi_arlen[6:0]} < 8'd128);

  ar_id_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> id_busy_r[id_t'(o_axi_arid)] && busy_r[id_slot_r[id_t'(o_axi_arid)]]);

  r_id_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_beat |-> id_busy_r[r_id] && busy_r[r_slot] && !complete_r[r_slot]);

  r_last_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_beat |-> i_axi_rlast == (slot_next_r[r_slot] == slot_end_r[r_slot]));

  drain_slot_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_en |-> o_rd_ready && busy_r[head_slot] && !orphan_r[head_slot]);

  ahead_slot_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ahead_en |-> o_ahead_ready && !i_rd_en && busy_r[ahead_slot] && !orphan_r[ahead_slot] &&
      !drained_r[ahead_slot]);

  ahead_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ahead_en |-> CNT_W'(slot_t'(i_ahead_order - order_head_r)) < order_count_r);

  ahead_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_en |-> i_ahead_sel);

  head_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !i_ahead_sel);

  drained_pop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_drained |-> !i_rd_en);

  order_matches_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count_r == order_live);

  order_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count_r <= CNT_W'(NSLOTS));

  slot_freed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (slot_free & ~busy_r) == '0 && (!ar_load || !busy_r[free_slot]));

  // a stale drained mark on a reused slot would let it leave the queue unread
  drained_mark_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (busy_r & drained_r & ~complete_r) == '0);

  burst_load_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> i_ar_valid && $stable(
      i_ar_tag
  ));
`endif

endmodule
