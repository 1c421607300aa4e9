`include "lh_defs.vh"

module lh_ref_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   run,
    input logic                   cfg_ref_fgr,
    input logic                   cfg_ref_sb_en,
    input logic [            3:0] cfg_ref_postpone,
    input logic [            3:0] cfg_ref_pullin,
    input logic [  `LH_RANKS-1:0] ref_due,
    input logic [  `LH_RANKS-1:0] ref_urgent,
    input logic [  `LH_RANKS-1:0] ref_pull_ok,
    input logic [  `LH_RANKS-1:0] ref_sb,
    input logic [2*`LH_RANKS-1:0] ref_sb_bank,
    input logic [  `LH_RANKS-1:0] ref_issue,
    input logic [  `LH_RANKS-1:0] window_tick,
    input logic [  `LH_RANKS-1:0] interval_end,
    input logic [  `LH_RANKS-1:0] ref_stop
);

  logic reset_done;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b0;
    else reset_done <= 1'b1;
  end

  a_bounds_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_ref_postpone >= 4'd1 && cfg_ref_pullin >= 4'd1 &&
                   cfg_ref_postpone <= (cfg_ref_fgr ? 4'd8 : 4'd4) &&
                   cfg_ref_pullin <= (cfg_ref_fgr ? 4'd8 : 4'd4));

  for (genvar r = 0; r < `LH_RANKS; r++) begin : g_rank
    a_idle_before_run :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !run |-> !ref_due[r] && !ref_urgent[r] && !ref_issue[r]);
    a_urgent_is_due :
    assert property (@(posedge clk) disable iff (!rst_n) ref_urgent[r] |-> ref_due[r]);
    a_due_pull_ok :
    assert property (@(posedge clk) disable iff (!rst_n) ref_due[r] |-> ref_pull_ok[r]);

    // same-bank refresh only in fgr mode with sb_en, in index order
    a_sb_mode :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ref_sb[r] == (cfg_ref_fgr && cfg_ref_sb_en));
    a_sb_bank_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !ref_sb[r] |->
                     ref_sb_bank[2*r+:2] == 2'd0);
    a_sb_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ref_issue[r] && ref_sb[r] |=>
                     ref_sb_bank[2*r+:2] == $past(
        ref_sb_bank[2*r+:2]
    ) + 2'd1);
    a_sb_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) !$past(
        ref_issue[r]
    ) && !$past(
        ref_stop[r]
    ) && $stable(
        ref_sb[r]
    ) |-> $stable(
        ref_sb_bank[2*r+:2]
    ));

    // D - R never passes POSTPONE and R - D never passes PULLIN
    a_postpone_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ref_urgent[r] && interval_end[r] |->
                     ref_issue[r] && (!ref_sb[r] || ref_sb_bank[2*r+:2] == 2'd3));
    a_pullin_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ref_issue[r] && (!ref_sb[r] || ref_sb_bank[2*r+:2] == 2'd3) |->
                     ref_pull_ok[r] || interval_end[r]);
    a_issue_needed :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ref_issue[r] |->
                     ref_pull_ok[r] || (ref_sb[r] && ref_sb_bank[2*r+:2] != 2'd0));

    a_window_cause :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) window_tick[r] |-> $past(
        ref_issue[r]
    ));
  end

endmodule

bind lh_ref lh_ref_chk u_lh_ref_chk (.*);
