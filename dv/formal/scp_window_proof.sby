[tasks]
order
owner
owner_core
owner_known
owner_all
owner_rank
owner_free
owner_pool
owner_pick
cover
cover_deep

[options]
order: mode prove
order: depth 1
owner: mode bmc
owner: depth 4
owner_core: mode prove
owner_core: depth 1
owner_known: mode prove
owner_known: depth 1
owner_all: mode prove
owner_all: depth 1
owner_rank: mode prove
owner_rank: depth 1
owner_free: mode prove
owner_pool: mode prove
owner_pick: mode prove
owner_free: depth 1
owner_pool: depth 1
owner_pick: depth 1
cover: mode cover
cover: depth 10
cover_deep: mode cover
cover_deep: depth 11

[engines]
order: smtbmc bitwuzla
owner_free: smtbmc bitwuzla
owner_pool: smtbmc bitwuzla
owner_pick: smtbmc bitwuzla
owner: smtbmc yices
owner_core: smtbmc bitwuzla
owner_known: smtbmc bitwuzla
owner_all: smtbmc bitwuzla
owner_rank: smtbmc bitwuzla
cover: smtbmc yices
cover_deep: smtbmc yices

[script]
order: read_slang -DFORMAL -DSCP_ORDER_ONLY --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_disp_alu.sv scp_seq_disp_mac.sv scp_seq_disp_rq.sv scp_seq_disp_perm.sv scp_seq_disp_mask.sv scp_seq_disp_lsu.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
owner: read_slang -DFORMAL --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_disp_alu.sv scp_seq_disp_mac.sv scp_seq_disp_rq.sv scp_seq_disp_perm.sv scp_seq_disp_mask.sv scp_seq_disp_lsu.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
cover: read_slang -DFORMAL --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_disp_alu.sv scp_seq_disp_mac.sv scp_seq_disp_rq.sv scp_seq_disp_perm.sv scp_seq_disp_mask.sv scp_seq_disp_lsu.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
owner_core: read_slang -DFORMAL -DSCP_OWNER_CORE -DSCP_SELECT=128 -DSCP_LEVEL=0 -DSCP_USE=0 -DSCP_STEP_USE=0 --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_disp_alu.sv scp_seq_disp_mac.sv scp_seq_disp_rq.sv scp_seq_disp_perm.sv scp_seq_disp_mask.sv scp_seq_disp_lsu.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
owner_known: read_slang -DFORMAL -DSCP_OWNER_CORE -DSCP_SELECT=512 -DSCP_LEVEL=9 -DSCP_USE=74 -DSCP_STEP_USE=10 --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_disp_alu.sv scp_seq_disp_mac.sv scp_seq_disp_rq.sv scp_seq_disp_perm.sv scp_seq_disp_mask.sv scp_seq_disp_lsu.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
owner_all: read_slang -DFORMAL -DSCP_OWNER_CORE -DSCP_SELECT=4 -DSCP_LEVEL=2 -DSCP_USE=43 -DSCP_STEP_USE=94 --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_disp_alu.sv scp_seq_disp_mac.sv scp_seq_disp_rq.sv scp_seq_disp_perm.sv scp_seq_disp_mask.sv scp_seq_disp_lsu.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
owner_rank: read_slang -DFORMAL -DSCP_OWNER_CORE -DSCP_SELECT=1024 -DSCP_LEVEL=10 -DSCP_USE=128 -DSCP_STEP_USE=384 --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_disp_alu.sv scp_seq_disp_mac.sv scp_seq_disp_rq.sv scp_seq_disp_perm.sv scp_seq_disp_mask.sv scp_seq_disp_lsu.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
owner_free: read_slang -DFORMAL -DSCP_OWNER_STEPS -DSCP_SELECT=14 -DSCP_LEVEL=1 --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_disp_alu.sv scp_seq_disp_mac.sv scp_seq_disp_rq.sv scp_seq_disp_perm.sv scp_seq_disp_mask.sv scp_seq_disp_lsu.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
owner_pool: read_slang -DFORMAL -DSCP_OWNER_STEPS -DSCP_SELECT=112 -DSCP_LEVEL=4 --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_disp_alu.sv scp_seq_disp_mac.sv scp_seq_disp_rq.sv scp_seq_disp_perm.sv scp_seq_disp_mask.sv scp_seq_disp_lsu.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
owner_pick: read_slang -DFORMAL -DSCP_OWNER_STEPS -DSCP_SELECT=1920 -DSCP_LEVEL=7 --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_disp_alu.sv scp_seq_disp_mac.sv scp_seq_disp_rq.sv scp_seq_disp_perm.sv scp_seq_disp_mask.sv scp_seq_disp_lsu.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
cover_deep: read_slang -DFORMAL -DSCP_LMUL_MAX=0 --unroll-limit=65536 --top scp_window_proof scp_pkg.sv scp_formal_pkg.sv scp_shadow.sv scp_seq.sv scp_seq_board.sv scp_seq_disp.sv scp_seq_disp_alu.sv scp_seq_disp_mac.sv scp_seq_disp_rq.sv scp_seq_disp_perm.sv scp_seq_disp_mask.sv scp_seq_disp_lsu.sv scp_seq_entry.sv scp_seq_window.sv scp_window_env.sv scp_window_proof.sv
prep -flatten -top scp_window_proof
opt_clean

[files]
scp_pkg.sv ../../build/formal/scp_pkg.sv
../../rtl/scp_shadow.sv
../../rtl/scp_seq.sv
../../rtl/scp_seq_board.sv
../../rtl/scp_seq_disp.sv
../../rtl/scp_seq_disp_alu.sv
../../rtl/scp_seq_disp_mac.sv
../../rtl/scp_seq_disp_rq.sv
../../rtl/scp_seq_disp_perm.sv
../../rtl/scp_seq_disp_mask.sv
../../rtl/scp_seq_disp_lsu.sv
../../rtl/scp_seq_entry.sv
../../rtl/scp_seq_window.sv
scp_formal.svh
../unit/scp_window_pair.svh
../unit/scp_window_link.svh
../unit/scp_shadow_dut.svh
../unit/scp_seq_dut.svh
scp_formal_pkg.sv
scp_window_env.sv
scp_window_proof.sv
