  // traffic modes
  class traffic_modes;

    task automatic run_smoke();
      for (int p = 0; p < 4; p++) queue(p, make_burst(1'b1, p, longint'(p) * 4096 + 64, 1, 6, 1, 0));
      wait_idle(5000);
      for (int p = 0; p < 4; p++) queue(p, make_burst(1'b0, p, longint'(p) * 4096 + 64, 1, 6, 1, 0));
      wait_idle(5000);
    endtask

    task automatic run_decerr();
      longint top;
      top = capacity_lines();
      queue(0, make_burst(1'b1, 1, (top + 5) * 64, 4, 6, 1, 0));
      queue(1, make_burst(1'b0, 2, (top + 5) * 64, 4, 6, 1, 0));
      // a burst across the top of the range: the in-range lines are written
      queue(2, make_burst(1'b1, 3, (top - 2) * 64, 4, 6, 1, 0));
      wait_idle(5000);
      queue(2, make_burst(1'b0, 3, (top - 2) * 64, 4, 6, 1, 0));
      queue(3, make_burst(1'b0, 4, longint'(1) << 39, 2, 6, 1, 0));
      wait_idle(5000);
    endtask

    task automatic run_ue();
      axi_burst first_writes[4];
      axi_burst row_write;
      // write four lines, then make two of them uncorrectable
      for (int i = 0; i < 4; i++) begin
        first_writes[i] = line_burst(1'b1, 0, i + 100, 0);
        agents[0].queue_burst(first_writes[i]);
      end
      // B of a full write comes at insertion, so the flips wait for the WR to reach the DRAM
      wait_idle(5000);
      wait_quiescent(5000);
      wait_stored(100, first_writes[0].line_data[0], 5000);
      wait_stored(102, first_writes[2].line_data[0], 5000);
      poison_line(100, 1, 2);
      poison_line(102, 0, 7);
      for (int i = 0; i < 4; i++) queue(1, make_burst(1'b0, 1, longint'(i + 100) * 64, 1, 6, 1, 0));
      wait_idle(5000);

      // a partial write over a bad line is dropped, so the line stays bad
      begin
        axi_burst partial;
        partial = make_burst(1'b1, 5, 100 * 64 + 8, 1, 3, 1, 0);
        queue(2, partial);
      end
      wait_idle(5000);
      queue(1, make_burst(1'b0, 1, 100 * 64, 1, 6, 1, 0));
      wait_idle(5000);

      // a failed device alone is corrected, and with a bit error in another device it is not
      row_write = line_burst(1'b1, 0, 103 + 128, 0);
      agents[0].queue_burst(row_write);
      wait_idle(5000);
      wait_quiescent(5000);
      wait_stored(103 + 128, row_write.line_data[0], 5000);
      fail_device_row(103, 3);
      queue(1, make_burst(1'b0, 2, longint'(103 + 128) * 64, 1, 6, 1, 0));
      wait_idle(5000);
      poison_line(103, 6, 6);
      queue(1, make_burst(1'b0, 2, 103 * 64, 1, 6, 1, 0));
      wait_idle(5000);
      dram0.clear_device_faults();
`ifndef LH_REDUCED
      dram1.clear_device_faults();
`endif

      // a full write makes it good again
      queue(3, make_burst(1'b1, 6, 100 * 64, 1, 6, 1, 0));
      wait_idle(5000);
      queue(1, make_burst(1'b0, 1, 100 * 64, 1, 6, 1, 0));
      wait_idle(5000);
    endtask

    // patrol scrub over the first row of each subchannel: one device error per subchannel is
    // written back corrected, logged as a scrub event, and reads clean afterwards
    task automatic run_scrub();
      bit [511:0] data[SUBCH][128];
      int targets[2] = '{5, 9};
      int devices[2] = '{3, 7};
      bit [31:0] expected[2];
      int value;
      int first;
      int latest;
      int rows[2];
      bit log_ok;

      for (int sub = 0; sub < SUBCH; sub++) begin
        for (int col = 0; col < 128; col++) begin
          axi_burst burst;
          burst = line_burst(1'b1, sub, line_at(sub, 0, 0, 0, col), 0);
          agents[(2 * sub + col) % 4].queue_burst(burst);
          data[sub][col] = burst.line_data[0];
        end
      end
      wait_idle(20000);
      wait_quiescent(5000);

      // one failing device in one line of each subchannel, bits that one device drives
      for (int sub = 0; sub < SUBCH; sub++) begin
        bit [639:0] mask;
        longint line;
        line = line_at(sub, 0, 0, 0, targets[sub]);
        wait_stored(line, data[sub][targets[sub]], 5000);
        mask = '0;
        for (int k = 0; k < 16; k++) mask[k*40+devices[sub]*4+:4] = 4'(k + 1);
        if (sub == 0) dram0.flip_bits(0, 0, 0, 0, targets[sub], mask);
`ifndef LH_REDUCED
        else dram1.flip_bits(0, 0, 0, 0, targets[sub], mask);
`endif
        expected[sub] = 32'd1 | (32'd2 << 2) | (32'(sub) << 4) | (32'(devices[sub]) << 8) |
            (32'(targets[sub]) << 24);
      end

      apb_set(`LH_REG_SCRUB_INTERVAL, 1);
      apb_set(`LH_REG_SCRUB_CTRL, 1);
      for (int sub = 0; sub < SUBCH; sub++)
        wait_stored(line_at(sub, 0, 0, 0, targets[sub]), data[sub][targets[sub]], 20000);
      apb_set(`LH_REG_SCRUB_CTRL, 0);
      wait_quiescent(5000);

      // counters and the log
      for (int sub = 0; sub < SUBCH; sub++) begin
        apb_read(sub == 0 ? `LH_REG_ECC_CE0 : `LH_REG_ECC_CE1, value);
        if (value != 1) begin
          errors++;
          $display("ERROR subchannel %0d: ECC_CE %0d after the scrub, expected 1", sub, value);
        end
        apb_read(sub == 0 ? `LH_REG_ECC_UE0 : `LH_REG_ECC_UE1, value);
        if (value != 0) begin
          errors++;
          $display("ERROR subchannel %0d: ECC_UE %0d after the scrub, expected 0", sub, value);
        end
      end
      apb_read(`LH_REG_LOG_FIRST_INFO, first);
      apb_read(`LH_REG_LOG_LATEST_INFO, latest);
      apb_read(`LH_REG_LOG_FIRST_ROW, rows[0]);
      apb_read(`LH_REG_LOG_LATEST_ROW, rows[1]);
      if (SUBCH == 1) log_ok = first == expected[0] && latest == expected[0];
      else
        log_ok = (first == expected[0] && latest == expected[1]) ||
            (first == expected[1] && latest == expected[0]);
      if (!log_ok || rows[0] != 0 || rows[1] != 0) begin
        errors++;
        $display("ERROR log first %h row %0d, latest %h row %0d, expected %h and %h", first, rows[0],
                 latest, rows[1], expected[0], expected[SUBCH-1]);
      end

      // the corrected lines read clean, so no further event is counted
      for (int sub = 0; sub < SUBCH; sub++)
        queue(sub, line_burst(1'b0, 1, line_at(sub, 0, 0, 0, targets[sub]), 0));
      wait_idle(5000);
      for (int sub = 0; sub < SUBCH; sub++) begin
        apb_read(sub == 0 ? `LH_REG_ECC_CE0 : `LH_REG_ECC_CE1, value);
        if (value != 1) begin
          errors++;
          $display("ERROR subchannel %0d: ECC_CE %0d after reading the scrubbed line", sub, value);
        end
      end
    endtask

    task automatic run_phy_err();
      set_backpressure(10, 90);
      for (int i = 0; i < 64; i++) queue(i % 4, make_burst(1'b1, 0, longint'(i) * 64, 1, 6, 1, 0));
      wait_idle(10000);
      foreach (agents[p]) agents[p].allow_slverr = 1'b1;
      for (int round = 0; round < 3; round++) begin
        // faults are armed a few reads into the round's own stream, so that they fall inside it
        // whatever order and speed the map gives the reads
        dram0.phy_fault_at_read(round, dram0.reads_issued() + 6);
`ifndef LH_REDUCED
        dram1.phy_fault_at_read((round + 1) % 3, dram1.reads_issued() + 7);
`endif
        for (int i = 0; i < 64; i++) queue(i % 4, make_burst(1'b0, i % 3, longint'(i) * 64, 1, 6, 1, 0));
        // a partial write whose merge read is in the stream
        queue(1, make_burst(1'b1, 7, longint'(8 + round) * 64 + 4, 1, 2, 1, 0));
        wait_idle(20000);
      end
      foreach (agents[p]) agents[p].allow_slverr = 1'b0;
      repeat (100) @(negedge clk);
      for (int i = 0; i < 64; i++) queue(i % 4, make_burst(1'b0, 0, longint'(i) * 64, 1, 6, 1, 0));
      wait_idle(10000);
      set_backpressure(0, 100);
    endtask

    task automatic run_reset();
      // reset in mid-traffic, during a refresh and with banks open
      for (int round = 0; round < 3; round++) begin
        int op;
        for (int i = 0; i < 32; i++)
          queue(i % 4, random_burst($urandom % 2 == 0, 0, 256, 0));
        if (round == 0) repeat (200) @(negedge clk);
        else begin
          do begin
            @(negedge clk);
            op = int'(phy_cmd0[0][3:0]);
          end while (round == 1 ? (op != `LH_OP_REFAB && op != `LH_OP_REFSB) : op != `LH_OP_ACT);
          @(negedge clk);
        end
        $display("reset in round %0d at cycle %0d", round, cycle);
        foreach (agents[p]) begin
          agents[p].reset_port();
          agents[p].ports_open = 1'b0;
        end
        lh_mem_reset();
        rst_n = 1'b0;
        repeat (16) @(negedge clk);
        rst_n = 1'b1;

        // an access in the first cycle after reset waits for init done and the enable bit
        queue(0, make_burst(1'b0, 1, 64, 1, 6, 1, 0));
        tb_lh_top_configure(1, 1, 1248, 624, 0);
        apb_run_queue();
        while (!(phy_init_done[0] && phy_init_done[1])) @(negedge clk);
        repeat (10) @(negedge clk);
        tb_lh_top_enable();
        // ENABLE takes effect in the access cycle, a cycle before PREADY, so the ports open first
        foreach (agents[p]) agents[p].ports_open = 1'b1;
        apb_run_queue();
        wait_idle(10000);
      end
      run_random(8);
    endtask

`ifndef LH_GATE
    // Requests to one line sent while the scheduler clock of every subchannel is gated, after
    // a reset that follows traffic in every queue slot. The first request of each pair is then
    // inserted on a queue clock edge alone: a write and a second write to its line, read back
    // once both are done, or a read and then a write to its line.
    task automatic run_gated_insert(int pairs);
      for (int i = 0; i < 1024; i++)
        agents[i % 4].queue_burst(make_burst(i % 3 != 0, 0, ({$urandom, $urandom} % capacity_lines()) * 64, 1, 6,
                                             `LH_BURST_INCR, 0));
      wait_idle(100000);
      bring_up(1'b1, 1'b1, 1248, 624);

      for (int i = 0; i < pairs; i++) begin
        longint line;
        int gated;
        int port;
        line = {$urandom, $urandom} % capacity_lines();
        port = i % 4;
        gated = 0;
        waiting_for = "scheduler clocks gated";
        while (gated < 8) begin
          @(negedge clk);
          gated = sched_gated ? gated + 1 : 0;
        end
        if (i % 2 == 0) begin
          agents[port].queue_burst(make_burst(1'b1, 1, line * 64, 1, 6, `LH_BURST_INCR, 0));
          agents[port].queue_burst(make_burst(1'b1, 2, line * 64, 1, 6, `LH_BURST_INCR, 0));
          wait_idle(10000);
          agents[port].queue_burst(make_burst(1'b0, 3, line * 64, 1, 6, `LH_BURST_INCR, 0));
        end else begin
          agents[port].queue_burst(make_burst(1'b0, 3, line * 64, 1, 6, `LH_BURST_INCR, 0));
          agents[port].queue_burst(make_burst(1'b1, 1, line * 64, 1, 6, `LH_BURST_INCR, 0));
        end
        wait_idle(10000);
      end
    endtask
`endif

    // steady-state bandwidth: every port kept busy, bytes on R and W counted over the window
    // after the warm-up, in percent of the build's peak of one line per subchannel per cycle
    task automatic run_bandwidth(bit sequential, longint warmup, longint window, output real percent);
      longint read_start;
      longint write_start;
      longint read_bytes;
      longint write_bytes;
      longint refreshes;
      longint peak;
      peak = REDUCED ? 64 : 128;
      background_on = 1'b1;
      if (sequential)
        fork
          sequential_stream(0);
          sequential_stream(1);
          sequential_stream(2);
          sequential_stream(3);
        join_none
      else
        fork
          random_stream(0);
          random_stream(1);
          random_stream(2);
          random_stream(3);
        join_none
      repeat (warmup) @(negedge clk);

      read_start = 0;
      write_start = 0;
      foreach (agents[p]) begin
        read_start += agents[p].read_bytes;
        write_start += agents[p].write_bytes;
      end
      refresh_count = 0;
      act_count = 0;
      cas_count = 0;
      refresh_counting = 1'b1;
      repeat (window) @(negedge clk);
      refresh_counting = 1'b0;
      read_bytes = -read_start;
      write_bytes = -write_start;
      foreach (agents[p]) begin
        read_bytes += agents[p].read_bytes;
        write_bytes += agents[p].write_bytes;
      end
      refreshes = refresh_count;

      percent = 100.0 * real'(read_bytes + write_bytes) / real'(window * peak);
      $display("bandwidth: %0d read and %0d written bytes in %0d cycles after %0d of warm-up, %0d refresh commands",
               read_bytes, write_bytes, window, warmup, refreshes);
      $display("ACTS %0d ACT, %0d column commands, %0.3f ACT per column command", act_count, cas_count,
               cas_count == 0 ? 0.0 : real'(act_count) / real'(cas_count));
      stop_background(100000);
    endtask

    // window of 16 normal-mode intervals (32 fine-granularity ones) at the reset T_REFI, after a
    // warm-up of two; a negative target prints the figure only
    task automatic run_bandwidth_target(bit sequential, string name, real target);
      real percent;
      run_bandwidth(sequential, 2 * T_REFI_RESET, 16 * T_REFI_RESET, percent);
      if (target < 0.0) begin
        $display("BANDWIDTH %s %0.1f%% target none", test_name(name), percent);
        return;
      end
      $display("BANDWIDTH %s %0.1f%% target %0.1f%%", test_name(name), percent, target);
      if (percent < target) begin
        errors++;
        $display("ERROR %s bandwidth %0.1f%%, target %0.1f%%", name, percent, target);
      end
    endtask

    task automatic run_refresh();
      // traffic on the banks that REFSB and REFAB take, with short intervals in both modes
      for (int phase = 0; phase < 2; phase++) begin
        if (phase == 1) bring_up(0, 0, 200, 624);
        for (int i = 0; i < 400; i++) begin
          longint line;
          // bank index 0 of any bank group, so every access meets the banks that refresh takes
          line = line_of($urandom % 2, $urandom % 2, $urandom % 8, 0, $urandom % 16, $urandom % 128);
          queue(i % 4, make_burst(i % 3 == 0, i % 4, line * 64, 1, 6, 1, 0));
          if (i % 32 == 31) wait_idle(20000);
        end
        wait_idle(20000);
        repeat (2000) @(negedge clk);
      end
    endtask

    task automatic run_qos_starve(longint bound);
      longint worst;
      worst = 0;
      set_backpressure(0, 100);
      for (int i = 0; i < 400; i++)
        for (int p = 0; p < 3; p++)
          queue(p, make_burst(i % 2, i % 4, (longint'(p) << 20) + longint'(i % 64) * 4096, 8, 6, 1, 15));
      repeat (200) @(negedge clk);
      for (int i = 0; i < 10; i++) begin
        longint start;
        queue(3, make_burst(1'b0, 9, longint'(i) * 64 + (longint'(3) << 20), 1, 6, 1, 0));
        start = cycle;
        while (agents[3].reads_done < i + 1 && cycle - start < 4 * bound) @(negedge clk);
        if (cycle - start > worst) worst = cycle - start;
      end
      $display("low-class read latency under load: worst %0d cycles, bound %0d", worst, bound);
      if (worst > bound) begin
        errors++;
        $display("ERROR low-class read took %0d cycles, bound %0d", worst, bound);
      end
      wait_idle(200000);
    endtask

    // R1 and ordering case a: two reads of one id and line, low class then high class, and a
    // write from another port inserted after both
    task automatic run_same_id_line();
      longint x;
      bit [511:0] old_data;
      bit [511:0] new_data;
      int new_first;
      int runs;
      x = line_at(0, 0, 0, 100, 5);
      write_line(1, 3, x, old_data);
      background_on = 1'b1;
      fork
        stream(2, 1'b0, 2, 4, 8, 15);
        stream(3, 1'b0, 2, 4, 8, 15);
      join_none
      new_first = 0;
      runs = 0;
      for (int delay = 0; delay <= 40; delay += 2) begin
        axi_burst first;
        axi_burst second;
        axi_burst write;
        first = line_burst(1'b0, 1, x, 0);
        second = line_burst(1'b0, 1, x, 15);
        agents[0].queue_burst(first);
        agents[0].queue_burst(second);
        while (second.start_time < 0) @(negedge clk);
        repeat (delay) @(negedge clk);
        write = line_burst(1'b1, 4, x, 0);
        agents[1].queue_burst(write);
        new_data = write.line_data[0];
        wait_done(first, 5000, "first read");
        wait_done(second, 5000, "second read");
        wait_done(write, 5000, "write");
        runs++;
        if (first.return_data == new_data) new_first++;
        if (first.return_data == new_data && second.return_data == old_data) begin
          errors++;
          $display("ERROR delay %0d: first read returned the new line and the second the old", delay);
        end
        if (!(first.return_data inside {old_data, new_data}) ||
            !(second.return_data inside {old_data, new_data})) begin
          errors++;
          $display("ERROR delay %0d: a read returned neither the old nor the new line", delay);
        end
        old_data = new_data;
      end
      $display("first read returned the new line in %0d of %0d runs", new_first, runs);
      stop_background(20000);
    endtask

    // R2: a partial write and a read of its line while other ports stream full-line writes. Once
    // the partial write is done the read is an ordinary read under a write flood, which may wait
    // for the age cap, so only the B has a bound below AGE_CAP.
    task automatic run_partial_urgent(longint bound, longint age_cap);
      longint worst_read;
      longint worst_write;
      apb_set(`LH_REG_AGE_CAP, int'(age_cap));
      background_on = 1'b1;
      fork
        stream(1, 1'b1, 2, 6, 8, 0);
        stream(2, 1'b1, 2, 6, 8, 0);
        stream(3, 1'b1, 2, 6, 8, 0);
      join_none
      repeat (500) @(negedge clk);
      worst_read = 0;
      worst_write = 0;
      for (int i = 0; i < 6; i++) begin
        axi_burst partial;
        axi_burst read;
        longint a;
        a = line_at(0, 0, i % 4, 300 + i, 9);
        partial = make_burst(1'b1, 2, a * 64 + 16, 4, 3, `LH_BURST_INCR, 0);
        agents[0].queue_burst(partial);
        while (partial.start_time < 0) @(negedge clk);
        read = line_burst(1'b0, 5, a, 0);
        agents[0].queue_burst(read);
        wait_done(partial, 4 * bound, "partial write");
        wait_done(read, age_cap + 4 * bound, "read behind the partial write");
        if (!read.done) read.end_time = cycle;
        if (!partial.done) partial.end_time = cycle;
        if (read.end_time - read.start_time > worst_read) worst_read = read.end_time - read.start_time;
        if (partial.end_time - partial.start_time > worst_write)
          worst_write = partial.end_time - partial.start_time;
        repeat (100) @(negedge clk);
      end
      $display("under write streams: partial write B within %0d cycles (bound %0d), read within %0d (bound %0d)",
               worst_write, bound, worst_read, age_cap + bound);
      if (worst_write > bound) begin
        errors++;
        $display("ERROR partial write took %0d cycles, bound %0d", worst_write, bound);
      end
      if (worst_read > age_cap + bound) begin
        errors++;
        $display("ERROR read behind the partial write took %0d cycles, bound %0d", worst_read,
                 age_cap + bound);
      end
      stop_background(50000);
    endtask

    // R3: port 0 writes full lines while ports 1 to 3 keep reads queued
    task automatic run_single_writer(longint window, real target);
      longint start;
      longint bytes;
      longint last_writes;
      longint last_change;
      longint longest_gap;
      real percent;
      background_on = 1'b1;
      fork
        stream(0, 1'b1, 0, 2, 8, 0);
        stream(1, 1'b0, 2, 6, 16, 0);
        stream(2, 1'b0, 2, 6, 16, 0);
        stream(3, 1'b0, 2, 6, 16, 0);
      join_none
      repeat (2000) @(negedge clk);
      start = cycle;
      bytes = agents[0].write_bytes;
      last_writes = agents[0].writes_done;
      last_change = cycle;
      longest_gap = 0;
      while (cycle - start < window) begin
        @(negedge clk);
        if (agents[0].writes_done != last_writes) begin
          last_writes = agents[0].writes_done;
          last_change = cycle;
        end
        if (cycle - last_change > longest_gap) longest_gap = cycle - last_change;
      end
      bytes = agents[0].write_bytes - bytes;
      percent = 100.0 * real'(bytes) / real'(window * (REDUCED ? 64 : 128));
      $display("single writer: %0d bytes in %0d cycles, longest time without a B %0d cycles", bytes,
               window, longest_gap);
      $display("BANDWIDTH %s %0.1f%% target %0.1f%%", test_name("single_writer"), percent, target);
      if (percent < target) begin
        errors++;
        $display("ERROR single writer bandwidth %0.1f%%, target %0.1f%%", percent, target);
      end
      stop_background(50000);
    endtask

    // ordering case d: a read waits on a partial write whose merge read waits behind an older
    // full write of the line, with reads to other banks keeping read mode
    task automatic run_merge_chain(longint bound);
      longint worst;
      apb_set(`LH_REG_AGE_CAP, 16'hffff);
      apb_set(`LH_REG_SCHED_WM, (8 << 8) | 24);
      background_on = 1'b1;
      fork
        stream(2, 1'b0, 2, 6, 12, 0);
        stream(3, 1'b0, 2, 6, 12, 0);
      join_none
      repeat (300) @(negedge clk);
      worst = 0;
      for (int i = 0; i < 6; i++) begin
        axi_burst full;
        axi_burst partial;
        axi_burst read;
        bit [511:0] expected;
        longint x;
        x = line_at(0, 0, i % 4, 400 + i, 17);
        full = line_burst(1'b1, 1, x, 0);
        agents[0].queue_burst(full);
        wait_done(full, 5000, "full write");
        partial = make_burst(1'b1, 2, x * 64, 1, 6, `LH_BURST_INCR, 0);
        agents[1].queue_burst(partial);
        partial.beat_strb[0] = 64'h00ff_ff00_0f0f_00ff;
        partial.build_lines(agents[1].capacity);
        while (partial.start_time < 0) @(negedge clk);
        // the read is inserted after the partial write, so it sees its bytes
        repeat (30) @(negedge clk);
        read = line_burst(1'b0, 3, x, 0);
        agents[0].queue_burst(read);
        wait_done(read, 4 * bound, "read behind the merge chain");
        wait_done(partial, 20000, "partial write");
        if (!read.done) read.end_time = cycle;
        expected = full.line_data[0];
        for (int j = 0; j < 64; j++)
          if (partial.line_strb[0][j]) expected[j*8+:8] = partial.line_data[0][j*8+:8];
        if (read.return_data != expected) begin
          errors++;
          $display("ERROR run %0d: read does not return the partial write over the full write", i);
        end
        if (read.end_time - read.start_time > worst) worst = read.end_time - read.start_time;
      end
      $display("merge chain: read latency worst %0d cycles, bound %0d, AGE_CAP 65535", worst, bound);
      if (worst > bound) begin
        errors++;
        $display("ERROR read behind the merge chain took %0d cycles, bound %0d", worst, bound);
      end
      stop_background(50000);
    endtask

    // ordering case b: a read waits on a partial write whose merge read is uncorrectable
    task automatic run_merge_ue(longint bound);
      background_on = 1'b1;
      fork
        stream(2, 1'b0, 2, 6, 8, 0);
        stream(3, 1'b1, 2, 6, 4, 0);
      join_none
      for (int i = 0; i < 4; i++) begin
        axi_burst partial;
        axi_burst read;
        axi_burst again;
        bit [511:0] data;
        longint x;
        x = line_at(0, 0, i % 4, 500 + i, 33);
        write_line(0, 1, x, data);
        background_on = 1'b0;
        wait_idle(20000);
        wait_quiescent(20000);
        wait_stored(x, data, 5000);
        poison_line(x, 2, 5);
        background_on = 1'b1;
        fork
          stream(2, 1'b0, 2, 6, 8, 0);
          stream(3, 1'b1, 2, 6, 4, 0);
        join_none
        partial = make_burst(1'b1, 2, x * 64 + 4, 1, 2, `LH_BURST_INCR, 0);
        agents[0].queue_burst(partial);
        while (partial.start_time < 0) @(negedge clk);
        read = line_burst(1'b0, 4, x, 0);
        agents[1].queue_burst(read);
        wait_done(partial, bound, "partial write over an uncorrectable line");
        wait_done(read, bound, "read behind the dropped partial write");
        // the agents check SLVERR on B and R, and a full write then clears the line
        write_line(0, 1, x, data);
        again = line_burst(1'b0, 4, x, 0);
        agents[1].queue_burst(again);
        wait_done(again, bound, "read after the full write");
        if (again.return_data != data) begin
          errors++;
          $display("ERROR run %0d: read after the full write does not return its data", i);
        end
      end
      stop_background(50000);
    endtask

  endclass
