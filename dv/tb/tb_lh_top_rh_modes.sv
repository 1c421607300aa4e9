  // tracker group shadows
  localparam int SEED_RESET = 'h2545F491;
  localparam int METER_IVL_RESET = 'h10000;

  task automatic rh_shadows(int radius, int threshold, int spill, int probability, int seed, int refs,
                            int meter_interval, int budget);
    apb_set(REG_RH_CFG, radius);
    apb_set(REG_RH_THRESH, threshold | (spill << 16));
    apb_set(REG_RH_PROB, probability);
    apb_set(REG_RH_SEED, seed);
    apb_set(REG_RH_WINDOW, refs);
    apb_set(REG_METER_IVL, meter_interval);
    apb_set(REG_METER_BUDGET, budget);
  endtask

  task automatic expect_bits(int address, int mask, int expected, string what);
    int value;
    apb_read(address, value);
    if ((value & mask) != expected) begin
      errors++;
      $display("ERROR %s: register %h reads %h under mask %h, expected %h", what, address, value & mask, mask,
               expected);
    end
  endtask

  task automatic rh_read(int port, longint line);
    axi_burst burst;
    burst = line_burst(1'b0, port, line, 0);
    queue_demand(port, burst);
    wait_done(burst, 5000, "tracker read");
  endtask

  task automatic clear_rh_irq();
    apb_set(`LH_REG_IRQ_STATUS, IRQ_RH_BITS | 'h10);
  endtask

  // rows in eight sub-banks of subchannel 0, one ACT each per touch
  function automatic longint touch_line(int k);
    return line_at(0, k % 8, (k / 2) % 4, SUB_BANK_ROWS * (k % 4) + 700 + k, k);
  endfunction

  function automatic bit ar_handshake(int port);
    case (port)
      0: return axi0.arvalid && axi0.arready;
      1: return axi1.arvalid && axi1.arready;
      2: return axi2.arvalid && axi2.arready;
      default: return axi3.arvalid && axi3.arready;
    endcase
  endfunction

  // line requests of port 0 that pass its throttle point in this cycle
  function automatic int throttle_point_lines();
    return int'(dut.g_port[0].u_axi.u_map.map_valid[0]) + int'(dut.g_port[0].u_axi.u_map.map_valid[1]);
  endfunction

  // no tracker register may show an aggressor, a victim or their tags; unmapped tracker offsets
  // fail and mapped ones never do
  task automatic scan_tracker_registers(int rows[$]);
    for (int address = 'h140; address < 'h1C0; address += 4) begin
      int value;
      bit error;
      bit mapped;
      mapped = (address <= 'h158) || address == 'h160 || address == 'h164 || (address >= 'h180 && address <= 'h1A0);
      apb_access(1'b0, address, 0, value, error);
      if (error == mapped) begin
        errors++;
        $display("ERROR tracker offset %h: PSLVERR %0d on a read", address, error);
      end
      foreach (rows[i])
        if (value[15:0] == rows[i][15:0] || value[31:16] == rows[i][15:0] || value[13:0] == rows[i][13:0]) begin
          errors++;
          $display("ERROR tracker offset %h reads %h, which holds row %0d", address, value, rows[i]);
        end
    end
  endtask

  // tracker fault, meter and telemetry modes
  class rh_fault_modes;

    // one invalid field per refused apply, then a valid apply of the configuration still active.
    // T below 32 cannot break its rule alone, because PROB at most 16384 and PROB x T at least 2^19
    // already imply it, so that case also breaks the PROB x T rule.
    task automatic run_rh_fail_closed();
      string rules[11] = '{"T below 32", "L zero", "L above T / 2", "RADIUS 0", "RADIUS 3", "PROB x T below 2^19",
                           "PROB above 16384", "SEED zero", "REFS below 4", "METER_IVL below 16",
                           "configuration parity"};
      int heavy_windows;
      int to_light;
      watchdog = 1500000;
      rh_attack_setup(1, 64, 16, 8192, 8, 1'b1);
      foreach (rules[k]) begin
        int radius;
        int threshold;
        int spill;
        int probability;
        int seed;
        int refs;
        int meter_interval;
        bit parity;
        radius = 1;
        threshold = 64;
        spill = 16;
        probability = 8192;
        seed = SEED_RESET;
        refs = 8;
        meter_interval = METER_IVL_RESET;
        parity = 1'b0;
        case (k)
          0: begin
            threshold = 31;
            probability = 16384;
          end
          1: spill = 0;
          2: spill = 33;
          3: radius = 0;
          4: radius = 3;
          5: probability = 4096;
          6: probability = 16385;
          7: seed = 0;
          8: refs = 3;
          9: meter_interval = 15;
          default: parity = 1'b1;
        endcase
        clear_rh_irq();
        if (parity) begin
          apb_set(REG_RH_INJECT, 1);
        end else begin
          rh_shadows(radius, threshold, spill, probability, seed, refs, meter_interval, 0);
          apb_set(`LH_REG_APPLY, APPLY_TRACKER);
        end
        repeat (4) @(negedge clk);
        expect_bits(REG_RH_STATUS, 3, parity ? 1 : 3, rules[k]);
        expect_bits(`LH_REG_IRQ_STATUS, 'h610, parity ? 'h200 : 'h210, rules[k]);
        if (!parity) expect_bits(REG_RH_THRESH, 'h1fff1fff, threshold | (spill << 16), "shadow after a refused apply");
        check_register(REG_RH_STATUS, 'hF3);

        // sampling at PROB_DEFAULT under the active configuration, checked by the scoreboard
        set_attack(0, {30000 + 64 * k, 30002 + 64 * k});
        start_attack(0);
        repeat (3000) @(negedge clk);
        stop_attack(0, 20000);
        expect_bits(REG_RH_STATUS, 3, parity ? 1 : 3, {rules[k], ", still failed closed"});

        rh_shadows(1, 64, 16, 8192, SEED_RESET, 8, METER_IVL_RESET, 0);
        apb_set(`LH_REG_APPLY, APPLY_TRACKER);
        repeat (4) @(negedge clk);
        expect_bits(REG_RH_STATUS, 3, 0, {rules[k], ", recovered"});
      end

      // the fresh HEAVY sub-banks retire through OVERLAP under an attack over two windows
      read_counter(REG_RH_HEAVY_WINDOWS, heavy_windows);
      read_counter(REG_RH_TO_LIGHT, to_light);
      set_attack(0, {31000, 31002});
      start_attack(0);
      wait_boundaries(3, 200000);
      stop_attack(0, 20000);
      rh_report("rh_fail_closed");
      expect_mitigations("fail-closed attack");
      begin
        int heavy_windows_after;
        int to_light_after;
        read_counter(REG_RH_HEAVY_WINDOWS, heavy_windows_after);
        read_counter(REG_RH_TO_LIGHT, to_light_after);
        if (heavy_windows_after == heavy_windows || to_light_after == to_light) begin
          errors++;
          $display("ERROR the attacked sub-bank did not leave HEAVY through OVERLAP after recovery");
        end
      end
    endtask

    // configuration parity: fail closed with no refused apply, recovery, and the fresh HEAVY
    // sub-banks seen through the window counters; low PROB keeps sampling rare
    task automatic run_rh_cfg_parity();
      int heavy_windows[2];
      int to_light[2];
      watchdog = 1000000;
      rh_attack_setup(1, 4096, 16, 128, 8, 1'b1);
      clear_rh_irq();
      apb_set(REG_RH_INJECT, 1);
      repeat (4) @(negedge clk);
      expect_bits(REG_RH_STATUS, 3, 1, "configuration parity");
      expect_bits(`LH_REG_IRQ_STATUS, 'h710, 'h200, "configuration parity");
      repeat (2000) @(negedge clk);
      expect_bits(REG_RH_STATUS, 3, 1, "configuration parity, later");
      apb_set(`LH_REG_APPLY, APPLY_TRACKER);
      repeat (4) @(negedge clk);
      expect_bits(REG_RH_STATUS, 3, 0, "configuration parity, recovered");

      read_counter(REG_RH_HEAVY_WINDOWS, heavy_windows[0]);
      read_counter(REG_RH_TO_LIGHT, to_light[0]);
      wait_boundaries(1, 200000);
      for (int k = 0; k < 8; k++) rh_read(0, touch_line(k));
      wait_boundaries(1, 200000);
      for (int k = 0; k < 8; k++) rh_read(0, touch_line(k));
      rh_report("rh_cfg_parity");
      read_counter(REG_RH_HEAVY_WINDOWS, heavy_windows[1]);
      read_counter(REG_RH_TO_LIGHT, to_light[1]);
      if (heavy_windows[1] - heavy_windows[0] != 8 || to_light[1] - to_light[0] != 8) begin
        errors++;
        $display("ERROR eight fresh HEAVY sub-banks touched after one and two boundaries gave %0d HEAVY windows and %0d returns to LIGHT",
                 heavy_windows[1] - heavy_windows[0], to_light[1] - to_light[0]);
      end
    endtask

    // word parity of each subchannel: the bad header is found by a later ACT to its sub-bank, which
    // goes fresh HEAVY without failing closed; a word made fresh before it is read is never found
    task automatic run_rh_word_parity();
      watchdog = 1500000;
      rh_attack_setup(1, 4096, 16, 128, 8, 1'b1);
      for (int sub = 0; sub < SUBCH; sub++) begin
        longint first;
        longint second;
        longint third;
        int parity_errors[2];
        int heavy_windows[2];
        int to_light[2];
        first = line_at(sub, 2, 1, 5000, 0);
        second = line_at(sub, 2, 1, 5003, 1);
        third = line_at(sub, 3, 2, 9000, 2);
        clear_rh_irq();
        read_counter(REG_RH_PARITY_ERRS, parity_errors[0]);
        apb_set(REG_RH_INJECT, sub ? 4 : 2);
        rh_read(0, first);
        repeat (20) @(negedge clk);
        rh_read(0, second);
        repeat (20) @(negedge clk);
        read_counter(REG_RH_PARITY_ERRS, parity_errors[1]);
        if (parity_errors[1] != parity_errors[0] + 1) begin
          errors++;
          $display("ERROR subchannel %0d: injected word parity counted %0d times", sub,
                   parity_errors[1] - parity_errors[0]);
        end
        expect_bits(`LH_REG_IRQ_STATUS, 'h610, 'h400, "word parity");
        expect_bits(REG_RH_STATUS, 3, 0, "word parity");

        // HEAVY, then OVERLAP after one boundary and LIGHT after the next
        read_counter(REG_RH_HEAVY_WINDOWS, heavy_windows[0]);
        read_counter(REG_RH_TO_LIGHT, to_light[0]);
        rh_read(0, second);
        wait_boundaries(1, 200000);
        rh_read(0, first);
        wait_boundaries(1, 200000);
        rh_read(0, first);
        read_counter(REG_RH_HEAVY_WINDOWS, heavy_windows[1]);
        read_counter(REG_RH_TO_LIGHT, to_light[1]);
        if (heavy_windows[1] - heavy_windows[0] != 1 || to_light[1] - to_light[0] != 1) begin
          errors++;
          $display("ERROR subchannel %0d: the sub-bank with the bad word gave %0d HEAVY windows and %0d returns to LIGHT",
                   sub, heavy_windows[1] - heavy_windows[0], to_light[1] - to_light[0]);
        end

        // a higher RADIUS makes every sub-bank fresh before the bad word is read
        apb_set(REG_RH_INJECT, sub ? 4 : 2);
        rh_read(0, third);
        apb_set(REG_RH_CFG, 2);
        apb_set(`LH_REG_APPLY, APPLY_TRACKER);
        repeat (4) @(negedge clk);
        rh_read(0, third);
        repeat (20) @(negedge clk);
        read_counter(REG_RH_PARITY_ERRS, parity_errors[0]);
        if (parity_errors[0] != parity_errors[1]) begin
          errors++;
          $display("ERROR subchannel %0d: a bad word made fresh before its read was still counted", sub);
        end
        apb_set(REG_RH_CFG, 1);
        apb_set(`LH_REG_APPLY, APPLY_TRACKER);
        wait_boundaries(3, 200000);
      end
      rh_report("rh_word_parity");
    endtask

    // metering: port 0 attacks and is charged for its mitigations, port 1 reads beside it. In every
    // span in which the model has port 0 throttled, the line requests that pass its throttle point
    // are counted against ceil(D / THROTTLE.INTERVAL) for a span of D cycles. Its AR handshakes are
    // only reported, because the port takes bursts while it has room. Port 2 is forced and idle,
    // which THROTTLED must not show.
    task automatic run_rh_meter();
      localparam int INTERVAL = 64;
      longint spans;
      longint span_cycles;
      longint span_start;
      longint span_lines;
      longint lines;
      longint handshakes;
      longint over_spans;
      longint disagree;
      bit was_throttled;
      bit status_checked;
      bit measuring;
      watchdog = 1500000;
      rh_attack_setup(1, 32, 16, 16384, 8, 1'b1);
      apb_set(`LH_REG_THROTTLE, INTERVAL | (4 << 16));
      rh_shadows(1, 32, 16, 16384, SEED_RESET, 8, 30000, 4);
      apb_set(`LH_REG_APPLY, APPLY_TRACKER);
      clear_rh_irq();

      background_on = 1'b1;
      fork
        benign_reads(1);
      join_none
      set_attack(0, {14000, 14002});
      start_attack(0);
      spans = 0;
      span_cycles = 0;
      span_lines = 0;
      lines = 0;
      handshakes = 0;
      over_spans = 0;
      disagree = 0;
      was_throttled = 1'b0;
      status_checked = 1'b0;
      measuring = 1'b1;
      fork
        begin
          // sampled after the model has taken the cycle's ACTs, and before the next edge
          repeat (100000) begin
            bit throttled;
            @(negedge clk);
            throttled = tb_rh_sb_throttled() & 1;
            if (throttled != dut.rh_throttle[0]) disagree++;
            if (was_throttled && !throttled) begin
              if (span_lines > (cycle - span_start + INTERVAL - 1) / INTERVAL) begin
                over_spans++;
                if (over_spans < 5)
                  $display("ERROR port 0 passed %0d line requests in a throttled span of %0d cycles from cycle %0d",
                           span_lines, cycle - span_start, span_start);
              end
            end
            if (throttled) begin
              if (!was_throttled) begin
                spans++;
                span_start = cycle;
                span_lines = 0;
              end
              span_cycles++;
              span_lines += throttle_point_lines();
              lines += throttle_point_lines();
              if (ar_handshake(0)) handshakes++;
            end
            was_throttled = throttled;
          end
          if (was_throttled && span_lines > (cycle + 1 - span_start + INTERVAL - 1) / INTERVAL) over_spans++;
          measuring = 1'b0;
        end
        begin
          // THROTTLED mid-span, against the model
          while (!status_checked && measuring) begin
            @(negedge clk);
            if ((tb_rh_sb_throttled() & 1) && cycle - span_start > 2000 && cycle - span_start < 20000) begin
              check_register(REG_RH_STATUS, 'hF3);
              expect_bits(REG_RH_STATUS, 'h70, 'h10, "metered port 0 throttled, forced port 2 not shown");
              status_checked = 1'b1;
            end
          end
        end
      join
      stop_attack(0, 20000);
      stop_background(50000);
      apb_set(`LH_REG_THROTTLE, 16);
      rh_report("rh_meter");
      expect_mitigations("metered attack");
      $display("RH %s port 0 throttled in %0d spans over %0d cycles, %0d line requests past the throttle point, %0d AR handshakes, %0d spans over ceil(D / %0d)",
               test_name("rh_meter"), spans, span_cycles, lines, handshakes, over_spans, INTERVAL);
      if (spans == 0 || !status_checked) begin
        errors++;
        $display("ERROR the attacking port was never throttled long enough to read its status");
      end
      if (over_spans != 0) begin
        errors++;
        $display("ERROR %0d throttled spans passed more line requests than the interval allows", over_spans);
      end
      if (disagree != 0) begin
        errors++;
        $display("ERROR the throttle of port 0 differs from the metered state in %0d cycles", disagree);
      end
      expect_bits(`LH_REG_IRQ_STATUS, 'h800, 'h800, "throttle interrupt");
    endtask

    task automatic run_rh_telemetry();
      int rows[$] = '{'h2A5B, 'h2A5C, 'h2A5D, 'h2A5E, 'h2A5F};
      watchdog = 1000000;
      rh_attack_setup(1, 32, 16, 16384, 8, 1'b1);
      set_attack(0, {'h2A5C, 'h2A5E});
      start_attack(0);
      for (int k = 0; k < 5; k++) begin
        repeat (3000) @(negedge clk);
        scan_tracker_registers(rows);
      end
      stop_attack(0, 20000);
      rh_report("rh_telemetry");
      expect_mitigations("telemetry attack");
      scan_tracker_registers(rows);
      check_register(REG_RH_THRESH, -1);
      check_register(REG_RH_PROB, -1);
      check_register(REG_RH_SEED, -1);
      check_register(REG_RH_WINDOW, -1);
      check_register(REG_METER_IVL, -1);
      check_register(REG_METER_BUDGET, -1);
      expect_bits(REG_RH_STATUS, -1, 0, "status after the attack");
    endtask

  endclass
