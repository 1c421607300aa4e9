`include "lh_defs.vh"

module lh_ref_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   run,
    input logic                   cfg_ref_fgr,
    input logic                   cfg_ref_sb_en,
    input logic [            3:0] cfg_ref_postpone,
    input logic [            3:0] cfg_ref_pullin,
    input logic                   cfg_timing_epoch,
    input logic [  `LH_RANKS-1:0] ref_due,
    input logic [  `LH_RANKS-1:0] ref_urgent,
    input logic [  `LH_RANKS-1:0] ref_pull_ok,
    input logic [  `LH_RANKS-1:0] ref_sb,
    input logic [2*`LH_RANKS-1:0] ref_sb_bank,
    input logic [  `LH_RANKS-1:0] ref_issue,
    input logic [  `LH_RANKS-1:0] window_tick,
    input logic [           15:0] cfg_rh_window,
    input logic [  `LH_RANKS-1:0] interval_end,
    input logic [  `LH_RANKS-1:0] ref_stop
);

  logic reset_done;

  // values the row picker saw when it chose the command now on the pins
  logic [3:0] postpone_seen;
  logic [3:0] pullin_seen;
  logic cfg_fgr_seen;
  logic cfg_sb_seen;
  logic [`LH_RANKS-1:0] sb_seen;
  logic [2*`LH_RANKS-1:0] bank_seen;
  logic [`LH_RANKS-1:0] pull_seen;
  logic epoch_seen;
  logic applied;
  logic cfg_sb;
  logic cfg_change;
  logic bounds_lowered;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b0;
    else reset_done <= 1'b1;
    postpone_seen <= cfg_ref_postpone;
    pullin_seen <= cfg_ref_pullin;
    cfg_fgr_seen <= cfg_ref_fgr;
    cfg_sb_seen <= cfg_sb;
    sb_seen <= ref_sb;
    bank_seen <= ref_sb_bank;
    pull_seen <= ref_pull_ok;
    epoch_seen <= cfg_timing_epoch;
  end

  // first cycle of the values of a timing apply
  assign applied = reset_done && (cfg_timing_epoch != epoch_seen);
  assign cfg_sb = cfg_ref_fgr && cfg_ref_sb_en;

  // only lowered bounds or a change of units can leave a balance outside them
  assign bounds_lowered = cfg_ref_postpone < postpone_seen || cfg_ref_pullin < pullin_seen ||
                          cfg_ref_fgr != cfg_fgr_seen;

  assign cfg_change = reset_done && (cfg_ref_fgr != cfg_fgr_seen || cfg_sb != cfg_sb_seen ||
                                     cfg_ref_postpone != postpone_seen || cfg_ref_pullin != pullin_seen);

  // two fine-granularity refreshes per normal one, debt rounded up and credit down
  function automatic int convert(int value, logic from_fgr);
    return from_fgr ? (value + 1) >>> 1 : 2 * value;
  endfunction

  // REF_CTRL changes only with an apply
  a_cfg_at_apply :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) cfg_change |-> applied);

  a_bounds_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_ref_postpone >= 4'd1 && cfg_ref_pullin >= 4'd1 &&
                   cfg_ref_postpone <= (cfg_ref_fgr ? 4'd8 : 4'd4) &&
                   cfg_ref_pullin <= (cfg_ref_fgr ? 4'd8 : 4'd4));

  for (genvar r = 0; r < `LH_RANKS; r++) begin : g_rank
    logic rank_run;
    logic done;
    logic [1:0] index;
    logic [1:0] index_next;
    logic set_open;
    logic kept;
    logic mode_fgr;
    logic view_fgr;
    logic mode_fgr_seen;
    logic mode_change;
    logic lowering;
    logic outside;
    logic excursion;
    logic excursion_next;
    int balance;
    int view;
    int balance_next;
    int lowest;
    int lowest_next;
    int start_value;
    int postpone;
    int pullin;

    // D - R by the rules of the specification, in units of the rank's own mode
    always_comb begin
      rank_run = run && !ref_stop[r];
      postpone = int'(cfg_ref_postpone);
      pullin = int'(cfg_ref_pullin);

      // REFSB on the pins since the last complete set, never reset by an apply
      done = ref_issue[r] && (!sb_seen[r] || index == 2'd3);
      index_next = index;
      if (!rank_run) index_next = 2'd0;
      else if (ref_issue[r]) index_next = sb_seen[r] ? index + 2'd1 : 2'd0;
      set_open = index_next != 2'd0;
      kept = !cfg_sb && index != 2'd0;

      // A rank with a set in progress keeps fine granularity until the set is complete. The count
      // takes the REFSB on the pins at once, the flags a cycle later.
      mode_fgr = cfg_ref_fgr || set_open;
      mode_change = reset_done && mode_fgr != mode_fgr_seen;
      view_fgr = cfg_ref_fgr || index != 2'd0;
      view = reset_done && view_fgr != mode_fgr_seen ? convert(balance, mode_fgr_seen) : balance;
      balance_next = balance + int'(interval_end[r]) - int'(done);
      if (mode_change) balance_next = convert(balance_next, mode_fgr_seen);
      outside = balance_next > postpone || balance_next < -pullin;
      lowering = (applied && bounds_lowered) || mode_change;
      excursion_next = ((lowering && outside) || excursion) && !(interval_end[r] && !outside);
      lowest_next = excursion && balance_next < lowest ? balance_next : lowest;
      if (!excursion) lowest_next = balance_next;
    end

    // A balance carried outside lowered bounds may stay outside only until an interval end finds
    // it inside. Meanwhile its debt rises at most one above its lowest value, because an interval
    // can end before the urgent refresh completes, and its credit never grows.
    always_ff @(posedge clk) begin
      if (!rst_n || !rank_run) begin
        balance <= 0;
        excursion <= 1'b0;
        lowest <= 0;
        start_value <= 0;
        index <= 2'd0;
      end else begin
        balance <= balance_next;
        excursion <= excursion_next;
        lowest <= lowest_next;
        if (!excursion) start_value <= balance_next;
        index <= index_next;
      end
      mode_fgr_seen <= rst_n ? mode_fgr : 1'b0;
    end

    a_idle_before_run :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !run |-> !ref_due[r] && !ref_urgent[r] && !ref_issue[r]);
    a_urgent_is_due :
    assert property (@(posedge clk) disable iff (!rst_n) ref_urgent[r] |-> ref_due[r]);
    a_due_pull_ok :
    assert property (@(posedge clk) disable iff (!rst_n) ref_due[r] |-> ref_pull_ok[r]);

    // flags follow the balance and the bounds in force, and a kept set owes its remaining REFSB
    a_due_balance :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run |-> ref_due[r] == (view > 0 || (kept && view > -pullin)));
    a_urgent_balance :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run |-> ref_urgent[r] == (view >= postpone));
    a_pull_balance :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run |-> ref_pull_ok[r] == (view > -pullin));

    // same-bank refresh in fgr mode with sb_en, and outside it only to complete a set
    a_sb_mode :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     ref_sb[r] == (cfg_sb || index != 2'd0));
    a_sb_bank_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !ref_sb[r] |->
                     ref_sb_bank[2*r+:2] == 2'd0);
    a_sb_index :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     ref_sb[r] |-> ref_sb_bank[2*r+:2] == index);
    a_set_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     ref_issue[r] && !sb_seen[r] |-> index == 2'd0);

    // D - R never passes POSTPONE and R - D never passes PULLIN, except after an apply
    a_postpone_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run && !excursion_next |-> balance_next <= postpone);
    a_pullin_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run && !excursion_next |-> balance_next >= -pullin);
    a_excursion_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run && excursion && excursion_next |->
                     balance_next <= (lowest + 1 > postpone ? lowest + 1 : postpone) &&
                     balance_next >= (start_value < -pullin ? start_value : -pullin));
    a_issue_needed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     ref_issue[r] |-> pull_seen[r] || (sb_seen[r] && bank_seen[2*r+:2] != 2'd0));

    a_window_cause :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) window_tick[r] |-> $past(
        ref_issue[r]
    ));

    // counted refreshes of the window that the tick ends, at least cfg_rh_window in either mode
    int window_refreshes;

    always_ff @(posedge clk) begin
      if (!rst_n || !rank_run) window_refreshes <= 0;
      else if (window_tick[r]) window_refreshes <= done ? 1 : 0;
      else if (done) window_refreshes <= window_refreshes + 1;
    end

    a_window_length :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     window_tick[r] |-> window_refreshes >= int'($past(cfg_rh_window)));
  end

endmodule

bind lh_ref lh_ref_chk u_lh_ref_chk (.*);
