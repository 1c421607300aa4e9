[tasks]
order
order8

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
order: read_slang -DFORMAL lh_sched_age.v lh_sched_pick.v lh_sched_age_formal.sv --top lh_sched_age_formal
order8: read_slang -DFORMAL -G DEPTH=8 -G IDX_W=3 lh_sched_age.v lh_sched_pick.v lh_sched_age_formal.sv --top lh_sched_age_formal
prep -top lh_sched_age_formal

[files]
../rtl/lh_sched_age.v
../rtl/lh_sched_pick.v
lh_sched_age_formal.sv
