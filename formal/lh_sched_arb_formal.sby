[tasks]
grant
stable

[options]
grant: mode prove
grant: depth 8
stable: mode bmc
stable: depth 8

[engines]
smtbmc yices

[script]
grant: read_slang -DFORMAL -I. lh_defs.vh lh_sched_arb.v lh_sched_arb_formal.sv --top lh_sched_arb_formal
stable: read_slang -DFORMAL -DSTABLE_CLASS -I. lh_defs.vh lh_sched_arb.v lh_sched_arb_formal.sv --top lh_sched_arb_formal
prep -top lh_sched_arb_formal

[files]
../rtl/lh_defs.vh
../rtl/lh_sched_arb.v
lh_sched_arb_formal.sv
