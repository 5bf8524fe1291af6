[tasks]
order
owner
cover

[options]
order: mode prove
order: depth 1
owner: mode bmc
owner: depth 4
cover: mode cover
cover: depth 10

[engines]
order: smtbmc bitwuzla
~order: smtbmc yices

[script]
order: read_slang -DFORMAL -DSCP_ORDER_ONLY --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
~order: read_slang -DFORMAL --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
prep -flatten -top scp_window_proof
opt_clean

[files]
scp_pkg.sv ../../build/formal/scp_pkg.sv
../../rtl/scp_shadow.sv
../../rtl/scp_seq.sv
../../rtl/scp_seq_board.sv
../../rtl/scp_seq_disp.sv
../../rtl/scp_seq_entry.sv
../../rtl/scp_seq_window.sv
scp_formal.svh
scp_formal_pkg.sv
scp_window_env.sv
scp_window_proof.sv
