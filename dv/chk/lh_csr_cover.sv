`include "lh_defs.vh"

module lh_csr_cover (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      apb_write,
    input logic [`LH_APB_ADDR_W-1:0] word_addr,
    input logic                      lock_reg,
    input logic                      map_apply_reg,
    input logic                      map_shadow_valid,
    input logic                      timing_apply_reg,
    input logic                      timing_shadow_valid
);

  cp_apply_map :
  cover property (@(posedge clk) disable iff (!rst_n) map_apply_reg && map_shadow_valid);
  cp_apply_timing :
  cover property (@(posedge clk) disable iff (!rst_n) timing_apply_reg && timing_shadow_valid);
  cp_apply_map_refused :
  cover property (@(posedge clk) disable iff (!rst_n) map_apply_reg && !map_shadow_valid);
  cp_apply_timing_refused :
  cover property (@(posedge clk) disable iff (!rst_n) timing_apply_reg && !timing_shadow_valid);
  cp_apply_locked :
  cover property (@(posedge clk) disable iff (!rst_n) apb_write && word_addr == `LH_REG_APPLY && lock_reg);

endmodule

bind lh_csr lh_csr_cover u_lh_csr_cover (.*);
