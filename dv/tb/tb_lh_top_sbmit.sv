  // same-bank refresh at its postponement bound beside frequent mitigation work
  class sbmit_modes extends refbound_modes;

    int rows_per_bank;
    int run_lines;
    int depth;
    int write_percent;
    bit pairs;

    // line of a rank, bank group, bank index and row, through the model's map
    function automatic longint bank_line(int sub, int rank, int bg, int bank, int row, int col);
      if (REDUCED) return line_at(0, bg, bank, row, col);
      return lh_map_dpi_encode(sub, (rank << 30) | ((bg & 7) << 27) | ((bank & 3) << 25) | ((row & 16'hffff) << 7) |
                                        (col & 7'h7f));
    endfunction

    // rows two apart in every sub-bank, so that their victims are never demand rows
    function automatic int pool_row(int k);
      return SUB_BANK_ROWS * (k % 4) + 3000 + 2 * (k / 4);
    endfunction

    // short runs of lines to one row of a bank drawn from every bank of every index
    task automatic row_stream(int port);
      while (background_on) begin
        while (outstanding(port) < depth) begin
          int sub;
          int rank;
          int bg;
          int bank;
          int row;
          sub = $urandom % SUBCH;
          rank = REDUCED ? 0 : $urandom % 2;
          bg = $urandom % (REDUCED ? 2 : 8);
          bank = $urandom % 4;
          row = pool_row($urandom % rows_per_bank);
          for (int n = 0; n < run_lines; n++)
            agents[port].queue_burst(make_burst($urandom % 100 < write_percent, $urandom % 8,
                                                bank_line(sub, rank, bg, bank, row, $urandom % 128) * 64, 1, 6,
                                                `LH_BURST_INCR, 0));
        end
        @(negedge clk);
      end
    endtask

    // reads of two rows two apart in bank group 1 of each bank index in turn
    task automatic pair_stream(int port);
      int n;
      n = 0;
      while (background_on) begin
        while (outstanding(port) < depth) begin
          agents[port].queue_burst(make_burst(1'b0, n % 8, bank_line(0, 0, 1, (n / 2) % 4, 10000 + 2 * (n % 2),
                                                                   n % 128) * 64, 1, 6, `LH_BURST_INCR, 0));
          n++;
        end
        @(negedge clk);
      end
    endtask

    // T 32, L 16 and PROB 16384, the lowest T that PROB allows. Each change of REFS makes every
    // sub-bank fresh HEAVY, so that every demand ACT is sampled at PROB.
    task automatic tracker_heavy(int refs);
      apb_set(REG_RH_CFG, 1);
      apb_set(REG_RH_THRESH, 32 | (16 << 16));
      apb_set(REG_RH_PROB, 16384);
      apb_set(REG_RH_WINDOW, refs);
      apb_set(REG_METER_BUDGET, 0);
      apb_set(`LH_REG_APPLY, APPLY_TRACKER);
    endtask

    task automatic sbmit_round(int postpone, longint span, int heavy_period);
      int needed;
      longint start;
      int refs;
      apb_set(`LH_REG_REF_CTRL, ref_ctrl(1, 1, postpone, 1));
      needed = interval_needed();
      apb_set(`LH_REG_T_REFI2, needed);
      apply_expect(1'b1, "sbmit", $sformatf("apply of T_REFI2 %0d with POSTPONE %0d", needed, postpone));
      repeat (2 * T_RFCSB_RESET) @(negedge clk);
      refs = 4;
      tracker_heavy(refs);

      set_backpressure(0, 100);
      background_on = 1'b1;
      for (int p = 0; p < 4; p++) begin
        automatic int port = p;
        fork
          if (port == 3 && pairs) pair_stream(port);
          else row_stream(port);
        join_none
      end
      start = cycle;
      while (cycle - start < span) begin
        repeat (heavy_period) @(negedge clk);
        refs = (refs == 4) ? 5 : 4;
        tracker_heavy(refs);
      end
      stop_background(20000);
    endtask

    task automatic report_mitigation(string name, int counted[3]);
      int regs[3] = '{REG_RH_MIT_COUNT, REG_RH_MIT_SAMPLE, REG_RH_MIT_ACTS};
      int after[3];
      foreach (regs[k]) apb_read(regs[k], after[k]);
      $display("%s: %0d count and %0d sampled mitigations, %0d mitigation ACTs", test_name(name),
               after[0] - counted[0], after[1] - counted[1], after[2] - counted[2]);
      if (after[2] == counted[2]) begin
        errors++;
        $display("ERROR %s made no mitigation ACT", test_name(name));
      end
    endtask

    task automatic run_sbmit();
      int seeds;
      int postpone;
      int heavy_period;
      longint span;
      if (!$value$plusargs("sbmit_seeds=%d", seeds)) seeds = 3;
      if (!$value$plusargs("sbmit_cycles=%d", span)) span = 12000;
      if (!$value$plusargs("sbmit_postpone=%d", postpone)) postpone = 1;
      if (!$value$plusargs("sbmit_heavy=%d", heavy_period)) heavy_period = 2000;
      if (!$value$plusargs("sbmit_rows=%d", rows_per_bank)) rows_per_bank = 64;
      if (!$value$plusargs("sbmit_run=%d", run_lines)) run_lines = 2;
      if (!$value$plusargs("sbmit_depth=%d", depth)) depth = 24;
      if (!$value$plusargs("sbmit_writes=%d", write_percent)) write_percent = 35;
      pairs = !$test$plusargs("sbmit_no_pairs");
      for (int seed = 1; seed <= seeds; seed++) begin
        int counted[3];
        if (seed > 1) restart(1, 1, T_REFI_RESET, T_REFI2_RESET);
        void'($urandom(seed));
        apb_read(REG_RH_MIT_COUNT, counted[0]);
        apb_read(REG_RH_MIT_SAMPLE, counted[1]);
        apb_read(REG_RH_MIT_ACTS, counted[2]);
        sbmit_round(postpone, span, heavy_period);
        report_mitigation("sbmit", counted);
        $display("%s seed %0d: %0d cycles of traffic, %0d errors so far", test_name("sbmit"), seed, span, errors);
        repeat (500) @(negedge clk);
      end
    endtask

  endclass
