[tasks]
contract
cover

[options]
contract: mode prove
contract: depth 16
cover: mode cover
cover: depth 24

[engines]
contract: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DFORMAL -DLH_REDUCED -DLH_RQ_DEPTH=2 -DLH_RQ_IDX_W=1 -DLH_WQ_DEPTH=2 -DLH_WQ_IDX_W=1 -I. lh_defs.vh lh_bank_timer.v lh_bank.v lh_sched_row.v lh_mit_env.sv --top lh_mit_env
prep -top lh_mit_env
memory_map
opt -fast
opt_clean

[files]
../rtl/lh_defs.vh
lh_mit_contract.vh
../rtl/lh_bank_timer.v
../rtl/lh_bank.v
../rtl/lh_sched_row.v
lh_mit_env.sv
