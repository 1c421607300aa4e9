[tasks]
prove
both
cover

[options]
prove: mode prove
prove: depth 8
both: mode prove
both: depth 8
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
both: smtbmc yices
cover: smtbmc yices

[script]
~both: read_slang -DFORMAL -I. lh_defs.vh lh_ram_1r1w.v lh_rh_lfsr.v lh_rh_update.v lh_rh.v lh_rh_formal.sv --top lh_rh_formal
both: read_slang -DFORMAL -DBOTH_BANKS -I. lh_defs.vh lh_ram_1r1w.v lh_rh_lfsr.v lh_rh_update.v lh_rh.v lh_rh_formal.sv --top lh_rh_formal
prep -top lh_rh_formal

[files]
../rtl/lh_defs.vh
../rtl/lh_ram_1r1w.v
../rtl/lh_rh_lfsr.v
../rtl/lh_rh_update.v
../rtl/lh_rh.v
lh_rh_formal.sv
