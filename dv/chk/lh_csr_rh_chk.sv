`include "lh_defs.vh"

module lh_csr_rh_chk #(
    parameter int PORTS = `LH_PORTS
) (
    input logic        clk,
    input logic        rst_n,
    input logic        apply,
    input logic        accept,
    input logic        refuse,
    input logic        weaker_reg,
    input logic        parity_found,
    input logic        map_geometry_changed,
    input logic        fgr_changed,
    input logic [ 1:0] cfg_radius,
    input logic [12:0] cfg_t,
    input logic [12:0] cfg_l,
    input logic [15:0] cfg_prob,
    input logic [31:0] cfg_seed,
    input logic [15:0] cfg_window,
    input logic [23:0] meter_ivl,
    input logic [15:0] meter_budget,
    input logic        lfsr_load,
    input logic        fail_closed,
    input logic        clear_all,
    input logic [PORTS-1:0] throttle
);

  logic reset_done;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b0;
    else reset_done <= 1'b1;
  end

  // the active configuration is always a valid one
  a_active_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_t >= 13'd8 && cfg_l != 13'd0 && cfg_l <= (cfg_t >> 1) &&
                   (cfg_radius == 2'd1 || cfg_radius == 2'd2) &&
                   (32'(cfg_prob) * 32'(cfg_t) >= 32'h0008_0000) && cfg_prob <= 16'd16384 &&
                   cfg_seed != 32'd0 && cfg_window >= 16'd4 && meter_ivl >= 24'd16)
  else $error("lh_csr_rh_chk: invalid active tracker configuration");

  // apply decided in the cycle after the write, effects one cycle later
  a_apply_decided :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) $past(apply) |-> accept || refuse)
  else $error("lh_csr_rh_chk: apply neither accepted nor refused");

  a_load_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) lfsr_load == $past(accept))
  else $error("lh_csr_rh_chk: lfsr load without an accepted apply");

  a_clear_causes :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                   clear_all == $past(refuse || (accept && weaker_reg) || parity_found || map_geometry_changed ||
                                      fgr_changed))
  else $error("lh_csr_rh_chk: clear_all does not follow its causes");

  // only an accepted apply clears the fail-closed flag, and refusal or parity sets it
  a_fail_closed_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) $fell(fail_closed) |-> $past(accept))
  else $error("lh_csr_rh_chk: fail-closed flag cleared without an accepted apply");

  a_fail_closed_set :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                   $past((refuse || parity_found) && !accept) |-> fail_closed)
  else $error("lh_csr_rh_chk: refusal or parity error did not fail closed");

  // metering is off with a zero budget
  a_throttle_budget :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                   (throttle & ~$past(throttle)) != '0 |-> $past(meter_budget) != 16'd0)
  else $error("lh_csr_rh_chk: port throttled with metering off");

endmodule

bind lh_csr_rh lh_csr_rh_chk u_lh_csr_rh_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apply(apply),
    .accept(accept),
    .refuse(refuse),
    .weaker_reg(weaker_reg),
    .parity_found(parity_found),
    .map_geometry_changed(map_geometry_changed),
    .fgr_changed(fgr_changed),
    .cfg_radius(cfg_radius),
    .cfg_t(cfg_t),
    .cfg_l(cfg_l),
    .cfg_prob(cfg_prob),
    .cfg_seed(cfg_seed),
    .cfg_window(cfg_window),
    .meter_ivl(meter_ivl),
    .meter_budget(meter_budget),
    .lfsr_load(lfsr_load),
    .fail_closed(fail_closed),
    .clear_all(clear_all),
    .throttle(throttle)
);
