[tasks]
room
served
gap
bound
cover

[options]
room: mode prove
room: depth 10
served: mode prove
gap: mode prove
gap: depth 16
bound: mode prove
cover: mode cover
cover: depth 40

[engines]
room: smtbmc yices
served: abc pdr
gap: smtbmc yices
bound: abc pdr
cover: smtbmc yices

[script]
room: read_slang -DFORMAL -DROOM -I. lh_defs.vh lh_mit.v lh_mit_formal.sv --top lh_mit_formal
served: read_slang -DFORMAL -DSERVED -I. lh_defs.vh lh_mit.v lh_mit_formal.sv --top lh_mit_formal
gap: read_slang -DFORMAL -DGAP -I. lh_defs.vh lh_mit.v lh_mit_formal.sv --top lh_mit_formal
bound: read_slang -DFORMAL -DBOUND -I. lh_defs.vh lh_mit.v lh_mit_formal.sv --top lh_mit_formal
cover: read_slang -DFORMAL -I. lh_defs.vh lh_mit.v lh_mit_formal.sv --top lh_mit_formal
prep -top lh_mit_formal

[files]
../rtl/lh_defs.vh
../rtl/lh_mit.v
lh_mit_formal.sv
