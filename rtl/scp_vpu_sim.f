rtl/scp_pkg.sv
rtl/scp_alu_pkg.sv
rtl/scp_issue_pkg.sv
rtl/ram/scp_ram_1r1w.sv
rtl/scp_alu.sv
rtl/scp_alu_adder.sv
rtl/scp_alu_div.sv
rtl/scp_alu_exec.sv
rtl/scp_alu_slot.sv
rtl/scp_issue.sv
rtl/scp_issue_csr.sv
rtl/scp_issue_dec.sv
rtl/scp_issue_mem.sv
rtl/scp_issue_opv.sv
rtl/scp_issue_vset.sv
rtl/scp_lsu.sv
rtl/scp_lsu_check.sv
rtl/scp_lsu_drain.sv
rtl/scp_lsu_elem.sv
rtl/scp_lsu_fetch.sv
rtl/scp_lsu_region.sv
rtl/scp_lsu_rob.sv
rtl/scp_lsu_st.sv
rtl/scp_mask_elem.sv
rtl/scp_seq.sv
rtl/scp_shadow.sv
rtl/scp_vrf.sv
rtl/scp_vpu.sv
rtl/ram/sim/fakeregfile_64x64.v
rtl/ram/sim/fakeregfile_128x64.v
