# slow-corner setup timing of the synthesized netlist, before placement
set lib_dir $::env(PLATFORM_DIR)/lib/NLDM
foreach lib [concat [glob $lib_dir/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib*] \
    [list $lib_dir/fakeregfile_64x64.lib $lib_dir/fakeregfile_128x64.lib]] {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# the reset is not buffered until placement, so only data pins are timed here
set_false_path -from [get_ports i_rst_n]

report_wns
report_tns
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -group_path_count 1 -fields {net fanout} -digits 1
