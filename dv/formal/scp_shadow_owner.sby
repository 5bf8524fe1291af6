[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top scp_shadow_owner scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_window_env.sv scp_shadow_owner.sv
prep -flatten -top scp_shadow_owner
opt_clean

[files]
../../rtl/scp_pkg.sv
../../rtl/scp_shadow.sv
../../rtl/scp_seq.sv
scp_formal_pkg.sv
scp_window_env.sv
scp_shadow_owner.sv
