[tasks]
room
serve
served
gap
bound
cover

[options]
room: mode prove
room: depth 10
serve: mode prove
serve: depth 16
served: mode prove
served: depth 16
gap: mode prove
gap: depth 32
bound: mode prove
bound: depth 16
cover: mode cover
cover: depth 40

[engines]
room: smtbmc yices
serve: smtbmc yices
served: smtbmc yices
gap: smtbmc yices
bound: smtbmc yices
cover: smtbmc yices

[script]
room: read_slang -DFORMAL -I. lh_defs.vh lh_mit.v lh_mit_formal.sv --top lh_mit_formal
serve: read_slang -DFORMAL -DSERVE -I. lh_defs.vh lh_mit.v lh_mit_formal.sv --top lh_mit_formal
served: read_slang -DFORMAL -DSERVED -I. lh_defs.vh lh_mit.v lh_mit_formal.sv --top lh_mit_formal
gap: read_slang -DFORMAL -DGAP -I. lh_defs.vh lh_mit.v lh_mit_formal.sv --top lh_mit_formal
bound: read_slang -DFORMAL -DGAP -DBOUND -I. lh_defs.vh lh_mit.v lh_mit_formal.sv --top lh_mit_formal
cover: read_slang -DFORMAL -I. lh_defs.vh lh_mit.v lh_mit_formal.sv --top lh_mit_formal
prep -top lh_mit_formal
memory_map

[files]
../rtl/lh_defs.vh
lh_mit_contract.vh
../rtl/lh_mit.v
lh_mit_formal.sv
