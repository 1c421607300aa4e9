  // refresh debt at the postponement bound with the shortest intervals that an apply takes
  class refbound_modes extends apply_modes;

    function automatic int outstanding(int port);
      return agents[port].read_queue.size() + agents[port].write_queue.size() + agents[port].reads_outstanding +
          agents[port].write_response_queue.size() + int'(agents[port].ar_current != null) +
          int'(agents[port].aw_current != null);
    endfunction

    // 24 single-line requests in flight, 35% full-line writes, half of them to the port's own 8 lines
    task automatic bound_stream(int port);
      longint hot[8];
      foreach (hot[i]) hot[i] = {$urandom, $urandom} % capacity_lines();
      while (background_on) begin
        while (outstanding(port) < 24) begin
          longint line;
          line = ($urandom % 2 == 0) ? hot[$urandom % 8] : {$urandom, $urandom} % capacity_lines();
          agents[port].queue_burst(make_burst($urandom % 100 < 35, $urandom % 8, line * 64, 1, 6, `LH_BURST_INCR, 0));
        end
        @(negedge clk);
      end
    endtask

    task automatic bound_traffic(longint span);
      set_backpressure(0, 100);
      background_on = 1'b1;
      for (int p = 0; p < 4; p++) begin
        automatic int port = p;
        fork
          bound_stream(port);
        join_none
      end
      repeat (span) @(negedge clk);
      stop_background(20000);
    endtask

    // the device models follow the refresh times that the controller is given, in nCK
    function automatic void models_refresh_timing(int rfc1, int rfcsb);
      dram0.set_timing(T_RFC1, rfc1);
      dram0.set_timing(T_RFCSB, rfcsb);
`ifndef LH_REDUCED
      dram1.set_timing(T_RFC1, rfc1);
      dram1.set_timing(T_RFCSB, rfcsb);
`endif
    endfunction

    // APPLY.TIMING to an idle block, then STATUS and IRQ_STATUS against the expected outcome
    task automatic apply_expect(bit taken, string name, string what);
      int status;
      int irq_status;
      longint start;
      if (timing_shadow_valid() != taken) begin
        errors++;
        $display("ERROR %s: the testbench rule does not give the expected outcome of the %s", test_name(name), what);
      end
      apb_set(`LH_REG_IRQ_STATUS, 1 << 4);
      apb_set(`LH_REG_APPLY, APPLY_TIMING);
      start = cycle;
      do begin
        apb_read(`LH_REG_STATUS, status);
        if (cycle - start > 2000) break;
      end while (status[3]);
      apb_read(`LH_REG_IRQ_STATUS, irq_status);
      $display("%s: %s with T_CLOSE %0d, STATUS %h, IRQ_STATUS %h", test_name(name), what, timing_close(), status,
               irq_status);
      if (status[3] || status[5] != !taken || irq_status[4] != !taken) begin
        string seen;
        string expected;
        if (status[3]) seen = "still pending";
        else if (status[5]) seen = "refused";
        else seen = "taken";
        expected = taken ? "taken" : "refused";
        errors++;
        $display("ERROR %s: the %s was %s, expected %s", test_name(name), what, seen, expected);
      end
    endtask

    // a shadow reads back as written whatever the apply did
    task automatic check_shadow(int addr, int expected, string name);
      int value;
      apb_read(addr, value);
      if (value != expected) begin
        errors++;
        $display("ERROR %s: register %h reads %h, written %h", test_name(name), addr, value, expected);
      end
    endtask

    // normal mode with T_REFI below T_RFC1 + T_CLOSE, refused, then at that sum, idle and under traffic
    task automatic run_ref_bound_ab();
      longint span;
      if (!$value$plusargs("refbound_cycles=%d", span)) span = 10000;
      apb_set(`LH_REG_REF_CTRL, ref_ctrl(0, 0, 4, 4));
      apb_set(`LH_REG_T_RFC1, 100);
      apb_set(`LH_REG_T_REFI, 64);
      apply_expect(1'b0, "ref_bound_ab", "apply of T_REFI 64 and T_RFC1 100");
      check_shadow(`LH_REG_T_REFI, 64, "ref_bound_ab");
      repeat (3000) @(negedge clk);

      apb_set(`LH_REG_T_REFI, interval_needed());
      apply_expect(1'b1, "ref_bound_ab", $sformatf("apply of T_REFI %0d and T_RFC1 100", interval_needed()));
      repeat (3000) @(negedge clk);
      bound_traffic(span);
      repeat (1000) @(negedge clk);
    endtask

    // Same-bank refresh at T_REFI2 one below T_PDX + 4 T_SB, refused, then at it, idle and under
    // traffic. In the first timing set the close of a bank sets T_SB, in the second T_RFCSB.
    task automatic bound_sb_round(bit close_set, longint span);
      int needed;
      int rfcsb;
      string what;
      rfcsb = close_set ? 16 : 60;
      models_refresh_timing(756, 333);
      apb_set(`LH_REG_REF_CTRL, ref_ctrl(1, 1, 1, 1));
      apb_set(`LH_REG_T_RFCSB, rfcsb);
      if (close_set) begin
        apb_set(`LH_REG_T_RAS, 40);
        apb_set(`LH_REG_T_RC, 50);
        apb_set(`LH_REG_T_RP, 8);
        apb_set(`LH_REG_T_WR, 24);
        apb_set(`LH_REG_T_RFC1, 48);
        apb_set(`LH_REG_T_REFI, 128);
      end
      needed = interval_needed();
      what = $sformatf("T_RFCSB %0d, T_SB %0d", rfcsb, timing_sb());
      apb_set(`LH_REG_T_REFI2, needed - 1);
      apply_expect(1'b0, "ref_bound_sb", $sformatf("apply of T_REFI2 %0d with %s", needed - 1, what));
      check_shadow(`LH_REG_T_REFI2, needed - 1, "ref_bound_sb");
      repeat (1000) @(negedge clk);

      // A shorter refresh time holds in the models from here, which only relaxes their checks until
      // the apply. A longer one waits until no REFSB chosen under the old T_RFCSB can follow.
      if (close_set) models_refresh_timing(8 * 48, 8 * rfcsb);
      apb_set(`LH_REG_T_REFI2, needed);
      apply_expect(1'b1, "ref_bound_sb", $sformatf("apply of T_REFI2 %0d with %s", needed, what));
      repeat (2 * T_RFCSB_RESET) @(negedge clk);
      if (!close_set) models_refresh_timing(756, 8 * rfcsb);
      repeat (3000) @(negedge clk);
      bound_traffic(span);
    endtask

    // both timing sets on several seeds, each from a fresh bring-up
    task automatic run_ref_bound_sb();
      int seeds;
      longint span;
      if (!$value$plusargs("refbound_seeds=%d", seeds)) seeds = 3;
      if (!$value$plusargs("refbound_cycles=%d", span)) span = 6000;
      for (int timing_set = 0; timing_set < 2; timing_set++)
        for (int seed = 1; seed <= seeds; seed++) begin
          if (timing_set > 0 || seed > 1) restart(1, 1, T_REFI_RESET, T_REFI2_RESET);
          void'($urandom(seed));
          bound_sb_round(timing_set == 0, span);
          $display("%s timing set %0d seed %0d: %0d cycles of traffic, %0d errors so far", test_name("ref_bound_sb"),
                   timing_set, seed, span, errors);
          repeat (500) @(negedge clk);
        end
    endtask

  endclass
