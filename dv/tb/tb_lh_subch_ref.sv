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
  // this cycle was chosen under the old ones. The device model follows one cycle later and drops
  // a set in progress.
  longint applied_at;

  task automatic ref_apply(bit fgr, bit sb_en, int postpone, int pullin);
    cfg_ref_fgr = fgr;
    cfg_ref_sb_en = sb_en;
    cfg_ref_postpone = 4'(postpone);
    cfg_ref_pullin = 4'(pullin);
    cfg_timing_epoch = !cfg_timing_epoch;
    applied_at = ref_cycle;
    tick();
    dram.set_refresh(fgr, sb_en, postpone, pullin, int'(cfg_t_refi) * 8, int'(cfg_t_refi2) * 8);
    for (int r = 0; r < RANKS; r++) dram.device.ref_sb_next[r] = 0;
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

  function automatic void check_no_refsb(int r, int from, longint after, string what);
    for (int i = from; i < ref_seen_op[r].size(); i++)
      if (ref_seen_op[r][i] == int'(`LH_OP_REFSB) && ref_seen_at[r][i] > after)
        fail($sformatf("%s: REFSB index %0d at cycle %0d in normal mode", what, ref_seen_index[r][i],
                       ref_seen_at[r][i]));
  endfunction

  // every REFSB of a rank after the apply, in sets from index 0
  function automatic void check_sets_after(int r, longint after, string what);
    int expected;
    int seen;
    expected = 0;
    seen = 0;
    foreach (ref_seen_op[r][i])
      if (ref_seen_op[r][i] == int'(`LH_OP_REFSB) && ref_seen_at[r][i] > after) begin
        if (ref_seen_index[r][i] != expected)
          fail($sformatf("%s: rank %0d REFSB index %0d at cycle %0d, expected %0d", what, r,
                         ref_seen_index[r][i], ref_seen_at[r][i], expected));
        expected = (ref_seen_index[r][i] + 1) % 4;
        seen++;
      end
    if (seen < 8) fail($sformatf("%s: rank %0d has only %0d REFSB after the apply", what, r, seen));
  endfunction

  // Idle block in same-bank mode. Each round applies the same REF_CTRL at offset -1 to 2 from the
  // cycle in which the values would change under the REFSB of index 1, 2 or 3 of a set, and the
  // set in progress must start again at index 0.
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
        tick(10 * int'(cfg_t_refi2));
        for (int r = 0; r < RANKS; r++)
          check_sets_after(r, applied_at, $sformatf("index %0d offset %0d", index, offset));
        if (errors != 0) return;
      end
  endtask

  // Idle block. Each round applies normal mode at offset -1 to 2 from the cycle in which the
  // REFSB of index 1 is expected on the pins, and then same-bank mode again at the same offset
  // from an expected REFAB.
  task automatic mode_ref_apply_mode();
    longint first;
    longint second;
    longint gap;
    longint at;
    longint expected;
    int from;

    if ($test$plusargs("keep")) begin
      mode_ref_apply_keep();
      return;
    end

    dram.set_refresh_check(1'b0);
    wait_refresh(0, int'(`LH_OP_REFSB), 0, 4000, first);
    wait_refresh(0, int'(`LH_OP_REFSB), 1, 400, second);
    gap = second - first;
    $display("REFSB index 0 to index 1: %0d cycles", gap);

    for (int offset = -1; offset <= 2; offset++) begin
      wait_refresh(0, int'(`LH_OP_REFSB), 0, 4000, at);
      expected = at + gap;
      while (cycle < expected + offset) tick();
      from = ref_seen_at[0].size();
      $display("offset %0d: apply of normal mode at cycle %0d, REFSB index 1 expected at %0d", offset,
               cycle, expected);
      ref_apply(1'b0, 1'b0, 4, 4);
      tick(4 * int'(cfg_t_refi));
      check_no_refsb(0, from, applied_at, $sformatf("offset %0d into normal mode", offset));

      // a REFAB follows each interval end at a fixed distance once the rank is pulled in
      wait_refresh(0, int'(`LH_OP_REFAB), 0, 2 * int'(cfg_t_refi), first);
      wait_refresh(0, int'(`LH_OP_REFAB), 0, 2 * int'(cfg_t_refi), second);
      gap = second - first;
      expected = second + gap;
      while (cycle < expected + offset) tick();
      from = ref_seen_at[0].size();
      $display("offset %0d: apply of same-bank mode at cycle %0d, REFAB expected at %0d", offset, cycle,
               expected);
      ref_apply(1'b1, 1'b1, 4, 4);
      tick(8 * int'(cfg_t_refi2));
      check_first_set(0, from, $sformatf("offset %0d into same-bank mode", offset));
      wait_refresh(0, int'(`LH_OP_REFSB), 0, 4000, first);
      wait_refresh(0, int'(`LH_OP_REFSB), 1, 400, second);
      gap = second - first;
    end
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

  // Balance D - R in the units of each mode, from the interval ends and the refresh commands,
  // converted at an apply that changes FGR. A command counts under the mode it was chosen in.
  int tb_balance[RANKS];
  int tb_sb_next[RANKS];
  bit tb_fgr;
  bit tb_sb;
  bit tb_track;

  always @(posedge clk) begin
    if (rst_n && running && tb_track) begin
      for (int r = 0; r < RANKS; r++) begin
        int op;
        op = int'(m_phy_cmd0[`LH_C_OP+:4]);
        if (dut.u_ref.interval_end[r]) tb_balance[r]++;
        if (int'(m_phy_cmd0[`LH_C_RANK]) == r && op == int'(`LH_OP_REFAB)) tb_balance[r]--;
        if (int'(m_phy_cmd0[`LH_C_RANK]) == r && op == int'(`LH_OP_REFSB)) begin
          if (tb_sb_next[r] == 3) tb_balance[r]--;
          tb_sb_next[r] = (tb_sb_next[r] + 1) % 4;
        end
      end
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
    int ceiling[RANKS];
    bit back_in[RANKS];
    longint applied;

    dram.set_refresh_check(1'b0);
    for (int attempt = 0; attempt < 8; attempt++) begin
      miss_traffic();
      limit = 0;
      while (dut.u_ref.g_rank[0].balance_reg < 6 && limit < 40000) begin
        tick();
        limit++;
      end
      traffic_stop = 1'b1;
      drain("ref_apply_balance traffic", 40000);
      owed = int'(dut.u_ref.g_rank[0].balance_reg);
      $display("attempt %0d: rank 0 owes %0d at cycle %0d", attempt, owed, cycle);
      if (owed >= 3) break;
    end
    if (owed < 3) fail($sformatf("rank 0 owes only %0d at the apply", owed));

    // take the balance the rank has now, then follow it across the apply
    tb_balance[0] = int'(dut.u_ref.g_rank[0].balance_reg);
    tb_sb_next[0] = int'(dut.u_ref.g_rank[0].sb_bank_reg);
    tb_balance[RANKS-1] = int'(dut.u_ref.g_rank[RANKS-1].balance_reg);
    tb_sb_next[RANKS-1] = int'(dut.u_ref.g_rank[RANKS-1].sb_bank_reg);
    tb_track = 1'b1;
    tick();
    if (cfg_ref_fgr != 1'b1 || !idle) fail("apply not at an idle block in same-bank mode");
    ref_apply(1'b0, 1'b0, 2, 3);
    applied = cycle;

    // the commands of the apply cycle count under same-bank mode, the later ones under normal mode
    for (int r = 0; r < RANKS; r++) begin
      $display("rank %0d: balance %0d in fine-granularity refreshes at the apply", r, tb_balance[r]);
      tb_balance[r] = convert_balance(tb_balance[r], 1'b1);
      tb_sb_next[r] = 0;
      ceiling[r] = (tb_balance[r] > 2 ? tb_balance[r] : 2) + 1;
      back_in[r] = 1'b0;
    end

    miss_traffic();
    worst = 0;
    while (cycle < applied + 12 * int'(cfg_t_refi)) begin
      tick();
      if (tb_balance[0] > worst) worst = tb_balance[0];
      for (int r = 0; r < RANKS; r++) begin
        if (tb_balance[r] <= 2 && tb_balance[r] >= -3) back_in[r] = 1'b1;
        else if (back_in[r]) fail($sformatf("rank %0d balance %0d left the bounds again", r, tb_balance[r]));
        if (tb_balance[r] > ceiling[r] || tb_balance[r] < -3)
          fail($sformatf("rank %0d balance %0d after the apply", r, tb_balance[r]));
      end
    end
    traffic_stop = 1'b1;
    drain("ref_apply_balance", 40000);
    $display("rank 0: %0d owed before the apply, worst balance after it %0d", owed, worst);
    for (int r = 0; r < RANKS; r++)
      if (!back_in[r]) fail($sformatf("rank %0d balance never came back inside POSTPONE 2", r));
    for (int r = 0; r < RANKS; r++) begin
      int found;
      found = 0;
      foreach (ref_seen_op[r][i])
        if (ref_seen_op[r][i] == int'(`LH_OP_REFSB) && ref_seen_at[r][i] > applied) found++;
      if (found != 0) fail($sformatf("rank %0d: %0d REFSB in normal mode", r, found));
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
