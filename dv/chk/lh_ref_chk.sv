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
    input logic [  `LH_RANKS-1:0] interval_end,
    input logic [  `LH_RANKS-1:0] ref_stop
);

  logic reset_done;

  // values the row picker saw when it chose the command now on the pins
  logic fgr_seen;
  logic [3:0] postpone_seen;
  logic [3:0] pullin_seen;
  logic [`LH_RANKS-1:0] sb_seen;
  logic [2*`LH_RANKS-1:0] bank_seen;
  logic [`LH_RANKS-1:0] pull_seen;
  logic [`LH_RANKS-1:0] refsb_seen;
  logic [`LH_RANKS-1:0] stop_seen;
  logic epoch_seen;
  logic applied;
  logic applied_last;
  logic fgr_change;
  logic cfg_change;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b0;
    else reset_done <= 1'b1;
    fgr_seen <= cfg_ref_fgr;
    postpone_seen <= cfg_ref_postpone;
    pullin_seen <= cfg_ref_pullin;
    sb_seen <= ref_sb;
    bank_seen <= ref_sb_bank;
    pull_seen <= ref_pull_ok;
    refsb_seen <= ref_issue & sb_seen;
    stop_seen <= ref_stop;
    epoch_seen <= cfg_timing_epoch;
    applied_last <= applied;
  end

  // first cycle of the values of a timing apply
  assign applied = reset_done && (cfg_timing_epoch != epoch_seen);

  assign fgr_change = reset_done && (cfg_ref_fgr != fgr_seen);
  assign cfg_change = reset_done && (fgr_change || ref_sb != sb_seen ||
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
    logic fresh_set;
    logic set_open;
    logic set_open_next;
    logic abandoned;
    logic outside;
    logic excursion;
    logic excursion_next;
    int balance;
    int view;
    int balance_next;
    int ceiling;
    int floor_value;
    int postpone;
    int pullin;

    // D - R by the rules of the specification, in units of the mode in force
    always_comb begin
      rank_run = run && !ref_stop[r];
      postpone = int'(cfg_ref_postpone);
      pullin = int'(cfg_ref_pullin);
      done = ref_issue[r] && (!sb_seen[r] || bank_seen[2*r+:2] == 2'd3);

      // The REFSB on the pins in the first cycle of an apply belongs to the old set, and that set
      // is abandoned unless the REFSB completes it.
      set_open_next = (ref_issue[r] && sb_seen[r] && !done) || (set_open && !done);
      abandoned = applied && set_open_next;
      fresh_set = !sb_seen[r] || applied || applied_last;
      view = fgr_change ? convert(balance, fgr_seen) : balance;
      balance_next = balance + int'(interval_end[r]) - int'(done);
      if (fgr_change) balance_next = convert(balance_next, fgr_seen);
      outside = balance_next > postpone || balance_next < -pullin;
      excursion_next = (applied ? outside || abandoned : excursion) && !(interval_end[r] && !outside);
    end

    // A balance left outside lowered bounds by an apply, or behind by an abandoned set, may not
    // grow by more than the interval in progress, and never more than one above its lowest value
    // since.
    always_ff @(posedge clk) begin
      if (!rst_n || !rank_run) begin
        balance <= 0;
        excursion <= 1'b0;
        ceiling <= 0;
        floor_value <= 0;
        set_open <= 1'b0;
      end else begin
        balance <= balance_next;
        excursion <= excursion_next;
        set_open <= set_open_next && !applied;
        if (applied) begin
          ceiling <= (balance_next > postpone ? balance_next : postpone) + 1;
          floor_value <= balance_next < -pullin ? balance_next : -pullin;
        end else if ((balance_next > postpone ? balance_next : postpone) + 1 < ceiling) begin
          ceiling <= (balance_next > postpone ? balance_next : postpone) + 1;
        end
      end
    end

    a_idle_before_run :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !run |-> !ref_due[r] && !ref_urgent[r] && !ref_issue[r]);
    a_urgent_is_due :
    assert property (@(posedge clk) disable iff (!rst_n) ref_urgent[r] |-> ref_due[r]);
    a_due_pull_ok :
    assert property (@(posedge clk) disable iff (!rst_n) ref_due[r] |-> ref_pull_ok[r]);

    // flags follow the balance and the bounds in force
    a_due_balance :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run |-> ref_due[r] == (view > 0));
    a_urgent_balance :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run |-> ref_urgent[r] == (view >= postpone));
    a_pull_balance :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run |-> ref_pull_ok[r] == (view > -pullin));

    // same-bank refresh only in fgr mode with sb_en, in index order, each apply starting a new set
    a_sb_mode :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ref_sb[r] == (cfg_ref_fgr && cfg_ref_sb_en));
    a_sb_bank_idle :
    assert property (@(posedge clk) disable iff (!rst_n) !ref_sb[r] |->
                     ref_sb_bank[2*r+:2] == 2'd0);
    a_sb_start :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     ref_sb[r] && fresh_set |-> ref_sb_bank[2*r+:2] == 2'd0);
    a_sb_order :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     ref_sb[r] && refsb_seen[r] |->
                     ref_sb_bank[2*r+:2] == (fresh_set ? 2'd0 : bank_seen[2*r+:2] + 2'd1));
    a_sb_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     ref_sb[r] && !fresh_set && !refsb_seen[r] && !stop_seen[r] |->
                     ref_sb_bank[2*r+:2] == bank_seen[2*r+:2]);

    // D - R never passes POSTPONE and R - D never passes PULLIN, except after an apply
    a_postpone_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run && !excursion_next |-> balance_next <= postpone);
    a_pullin_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run && !excursion_next |-> balance_next >= -pullin);
    a_excursion_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_run && excursion_next && !applied |->
                     balance_next <= ceiling && balance_next >= floor_value);
    a_issue_needed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     ref_issue[r] |-> pull_seen[r] || (sb_seen[r] && bank_seen[2*r+:2] != 2'd0));

    a_window_cause :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) window_tick[r] |-> $past(
        ref_issue[r]
    ));
  end

endmodule

bind lh_ref lh_ref_chk u_lh_ref_chk (.*);
