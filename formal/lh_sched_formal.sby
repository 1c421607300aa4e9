[tasks]
bound
insert
bypass
cover

[options]
bound: mode prove
bound: depth 10
insert: mode bmc
insert: depth 20
bypass: mode bmc
bypass: depth 20
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
bound: read_slang -DFORMAL -DBOUND -DLH_RQ_DEPTH=2 -DLH_RQ_IDX_W=1 -DLH_WQ_DEPTH=2 -DLH_WQ_IDX_W=1 -DLH_AGED_ROW_CAS=4 -I. lh_defs.vh lh_ram_1r1w.v lh_sched_age.v lh_sched_pick.v lh_sched_arb.v lh_sched_ins.v lh_sched_rq.v lh_sched_wq.v lh_sched_row.v lh_sched_col.v lh_sched.v lh_sched_formal.sv --top lh_sched_formal
insert: read_slang -DFORMAL -DINSERT -DLH_RQ_DEPTH=2 -DLH_RQ_IDX_W=1 -DLH_WQ_DEPTH=2 -DLH_WQ_IDX_W=1 -DLH_AGED_ROW_CAS=4 -I. lh_defs.vh lh_ram_1r1w.v lh_sched_age.v lh_sched_pick.v lh_sched_arb.v lh_sched_ins.v lh_sched_rq.v lh_sched_wq.v lh_sched_row.v lh_sched_col.v lh_sched.v lh_sched_formal.sv --top lh_sched_formal
bypass: read_slang -DFORMAL -DBYPASS -DLH_RQ_DEPTH=2 -DLH_RQ_IDX_W=1 -DLH_WQ_DEPTH=2 -DLH_WQ_IDX_W=1 -DLH_AGED_ROW_CAS=4 -I. lh_defs.vh lh_ram_1r1w.v lh_sched_age.v lh_sched_pick.v lh_sched_arb.v lh_sched_ins.v lh_sched_rq.v lh_sched_wq.v lh_sched_row.v lh_sched_col.v lh_sched.v lh_sched_formal.sv --top lh_sched_formal
cover: read_slang -DFORMAL -DCOVER -DLH_RQ_DEPTH=2 -DLH_RQ_IDX_W=1 -DLH_WQ_DEPTH=2 -DLH_WQ_IDX_W=1 -DLH_AGED_ROW_CAS=4 -DLH_SCHED_FORMAL_COVER=12 -I. lh_defs.vh lh_ram_1r1w.v lh_sched_age.v lh_sched_pick.v lh_sched_arb.v lh_sched_ins.v lh_sched_rq.v lh_sched_wq.v lh_sched_row.v lh_sched_col.v lh_sched.v lh_sched_formal.sv --top lh_sched_formal
prep -top lh_sched_formal
memory_map
opt -fast
opt_clean

[files]
../rtl/lh_defs.vh
../rtl/lh_ram_1r1w.v
../rtl/lh_sched_age.v
../rtl/lh_sched_pick.v
../rtl/lh_sched_arb.v
../rtl/lh_sched_ins.v
../rtl/lh_sched_rq.v
../rtl/lh_sched_wq.v
../rtl/lh_sched_row.v
../rtl/lh_sched_col.v
../rtl/lh_sched.v
lh_sched_formal.sv
