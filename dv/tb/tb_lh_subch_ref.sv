  // refresh commands on the row slot
  longint ref_seen_at[RANKS][$];
  int ref_seen_op[RANKS][$];
  int ref_seen_index[RANKS][$];
  longint interval_end_at[RANKS][$];

  // own cycle count, equal to cycle before its increment, so that the order of the two clock
  // blocks does not matter
  longint ref_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && running) begin
      int op;
      int r;
      op = int'(m_phy_cmd0[`LH_C_OP+:4]);
      r = int'(m_phy_cmd0[`LH_C_RANK]);
      if (op == int'(`LH_OP_REFAB) || op == int'(`LH_OP_REFSB)) begin
        ref_seen_at[r].push_back(ref_cycle);
        ref_seen_op[r].push_back(op);
        ref_seen_index[r].push_back(int'(m_phy_cmd0[`LH_C_BANK+:2]));
      end
      for (int k = 0; k < RANKS; k++) if (dut.u_ref.interval_end[k]) interval_end_at[k].push_back(ref_cycle);
      ref_cycle++;
    end
  end

  // The active values and the apply epoch change at this negedge, so the command on the pins in
  // this cycle was chosen under the old ones.
  longint applied_at;

  task automatic ref_apply(bit fgr, bit sb_en, int postpone, int pullin);
    tb_lowered = fgr != cfg_ref_fgr || postpone < int'(cfg_ref_postpone) || pullin < int'(cfg_ref_pullin);
    cfg_ref_fgr = fgr;
    cfg_ref_sb_en = sb_en;
    cfg_ref_postpone = 4'(postpone);
    cfg_ref_pullin = 4'(pullin);
    cfg_timing_epoch = !cfg_timing_epoch;
    applied_at = ref_cycle;
    tick();
    dram.set_refresh(fgr, sb_en, postpone, pullin, int'(cfg_t_refi) * 8, int'(cfg_t_refi2) * 8);
  endtask

  // an apply that changes T_RCD alone
  task automatic rcd_apply(int rcd);
    cfg_t_rcd = 8'(rcd);
    cfg_timing_epoch = !cfg_timing_epoch;
    applied_at = ref_cycle;
    tick();
  endtask

  task automatic wait_refresh(int r, int op, int index, int limit, output longint at);
    int seen;
    seen = ref_seen_at[r].size();
    at = -1;
    for (int waited = 0; waited < limit; waited++) begin
      tick();
      while (seen < ref_seen_at[r].size()) begin
        if (ref_seen_op[r][seen] == op && (op == int'(`LH_OP_REFAB) || ref_seen_index[r][seen] == index)) begin
          at = ref_seen_at[r][seen];
          return;
        end
        seen++;
      end
    end
    fail($sformatf("rank %0d: no refresh op %0d index %0d within %0d cycles", r, op, index, limit));
  endtask

  // the first REFSB after an apply into same-bank mode must be index 0
  task automatic check_first_set(int r, int from, string what);
    for (int i = from; i < ref_seen_op[r].size(); i++)
      if (ref_seen_op[r][i] == int'(`LH_OP_REFSB)) begin
        if (ref_seen_index[r][i] != 0)
          fail($sformatf("%s: first REFSB after the apply has index %0d", what, ref_seen_index[r][i]));
        return;
      end
    fail($sformatf("%s: no REFSB after the apply", what));
  endtask

  // every REFSB of a rank since init done in sets from index 0, and every REFAB between sets
  function automatic void check_set_order(int r, string what);
    int expected;
    expected = 0;
    foreach (ref_seen_op[r][i]) begin
      if (ref_seen_op[r][i] == int'(`LH_OP_REFAB) && expected != 0)
        fail($sformatf("%s: rank %0d REFAB at cycle %0d inside a set at index %0d", what, r,
                       ref_seen_at[r][i], expected));
      if (ref_seen_op[r][i] == int'(`LH_OP_REFSB)) begin
        if (ref_seen_index[r][i] != expected)
          fail($sformatf("%s: rank %0d REFSB index %0d at cycle %0d, expected %0d", what, r,
                         ref_seen_index[r][i], ref_seen_at[r][i], expected));
        expected = (ref_seen_index[r][i] + 1) % 4;
      end
    end
  endfunction

  // refresh commands of a rank after a cycle
  function automatic int count_after(int r, int op, int index, longint after);
    int found;
    found = 0;
    foreach (ref_seen_op[r][i])
      if (ref_seen_op[r][i] == op && ref_seen_at[r][i] > after &&
          (op == int'(`LH_OP_REFAB) || index < 0 || ref_seen_index[r][i] == index))
        found++;
    return found;
  endfunction

  // After an apply that leaves same-bank refresh only the rest of the set in progress may follow
  // as REFSB, within three T_RFCSB and a margin for closing its banks.
  function automatic void check_set_completed(int r, longint after, string what);
    int left;
    longint last;
    left = 0;
    last = after;
    foreach (ref_seen_op[r][i])
      if (ref_seen_op[r][i] == int'(`LH_OP_REFSB) && ref_seen_at[r][i] > after) begin
        left++;
        last = ref_seen_at[r][i];
      end
    if (left > 3) fail($sformatf("%s: rank %0d has %0d REFSB after leaving same-bank mode", what, r, left));
    if (left > 0 && last > after + 3 * int'(cfg_t_rfcsb) + 64)
      fail($sformatf("%s: rank %0d completes its set at cycle %0d, %0d cycles after the apply", what, r,
                     last, last - after));
    $display("%s: rank %0d, %0d REFSB after the apply", what, r, left);
  endfunction

  // testbench balance against the bounds in force, in every cycle while the watch is on
  bit bounds_watch;
  bit bounds_failed[RANKS];
  string bounds_what;
  int bounds_worst;

  always @(negedge clk) begin
    if (bounds_watch && tb_track)
      for (int r = 0; r < RANKS; r++) begin
        int high;
        int low;
        high = int'(cfg_ref_postpone);
        low = -int'(cfg_ref_pullin);
        if (tb_excursion[r]) begin
          if (tb_lowest[r] + 1 > high) high = tb_lowest[r] + 1;
          if (tb_start[r] < low) low = tb_start[r];
        end
        if (tb_balance[r] > bounds_worst) bounds_worst = tb_balance[r];
        if ((tb_balance[r] > high || tb_balance[r] < low) && !bounds_failed[r]) begin
          fail($sformatf("%s: rank %0d balance %0d at cycle %0d, POSTPONE %0d, PULLIN %0d%s", bounds_what, r,
                         tb_balance[r], cycle, cfg_ref_postpone, cfg_ref_pullin,
                         tb_excursion[r] ? " after lowered bounds" : ""));
          bounds_failed[r] = 1'b1;
        end
      end
  end

  task automatic watch_bounds(longint limit, string what);
    bounds_what = what;
    bounds_watch = 1'b1;
    while (cycle < limit) tick();
    bounds_watch = 1'b0;
  endtask

  // Idle block in same-bank mode. Each round applies the same REF_CTRL at offset -1 to 2 from the
  // cycle in which the values would change under the REFSB of index 1, 2 or 3 of a set, and the
  // set in progress must go on from its index.
  task automatic mode_ref_apply_keep();
    longint first;
    longint second;
    longint gap;
    longint at;
    longint expected;

    dram.set_refresh_check(1'b0);
    wait_refresh(0, int'(`LH_OP_REFSB), 0, 4000, first);
    wait_refresh(0, int'(`LH_OP_REFSB), 1, 400, second);
    gap = second - first;
    $display("REFSB index 0 to index 1: %0d cycles", gap);

    for (int index = 1; index <= 3; index++)
      for (int offset = -1; offset <= 2; offset++) begin
        wait_refresh(0, int'(`LH_OP_REFSB), 0, 4000, at);
        expected = at + index * gap;
        while (cycle < expected + offset) tick();
        $display("index %0d offset %0d: apply of the same values at cycle %0d, REFSB expected at %0d",
                 index, offset, cycle, expected);
        ref_apply(1'b1, 1'b1, 4, 4);
        watch_bounds(cycle + 4 * int'(cfg_t_refi2), $sformatf("index %0d offset %0d", index, offset));
        for (int r = 0; r < RANKS; r++) check_set_order(r, $sformatf("index %0d offset %0d", index, offset));
        if (errors != 0) return;
      end
  endtask

  // Idle block. Each round leaves same-bank refresh at offset -1 to 2 from the cycle in which the
  // REFSB of index 1 is expected on the pins, into normal mode or into fine granularity without
  // SB_EN, and then applies same-bank mode again at the same offset from an expected REFAB.
  task automatic mode_ref_apply_mode();
    longint first;
    longint second;
    longint gap;
    longint at;
    longint expected;
    int from;
    string what;

    if ($test$plusargs("keep")) begin
      mode_ref_apply_keep();
      return;
    end
    if ($test$plusargs("refi4") || $test$plusargs("chain")) begin
      mode_ref_apply_rcd();
      return;
    end

    dram.set_refresh_check(1'b0);
    dram.set_refresh_mode_check(1'b0);
    wait_refresh(0, int'(`LH_OP_REFSB), 0, 4000, first);
    wait_refresh(0, int'(`LH_OP_REFSB), 1, 400, second);
    gap = second - first;
    $display("REFSB index 0 to index 1: %0d cycles", gap);

    for (int fgr = 0; fgr <= 1; fgr++)
      for (int offset = -1; offset <= 2; offset++) begin
        wait_refresh(0, int'(`LH_OP_REFSB), 0, 4000, at);
        expected = at + gap;
        while (cycle < expected + offset) tick();
        what = $sformatf("offset %0d into %s", offset, fgr ? "fine granularity" : "normal mode");
        $display("%s: apply at cycle %0d, REFSB index 1 expected at %0d", what, cycle, expected);
        ref_apply(1'(fgr), 1'b0, 4, 4);
        watch_bounds(cycle + 4 * int'(fgr ? cfg_t_refi2 : cfg_t_refi), what);
        for (int r = 0; r < RANKS; r++) begin
          check_set_completed(r, applied_at, what);
          check_set_order(r, what);
        end

        // a REFAB follows each interval end at a fixed distance once the rank is pulled in
        wait_refresh(0, int'(`LH_OP_REFAB), 0, 2 * int'(cfg_t_refi), first);
        wait_refresh(0, int'(`LH_OP_REFAB), 0, 2 * int'(cfg_t_refi), second);
        gap = second - first;
        expected = second + gap;
        while (cycle < expected + offset) tick();
        from = ref_seen_at[0].size();
        $display("%s: apply of same-bank mode at cycle %0d, REFAB expected at %0d", what, cycle,
                 expected);
        ref_apply(1'b1, 1'b1, 4, 4);
        watch_bounds(cycle + 8 * int'(cfg_t_refi2), what);
        check_first_set(0, from, what);
        for (int r = 0; r < RANKS; r++) check_set_order(r, what);
        if (errors != 0) return;
        wait_refresh(0, int'(`LH_OP_REFSB), 0, 4000, first);
        wait_refresh(0, int'(`LH_OP_REFSB), 1, 400, second);
        gap = second - first;
      end
  endtask

  // Idle block in same-bank mode at POSTPONE 2 and PULLIN 1, with applies of T_RCD alone. With
  // +refi4, T_REFI2 is the shortest that the interval rule allows (T_PDX + 4 T_SB) and each
  // apply follows a REFSB of index 1 of rank 0. With
  // +chain, at the reset T_REFI2, each apply follows a REFSB of index 2, one set after another.
  task automatic mode_ref_apply_rcd();
    bit one_after_another;
    int rounds;
    int index;
    int completed;
    longint at;
    longint previous;

    one_after_another = $test$plusargs("chain");
    rounds = one_after_another ? 24 : 8;
    index = one_after_another ? 2 : 1;
    if (!one_after_another) cfg_t_refi2 = 16'(same_bank_interval());
    ref_apply(1'b1, 1'b1, 2, 1);
    tick(3000);

    previous = -1;
    bounds_what = "rounds";
    bounds_worst = -64;
    bounds_watch = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      int rcd;
      rcd = round % 2 == 0 ? 6 : 5;
      wait_refresh(0, int'(`LH_OP_REFSB), index, 2 * int'(cfg_t_refi2), at);
      while (cycle < at + 3 + round % 5) tick();
      $display("round %0d: T_RCD %0d applied at cycle %0d, REFSB index %0d at %0d", round, rcd, cycle,
               index, at);
      if (one_after_another && previous >= 0 && count_after(0, int'(`LH_OP_REFSB), 3, previous) == 0)
        fail($sformatf("round %0d: no REFSB of index 3 since the apply at cycle %0d", round, previous));
      rcd_apply(rcd);
      previous = applied_at;
      if (!one_after_another) tick(300);
    end
    watch_bounds(cycle + 2 * int'(cfg_t_refi2), "after the applies");
    for (int r = 0; r < RANKS; r++) check_set_order(r, "after the applies");
    completed = count_after(0, int'(`LH_OP_REFSB), 3, 0);
    $display("rank 0: %0d sets completed, largest balance %0d during the applies, balance %0d at the end",
             completed, bounds_worst, tb_balance[0]);
  endtask

  // traffic of row misses on both ranks until stopped
  bit traffic_stop;

  task automatic miss_traffic();
    traffic_stop = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          while (!traffic_stop) begin
            addr_t a;
            wait_room(port, 4);
            a = make_addr($urandom_range(RANKS - 1), $urandom_range(BGS - 1), $urandom_range(3),
                          $urandom_range(4095), $urandom_range(127));
            if ($urandom_range(3) != 0) void'(add_read(port, a, random_class()));
            else void'(add_write(port, a, random_class(), 1'b0, random_line(), '1));
          end
        end
      join_none
    end
  endtask

  // Balance D - R in the units of each rank's mode, from the interval ends and the refresh
  // commands since reset, which never run before init done. A command counts under the mode it was chosen in, and a rank with a set in progress
  // keeps fine granularity until the set is complete, when its balance is converted.
  int tb_balance[RANKS];
  int tb_sb_next[RANKS];
  bit tb_fgr[RANKS];
  bit tb_track;

  // A balance that lowered bounds or a change of units leave outside may stay outside until an
  // interval end finds it inside, at most one above its lowest value and never further in credit.
  bit tb_lowered;
  bit tb_excursion[RANKS];
  int tb_lowest[RANKS];
  int tb_start[RANKS];

  always @(posedge clk) begin
    if (rst_n && running) begin
      if (!tb_track) foreach (tb_fgr[r]) tb_fgr[r] = cfg_ref_fgr;
      tb_track = 1'b1;
      for (int r = 0; r < RANKS; r++) begin
        int op;
        bit fgr;
        bit lowering;
        bit outside;
        op = int'(m_phy_cmd0[`LH_C_OP+:4]);
        if (dut.u_ref.interval_end[r]) tb_balance[r]++;
        if (int'(m_phy_cmd0[`LH_C_RANK]) == r && op == int'(`LH_OP_REFAB)) begin
          tb_balance[r]--;
          tb_sb_next[r] = 0;
        end
        // a set counts only when its four REFSB come in index order, and index 0 starts a new one
        if (int'(m_phy_cmd0[`LH_C_RANK]) == r && op == int'(`LH_OP_REFSB)) begin
          int index;
          index = int'(m_phy_cmd0[`LH_C_BANK+:2]);
          if (index == 0) tb_sb_next[r] = 0;
          if (index == tb_sb_next[r]) begin
            if (index == 3) tb_balance[r]--;
            tb_sb_next[r] = (index + 1) % 4;
          end else begin
            tb_sb_next[r] = 0;
          end
        end
        fgr = cfg_ref_fgr || tb_sb_next[r] != 0;
        lowering = tb_lowered || fgr != tb_fgr[r];
        if (fgr != tb_fgr[r]) tb_balance[r] = convert_balance(tb_balance[r], tb_fgr[r]);
        tb_fgr[r] = fgr;

        outside = tb_balance[r] > int'(cfg_ref_postpone) || tb_balance[r] < -int'(cfg_ref_pullin);
        if (lowering && outside && !tb_excursion[r]) begin
          tb_excursion[r] = 1'b1;
          tb_lowest[r] = tb_balance[r];
          tb_start[r] = tb_balance[r];
        end
        if (tb_excursion[r] && tb_balance[r] < tb_lowest[r]) tb_lowest[r] = tb_balance[r];
        if (tb_excursion[r] && dut.u_ref.interval_end[r] && !outside) tb_excursion[r] = 1'b0;
      end
      tb_lowered = 1'b0;
    end
  end

  function automatic int convert_balance(int value, bit from_fgr);
    if (!from_fgr) return 2 * value;
    if (value > 0) return (value + 1) / 2;
    return -((-value) / 2);
  endfunction

  // input: same-bank refresh at POSTPONE 8 and PULLIN 2 postponed by traffic, then an apply of
  // normal mode at POSTPONE 2 and PULLIN 3 while the rank owes several refreshes
  task automatic mode_ref_apply_balance();
    int owed;
    int limit;
    int worst;
    int lowest[RANKS];
    bit back_in[RANKS];

    dram.set_refresh_check(1'b0);
    dram.set_refresh_mode_check(1'b0);
    for (int attempt = 0; attempt < 8; attempt++) begin
      miss_traffic();
      limit = 0;
      while (tb_balance[0] < 6 && limit < 40000) begin
        tick();
        limit++;
      end
      traffic_stop = 1'b1;
      drain("ref_apply_balance traffic", 40000);
      owed = tb_balance[0];
      $display("attempt %0d: rank 0 owes %0d at cycle %0d", attempt, owed, cycle);
      if (owed >= 3) break;
    end
    if (owed < 3) fail($sformatf("rank 0 owes only %0d at the apply", owed));

    tick();
    if (cfg_ref_fgr != 1'b1 || !idle) fail("apply not at an idle block in same-bank mode");
    for (int r = 0; r < RANKS; r++)
      $display("rank %0d: balance %0d in fine-granularity refreshes, set at index %0d at the apply", r,
               tb_balance[r], tb_sb_next[r]);
    ref_apply(1'b0, 1'b0, 2, 3);
    for (int r = 0; r < RANKS; r++) begin
      lowest[r] = 64;
      back_in[r] = 1'b0;
    end

    // From the rank's change of mode its debt may exceed POSTPONE by at most one above its lowest
    // value, until it is back inside for good.
    miss_traffic();
    worst = 0;
    while (cycle < applied_at + 12 * int'(cfg_t_refi)) begin
      tick();
      if (tb_balance[0] > worst) worst = tb_balance[0];
      for (int r = 0; r < RANKS; r++) begin
        if (tb_fgr[r]) continue;
        if (tb_balance[r] <= 2 && tb_balance[r] >= -3) back_in[r] = 1'b1;
        else if (back_in[r]) fail($sformatf("rank %0d balance %0d left the bounds again", r, tb_balance[r]));
        if (!back_in[r] && lowest[r] != 64 && tb_balance[r] > lowest[r] + 1)
          fail($sformatf("rank %0d balance %0d, lowest since the apply %0d", r, tb_balance[r], lowest[r]));
        if (tb_balance[r] < -3) fail($sformatf("rank %0d balance %0d after the apply", r, tb_balance[r]));
        if (tb_balance[r] < lowest[r]) lowest[r] = tb_balance[r];
      end
    end
    traffic_stop = 1'b1;
    drain("ref_apply_balance", 40000);
    $display("rank 0: %0d owed before the apply, worst balance after it %0d", owed, worst);
    for (int r = 0; r < RANKS; r++) begin
      if (!back_in[r]) fail($sformatf("rank %0d balance never came back inside POSTPONE 2", r));
      if (count_after(r, int'(`LH_OP_REFSB), -1, applied_at) > 3)
        fail($sformatf("rank %0d: REFSB in normal mode beyond its set", r));
      check_set_order(r, "after the apply");
    end
  endtask

  // temp_rate change with the two synchronized bits one cycle apart, so that the value between
  // the old and the new rate (00) is sampled at an interval end
  function automatic int rate_shift(int value);
    return value == 0 ? 0 : (value == 1 ? 1 : 2);
  endfunction

  task automatic rate_step(int from, int to, string what);
    longint ends;
    longint glitch;
    int first;
    int longest;
    int allowed;

    ends = interval_end_at[0].size();
    while (interval_end_at[0].size() < ends + 2) tick();
    while (!dut.u_ref.interval_end[0]) tick();
    glitch = cycle;
    rate = 2'(from & to);
    tick();
    rate = 2'(to);
    dram.set_rate(to);
    first = ref_seen_at[0].size();
    tick(5 * int'(cfg_t_refi));

    // the REFAB that follows the glitch end and the ones after it keep one interval apart
    allowed = int'(cfg_t_refi) >> (rate_shift(from) < rate_shift(to) ? rate_shift(from) : rate_shift(to));
    longest = 0;
    for (int i = first; i + 1 < ref_seen_at[0].size(); i++) begin
      int spacing;
      spacing = int'(ref_seen_at[0][i + 1] - ref_seen_at[0][i]);
      if (spacing > longest) longest = spacing;
    end
    $display("%s: end at cycle %0d, longest REFAB spacing after it %0d, allowed %0d", what, glitch,
             longest, allowed);
    if (ref_seen_at[0].size() < first + 3) fail($sformatf("%s: too few REFAB after the change", what));
    if (longest > allowed)
      fail($sformatf("%s: an interval of %0d cycles, longer than both rates allow (%0d)", what, longest,
                     allowed));
  endtask

  task automatic mode_temp_rate_skew();
    dram.set_refresh_check(1'b0);
    tick(6 * int'(cfg_t_refi));
    rate_step(1, 2, "rate 1 to 2");
    rate_step(2, 1, "rate 2 to 1");
    rate_step(1, 2, "rate 1 to 2 again");
  endtask

  // Refresh at the legal edge of the interval rule, at POSTPONE 1 and PULLIN 1, under row misses
  // with many writes from every port. The block's power timing is fixed at T_PD 3, T_XP 3 and
  // T_CPDED 2. +refab gives REFAB with T_REFI = T_RFC1 + T_CLOSE, and otherwise same-bank refresh
  // with T_REFI2 = T_PDX + 4 T_SB. The device model takes the programmed refresh times.
  localparam int POWER_DOWN_EXIT = 3 + 3;

  function automatic int row_close_cycles();
    int row_close;
    row_close = int'(cfg_t_ras);
    if (int'(cfg_t_wr) > row_close) row_close = int'(cfg_t_wr);
    if (int'(cfg_t_rtp) > row_close) row_close = int'(cfg_t_rtp);
    return row_close + int'(cfg_t_rp);
  endfunction

  function automatic int close_cycles();
    return POWER_DOWN_EXIT + row_close_cycles() + 16;
  endfunction

  // shortest T_REFI2 of same-bank refresh
  function automatic int same_bank_interval();
    int step;
    step = int'(cfg_t_rfcsb) > row_close_cycles() ? int'(cfg_t_rfcsb) : row_close_cycles();
    return POWER_DOWN_EXIT + 4 * (step + 32);
  endfunction

  task automatic config_ref_edge();
    bit refab;
    refab = $test$plusargs("refab");
    cfg_t_ras = 8'd40;
    cfg_t_rc = 8'd50;
    cfg_t_rp = 8'd8;
    cfg_t_wr = 8'd24;
    cfg_t_rfcsb = 10'd16;
    cfg_t_rfc1 = refab ? 10'd100 : 10'd48;
    dram.set_timing(T_RFCSB, 8 * int'(cfg_t_rfcsb));
    dram.set_timing(T_RFC1, 8 * int'(cfg_t_rfc1));
    if (refab) config_refresh(0, 0, 1, 1, int'(cfg_t_rfc1) + close_cycles(), 624, 0);
    else config_refresh(1, 1, 1, 1, 128, same_bank_interval(), 0);
    $display("ref_edge: %s, T_CLOSE %0d, T_REFI %0d, T_REFI2 %0d", refab ? "REFAB" : "same-bank sets",
             close_cycles(), cfg_t_refi, cfg_t_refi2);
  endtask

  task automatic edge_port(int port, int count);
    for (int i = 0; i < count; i++) begin
      addr_t a;
      wait_room(port, 24);
      a = make_addr($urandom_range(RANKS - 1), $urandom_range(BGS - 1), $urandom_range(3),
                    $urandom_range(63), $urandom_range(127));
      if ($urandom_range(1) == 0) void'(add_write(port, a, random_class(), 1'b0, random_line(), '1));
      else void'(add_read(port, a, random_class()));
    end
  endtask

  // longest time from a rank turning urgent to the command that completes its refresh
  longint urgent_from[RANKS];
  longint urgent_longest;

  always @(posedge clk) begin
    if (rst_n && running)
      for (int r = 0; r < RANKS; r++) begin
        int op;
        bit done;
        op = int'(m_phy_cmd0[`LH_C_OP+:4]);
        done = int'(m_phy_cmd0[`LH_C_RANK]) == r &&
            (op == int'(`LH_OP_REFAB) || (op == int'(`LH_OP_REFSB) && m_phy_cmd0[`LH_C_BANK+:2] == 2'd3));
        if (done && urgent_from[r] >= 0) begin
          if (ref_cycle - urgent_from[r] > urgent_longest) urgent_longest = ref_cycle - urgent_from[r];
          urgent_from[r] = -1;
        end
        if (dut.u_ref.ref_urgent[r] && urgent_from[r] < 0 && !done) urgent_from[r] = ref_cycle;
        if (!dut.u_ref.ref_urgent[r]) urgent_from[r] = -1;
      end
  end

  task automatic mode_ref_edge();
    foreach (urgent_from[r]) urgent_from[r] = -1;
    urgent_longest = 0;
    tick(3000);
    bounds_what = "ref_edge traffic";
    bounds_worst = -64;
    bounds_watch = 1'b1;
    ports_done = 0;
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          edge_port(port, 600);
          ports_done++;
        end
      join_none
    end
    while (ports_done < PORTS) tick();
    drain("ref_edge", 40000);
    bounds_watch = 1'b0;
    for (int r = 0; r < RANKS; r++) check_set_order(r, "ref_edge");
    $display("ref_edge: longest time from urgency to a completed refresh %0d cycles, interval %0d",
             urgent_longest, cfg_ref_fgr ? cfg_t_refi2 : cfg_t_refi);
    $display("ref_edge: largest balance %0d, POSTPONE %0d, %0d REFAB and %0d REFSB on rank 0", bounds_worst,
             cfg_ref_postpone, count_after(0, int'(`LH_OP_REFAB), -1, 0),
             count_after(0, int'(`LH_OP_REFSB), -1, 0));
  endtask
