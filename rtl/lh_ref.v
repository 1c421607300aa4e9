`include "lh_defs.vh"

module lh_ref (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   run,
    input  wire [            1:0] rate,
    input  wire [           15:0] cfg_t_refi,
    input  wire [           15:0] cfg_t_refi2,
    input  wire                   cfg_ref_fgr,
    input  wire                   cfg_ref_sb_en,
    input  wire [            3:0] cfg_ref_postpone,
    input  wire [            3:0] cfg_ref_pullin,
    input  wire                   cfg_timing_epoch,
    input  wire [           15:0] cfg_rh_window,
    output wire [  `LH_RANKS-1:0] ref_due,
    output wire [  `LH_RANKS-1:0] ref_urgent,
    output wire [  `LH_RANKS-1:0] ref_pull_ok,
    output wire [  `LH_RANKS-1:0] ref_sb,
    output wire [2*`LH_RANKS-1:0] ref_sb_bank,
    input  wire [  `LH_RANKS-1:0] ref_issue,
    input  wire [  `LH_RANKS-1:0] ref_stop,
    output wire [  `LH_RANKS-1:0] window_tick
);

  localparam INTERVAL_W = 16;
  localparam BOUND_W = 4;
  localparam BALANCE_W = 6;
  localparam INDEX_W = 2;
  localparam WINDOW_W = 17;

  localparam signed [BALANCE_W-1:0] BALANCE_MAX = {1'b0, {(BALANCE_W - 1) {1'b1}}};
  localparam signed [BALANCE_W-1:0] DOUBLE_MAX = {2'b00, {(BALANCE_W - 2) {1'b1}}};
  localparam [INDEX_W-1:0] LAST_INDEX = {INDEX_W{1'b1}};
  localparam RATE_W = 2;
  localparam RATE_HISTORY = 3;

  wire                 sb_mode;
  wire [`LH_RANKS-1:0] interval_end;
  wire [ WINDOW_W-1:0] window_normal;
  wire [ WINDOW_W-1:0] window_fine;

  assign sb_mode = cfg_ref_fgr && cfg_ref_sb_en;
  assign window_normal = {1'b0, cfg_rh_window} - 1'b1;
  assign window_fine = {cfg_rh_window, 1'b0} - 1'b1;

  // fastest rate of the last four cycles
  // The two bits of rate come through separate synchronizers and can settle up to three cycles
  // apart, so a sample can hold a value that is neither the old nor the new rate.
  reg  [RATE_HISTORY*RATE_W-1:0] rate_history_reg;
  wire [             RATE_W-1:0] rate_fastest;

  assign rate_fastest = rate | rate_history_reg[0+:RATE_W] | rate_history_reg[RATE_W+:RATE_W] |
      rate_history_reg[2*RATE_W+:RATE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      rate_history_reg <= {(RATE_HISTORY * RATE_W) {1'b0}};
    end else begin
      rate_history_reg <= {rate_history_reg[0+:(RATE_HISTORY-1)*RATE_W], rate};
    end
  end

  // intervals of both modes scaled by the temperature rate
  reg [INTERVAL_W-1:0] interval_normal;
  reg [INTERVAL_W-1:0] interval_fine;

  always @(*) begin
    case (rate_fastest)
      2'd0: begin
        interval_normal = cfg_t_refi;
        interval_fine   = cfg_t_refi2;
      end
      2'd1: begin
        interval_normal = {1'b0, cfg_t_refi[INTERVAL_W-1:1]};
        interval_fine   = {1'b0, cfg_t_refi2[INTERVAL_W-1:1]};
      end
      default: begin
        interval_normal = {2'b00, cfg_t_refi[INTERVAL_W-1:2]};
        interval_fine   = {2'b00, cfg_t_refi2[INTERVAL_W-1:2]};
      end
    endcase
  end

  // the checker takes the apply cycles from the epoch
  wire epoch_unused = cfg_timing_epoch;

  // per-rank interval, balance, bank index and window count
  // each rank has its own interval timer, because self-refresh exit restarts the accounting of
  // one rank while the other may still be asleep
  genvar r;
  generate
    for (r = 0; r < `LH_RANKS; r = r + 1) begin : g_rank
      reg         [INTERVAL_W-1:0] interval_reg;
      reg         [INTERVAL_W-1:0] timer_reg;
      reg         [INTERVAL_W-1:0] timer_next;
      wire        [INTERVAL_W-1:0] interval_next;
      wire                         rank_run;
      reg signed  [ BALANCE_W-1:0] balance_reg;
      reg signed  [ BALANCE_W-1:0] balance_next;
      reg signed  [ BALANCE_W-1:0] balance_count;
      wire signed [ BALANCE_W-1:0] balance_half;
      wire signed [ BALANCE_W-1:0] view_half;
      wire signed [ BALANCE_W-1:0] view_double;
      wire signed [ BALANCE_W-1:0] balance_view;
      reg         [   INDEX_W-1:0] sb_bank_reg;
      reg         [   INDEX_W-1:0] sb_bank_next;
      reg                          fgr_chosen_reg;
      reg                          sb_chosen_reg;
      wire                         set_open;
      reg                          set_open_reg;
      wire                         count_fgr;
      wire                         count_change;
      wire                         rank_fgr;
      wire                         rank_sb;
      wire                         fgr_change;
      wire                         set_kept;
      wire                         balance_owed;
      reg         [  WINDOW_W-1:0] window_count_reg;
      reg         [  WINDOW_W-1:0] window_count_next;
      wire        [  WINDOW_W-1:0] window_last;
      reg                          window_tick_reg;
      wire                         window_end;
      wire                         refresh_done;
      wire signed [ BALANCE_W-1:0] postpone;
      wire signed [ BALANCE_W-1:0] pullin;

      assign postpone = $signed({{(BALANCE_W - BOUND_W) {1'b0}}, cfg_ref_postpone});
      assign pullin   = $signed({{(BALANCE_W - BOUND_W) {1'b0}}, cfg_ref_pullin});
      assign rank_run = run && !ref_stop[r];

      // bank index after the command on the pins, which was chosen in the previous cycle
      always @(*) begin
        sb_bank_next = sb_bank_reg;
        if (!rank_run) begin
          sb_bank_next = {INDEX_W{1'b0}};
        end else if (ref_issue[r]) begin
          sb_bank_next = sb_chosen_reg ? sb_bank_reg + 1'b1 : {INDEX_W{1'b0}};
        end
      end

      // refresh mode of the rank
      // A set in progress is always completed. After an apply that leaves same-bank refresh the
      // rank keeps the old mode, with its units and interval, until the REFSB of index 3. The
      // balance counts the REFSB on the pins at once, but the picker sees the mode from flops
      // only, because ref_urgent is on the ACT pick path of lh_sched. So for one cycle after a
      // set opens or closes the flags can lag the count.
      assign set_open  = sb_bank_next != {INDEX_W{1'b0}};
      assign count_fgr = cfg_ref_fgr || set_open;
      assign rank_sb   = sb_mode || set_open_reg;
      assign rank_fgr  = cfg_ref_fgr || set_open_reg;
      assign set_kept  = !sb_mode && set_open_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          fgr_chosen_reg <= 1'b0;
          sb_chosen_reg  <= 1'b0;
          set_open_reg   <= 1'b0;
        end else begin
          fgr_chosen_reg <= count_fgr;
          sb_chosen_reg  <= rank_sb;
          set_open_reg   <= set_open;
        end
      end

      assign count_change = fgr_chosen_reg != count_fgr;
      assign fgr_change = fgr_chosen_reg != rank_fgr;

      // interval timer
      assign interval_next = count_fgr ? interval_fine : interval_normal;
      assign interval_end[r] = rank_run && (timer_reg == interval_reg - 1'b1);

      always @(*) begin
        if (!rank_run || interval_end[r]) begin
          timer_next = {INTERVAL_W{1'b0}};
        end else begin
          timer_next = timer_reg + 1'b1;
        end
      end

      // a new rate or mode takes effect from the next interval, so the one in progress keeps its length
      always @(posedge clk) begin
        if (!rst_n) begin
          interval_reg <= {INTERVAL_W{1'b0}};
          timer_reg    <= {INTERVAL_W{1'b0}};
        end else begin
          if (!rank_run || interval_end[r]) begin
            interval_reg <= interval_next;
          end
          timer_reg <= timer_next;
        end
      end

      // the fourth REFSB of a set counts as the refresh
      assign refresh_done = ref_issue[r] && (!sb_chosen_reg || (sb_bank_reg == LAST_INDEX));

      // A change of FGR converts the balance at two fine-granularity refreshes per normal one.
      // A debt is rounded up and a credit down, and both are ceil(x / 2). The flags show the
      // converted value already in the cycle of the change, because the row picker chooses under
      // the new mode in that cycle.
      assign balance_half = (balance_count >>> 1) + $signed(
          {{(BALANCE_W - 1) {1'b0}}, balance_count[0]}
      );
      assign view_half = (balance_reg >>> 1) + $signed({{(BALANCE_W - 1) {1'b0}}, balance_reg[0]});
      assign view_double = (balance_reg > DOUBLE_MAX) ? BALANCE_MAX : {balance_reg[BALANCE_W-2:0], 1'b0};
      assign balance_view = fgr_change ? (fgr_chosen_reg ? view_half : view_double) : balance_reg;

      always @(*) begin
        balance_count = balance_reg;
        if (interval_end[r] && !refresh_done) begin
          if (balance_reg != BALANCE_MAX) begin
            balance_count = balance_reg + 1'b1;
          end
        end else if (!interval_end[r] && refresh_done) begin
          balance_count = balance_reg - 1'b1;
        end

        if (!rank_run) begin
          balance_next = {BALANCE_W{1'b0}};
        end else if (count_change && fgr_chosen_reg) begin
          balance_next = balance_half;
        end else if (count_change) begin
          balance_next = (balance_count > DOUBLE_MAX) ? BALANCE_MAX : {balance_count[BALANCE_W-2:0], 1'b0};
        end else begin
          balance_next = balance_count;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          balance_reg <= {BALANCE_W{1'b0}};
          sb_bank_reg <= {INDEX_W{1'b0}};
        end else begin
          balance_reg <= balance_next;
          sb_bank_reg <= sb_bank_next;
        end
      end

      // A kept set owes its remaining REFSB at once, so that the rank leaves the old mode soon and
      // wakes from power-down for them. It still waits while a lowered PULLIN stops its pull-in,
      // to avoid taking R - D further past it.
      assign balance_owed = balance_view > $signed({BALANCE_W{1'b0}});
      assign ref_due[r] = rank_run && (balance_owed || (set_kept && ref_pull_ok[r]));
      // a balance outside new bounds stays urgent or stops pull-in until it is back inside
      assign ref_urgent[r] = rank_run && (balance_view >= postpone);
      assign ref_pull_ok[r] = rank_run && (balance_view > -pullin);
      assign ref_sb[r] = rank_sb;
      assign ref_sb_bank[r*INDEX_W+:INDEX_W] = rank_sb ? sb_bank_reg : {INDEX_W{1'b0}};

      assign window_last = count_fgr ? window_fine : window_normal;

      // a window ends after cfg_rh_window refreshes, twice that in fgr mode
      assign window_end = rank_run && refresh_done && (window_count_reg >= window_last);

      always @(*) begin
        if (!rank_run || window_end) begin
          window_count_next = {WINDOW_W{1'b0}};
        end else if (refresh_done) begin
          window_count_next = window_count_reg + 1'b1;
        end else begin
          window_count_next = window_count_reg;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          window_count_reg <= {WINDOW_W{1'b0}};
          window_tick_reg  <= 1'b0;
        end else begin
          window_count_reg <= window_count_next;
          window_tick_reg  <= window_end;
        end
      end

      assign window_tick[r] = window_tick_reg;
    end
  endgenerate

endmodule
