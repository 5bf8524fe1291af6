module scp_lsu_table_bank
  import scp_pkg::*;
  import scp_lsu_pkg::*;
#(
    parameter  int unsigned ENTRIES = 4,
    localparam int unsigned SLOT_W  = $clog2(ENTRIES)
) (
    input  logic                        i_clk,
    input  logic                        i_disp_take,
    input  logic       [    SLOT_W-1:0] i_disp_slot,
    input  lsu_entry_t                  i_disp_entry,
    input  lsu_regs_t                   i_disp_regs,
    input  logic                        i_res_valid,
    input  logic       [    SLOT_W-1:0] i_res_slot,
    input  logic                        i_res_fault,
    input  logic                        i_res_trap,
    input  vlen_t                       i_res_cut,
    input  logic       [AXI_ADDR_W-1:0] i_res_last,
    input  logic                        i_res_empty,
    input  logic                        i_res_defer,
    input  lsu_kept_t                   i_res_kept,
    output logic                        o_res_store,
    output logic                        o_res_early,
    input  logic                        i_el_chk_take,
    input  logic                        i_el_chk_fault,
    input  logic                        i_el_chk_trap,
    input  vlen_t                       i_el_chk_elem,
    input  logic                        i_ar_start,
    input  lsu_order_t                  i_ar_order,
    input  logic       [    SLOT_W-1:0] i_chk_slot,
    output lsu_entry_t                  o_chk_entry,
    output lsu_group_t                  o_chk_pvs2,
    input  logic       [    SLOT_W-1:0] i_ar_slot,
    output lsu_entry_t                  o_ar_entry,
    input  logic       [    SLOT_W-1:0] i_fe_slot,
    output lsu_entry_t                  o_fe_entry,
    output lsu_group_t                  o_fe_pvd_old,
    input  logic       [    SLOT_W-1:0] i_dr_slot,
    output lsu_entry_t                  o_dr_entry,
    output lsu_group_t                  o_dr_pvd,
    input  logic       [    SLOT_W-1:0] i_st_slot,
    output lsu_entry_t                  o_st_entry,
    output lsu_group_t                  o_st_pvd_old,
    input  logic       [    SLOT_W-1:0] i_ahead_slot,
    output lsu_entry_t                  o_ahead_entry,
    output lsu_group_t                  o_ahead_pvd,
    output lsu_order_t                  o_ahead_order,
    input  logic       [    SLOT_W-1:0] i_head_slot,
    output lsu_entry_t                  o_head_entry,
    output lsu_regs_t                   o_head_regs,
    input  logic       [AXI_ADDR_W-1:0] i_ar_lo,
    input  logic       [AXI_ADDR_W-1:0] i_ar_last,
    input  logic                        i_ar_wide,
    input  logic       [AXI_ADDR_W-1:0] i_st_lo,
    input  logic       [AXI_ADDR_W-1:0] i_st_last,
    input  logic                        i_st_wide,
    output logic       [   ENTRIES-1:0] o_meets_ar,
    output logic       [   ENTRIES-1:0] o_meets_st,
    output logic       [   ENTRIES-1:0] o_store,
    output logic       [   ENTRIES-1:0] o_empty,
    output logic       [   ENTRIES-1:0] o_vm,
    output tag_t       [   ENTRIES-1:0] o_tags
);

  localparam int unsigned BYTE_W = LSU_BYTE_W;

  lsu_entry_t entry_r[ENTRIES];
  lsu_regs_t  regs_r [ENTRIES];
  lsu_order_t order_r[ENTRIES];

  // entry writes
  always_ff @(posedge i_clk) begin
    if (i_res_valid) begin
      entry_r[i_res_slot].fault <= i_res_fault;
      entry_r[i_res_slot].trap  <= i_res_trap;
      entry_r[i_res_slot].cut   <= i_res_cut;
      entry_r[i_res_slot].last  <= i_res_last;
      entry_r[i_res_slot].empty <= i_res_empty;
      entry_r[i_res_slot].defer <= i_res_defer;
      entry_r[i_res_slot].kept  <= i_res_kept;
    end
    if (i_el_chk_take) begin
      entry_r[i_head_slot].fault <= i_el_chk_fault;
      entry_r[i_head_slot].trap  <= i_el_chk_trap;
      entry_r[i_head_slot].cut   <= i_el_chk_elem;
    end
    if (i_disp_take) begin
      entry_r[i_disp_slot] <= i_disp_entry;
      regs_r[i_disp_slot]  <= i_disp_regs;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ar_start) begin
      order_r[i_ar_slot] <= i_ar_order;
    end
  end

  // pipeline reads
  assign o_chk_entry   = entry_r[i_chk_slot];
  assign o_chk_pvs2    = regs_r[i_chk_slot].pvs2;
  assign o_ar_entry    = entry_r[i_ar_slot];
  assign o_fe_entry    = entry_r[i_fe_slot];
  assign o_fe_pvd_old  = regs_r[i_fe_slot].pvd_old;
  assign o_dr_entry    = entry_r[i_dr_slot];
  assign o_dr_pvd      = regs_r[i_dr_slot].pvd;
  assign o_st_entry    = entry_r[i_st_slot];
  assign o_st_pvd_old  = regs_r[i_st_slot].pvd_old;
  assign o_ahead_entry = entry_r[i_ahead_slot];
  assign o_ahead_pvd   = regs_r[i_ahead_slot].pvd;
  assign o_ahead_order = order_r[i_ahead_slot];
  assign o_head_entry  = entry_r[i_head_slot];
  assign o_head_regs   = regs_r[i_head_slot];

  // last read known at the check
  /* verilator lint_off UNUSEDSIGNAL */
  lsu_entry_t            res_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [BYTE_W:0] res_body_end;

  assign res_entry = entry_r[i_res_slot];
  assign res_body_end = (BYTE_W + 1)'(i_res_cut) << res_entry.wshift;
  assign o_res_store = res_entry.store;
  assign o_res_early = !res_entry.elem && res_entry.vm && res_entry.vstart == '0 && !i_res_trap &&
      (res_entry.vta || res_entry.mask_layout ||
       res_body_end == (BYTE_W + 1)'({res_entry.egs, 5'd0}));

  // overlap with the access at the read and store pointers
  always_comb begin
    for (int j = 0; j < ENTRIES; j++) begin
      o_meets_ar[j] = entry_r[j].wrap || entry_r[j].elem || i_ar_wide ||
          (entry_r[j].lo <= i_ar_last && i_ar_lo <= entry_r[j].last);
      o_meets_st[j] = entry_r[j].wrap || entry_r[j].elem || i_st_wide ||
          (entry_r[j].lo <= i_st_last && i_st_lo <= entry_r[j].last);
      o_store[j] = entry_r[j].store;
      o_empty[j] = entry_r[j].empty;
      o_vm[j] = entry_r[j].vm;
      o_tags[j] = entry_r[j].tag;
    end
  end

endmodule
