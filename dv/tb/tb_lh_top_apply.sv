  // scheduler progress, latency applies, refresh across applies and temp_rate skew
  localparam int RefreshSlack = 16;
  localparam int AgedRowCas = 16;

  // column commands and write bursts at the PHY port
  int wl_active = 8;
  bit latency_check_on;
  longint burst_due[2][$];
  longint burst_command_at[2][$];
  longint write_command_at[2] = '{-1, -1};
  longint read_command_at[2] = '{-1, -1};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 2; s++) begin
        burst_due[s].delete();
        burst_command_at[s].delete();
      end
    end else if (latency_check_on) begin
      for (int s = 0; s < SUBCH; s++) begin
        logic [3:0] op;
        op = phy_cmd1[s][3:0];
        while (burst_due[s].size() > 0 && burst_due[s][0] < cycle) begin
          errors++;
          $display("ERROR subchannel %0d: no write burst in cycle %0d for the WR of cycle %0d", s,
                   burst_due[s][0], burst_command_at[s][0]);
          void'(burst_due[s].pop_front());
          void'(burst_command_at[s].pop_front());
        end
        if (phy_wdata_valid[s]) begin
          if (burst_due[s].size() > 0 && burst_due[s][0] == cycle) begin
            void'(burst_due[s].pop_front());
            void'(burst_command_at[s].pop_front());
          end else begin
            errors++;
            $display("ERROR subchannel %0d: write burst in cycle %0d with no WR or WRA due", s, cycle);
          end
        end
        if (op == `LH_OP_WR || op == `LH_OP_WRA) begin
          burst_due[s].push_back(cycle + wl_active);
          burst_command_at[s].push_back(cycle);
          write_command_at[s] = cycle;
        end
        if (op == `LH_OP_RD || op == `LH_OP_RDA) read_command_at[s] = cycle;
      end
    end
  end

  // refresh commands at the PHY port
  typedef struct {
    longint at;
    int sub;
    int rank;
    bit same_bank;
    int bank;
  } refresh_event_t;

  refresh_event_t refresh_log[$];
  longint refresh_seen[2][2];
  longint refresh_last_at[2][2];
  longint refresh_gap[2][2];
  int refresh_last_bank[2][2];
  bit refresh_last_sb[2][2];

  always @(posedge clk) begin
    if (!rst_n) begin
      refresh_log.delete();
    end else begin
      for (int s = 0; s < SUBCH; s++) begin
        logic [3:0] op;
        op = phy_cmd0[s][3:0];
        if (op == `LH_OP_REFAB || op == `LH_OP_REFSB) begin
          refresh_event_t event_now;
          int r;
          r = int'(phy_cmd0[s][`LH_C_RANK]);
          event_now.at = cycle;
          event_now.sub = s;
          event_now.rank = r;
          event_now.same_bank = (op == `LH_OP_REFSB);
          event_now.bank = int'(phy_cmd0[s][`LH_C_ROW-1:`LH_C_BANK]);
          refresh_log.push_back(event_now);
          refresh_gap[s][r] = cycle - refresh_last_at[s][r];
          refresh_last_at[s][r] = cycle;
          refresh_last_bank[s][r] = event_now.bank;
          refresh_last_sb[s][r] = event_now.same_bank;
          refresh_seen[s][r]++;
        end
      end
    end
  end

  function automatic int ref_ctrl(bit fgr, bit sb_en, int postpone, int pullin);
    return int'(fgr) | (int'(sb_en) << 1) | (postpone << 4) | (pullin << 8);
  endfunction

  function automatic int lat_value(int rl, int wl);
    return rl | (wl << 8);
  endfunction

  function automatic void models_latency(int rl, int wl);
    dram0.set_latency(rl, wl);
`ifndef LH_REDUCED
    dram1.set_latency(rl, wl);
`endif
  endfunction

  function automatic void models_refresh_checks(bit on);
    dram0.set_refresh_check(on);
    dram0.set_refresh_mode_check(on);
`ifndef LH_REDUCED
    dram1.set_refresh_check(on);
    dram1.set_refresh_mode_check(on);
`endif
  endfunction

  // the starvation bound W with the other registers at reset, 0 where 2R is not below I
  function automatic real starvation_bound(int bank_timing, int bus_timing, int rank_run, bit is_read);
    real s;
    real q;
    real a;
    real x;
    real r;
    real i;
    int t_rc;
    int t_rcd;
    int t_wr;
    int t_rtp;
    int t_faw;
    int t_ccd_l;
    int t_rp;
    int t_ras;
    int t_rtw;
    int t_wtr_l;
    int t_rank;
    t_rc = (bank_timing == 0) ? 16 : bank_timing;
    t_rcd = (bank_timing == 0) ? 5 : bank_timing;
    t_wr = (bank_timing == 0) ? 17 : bank_timing;
    t_rtp = (bank_timing == 0) ? 3 : bank_timing;
    t_faw = (bank_timing == 0) ? 4 : bank_timing;
    t_ccd_l = (bank_timing == 0) ? 2 : bank_timing;
    t_rp = (bank_timing == 0) ? 6 : bank_timing;
    t_ras = (bank_timing == 0) ? 11 : bank_timing;
    t_rtw = (bus_timing == 0) ? 2 : bus_timing;
    t_wtr_l = (bus_timing == 0) ? 10 : bus_timing;
    t_rank = (bus_timing == 0) ? 2 : bus_timing;
    s = 5 * t_rc + t_rcd + t_wr + t_rtp + t_rtw + t_wtr_l + t_rank + t_faw + t_ccd_l;
    s += 2 * rank_run + 34;
    q = 256 + 128.0 * (AgedRowCas + 3) * s;
    a = (is_read ? 5.0 : 1.0) * (128 + q);
    x = 4 + 2 + 98 + 256 + 3;
    r = 4.0 * (42 + t_rp + t_ras);
    i = T_REFI2_RESET;
    if (2 * r >= i) return 0.0;
    return (a + q + x + 2.0 * (4 + 2) * r) * i / (i - 2 * r);
  endfunction

  class apply_modes;

    // apb write whose access cycle is the given cycle
    task automatic apb_write_at(int addr, int data, longint access);
      @(negedge clk);
      if (cycle > access - 1) begin
        errors++;
        $display("ERROR APB write %h wanted at cycle %0d, now %0d", addr, access, cycle);
      end
      while (cycle < access - 1) @(negedge clk);
      s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'b1;
      s_apb_paddr = addr[`LH_APB_ADDR_W-1:0];
      s_apb_pwdata = data;
      s_apb_pstrb = 4'hf;
      @(negedge clk);
      s_apb_penable = 1'b1;
      do @(posedge clk); while (!s_apb_pready);
      if (s_apb_pslverr) begin
        errors++;
        $display("ERROR APB write %h = %h: PSLVERR", addr, data);
      end
      @(negedge clk);
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
    endtask

    // polls STATUS until TIMING_PENDING clears, and gives the access cycle of the first read that
    // shows it clear and of the read before
    task automatic wait_apply(longint limit, output bit done, output longint cleared_at, output longint pending_at);
      int status;
      longint start;
      start = cycle;
      pending_at = cycle;
      done = 1'b0;
      forever begin
        longint access;
        access = cycle + 2;
        apb_read(`LH_REG_STATUS, status);
        if (!status[3]) begin
          done = 1'b1;
          cleared_at = access;
          if (status[5]) begin
            errors++;
            $display("ERROR timing apply refused, STATUS %h", status);
          end
          return;
        end
        pending_at = access;
        if (cycle - start > limit) begin
          errors++;
          $display("ERROR timing apply still pending after %0d cycles, STATUS %h", limit, status);
          return;
        end
      end
    endtask

    task automatic timing_apply(longint limit, output bit done);
      longint cleared_at;
      longint pending_at;
      apb_write_at(`LH_REG_APPLY, APPLY_TIMING, cycle + 2);
      wait_apply(limit, done, cleared_at, pending_at);
    endtask

    task automatic restart(bit fgr, bit sb_en, int refi, int refi2);
      latency_check_on = 1'b0;
      wl_active = 8;
      models_latency(10, 8);
      models_refresh_checks(1'b1);
      bring_up(fgr, sb_en, refi, refi2);
      latency_check_on = 1'b1;
    endtask

    // random bursts of 1 to 4 lines inside one 256-byte block, so no burst crosses 4 KiB
    function automatic axi_burst lines_burst(bit is_write, int length);
      longint line;
      line = {$urandom, $urandom} % capacity_lines();
      line -= line % 4;
      return make_burst(is_write, $urandom % 4, line * 64, length, 6, `LH_BURST_INCR, 0);
    endfunction

    // bursts of 1 to 4 lines in one row of a few banks of bank group 1, so that reads and writes
    // of random rows meet at every bank
    function automatic axi_burst bank_burst(bit is_write, int length, int banks);
      longint line;
      line = line_at($urandom % SUBCH, 1, $urandom % banks, $urandom % 1024, ($urandom % 32) * 4);
      return make_burst(is_write, $urandom % 4, line * 64, length, 6, `LH_BURST_INCR, 0);
    endfunction

    // every queued burst presented and accepted
    task automatic wait_presented(longint limit);
      longint start;
      start = cycle;
      waiting_for = "every burst accepted";
      forever begin
        bit all_in;
        all_in = 1'b1;
        foreach (agents[p])
          if (agents[p].write_queue.size() != 0 || agents[p].read_queue.size() != 0 || agents[p].aw_current != null ||
              agents[p].ar_current != null)
            all_in = 1'b0;
        if (all_in) return;
        if (cycle - start > limit) begin
          errors++;
          $display("ERROR bursts not accepted within %0d cycles", limit);
          return;
        end
        @(negedge clk);
      end
    endtask

    task automatic burst_traffic(int per_port);
      set_backpressure(0, 100);
      for (int i = 0; i < per_port; i++)
        for (int p = 0; p < 4; p++) agents[p].queue_burst(lines_burst($urandom % 2, 1 + $urandom % 4));
      wait_idle(20000);
    endtask

    function automatic int bursts_left();
      int left;
      left = 0;
      foreach (agents[p])
        left += agents[p].write_response_queue.size() + agents[p].reads_outstanding;
      return left;
    endfunction

    // scheduler progress with rows closed on idle after one cycle and a rank run of one command
    task automatic run_livelock_idle();
      longint last_request;
      int banks;
      latency_check_on = 1'b1;
      $display("%s: W %0.0f cycles for a read, %0.0f for a write", test_name("livelock_idle"),
               starvation_bound(0, 0, 1, 1'b1), starvation_bound(0, 0, 1, 1'b0));
      apb_set(`LH_REG_PAGE, 1 << 16);
      apb_set(`LH_REG_RANK_RUN, 1);
      if (!$value$plusargs("livelock_banks=%d", banks)) banks = 2;
      set_backpressure(0, 100);
      for (int i = 0; i < 30; i++)
        for (int p = 0; p < 4; p++) agents[p].queue_burst(bank_burst($urandom % 2, 1 + $urandom % 4, banks));
      wait_presented(100000);
      last_request = cycle;
      $display("last request accepted at cycle %0d, %0d bursts outstanding", last_request, bursts_left());
      wait_idle(20000);
      $display("%s: %0d bursts left %0d cycles after the last request", test_name("livelock_idle"), bursts_left(),
               cycle - last_request);
    endtask

    // scheduler progress with every bank and bus timing at 100 cycles, four seeds
    task automatic run_livelock_timing();
      int stuck_seeds;
      int banks;
      int seed_base;
      latency_check_on = 1'b1;
      if (!$value$plusargs("livelock_banks=%d", banks)) banks = 2;
      if (!$value$plusargs("livelock_seed_base=%d", seed_base)) seed_base = 0;
      // W is not defined here, because 2R is above I with same-bank refresh at T_RP and T_RAS of 100,
      // and T_REFI2 is raised to the shortest that the interval rule takes at these values
      $display("%s: W %0.0f cycles for a read", test_name("livelock_timing"), starvation_bound(100, 100, 16, 1'b1));
      stuck_seeds = 0;
      for (int seed = 1; seed <= 4; seed++) begin
        int errors_before;
        bit done;
        longint last_request;
        if (seed > 1) restart(1, 1, T_REFI_RESET, T_REFI2_RESET);
        void'($urandom(seed_base + seed));
        for (int addr = `LH_REG_T_RCD; addr <= `LH_REG_T_RANK; addr += 4) apb_set(addr, 100);
        apb_set(`LH_REG_T_REFI2, max_of(T_REFI2_RESET, interval_needed()));
        timing_apply(2000, done);
        errors_before = errors;
        set_backpressure(0, 100);
        for (int p = 0; p < 4; p++) begin
          agents[p].queue_burst(bank_burst(1'b1, 2, banks));
          agents[p].queue_burst(bank_burst(1'b0, 2, banks));
        end
        wait_presented(20000);
        last_request = cycle;
        wait_idle(20000);
        $display("%s seed %0d: %0d bursts left %0d cycles after the last request", test_name("livelock_timing"), seed_base + seed,
                 bursts_left(), cycle - last_request);
        if (errors != errors_before) stuck_seeds++;
      end
      $display("%s: %0d of 4 seeds left bursts incomplete", test_name("livelock_timing"), stuck_seeds);
    endtask

    // one line request on subchannel 0, and the timing apply written three cycles after its column command
    task automatic apply_behind_column(bit is_write, int rl, int wl);
      axi_burst burst;
      longint marker;
      longint issued;
      longint cleared_at;
      longint pending_at;
      bit done;
      int status;
      marker = is_write ? write_command_at[0] : read_command_at[0];
      burst = line_burst(is_write, 1, line_at(0, 1, 2, 300 + wl + rl, 5), 0);
      agents[0].queue_burst(burst);
      waiting_for = "the column command of the line request";
      while ((is_write ? write_command_at[0] : read_command_at[0]) == marker) @(negedge clk);
      issued = is_write ? write_command_at[0] : read_command_at[0];
      apb_write_at(`LH_REG_APPLY, APPLY_TIMING, issued + 3);
      wait_apply(2000, done, cleared_at, pending_at);
      if (!done) return;
      wl_active = wl;
      models_latency(rl, wl);
      $display("%s: %s in cycle %0d, apply of RL %0d WL %0d seen at cycle %0d", test_name(mode),
               is_write ? "WR" : "RD", issued, rl, wl, cleared_at);
      wait_done(burst, 2000, "line request behind the apply");
      repeat (20) @(negedge clk);
      wait_quiescent(2000);
      apb_read(`LH_REG_STATUS, status);
      $display("%s: STATUS %h after the apply", test_name(mode), status);
    endtask

    task automatic run_wl_apply();
      int status;
      latency_check_on = 1'b1;
      apb_set(`LH_REG_LAT, lat_value(10, 12));
      apply_behind_column(1'b1, 10, 12);
      apb_read(`LH_REG_STATUS, status);
      if (status[6]) burst_traffic(12);
      apb_set(`LH_REG_LAT, lat_value(10, 8));
      apply_behind_column(1'b1, 10, 8);
      burst_traffic(12);

      // read latency raised and lowered with a read in flight
      restart(1, 1, T_REFI_RESET, T_REFI2_RESET);
      apb_set(`LH_REG_LAT, lat_value(14, 8));
      apply_behind_column(1'b0, 14, 8);
      burst_traffic(12);
      apb_set(`LH_REG_LAT, lat_value(6, 8));
      apply_behind_column(1'b0, 6, 8);
      burst_traffic(12);
    endtask

    task automatic wait_refresh(int sub, int rank, bit same_bank, int bank, longint limit, output bit seen);
      longint start;
      longint count;
      start = cycle;
      seen = 1'b0;
      waiting_for = $sformatf("a refresh of subchannel %0d rank %0d", sub, rank);
      forever begin
        count = refresh_seen[sub][rank];
        @(negedge clk);
        if (refresh_seen[sub][rank] != count && refresh_last_sb[sub][rank] == same_bank &&
            (bank < 0 || refresh_last_bank[sub][rank] == bank)) begin
          seen = 1'b1;
          return;
        end
        if (cycle - start > limit) begin
          errors++;
          $display("ERROR no %s%0d on subchannel %0d rank %0d within %0d cycles", same_bank ? "REFSB of index " : "REFAB",
                   bank, sub, rank, limit);
          return;
        end
      end
    endtask

    // refreshes of subchannel 0 rank 0 until two come one interval apart, past any pulled-in ones
    task automatic wait_steady(longint interval);
      bit seen;
      for (int n = 0; n < 16; n++) begin
        wait_refresh(0, 0, 1'b0, -1, 4 * interval, seen);
        if (!seen) return;
        if (refresh_gap[0][0] >= interval - RefreshSlack && refresh_gap[0][0] <= interval + RefreshSlack) return;
      end
      errors++;
      $display("ERROR no steady refresh interval of %0d cycles, last gap %0d", interval, refresh_gap[0][0]);
    endtask

    // timing applies placed against the refresh commands of an idle block, both ways between
    // fine granularity with same-bank refresh and normal mode
    task automatic run_ref_apply_mode();
      string sweep;
      longint set_gap;
      longint seen_at;
      bit seen;
      bit done;
      longint cleared_at;
      longint pending_at;
      latency_check_on = 1'b1;
      if (!$value$plusargs("ref_sweep=%s", sweep)) sweep = "both";

      // spacing of REFSB within a set
      wait_refresh(0, 0, 1'b1, 0, 4000, seen);
      seen_at = refresh_last_at[0][0];
      wait_refresh(0, 0, 1'b1, 1, 4000, seen);
      set_gap = refresh_last_at[0][0] - seen_at;
      $display("%s: REFSB of index 1 %0d cycles after index 0", test_name("ref_apply_mode"), set_gap);

      for (int offset = -3; offset <= 1; offset++) begin
        longint access;
        longint gap;

        // into normal mode two cycles before the REFSB of index 1
        apb_set(`LH_REG_REF_CTRL, ref_ctrl(0, 0, 4, 4));
        wait_refresh(0, 0, 1'b1, 0, 4000, seen);
        if (sweep == "into_same_bank") begin
          wait_refresh(0, 0, 1'b1, 3, 4000, seen);
          access = refresh_last_at[0][0] + 100;
        end else begin
          access = refresh_last_at[0][0] + set_gap - 2 + offset;
        end
        apb_write_at(`LH_REG_APPLY, APPLY_TIMING, access);
        wait_apply(200, done, cleared_at, pending_at);
        $display("%s: apply into normal mode at cycle %0d, REFSB %0d at %0d", test_name("ref_apply_mode"), access,
                 refresh_last_bank[0][0], refresh_last_at[0][0]);

        // into same-bank mode two cycles before the next REFAB
        apb_set(`LH_REG_REF_CTRL, ref_ctrl(1, 1, 4, 4));
        wait_steady(T_REFI_RESET);
        gap = refresh_gap[0][0];
        if (sweep == "into_normal") access = refresh_last_at[0][0] + 100;
        else access = refresh_last_at[0][0] + gap - 2 + offset;
        apb_write_at(`LH_REG_APPLY, APPLY_TIMING, access);
        wait_apply(200, done, cleared_at, pending_at);
        $display("%s: apply into same-bank mode at cycle %0d, REFAB %0d cycles apart", test_name("ref_apply_mode"),
                 access, gap);
        wait_refresh(0, 0, 1'b1, 3, 4000, seen);
        wait_refresh(0, 0, 1'b1, 3, 4000, seen);
      end

      // applies that keep same-bank mode, written between the REFSB of index 1 and 2
      for (int offset = 0; offset < 3; offset++) begin
        longint access;
        wait_refresh(0, 0, 1'b1, 1, 4000, seen);
        access = refresh_last_at[0][0] + 4 + offset * (set_gap / 3);
        apb_write_at(`LH_REG_APPLY, APPLY_TIMING, access);
        wait_apply(200, done, cleared_at, pending_at);
        wait_refresh(0, 0, 1'b1, -1, 4000, seen);
        $display("%s: apply keeping same-bank mode at cycle %0d, next REFSB of index %0d at %0d",
                 test_name("ref_apply_mode"), access, refresh_last_bank[0][0], refresh_last_at[0][0]);
        wait_refresh(0, 0, 1'b1, 3, 4000, seen);
      end
      repeat (2000) @(negedge clk);
    endtask

    // random traffic until a rank owes some refreshes or the limit passes
    task automatic traffic_until_owed(int owed, longint limit);
      longint start;
      int balance;
      start = cycle;
      background_on = 1'b1;
      fork
        random_stream(0);
        random_stream(1);
        random_stream(2);
        random_stream(3);
      join_none
      forever begin
        repeat (50) @(negedge clk);
        balance = dram0.refresh_balance(0);
        if (balance >= owed || cycle - start > limit) break;
      end
      background_on = 1'b0;
      @(negedge clk);
      foreach (agents[p]) begin
        agents[p].write_queue.delete();
        agents[p].read_queue.delete();
      end
    endtask

    // The traffic has stopped, so the apply is written to a quiescent block and its cycle q is a + 1.
    task automatic apply_under_traffic(bit fgr, bit sb_en, int postpone, int pullin);
      longint access;
      longint cleared_at;
      longint pending_at;
      bit done;
      int owed_requested;
      int owed_taken;
      owed_requested = dram0.refresh_balance(0);
      apb_set(`LH_REG_REF_CTRL, ref_ctrl(fgr, sb_en, postpone, pullin));
      wait_idle(20000);
      wait_quiescent(20000);
      access = cycle + 2;
      owed_taken = dram0.refresh_balance(0);
      apb_write_at(`LH_REG_APPLY, APPLY_TIMING, access);
      wait_apply(20000, done, cleared_at, pending_at);
      if (pending_at >= access + 3) begin
        errors++;
        $display("ERROR TIMING_PENDING still set in cycle %0d after an apply to a quiescent block in cycle %0d",
                 pending_at, access);
      end
      $display("%s: apply to FGR %0d SB_EN %0d POSTPONE %0d PULLIN %0d with %0d owed when traffic stopped, written in cycle %0d with %0d owed",
               test_name("ref_apply_balance"), fgr, sb_en, postpone, pullin, owed_requested, access, owed_taken);
    endtask

    // the refresh balance carried across applies between fine granularity and normal mode under traffic
    task automatic run_ref_apply_balance();
      bit done;
      latency_check_on = 1'b1;
      // the shortest interval that an apply into same-bank refresh from normal mode takes, so that
      // traffic leaves refreshes owed
      apb_set(`LH_REG_T_REFI2, timing_pdx() + max_of(larger_active(`LH_REG_T_RFC1/4) + 32, timing_sb()) +
              3 * timing_sb());
      apply_under_traffic(1, 1, 8, 2);
      for (int round = 0; round < 3; round++) begin
        traffic_until_owed(6, 30000);
        apply_under_traffic(0, 0, 2, 3);
        traffic_until_owed(2, 6000);
        apply_under_traffic(1, 1, 8, 2);
      end
      traffic_until_owed(100, 6000);
      wait_idle(20000);
      repeat (3000) @(negedge clk);
    endtask

    // one run of temp_rate from 1 to 2 with one bit a cycle ahead of the other, near the end of an
    // interval of subchannel 0 rank 0
    task automatic temp_rate_step(int offset, bit low_bit_first, output longint gap_before);
      bit seen;
      longint predicted;
      wait_steady(T_REFI_RESET / 2);
      gap_before = refresh_gap[0][0];
      predicted = refresh_last_at[0][0] + gap_before;
      while (cycle < predicted + offset) @(negedge clk);
      if (low_bit_first) temp_rate[0] = 1'b0;
      else temp_rate[1] = 1'b1;
      @(negedge clk);
      temp_rate = 2'b10;
      repeat (3) wait_refresh(0, 0, 1'b0, -1, 4000, seen);

      // back to 1 by way of 3, which is never slower than either
      temp_rate = 2'b11;
      @(negedge clk);
      temp_rate = 2'b01;
      repeat (2) wait_refresh(0, 0, 1'b0, -1, 4000, seen);
    endtask

    task automatic run_temp_rate_skew();
      longint check_from;
      longint gap_before;
      int found;
      int longest;
      bit seen;
      restart(0, 0, T_REFI_RESET, T_REFI2_RESET);
      models_refresh_checks(1'b0);
      @(negedge clk);
      temp_rate = 2'b01;
      wait_steady(T_REFI_RESET / 2);
      check_from = cycle;
      for (int order = 0; order < 2; order++)
        for (int offset = -10; offset <= 3; offset++) begin
          temp_rate_step(offset, order == 0, gap_before);
          $display("%s: low bit %s, offset %0d, interval before %0d", test_name("temp_rate_skew"),
                   order == 0 ? "first" : "second", offset, gap_before);
        end

      // no refresh gap longer than the interval at rate 1
      found = 0;
      longest = 0;
      for (int s = 0; s < SUBCH; s++)
        for (int r = 0; r < `LH_RANKS; r++) begin
          longint last;
          last = -1;
          foreach (refresh_log[i]) begin
            if (refresh_log[i].sub != s || refresh_log[i].rank != r) continue;
            if (refresh_log[i].at > check_from && last >= 0) begin
              if (refresh_log[i].at - last > longest) longest = int'(refresh_log[i].at - last);
              if (refresh_log[i].at - last > T_REFI_RESET / 2 + RefreshSlack) begin
                found++;
                $display("ERROR subchannel %0d rank %0d: refreshes in cycles %0d and %0d, %0d apart, rate 1 allows %0d",
                         s, r, last, refresh_log[i].at, refresh_log[i].at - last, T_REFI_RESET / 2);
              end
            end
            last = refresh_log[i].at;
          end
        end
      $display("%s: longest refresh gap %0d cycles, %0d too long", test_name("temp_rate_skew"), longest, found);
      errors += found;
    endtask

  endclass
