[tasks]
turn
cover

[options]
turn: mode prove
turn: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
turn: read_slang -DFORMAL -I. lh_defs.vh lh_sched_col.v lh_sched_col_formal.sv --top lh_sched_col_formal
cover: read_slang -DFORMAL -DCOVER -I. lh_defs.vh lh_sched_col.v lh_sched_col_formal.sv --top lh_sched_col_formal
prep -top lh_sched_col_formal

[files]
../rtl/lh_defs.vh
../rtl/lh_sched_col.v
lh_sched_col_formal.sv
