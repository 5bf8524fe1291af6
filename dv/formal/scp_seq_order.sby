[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 7

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top scp_seq_order scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_window_env.sv scp_seq_order.sv
prep -flatten -top scp_seq_order
opt_clean

[files]
../../rtl/scp_pkg.sv
../../rtl/scp_shadow.sv
../../rtl/scp_seq.sv
scp_formal_pkg.sv
scp_window_env.sv
scp_seq_order.sv
