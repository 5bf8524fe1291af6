module scp_lsu_report
  import scp_pkg::*;
  import scp_lsu_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic      [ LSU_DEPTH-1:0] i_live,
    input  logic      [ LSU_DEPTH-1:0] i_killed,
    input  logic      [ LSU_DEPTH-1:0] i_checked,
    input  logic      [ LSU_DEPTH-1:0] i_ld_done,
    input  logic      [ LSU_DEPTH-1:0] i_store,
    input  logic      [ LSU_DEPTH-1:0] i_vm,
    input  tag_t      [ LSU_DEPTH-1:0] i_tags,
    input  lsu_idx_t                   i_head_idx,
    input  tag_t                       i_head_tag,
    input  logic                       i_disp_take,
    input  lsu_idx_t                   i_disp_idx,
    input  logic                       i_res_valid,
    input  lsu_idx_t                   i_res_idx,
    input  logic                       i_res_early,
    input  logic                       i_res_defer,
    input  logic                       i_old_last_valid,
    input  lsu_idx_t                   i_old_last_idx,
    input  logic                       i_old_skip_last,
    input  lsu_idx_t                   i_fe_idx,
    input  logic                       i_v0_last_valid,
    input  lsu_idx_t                   i_v0_last_idx,
    input  logic                       i_sd_done,
    input  lsu_idx_t                   i_st_idx,
    input  logic                       i_el_rd_done,
    input  logic                       i_el_store,
    input  logic                       i_wb_out_valid,
    input  tag_t                       i_wb_out_tag,
    input  logic                       i_wb_skid_valid,
    input  tag_t                       i_wb_skid_tag,
    input  logic                       i_st_valid,
    input  tag_t                       i_st_tag,
    input  logic                       i_st_trap,
    input  logic      [   CAUSE_W-1:0] i_st_cause,
    input  vlen_t                      i_st_elem,
    input  logic      [      XLEN-1:0] i_st_data,
    input  logic                       i_st_vl_valid,
    input  vlen_t                      i_st_vl,
    input  logic                       i_el_chk_valid,
    input  logic                       i_el_chk_fault,
    input  logic                       i_el_chk_trap,
    input  logic      [   CAUSE_W-1:0] i_el_chk_cause,
    input  vlen_t                      i_el_chk_elem,
    input  logic      [      XLEN-1:0] i_el_chk_data,
    input  logic                       i_rerr_valid,
    input  logic      [           1:0] i_rerr_resp,
    input  logic      [AXI_ADDR_W-1:0] i_rerr_addr,
    input  logic                       i_berr_valid,
    input  logic      [           1:0] i_berr_resp,
    input  logic      [AXI_ADDR_W-1:0] i_berr_addr,
    input  logic                       i_el_rerr_valid,
    input  logic      [           1:0] i_el_rerr_resp,
    input  logic      [AXI_ADDR_W-1:0] i_el_rerr_addr,
    input  logic                       i_el_berr_valid,
    input  logic      [           1:0] i_el_berr_resp,
    input  logic      [AXI_ADDR_W-1:0] i_el_berr_addr,
    output logic      [ LSU_DEPTH-1:0] o_rdone_sent,
    output logic      [ LSU_DEPTH-1:0] o_done_sent,
    output logic                       o_busy,
    output unit_rpt_t                  o_rpt,
    output buserr_t                    o_buserr
);

  localparam int unsigned DEPTH = LSU_DEPTH;

  typedef lsu_idx_t idx_t;

  logic [DEPTH-1:0] rdone_sent_r;
  logic [DEPTH-1:0] done_sent_r;

  // last-read and completion reports
  // A load whose old values and mask are never read reports its last read once its check is
  // clear. Any other load reports when the reads of its last eg have returned.
  logic [DEPTH-1:0] early_r;
  logic [DEPTH-1:0] old_read_r;
  logic [DEPTH-1:0] v0_read_r;
  logic [DEPTH-1:0] st_read_r;
  logic [DEPTH-1:0] el_read_r;
  logic [DEPTH-1:0] st_early_r;
  logic [DEPTH-1:0] rdone_due;
  logic [DEPTH-1:0] done_due;
  logic rdone_pick_valid;
  idx_t rdone_pick;
  logic done_pick_valid;
  idx_t done_pick;
  logic rdone_out_r;
  tag_t rdone_out_tag_r;
  logic done_out_r;
  tag_t done_out_tag_r;

  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      if (i_store[j]) begin
        rdone_due[j] = st_read_r[j];
        done_due[j]  = st_read_r[j];
      end else begin
        rdone_due[j] = i_checked[j] && (early_r[j] || el_read_r[j] ||
            (old_read_r[j] && (i_vm[j] || v0_read_r[j])));
        // done waits until the last write has left the write buffer
        done_due[j] = i_ld_done[j] && !(i_wb_out_valid && i_wb_out_tag == i_tags[j]) &&
            !(i_wb_skid_valid && i_wb_skid_tag == i_tags[j]);
      end
      rdone_due[j] = rdone_due[j] && i_live[j] && !i_killed[j] && !rdone_sent_r[j];
      done_due[j]  = done_due[j] && i_live[j] && !i_killed[j] && !done_sent_r[j];
    end
  end

  // oldest due report first
  always_comb begin
    rdone_pick_valid = 1'b0;
    rdone_pick = '0;
    done_pick_valid = 1'b0;
    done_pick = '0;
    for (int r = DEPTH - 1; r >= 0; r--) begin
      if (rdone_due[i_head_idx+idx_t'(r)]) begin
        rdone_pick_valid = 1'b1;
        rdone_pick = i_head_idx + idx_t'(r);
      end
      if (done_due[i_head_idx+idx_t'(r)]) begin
        done_pick_valid = 1'b1;
        done_pick = i_head_idx + idx_t'(r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_r <= '0;
      old_read_r <= '0;
      v0_read_r <= '0;
      st_read_r <= '0;
      el_read_r <= '0;
      st_early_r <= '0;
      rdone_sent_r <= '0;
      done_sent_r <= '0;
      rdone_out_r <= 1'b0;
      done_out_r <= 1'b0;
      rdone_out_tag_r <= '0;
      done_out_tag_r <= '0;
    end else begin
      if (i_res_valid && i_res_early) begin
        early_r[i_res_idx] <= 1'b1;
      end
      if (i_res_valid && i_res_defer && i_st_valid) begin
        st_early_r[i_res_idx] <= 1'b1;
      end
      if (i_old_last_valid) begin
        old_read_r[i_old_last_idx] <= 1'b1;
      end
      if (i_old_skip_last) begin
        old_read_r[i_fe_idx] <= 1'b1;
      end
      if (i_v0_last_valid) begin
        v0_read_r[i_v0_last_idx] <= 1'b1;
      end
      if (i_sd_done) begin
        st_read_r[i_st_idx] <= 1'b1;
      end
      if (i_el_rd_done) begin
        if (i_el_store) begin
          st_read_r[i_head_idx] <= 1'b1;
        end else begin
          el_read_r[i_head_idx] <= 1'b1;
        end
      end

      rdone_out_r <= rdone_pick_valid;
      done_out_r  <= done_pick_valid;
      if (rdone_pick_valid) begin
        rdone_sent_r[rdone_pick] <= 1'b1;
        rdone_out_tag_r <= i_tags[rdone_pick];
      end
      if (done_pick_valid) begin
        done_sent_r[done_pick] <= 1'b1;
        done_out_tag_r <= i_tags[done_pick];
      end

      if (i_disp_take) begin
        early_r[i_disp_idx] <= 1'b0;
        old_read_r[i_disp_idx] <= 1'b0;
        v0_read_r[i_disp_idx] <= 1'b0;
        st_read_r[i_disp_idx] <= 1'b0;
        el_read_r[i_disp_idx] <= 1'b0;
        st_early_r[i_disp_idx] <= 1'b0;
        rdone_sent_r[i_disp_idx] <= 1'b0;
        done_sent_r[i_disp_idx] <= 1'b0;
      end
    end
  end

  always_comb begin
    o_rpt = '0;
    o_rpt.rdone_valid = rdone_out_r;
    o_rpt.rdone_tag = rdone_out_tag_r;
    o_rpt.done_valid = done_out_r;
    o_rpt.done_tag = done_out_tag_r;
    o_rpt.st_valid = i_st_valid;
    o_rpt.st_tag = i_st_tag;
    o_rpt.st_trap = i_st_trap;
    o_rpt.st_cause = i_st_cause;
    o_rpt.st_elem = i_st_elem;
    o_rpt.st_data = i_st_data;
    o_rpt.st_vl_valid = i_st_vl_valid;
    o_rpt.st_vl = i_st_vl;
    // a store whose trap at its first element was reported by the check is not reported again by the engine
    if (!i_st_valid && i_el_chk_valid && !st_early_r[i_head_idx]) begin
      o_rpt.st_valid = 1'b1;
      o_rpt.st_tag = i_head_tag;
      o_rpt.st_trap = i_el_chk_trap;
      o_rpt.st_cause = i_el_chk_cause;
      o_rpt.st_elem = i_el_chk_fault ? i_el_chk_elem : '0;
      o_rpt.st_data = i_el_chk_data;
      o_rpt.st_vl_valid = i_el_chk_fault && !i_el_chk_trap;
      o_rpt.st_vl = i_el_chk_elem;
    end
  end

  // bus errors, the read side first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_buserr <= '0;
    end else begin
      o_buserr.valid <= i_rerr_valid || i_berr_valid || i_el_rerr_valid || i_el_berr_valid;
      o_buserr.write <= !i_rerr_valid && !i_el_rerr_valid;
      if (i_rerr_valid || i_el_rerr_valid) begin
        o_buserr.resp <= i_rerr_valid ? i_rerr_resp : i_el_rerr_resp;
        o_buserr.addr <= i_rerr_valid ? i_rerr_addr : i_el_rerr_addr;
      end else begin
        o_buserr.resp <= i_berr_valid ? i_berr_resp : i_el_berr_resp;
        o_buserr.addr <= i_berr_valid ? i_berr_addr : i_el_berr_addr;
      end
    end
  end

  assign o_rdone_sent = rdone_sent_r;
  assign o_done_sent = done_sent_r;
  assign o_busy = rdone_out_r || done_out_r;

`ifndef SYNTHESIS
  load_done_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_pick_valid && !i_store[done_pick] |-> rdone_sent_r[done_pick] ||
      (rdone_pick_valid && rdone_pick == done_pick));

  // the engine finds the same trap as the check
  logic [DEPTH-1:0][CAUSE_W-1:0] early_cause;
  logic [DEPTH-1:0][XLEN-1:0] early_data;
  vlen_t [DEPTH-1:0] early_elem;

  always_ff @(posedge i_clk) begin
    if (i_res_valid && i_res_defer && i_st_valid) begin
      early_cause[i_res_idx] <= i_st_cause;
      early_data[i_res_idx]  <= i_st_data;
      early_elem[i_res_idx]  <= i_st_elem;
    end
  end

  early_trap_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_el_chk_valid && st_early_r[i_head_idx] |-> i_el_chk_fault && i_el_chk_trap &&
      i_el_chk_elem == early_elem[i_head_idx] && i_el_chk_cause == early_cause[i_head_idx] &&
      i_el_chk_data == early_data[i_head_idx]);

  early_trap_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid && i_res_defer && i_st_valid |-> !st_early_r[i_res_idx] && i_st_trap);

  // one R beat per cycle, so read errors are captured in arrival order
  read_errors_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_rerr_valid && i_el_rerr_valid));
`endif

endmodule
