`ifndef LH_MIT_CONTRACT_VH
`define LH_MIT_CONTRACT_VH

// contract bounds at the bank timing of lh_mit_env, both tight there
`define LH_MIT_CLOSE 6
`define LH_MIT_READY 10

`endif
