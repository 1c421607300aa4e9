  // idle clock gating
  // PM_SR_IDLE is lowered from its reset value of 16,384, so that most of the period is spent in
  // self-refresh; pm_idle_regs measures the groups at the reset values
  localparam longint IdlePeriod = 200000;
  localparam real IdleTarget = 95.0;
  localparam int IdleSrIdle = 4096;
  localparam int IdleRegPmCtrl = 'h280;
  localparam int IdleRegPmSrIdle = 'h288;
  localparam int IdleRegPmStatus = 'h28C;
  localparam int IdleRegSrEntries = 'h2C4;
  localparam int IdleRegOffFirst = 'h2D0;

  bit idle_probe_on;
  longint idle_gated[2][4];
  longint idle_tracker_ram[2];

  // scheduler clock of every subchannel gated
  wire sched_gated = !dut.g_sub[0].u_subch.gate_enable[1]
`ifndef LH_REDUCED
      && !dut.g_sub[1].u_subch.gate_enable[1]
`endif
      ;

  // gated cycles and tracker RAM accesses, counted at the enables themselves
  always @(posedge clk) begin
    if (idle_probe_on) begin
      for (int g = 0; g < 4; g++) begin
        if (!dut.g_sub[0].u_subch.gate_enable[g]) idle_gated[0][g]++;
`ifndef LH_REDUCED
        if (!dut.g_sub[1].u_subch.gate_enable[g]) idle_gated[1][g]++;
`endif
      end
      if (dut.g_sub[0].u_subch.u_rh.u_ram.rd_en || dut.g_sub[0].u_subch.u_rh.u_ram.wr_en)
        idle_tracker_ram[0]++;
`ifndef LH_REDUCED
      if (dut.g_sub[1].u_subch.u_rh.u_ram.rd_en || dut.g_sub[1].u_subch.u_rh.u_ram.wr_en)
        idle_tracker_ram[1]++;
`endif
    end
  end

  // idle period mode
  class idle_modes;

    task automatic run_pm_idle();
      string group_name[4] = '{"queue", "scheduler", "tracker", "ECC"};
      int off_before[4];
      int off_after[4];
      int status;
      int entries;
      longint reads_start;
      longint window_start;
      longint window_end;

      apb_set(IdleRegPmSrIdle, IdleSrIdle);
      apb_set(IdleRegPmCtrl, 3);

      // traffic, then the idle period from the cycle in which every port and queue is empty
      run_random(32);
      wait_quiescent(20000);
      reads_start = cycle;
      for (int g = 0; g < 4; g++) apb_read(IdleRegOffFirst + 4 * g, off_before[g]);
      window_start = cycle;
      foreach (idle_gated[s, g]) idle_gated[s][g] = 0;
      foreach (idle_tracker_ram[s]) idle_tracker_ram[s] = 0;
      idle_probe_on = 1'b1;
      repeat (IdlePeriod) @(negedge clk);
      idle_probe_on = 1'b0;
      for (int g = 0; g < 4; g++) apb_read(IdleRegOffFirst + 4 * g, off_after[g]);
      window_end = cycle;

      for (int s = 0; s < SUBCH; s++) begin
        for (int g = 0; g < 4; g++) begin
          real percent;
          percent = 100.0 * idle_gated[s][g] / IdlePeriod;
          $display("%s subchannel %0d %s group gated on %0.2f%% of %0d idle cycles (target %0.1f%%)",
                   test_name("pm_idle"), s, group_name[g], percent, IdlePeriod, IdleTarget);
          if (percent < IdleTarget) begin
            errors++;
            $display("ERROR subchannel %0d %s group gated on %0.2f%%, below %0.1f%%", s, group_name[g],
                     percent, IdleTarget);
          end
        end
        $display("%s subchannel %0d tracker RAM accesses in the idle period: %0d", test_name("pm_idle"), s,
                 idle_tracker_ram[s]);
        if (idle_tracker_ram[s] != 0) begin
          errors++;
          $display("ERROR subchannel %0d tracker RAM accessed %0d times while idle", s, idle_tracker_ram[s]);
        end
      end

      // the PM_OFF_ counters must agree with the probes, within the cycles of the APB reads
      for (int g = 0; g < 4; g++) begin
        longint probe_sum;
        longint counted;
        longint slack;
        probe_sum = 0;
        for (int s = 0; s < SUBCH; s++) probe_sum += idle_gated[s][g];
        counted = longint'(unsigned'(off_after[g] - off_before[g]));
        slack = SUBCH * (window_end - reads_start - IdlePeriod);
        $display("%s PM_OFF_ counter of the %s group: %0d, probes %0d", test_name("pm_idle"),
                 group_name[g], counted, probe_sum);
        if (counted < probe_sum || counted > probe_sum + slack) begin
          errors++;
          $display("ERROR PM_OFF_ counter of the %s group %0d outside %0d to %0d", group_name[g], counted,
                   probe_sum, probe_sum + slack);
        end
      end

      // every rank asleep in self-refresh at the end
      apb_read(IdleRegPmStatus, status);
      apb_read(IdleRegSrEntries, entries);
      $display("%s PM_STATUS %h, %0d SRE commands", test_name("pm_idle"), status, entries);
      for (int s = 0; s < SUBCH; s++) begin
        for (int r = 0; r < (REDUCED ? 1 : 2); r++) begin
          if (((status >> (4 * s + 2 * r)) & 3) != 2) begin
            errors++;
            $display("ERROR subchannel %0d rank %0d not in self-refresh after the idle period", s, r);
          end
        end
      end

      // traffic wakes every rank again, and the scoreboard checks the data kept across self-refresh
      run_random(8);
    endtask

  endclass
