[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
prove: smtbmc yices

[script]
read_slang -DFORMAL lh_rh_seq.v lh_rh_seq_chk.sv lh_rh_prove.sv --top lh_rh_prove
prep -top lh_rh_prove

[files]
lh_rh_seq.v
../dv/chk/lh_rh_seq_chk.sv
lh_rh_prove.sv
