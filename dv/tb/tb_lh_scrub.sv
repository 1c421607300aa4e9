`include "lh_defs.vh"

module tb_lh_scrub;

  localparam int Ranks = `LH_RANKS;
  localparam int BankRowW = `LH_RANKS * `LH_BANKS * `LH_ROW_W;
  localparam int BgBits = `LH_BG_BITS;
  localparam int MaxReports = 20;
  // a request may follow its two conditions by this many cycles
  localparam int Slack = 3;
  // RL of 2, the phy stage and the two decoder stages
  localparam int ReturnDelay = 5;

  localparam int OutcomeClean = 0;
  localparam int OutcomeCorrected = 1;
  localparam int OutcomeErasure = 2;
  localparam int OutcomeUncorrectable = 3;

  typedef enum int {
    DirtyNone,
    DirtyEarly,
    DirtyWaiting,
    DirtyOtherRow,
    DirtyOtherColumn
  } dirty_t;

  logic clk = 1'b0;
  logic rst_n;
  logic run;
  logic pause;
  logic cfg_scrub_enable;
  logic [23:0] cfg_scrub_interval;
  logic [4:0] cfg_map_row_bits;
  logic cfg_map_two_ranks;
  logic [`LH_CMD_W-1:0] cmd1;
  logic [BankRowW-1:0] bank_row;
  logic scrub_valid;
  logic [`LH_LINE_W-1:0] scrub_data;
  logic [1:0] scrub_outcome;
  logic scrub_rd_valid;
  logic [`LH_A_W-1:0] scrub_rd_addr;
  logic scrub_rd_ready;
  logic scrub_wr_valid;
  logic [`LH_A_W-1:0] scrub_wr_addr;
  logic [`LH_LINE_W-1:0] scrub_wr_data;
  logic scrub_wr_ready;
  logic pass_event;
  logic idle;

  logic rd_allow;
  logic wr_allow;

  assign scrub_rd_ready = scrub_rd_valid && rd_allow;
  assign scrub_wr_ready = scrub_wr_valid && wr_allow;

  always #5 clk = ~clk;

  lh_scrub dut (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .pause(pause),
    .cfg_scrub_enable(cfg_scrub_enable),
    .cfg_scrub_interval(cfg_scrub_interval),
    .cfg_map_row_bits(cfg_map_row_bits),
    .cfg_map_two_ranks(cfg_map_two_ranks),
    .cmd1(cmd1),
    .bank_row(bank_row),
    .scrub_rd_valid(scrub_rd_valid),
    .scrub_rd_addr(scrub_rd_addr),
    .scrub_rd_ready(scrub_rd_ready),
    .scrub_wr_valid(scrub_wr_valid),
    .scrub_wr_addr(scrub_wr_addr),
    .scrub_wr_data(scrub_wr_data),
    .scrub_wr_ready(scrub_wr_ready),
    .scrub_valid(scrub_valid),
    .scrub_data(scrub_data),
    .scrub_outcome(scrub_outcome),
    .pass_event(pass_event),
    .idle(idle)
  );

  // responder knobs, set by the phases
  int rd_ready_percent;
  int wr_ready_percent;
  int rd_delay_max;
  int return_extra_max;
  int dirty_percent;
  bit fast_outcomes;
  bit check_late;

  // model of the walk
  longint now = 0;
  int errors = 0;
  longint expect_index;
  bit restart;
  longint last_requested;
  bit pass_seen;
  longint pass_events;
  longint lines_requested;
  longint lines_done;
  longint active_since_rise;
  bit have_rise;
  int inactive_run;
  bit late_reported;
  logic [23:0] rise_interval;
  longint pass_start;
  longint pass_cycles;

  // the open request and the line in flight
  bit request_open;
  logic [`LH_A_W-1:0] request_addr;
  bit in_flight;
  logic [`LH_A_W-1:0] line_addr;
  longint taken_at;
  longint rd_at;
  longint return_at;
  longint inject_at;
  longint returned_at;
  longint completed_at;
  int outcome;
  logic [`LH_LINE_W-1:0] line_data;
  dirty_t dirty;
  bit dirty_seen;
  bit returned;
  bit wr_expected;
  bit wr_was_valid;
  bit wr_taken_last;
  logic [`LH_LINE_W-1:0] wr_data_taken;
  int wr_wait;
  logic [15:0] current_row;

  // case counts, each phase must reach its own
  longint outcome_count[4];
  longint dirty_count[5];
  longint writebacks;
  longint drops;
  longint withdrawals;

  string phase;

  function automatic void fail(string text);
    errors++;
    if (errors <= MaxReports) $display("ERROR cycle %0d in the %s phase: %s", now, phase, text);
  endfunction

  function automatic longint line_count();
    return longint'(1) << (`LH_COL_W + `LH_BANK_W + BgBits + ((Ranks > 1 && cfg_map_two_ranks) ? 1 : 0) +
                           int'(cfg_map_row_bits));
  endfunction

  function automatic longint interval_cycles();
    return cfg_scrub_interval == 0 ? 1 : longint'(cfg_scrub_interval);
  endfunction

  // decoded address of line index i under the pass order of the specification
  function automatic logic [`LH_A_W-1:0] line_address(longint index);
    logic [`LH_A_W-1:0] addr;
    longint rest;
    int rows;
    logic [15:0] row;
    rows = int'(cfg_map_row_bits);
    addr = '0;
    addr[`LH_A_COL+:`LH_COL_W] = index[6:0];
    addr[`LH_A_BANK+:`LH_BANK_W] = index[8:7];
    rest = index >> 9;
    addr[`LH_A_BG+:`LH_BGF_W] = `LH_BGF_W'(rest & ((longint'(1) << BgBits) - 1));
    rest = rest >> BgBits;
    if (Ranks > 1 && cfg_map_two_ranks) begin
      addr[`LH_A_RANK] = rest[0];
      rest = rest >> 1;
    end
    row = 16'(rest & ((longint'(1) << rows) - 1));
    addr[`LH_A_ROW+:`LH_ROW_W] = row;
    addr[`LH_A_SB+:`LH_SB_W] = 2'(row >> (rows - 2));
    return addr;
  endfunction

  function automatic logic [`LH_CMD_W-1:0] column_word(logic [3:0] op, logic [`LH_A_W-1:0] addr);
    logic [`LH_CMD_W-1:0] word;
    word = '0;
    word[`LH_C_OP+:4] = op;
    word[`LH_C_PHASE+:3] = `LH_COL_PHASE;
    word[`LH_C_RANK] = addr[`LH_A_RANK];
    word[`LH_C_BG+:3] = addr[`LH_A_BG+:3];
    word[`LH_C_BANK+:2] = addr[`LH_A_BANK+:2];
    word[`LH_C_COL+:`LH_COL_W] = addr[`LH_A_COL+:`LH_COL_W];
    return word;
  endfunction

  function automatic logic [BankRowW-1:0] every_bank(logic [15:0] row);
    logic [BankRowW-1:0] rows;
    for (int b = 0; b < BankRowW / `LH_ROW_W; b++) rows[b*`LH_ROW_W+:`LH_ROW_W] = row;
    return rows;
  endfunction

  function automatic logic [`LH_LINE_W-1:0] random_line();
    logic [`LH_LINE_W-1:0] value;
    for (int w = 0; w < `LH_LINE_W / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  function automatic int pick_outcome(longint index);
    int draw;
    if (fast_outcomes) return (index % 65536 == 5) ? OutcomeCorrected : OutcomeClean;
    draw = $urandom % 100;
    if (draw < 40) return OutcomeClean;
    if (draw < 65) return OutcomeCorrected;
    if (draw < 85) return OutcomeErasure;
    return OutcomeUncorrectable;
  endfunction

  function automatic dirty_t pick_dirty(int line_outcome);
    int draw;
    if ($urandom % 100 >= dirty_percent) return DirtyNone;
    draw = $urandom % 4;
    if (draw == 1 && (line_outcome == OutcomeCorrected || line_outcome == OutcomeErasure)) return DirtyWaiting;
    if (draw == 2) return DirtyOtherRow;
    if (draw == 3) return DirtyOtherColumn;
    return DirtyEarly;
  endfunction

  function automatic void complete_line(string how);
    in_flight = 1'b0;
    completed_at = now;
    lines_done++;
    case (how)
      "written": writebacks++;
      "dropped": drops++;
      "withdrawn": withdrawals++;
      default: ;
    endcase
  endfunction

  function automatic void reset_model();
    request_open = 1'b0;
    in_flight = 1'b0;
    restart = 1'b1;
    have_rise = 1'b0;
    last_requested = -1;
    pass_seen = 1'b0;
    wr_was_valid = 1'b0;
    wr_taken_last = 1'b0;
    late_reported = 1'b0;
  endfunction

  // the write-back side, sampled at the rising edge
  function automatic void observe_write();
    if (wr_taken_last) begin
      if (scrub_wr_data != wr_data_taken) fail("write-back data not held in the cycle after ready");
      wr_taken_last = 1'b0;
    end

    if (scrub_wr_valid) begin
      if (!in_flight || !returned || !wr_expected) begin
        fail($sformatf("write-back of %h not expected (line outcome %0d, dirty %s, port write seen %0d)",
                       scrub_wr_addr, outcome, dirty.name(), dirty_seen));
      end else begin
        if (scrub_wr_addr != line_addr) fail($sformatf("write-back address %h, line %h", scrub_wr_addr, line_addr));
        if (scrub_wr_data != line_data) fail($sformatf("write-back data of line %h is not the returned line", line_addr));
        if (dirty_seen && now > inject_at + 1)
          fail($sformatf("write-back of %h still valid after a port write to it", line_addr));
        if (scrub_wr_ready) begin
          wr_taken_last = 1'b1;
          wr_data_taken = scrub_wr_data;
          complete_line("written");
        end else begin
          wr_wait++;
          if (dirty == DirtyWaiting && !dirty_seen && wr_wait == 2) begin
            cmd1 <= column_word(($urandom % 2) ? `LH_OP_WR : `LH_OP_WRA, line_addr);
            dirty_seen = 1'b1;
            inject_at = now;
          end
        end
      end
    end else if (wr_was_valid && in_flight && !wr_taken_last) begin
      if (!dirty_seen) fail($sformatf("write-back of %h withdrawn with no port write to the line", line_addr));
      complete_line("withdrawn");
    end
    wr_was_valid = scrub_wr_valid && !scrub_wr_ready;

    // a corrected line raises its write-back soon after the return
    if (in_flight && returned && wr_expected && !scrub_wr_valid && now - returned_at > Slack) begin
      fail($sformatf("no write-back for corrected line %h", line_addr));
      complete_line("");
    end
  endfunction

  // the read side, sampled at the rising edge
  function automatic void observe_read();
    bit active;
    logic [`LH_A_W-1:0] expected;
    longint index;

    if (scrub_rd_valid && !request_open) begin
      if (in_flight) fail($sformatf("read request %h while line %h is outstanding", scrub_rd_addr, line_addr));
      if (inactive_run >= 2) fail("read request while paused, disabled or not running");
      if (have_rise && active_since_rise < interval_cycles())
        fail($sformatf("read request %0d cycles after the previous one, interval %0d", active_since_rise,
                       interval_cycles()));
      index = restart ? 0 : expect_index;
      expected = line_address(index);
      if (scrub_rd_addr != expected)
        fail($sformatf("read request %h, expected line %0d at %h", scrub_rd_addr, index, expected));
      if (index == 0 && !restart && last_requested == line_count() - 1) begin
        if (!pass_seen) fail("no pass event before the next pass");
        pass_cycles = now - pass_start;
      end
      if (index == 0) pass_start = now;
      request_open = 1'b1;
      request_addr = scrub_rd_addr;
      last_requested = index;
      pass_seen = 1'b0;
      restart = 1'b0;
      expect_index = (index + 1) % line_count();
      have_rise = 1'b1;
      rise_interval = cfg_scrub_interval;
      active_since_rise = 0;
      late_reported = 1'b0;
      lines_requested++;
    end else if (request_open && (!scrub_rd_valid || scrub_rd_addr != request_addr)) begin
      fail("read request withdrawn or changed before ready");
      request_open = 1'b0;
    end

    if (request_open && scrub_rd_ready) begin
      request_open = 1'b0;
      in_flight = 1'b1;
      line_addr = request_addr;
      current_row = request_addr[`LH_A_ROW+:`LH_ROW_W];
      taken_at = now;
      if (fast_outcomes && rd_delay_max == 0 && return_extra_max == 0) begin
        // the whole pass: no RD in the column slot and the return in the next cycle
        rd_at = -1;
        return_at = now + 1;
      end else begin
        rd_at = now + 1 + $urandom % (rd_delay_max + 1);
        return_at = rd_at + ReturnDelay + $urandom % (return_extra_max + 1);
      end
      outcome = pick_outcome(last_requested);
      dirty = pick_dirty(outcome);
      dirty_seen = 1'b0;
      returned = 1'b0;
      wr_expected = 1'b0;
      wr_wait = 0;
      line_data = random_line();
      inject_at = dirty == DirtyNone ? -1 : taken_at + 1 + $urandom % (return_at - taken_at);
      if (inject_at == rd_at) inject_at = rd_at + 1;
      outcome_count[outcome]++;
      dirty_count[dirty]++;
    end

    active = run && cfg_scrub_enable && !pause;
    if (have_rise && active) active_since_rise++;
    inactive_run = active ? 0 : inactive_run + 1;

    if (check_late && have_rise && !request_open && !in_flight && !late_reported && active && !restart &&
        cfg_scrub_interval == rise_interval &&
        active_since_rise >= interval_cycles() + Slack && now - completed_at >= Slack) begin
      fail($sformatf("no read request %0d active cycles after the previous one, line complete at %0d, interval %0d",
                     active_since_rise, completed_at, interval_cycles()));
      late_reported = 1'b1;
    end
  endfunction

  // commands and returns of the line in flight
  function automatic void respond();
    if (!in_flight) return;
    if (now == rd_at) cmd1 <= column_word(($urandom % 2) ? `LH_OP_RD : `LH_OP_RDA, line_addr);
    if (now == inject_at && !returned) begin
      case (dirty)
        DirtyEarly: begin
          cmd1 <= column_word(($urandom % 2) ? `LH_OP_WR : `LH_OP_WRA, line_addr);
          dirty_seen = 1'b1;
        end
        DirtyOtherRow: begin
          cmd1 <= column_word(`LH_OP_WR, line_addr);
          bank_row <= every_bank(current_row ^ 16'h1);
          driven_row <= current_row ^ 16'h1;
        end
        DirtyOtherColumn: begin
          logic [`LH_A_W-1:0] other;
          other = line_addr;
          other[`LH_A_COL] = ~other[`LH_A_COL];
          cmd1 <= column_word(`LH_OP_WR, other);
        end
        default: ;
      endcase
    end
    if (now == return_at) begin
      scrub_valid <= 1'b1;
      scrub_data <= line_data;
      scrub_outcome <= 2'(outcome);
    end
    if (now == return_at + 1) begin
      returned = 1'b1;
      returned_at = now;
      wr_expected = (outcome == OutcomeCorrected || outcome == OutcomeErasure) && !dirty_seen;
      if (!wr_expected) complete_line(dirty_seen ? "dropped" : "");
    end
    if (in_flight && !returned && now > taken_at + 1 && idle) fail("idle high with a line outstanding");
  endfunction

  logic [15:0] driven_row;
  longint watchdog;

  always @(posedge clk) begin
    now++;
    if (now > watchdog) begin
      fail("watchdog");
      $display("TEST FAILED");
      $finish;
    end
    cmd1 <= '0;
    scrub_valid <= 1'b0;
    scrub_outcome <= 2'd0;
    if (driven_row != current_row) begin
      bank_row <= every_bank(current_row);
      driven_row <= current_row;
    end
    rd_allow <= rd_ready_percent >= 100 || ($urandom % 100) < rd_ready_percent;
    wr_allow <= (wr_ready_percent >= 100 || ($urandom % 100) < wr_ready_percent) &&
        !(in_flight && dirty == DirtyWaiting);
    if (!rst_n) begin
      reset_model();
    end else begin
      if (pass_event) begin
        if (last_requested != line_count() - 1 || pass_seen) fail($sformatf("pass event after line %0d", last_requested));
        pass_seen = 1'b1;
        pass_events++;
      end
      observe_write();
      observe_read();
      respond();
    end
  end

  // phase helpers, driven from the falling edge
  task automatic wait_lines(longint count, longint limit);
    longint target;
    longint start;
    target = lines_done + count;
    start = now;
    wait (lines_done >= target);
    @(negedge clk);
    if (now - start > limit) fail($sformatf("%0d lines took %0d cycles, limit %0d", count, now - start, limit));
  endtask

  task automatic wait_taken(longint limit);
    longint start;
    start = now;
    @(negedge clk);
    while (!(in_flight && now == taken_at)) begin
      @(negedge clk);
      if (now - start > limit) begin
        fail("no line taken");
        return;
      end
    end
  endtask

  task automatic wait_quiet();
    while (request_open || in_flight) @(negedge clk);
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_knobs(int rd_ready, int wr_ready, int rd_delay, int return_extra, int dirty_share);
    rd_ready_percent = rd_ready;
    wr_ready_percent = wr_ready;
    rd_delay_max = rd_delay;
    return_extra_max = return_extra;
    dirty_percent = dirty_share;
  endtask

  // random outcomes, port writes and backpressure
  task automatic phase_random(longint count, int interval);
    longint earlier[4];
    phase = $sformatf("random (interval %0d)", interval);
    earlier = outcome_count;
    cfg_scrub_interval = 24'(interval);
    set_knobs(60, 50, 3, 4, 40);
    fast_outcomes = 1'b0;
    wait_lines(count, count * (interval + 40));
    foreach (earlier[o])
      if (outcome_count[o] == earlier[o]) fail($sformatf("random phase reached no line with outcome %0d", o));
  endtask

  // paused, disabled and not running: no request and the interval count stands still
  task automatic phase_hold(string which);
    longint first_rise;
    longint gap;
    longint held;
    phase = {"hold by ", which};
    wait_quiet();
    cfg_scrub_interval = 24'd200;
    set_knobs(100, 100, 0, 0, 0);
    wait_lines(2, 2000);
    while (!(request_open || in_flight)) @(negedge clk);
    first_rise = now;
    repeat (60) @(negedge clk);
    held = 120;
    case (which)
      "pause": pause = 1'b1;
      "run": run = 1'b0;
      default: cfg_scrub_enable = 1'b0;
    endcase
    repeat (held) @(negedge clk);
    if (!idle) fail($sformatf("idle low while held by %s with no line outstanding", which));
    pause = 1'b0;
    run = 1'b1;
    cfg_scrub_enable = 1'b1;
    if (which == "enable") restart = 1'b1;
    while (!request_open && !in_flight) begin
      @(negedge clk);
      if (now - first_rise > 2000) begin
        fail($sformatf("no request after %s was released", which));
        return;
      end
    end
    gap = now - first_rise;
    if (which != "enable" && (gap < 200 + held || gap > 200 + held + 2 * Slack))
      fail($sformatf("%s for %0d cycles: requests %0d cycles apart, interval 200", which, held, gap));
    $display("hold by %s for %0d cycles: next request %0d cycles after the previous", which, held, gap);
  endtask

  // a line in flight when pause rises completes, with its write-back
  task automatic phase_pause_in_flight();
    longint writes;
    phase = "pause in flight";
    wait_quiet();
    cfg_scrub_interval = 24'd20;
    set_knobs(100, 100, 0, 6, 0);
    fast_outcomes = 1'b0;
    writes = writebacks;
    for (int tries = 0; tries < 40 && writebacks == writes; tries++) begin
      wait_taken(1000);
      pause = 1'b1;
      wait_quiet();
      repeat (10) @(negedge clk);
      if (request_open || in_flight || scrub_rd_valid) fail("read request while paused");
      pause = 1'b0;
    end
    if (writebacks == writes) fail("no write-back of a line that was in flight at the pause");
  endtask

  // stop new requests without a restart, and wait for the line in flight
  task automatic hold_quiet();
    pause = 1'b1;
    repeat (2) @(negedge clk);
    wait_quiet();
    repeat (2) @(negedge clk);
    if (scrub_rd_valid) fail("read request while paused");
  endtask

  // a map change and an enable restart the walk at line 0
  task automatic phase_restart();
    int rows;
    phase = "map change";
    set_knobs(100, 100, 0, 0, 0);
    cfg_scrub_interval = 24'd2;
    rows = int'(cfg_map_row_bits);
    hold_quiet();
    cfg_map_row_bits = 5'(rows + 1);
    restart = 1'b1;
    pause = 1'b0;
    wait_lines(300, 20000);
    hold_quiet();
    cfg_map_row_bits = 5'(rows);
    restart = 1'b1;
    pause = 1'b0;
    wait_lines(300, 20000);
  endtask

  // reset with a line in flight, with a write-back waiting, and with a request waiting
  task automatic phase_reset();
    phase = "reset";
    fast_outcomes = 1'b0;
    cfg_scrub_interval = 24'd3;
    for (int round = 0; round < 3; round++) begin
      set_knobs(100, 100, 2, 4, 0);
      wait_lines(5, 5000);
      case (round)
        0: begin
          wait_taken(2000);
          @(negedge clk);
        end
        1: begin
          wr_ready_percent = 0;
          while (!(in_flight && returned && wr_expected)) @(negedge clk);
          repeat (2) @(negedge clk);
        end
        default: begin
          rd_ready_percent = 0;
          while (!request_open) @(negedge clk);
          repeat (3) @(negedge clk);
        end
      endcase
      $display("reset in round %0d at cycle %0d after line %0d", round, now, last_requested);
      apply_reset(16);
      set_knobs(100, 100, 2, 4, 0);
      wait_lines(20, 5000);
    end
  endtask

  // one whole pass with a fast responder and an interval longer than a line takes
  task automatic phase_pass(int interval);
    longint lines;
    longint events;
    phase = "whole pass";
    wait_quiet();
    cfg_scrub_enable = 1'b0;
    repeat (4) @(negedge clk);
    set_knobs(100, 100, 0, 0, 0);
    fast_outcomes = 1'b1;
    cfg_scrub_interval = 24'(interval);
    events = pass_events;
    pass_cycles = 0;
    cfg_scrub_enable = 1'b1;
    restart = 1'b1;
    lines = line_count();
    $display("pass over %0d lines at interval %0d", lines, interval);
    wait_lines(lines + 8, lines * (interval + 8) + 10000);
    if (pass_events != events + 1) fail($sformatf("%0d pass events in one pass", pass_events - events));
    if (pass_cycles < lines * interval)
      fail($sformatf("pass of %0d lines took %0d cycles, at least %0d expected", lines, pass_cycles,
                     lines * interval));
    $display("pass of %0d lines took %0d cycles (%0.2f per line)", lines, pass_cycles,
             real'(pass_cycles) / real'(lines));
  endtask

  initial begin
    bit full_pass;
    full_pass = $test$plusargs("pass");
    watchdog = full_pass ? 80_000_000 : 2_000_000;
    void'($urandom(41));
    rst_n = 1'b0;
    run = 1'b1;
    pause = 1'b0;
    cfg_scrub_enable = 1'b1;
    cfg_scrub_interval = 24'd3;
    cfg_map_row_bits = 5'd12;
    cfg_map_two_ranks = Ranks > 1;
    current_row = '0;
    rd_allow = 1'b0;
    wr_allow = 1'b0;
    set_knobs(100, 100, 0, 0, 0);
    check_late = 1'b1;
    fast_outcomes = 1'b0;
    pass_events = 0;
    lines_requested = 0;
    lines_done = 0;
    completed_at = 0;
    inactive_run = 0;
    writebacks = 0;
    drops = 0;
    withdrawals = 0;
    outcome_count = '{default: 0};
    dirty_count = '{default: 0};
    driven_row = 16'hffff;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;

    // the full build crosses the rank bit and two rows in its first phase
    phase_random(Ranks > 1 ? 9000 : 3000, 1);
    phase_random(200, 40);
    if (pass_events != 0) fail("pass event before any pass completed");
    phase_hold("pause");
    phase_hold("run");
    phase_hold("enable");
    phase_pause_in_flight();
    phase_restart();
    phase_reset();
    if (full_pass) phase_pass(4);

    $display("lines %0d requested, %0d done: outcomes %0d clean, %0d corrected, %0d erasure-corrected, %0d uncorrectable",
             lines_requested, lines_done, outcome_count[0], outcome_count[1], outcome_count[2], outcome_count[3]);
    $display("port writes: %0d to the line before the return, %0d while the write-back waited, %0d to another row, %0d to another column",
             dirty_count[DirtyEarly], dirty_count[DirtyWaiting], dirty_count[DirtyOtherRow],
             dirty_count[DirtyOtherColumn]);
    $display("write-backs %0d taken, %0d dropped before the request, %0d withdrawn; %0d pass events",
             writebacks, drops, withdrawals, pass_events);
    if (drops == 0 || withdrawals == 0 || dirty_count[DirtyOtherRow] == 0 || dirty_count[DirtyOtherColumn] == 0)
      fail("a port write case was not reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
