rtl/scp_pkg.sv
rtl/scp_unit_pkg.sv
rtl/scp_alu_pkg.sv
rtl/scp_issue_pkg.sv
rtl/scp_mac_pkg.sv
rtl/scp_perm_pkg.sv
rtl/scp_rq_pkg.sv
rtl/scp_lsu_pkg.sv
rtl/ram/scp_ram_1r1w.sv
rtl/ram/sim/fakeregfile_64x64.v
rtl/ram/sim/fakeregfile_128x64.v
rtl/scp_alu.sv
rtl/scp_alu_adder.sv
rtl/scp_alu_div.sv
rtl/scp_alu_exec.sv
rtl/scp_alu_lane.sv
rtl/scp_alu_pipe.sv
rtl/scp_alu_slot.sv
rtl/scp_alu_wbuf.sv
rtl/scp_issue.sv
rtl/scp_issue_cls.sv
rtl/scp_issue_csr.sv
rtl/scp_issue_dec.sv
rtl/scp_issue_mem.sv
rtl/scp_issue_opv.sv
rtl/scp_issue_ptr.sv
rtl/scp_issue_vset.sv
rtl/scp_lsu.sv
rtl/scp_lsu_check.sv
rtl/scp_lsu_check_range.sv
rtl/scp_lsu_drain.sv
rtl/scp_lsu_elem.sv
rtl/scp_lsu_elem_addr.sv
rtl/scp_lsu_elem_bus.sv
rtl/scp_lsu_fetch.sv
rtl/scp_lsu_fetch_elem.sv
rtl/scp_lsu_fetch_entry.sv
rtl/scp_lsu_port.sv
rtl/scp_lsu_region.sv
rtl/scp_lsu_report.sv
rtl/scp_lsu_rob.sv
rtl/scp_lsu_slice.sv
rtl/scp_lsu_st.sv
rtl/scp_lsu_table.sv
rtl/scp_lsu_table_bank.sv
rtl/scp_lsu_wbuf.sv
rtl/scp_mac.sv
rtl/scp_mac_mul.sv
rtl/scp_mac_queue.sv
rtl/scp_mac_sum.sv
rtl/scp_mac_wbuf.sv
rtl/scp_mask.sv
rtl/scp_mask_elem.sv
rtl/scp_perm.sv
rtl/scp_perm_compress.sv
rtl/scp_perm_exec.sv
rtl/scp_perm_fetch.sv
rtl/scp_perm_gather.sv
rtl/scp_perm_plan.sv
rtl/scp_perm_reduce.sv
rtl/scp_perm_report.sv
rtl/scp_perm_slide.sv
rtl/scp_perm_wbuf.sv
rtl/scp_rq.sv
rtl/scp_rq_clip.sv
rtl/scp_rq_mul.sv
rtl/scp_rq_queue.sv
rtl/scp_rq_sum.sv
rtl/scp_seq.sv
rtl/scp_seq_board.sv
rtl/scp_seq_disp.sv
rtl/scp_seq_disp_alu.sv
rtl/scp_seq_disp_lsu.sv
rtl/scp_seq_disp_mac.sv
rtl/scp_seq_disp_mask.sv
rtl/scp_seq_disp_perm.sv
rtl/scp_seq_disp_rq.sv
rtl/scp_seq_entry.sv
rtl/scp_seq_window.sv
rtl/scp_shadow.sv
rtl/scp_unit_check.sv
rtl/scp_unit_operands.sv
rtl/scp_unit_store.sv
rtl/scp_vpu.sv
rtl/scp_vrf.sv
rtl/scp_vrf_bank.sv
rtl/scp_vrf_return.sv
