  // power registers
  localparam int PM_REG_CTRL = 'h280;
  localparam int PM_REG_PD_IDLE = 'h284;
  localparam int PM_REG_SR_IDLE = 'h288;
  localparam int PM_REG_STATUS = 'h28C;
  localparam int PM_REG_T_PD = 'h290;
  localparam int PM_REG_T_XP = 'h294;
  localparam int PM_REG_T_CPDED = 'h298;
  localparam int PM_REG_T_CSL = 'h29C;
  localparam int PM_REG_T_XS = 'h2A0;
  localparam int PM_REG_T_XS_DLL = 'h2A4;
  localparam int PM_REG_PD_ENTRIES = 'h2C0;
  localparam int PM_REG_SR_ENTRIES = 'h2C4;
  localparam int PM_REG_PD_CYCLES = 'h2C8;
  localparam int PM_REG_SR_CYCLES = 'h2CC;
  localparam int PM_REG_OFF_QUEUE = 'h2D0;
  localparam int PM_REG_OFF_SCHED = 'h2D4;
  localparam int PM_REG_OFF_TRACKER = 'h2D8;
  localparam int PM_REG_OFF_ECC = 'h2DC;
  localparam int PM_PD_EN = 1;
  localparam int PM_SR_EN = 2;

  localparam int PM_ACTIVE = 0;
  localparam int PM_POWER_DOWN = 1;
  localparam int PM_SELF_REFRESH = 2;
  localparam int PM_RANKS = REDUCED ? 1 : 2;
  localparam int PM_HISTORY = 16;
  // sub-banks of the build: ranks x 32 or 8 banks x 4
  localparam int PM_SUB_BANKS = SUBCH * PM_RANKS * `LH_BGS * 4 * 4;

  // power monitor: state of every rank and the counters, from the commands on cmd0
  int pm_state[2][2];
  longint pm_pd_entries;
  longint pm_sr_entries;
  longint pm_pd_cycles;
  longint pm_sr_cycles;
  longint pm_srx_count[2];
  longint pm_last_srx[2];
  longint pm_sleep_commands;
  longint pm_refresh_in_sleep;
  longint pm_edges;
  longint pm_history[PM_HISTORY][4];
  int pm_status_history[PM_HISTORY];

  function automatic int pm_status_word();
    int value;
    value = 0;
    for (int s = 0; s < SUBCH; s++)
      for (int r = 0; r < PM_RANKS; r++) value |= pm_state[s][r] << (4 * s + 2 * r);
    return value;
  endfunction

  function automatic void pm_clear_monitor();
    pm_state = '{default: PM_ACTIVE};
    pm_pd_entries = 0;
    pm_sr_entries = 0;
    pm_pd_cycles = 0;
    pm_sr_cycles = 0;
    pm_srx_count = '{default: 0};
    pm_last_srx = '{default: -1};
  endfunction

  function automatic int pm_counter_index(int addr);
    case (addr)
      PM_REG_PD_ENTRIES: return 0;
      PM_REG_SR_ENTRIES: return 1;
      PM_REG_PD_CYCLES: return 2;
      PM_REG_SR_CYCLES: return 3;
      default: return -1;
    endcase
  endfunction

  always @(posedge clk) begin
    pm_edges++;
    if (!rst_n) begin
      pm_clear_monitor();
    end else begin
      // a counter write clears it before the events of its own access cycle
      if (s_apb_psel && s_apb_penable && s_apb_pwrite && !s_apb_pready && pm_counter_index(int'(s_apb_paddr)) >= 0)
        case (pm_counter_index(int'(s_apb_paddr)))
          0: pm_pd_entries = 0;
          1: pm_sr_entries = 0;
          2: pm_pd_cycles = 0;
          default: pm_sr_cycles = 0;
        endcase
      for (int s = 0; s < SUBCH; s++) begin
        int op;
        int rank;
        op = int'(phy_cmd0[s][3:0]);
        rank = int'(phy_cmd0[s][`LH_C_RANK]);
        if (op != `LH_OP_NOP && pm_state[s][rank] != PM_ACTIVE && op != `LH_OP_PDX && op != `LH_OP_SRX)
          pm_sleep_commands++;
        if ((op == `LH_OP_REFAB || op == `LH_OP_REFSB) && pm_state[s][rank] == PM_SELF_REFRESH)
          pm_refresh_in_sleep++;
        case (op)
          `LH_OP_PDE: begin
            pm_state[s][rank] = PM_POWER_DOWN;
            pm_pd_entries++;
          end
          `LH_OP_SRE: begin
            pm_state[s][rank] = PM_SELF_REFRESH;
            pm_sr_entries++;
          end
          `LH_OP_PDX: pm_state[s][rank] = PM_ACTIVE;
          `LH_OP_SRX: begin
            pm_state[s][rank] = PM_ACTIVE;
            pm_srx_count[s]++;
            pm_last_srx[s] = cycle;
          end
          default: ;
        endcase
        if (int'(phy_cmd1[s][3:0]) != `LH_OP_NOP && pm_state[s][int'(phy_cmd1[s][`LH_C_RANK])] != PM_ACTIVE)
          pm_sleep_commands++;
        for (int r = 0; r < PM_RANKS; r++) begin
          if (pm_state[s][r] == PM_POWER_DOWN) pm_pd_cycles++;
          if (pm_state[s][r] == PM_SELF_REFRESH) pm_sr_cycles++;
        end
      end
    end
    pm_history[pm_edges%PM_HISTORY] = '{pm_pd_entries, pm_sr_entries, pm_pd_cycles, pm_sr_cycles};
    pm_status_history[pm_edges%PM_HISTORY] = pm_status_word();
  end

  // device model power timing from the registers in cycles, rounded as the specification does
  function automatic void pm_model_timing(int t_pd, int t_xp, int t_cpded, int t_csl, int t_xs, int t_xs_dll);
    int kinds[6] = '{T_PD, T_XP, T_CPDED, T_CSL, T_XS, T_XS_DLL};
    int nck[6];
    nck = '{8 * t_pd, 8 * t_xp, 8 * t_cpded, 8 * t_csl, 8 * t_xs, 8 * t_xs_dll + 4};
    foreach (kinds[k]) begin
      dram0.set_timing(kinds[k], nck[k]);
`ifndef LH_REDUCED
      dram1.set_timing(kinds[k], nck[k]);
`endif
    end
  endfunction

  task automatic pm_timers(int t_pd, int t_xp, int t_cpded, int t_csl, int t_xs, int t_xs_dll);
    apb_set(PM_REG_T_PD, t_pd);
    apb_set(PM_REG_T_XP, t_xp);
    apb_set(PM_REG_T_CPDED, t_cpded);
    apb_set(PM_REG_T_CSL, t_csl);
    apb_set(PM_REG_T_XS, t_xs);
    apb_set(PM_REG_T_XS_DLL, t_xs_dll);
    pm_model_timing(t_pd, t_xp, t_cpded, t_csl, t_xs, t_xs_dll);
  endtask

  task automatic pm_enable(int pd_idle, int sr_idle, int enables);
    apb_set(PM_REG_PD_IDLE, pd_idle);
    apb_set(PM_REG_SR_IDLE, sr_idle);
    apb_set(PM_REG_CTRL, enables);
  endtask

  // one register against the monitor in the first cycle of the read's access phase, one
  // cycle before its PREADY
  task automatic pm_check_register(int addr, string what);
    int value;
    longint expected;
    longint at;
    apb_read(addr, value);
    at = pm_edges - 1;
    if (addr == PM_REG_STATUS) expected = pm_status_history[at%PM_HISTORY];
    else expected = pm_history[(at-1)%PM_HISTORY][pm_counter_index(addr)];
    if (longint'(unsigned'(value)) != expected) begin
      errors++;
      $display("ERROR %s: power register %03h reads %0d, the monitor gives %0d", what, addr, value, expected);
    end
  endtask

  task automatic pm_check_all(string what);
    pm_check_register(PM_REG_STATUS, what);
    pm_check_register(PM_REG_PD_ENTRIES, what);
    pm_check_register(PM_REG_SR_ENTRIES, what);
    pm_check_register(PM_REG_PD_CYCLES, what);
    pm_check_register(PM_REG_SR_CYCLES, what);
  endtask

  task automatic pm_wait_state(int sub, int rank, int state, longint limit, string what);
    longint start;
    start = cycle;
    while (pm_state[sub][rank] != state) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        errors++;
        $display("ERROR %s: subchannel %0d rank %0d not in state %0d within %0d cycles", what, sub, rank, state,
                 limit);
        return;
      end
    end
  endtask

  task automatic pm_wait_subchannel(int sub, int state, longint limit, string what);
    for (int r = 0; r < PM_RANKS; r++) pm_wait_state(sub, r, state, limit, what);
  endtask

  function automatic void pm_report(string name);
    $display("PM %s: %0d PDE, %0d SRE, %0d rank cycles in power-down, %0d in self-refresh, %0d SRX", test_name(name),
             pm_pd_entries, pm_sr_entries, pm_pd_cycles, pm_sr_cycles, pm_srx_count[0] + pm_srx_count[1]);
    if (pm_sleep_commands != 0) begin
      errors++;
      $display("ERROR %0d commands other than the exit to a sleeping rank", pm_sleep_commands);
    end
  endfunction

  // written lines of one rank, spread over bank groups, banks and rows
  function automatic void pm_rank_lines(int sub, int rank, int count, int first_row, ref longint lines[$]);
    for (int i = 0; i < count; i++)
      lines.push_back(line_of(sub, rank, i % BGS, (i / BGS) % 4, first_row + i / (4 * BGS), (i * 13) % 128));
  endfunction

  task automatic pm_traffic(longint lines[$], int count, int write_percent);
    for (int i = 0; i < count; i++)
      agents[i % 4].queue_burst(line_burst($urandom % 100 < write_percent, 4 + i % 4,
                                           lines[$urandom % lines.size()], 0));
    wait_idle(20000);
  endtask

  // one read of a new row in every sub-bank of the build
  task automatic pm_touch_sub_banks(int pass);
    int n;
    n = 0;
    for (int s = 0; s < SUBCH; s++)
      for (int r = 0; r < PM_RANKS; r++)
        for (int g = 0; g < BGS; g++)
          for (int b = 0; b < 4; b++)
            for (int sb = 0; sb < 4; sb++) begin
              agents[n % 4].queue_burst(line_burst(1'b0, 3, line_of(s, r, g, b, sb * SUB_BANK_ROWS + 1000 + 8 * pass,
                                                                    n % 128), 0));
              n++;
            end
    wait_idle(50000);
  endtask

  task automatic pm_read_tracker(output int values[4]);
    apb_read(REG_RH_HEAVY_WINDOWS, values[0]);
    apb_read(REG_RH_TO_LIGHT, values[1]);
    apb_read(REG_RH_MIT_SAMPLE, values[2]);
    apb_read(REG_RH_STATUS, values[3]);
  endtask

  // expected changes of HEAVY windows and LIGHT returns, -1 for a rise of the sample count, 0 for none
  task automatic pm_tracker_step(string what, int pass, int heavy_windows, int to_light, int samples);
    int earlier[4];
    int after[4];
    longint boundaries;
    pm_read_tracker(earlier);
    boundaries = boundaries_passed();
    pm_touch_sub_banks(pass);
    if (boundaries_passed() != boundaries) begin
      errors++;
      $display("ERROR %s: a window boundary fell inside the pass", what);
    end
    repeat (100) @(negedge clk);
    pm_read_tracker(after);
    $display("PM %s: %0d HEAVY windows, %0d to LIGHT, %0d sample mitigations, status %h", what,
             after[0] - earlier[0], after[1] - earlier[1], after[2] - earlier[2], after[3]);
    if (after[0] - earlier[0] != heavy_windows || after[1] - earlier[1] != to_light ||
        (samples < 0 ? after[2] == earlier[2] : after[2] != earlier[2]) || (after[3] & 1) != 0) begin
      errors++;
      $display("ERROR %s: expected %0d HEAVY windows, %0d to LIGHT, sampling %s and no fail-closed", what,
               heavy_windows, to_light, samples < 0 ? "on" : "off");
    end
  endtask

  // reset, then an APB read and an AR in the first cycle after it
  task automatic pm_reset_and_access(string what, longint line);
    axi_burst first_read;
    int value;
    bit error;
    $display("reset %s at cycle %0d, power status %h", what, cycle, pm_status_word());
    foreach (agents[p]) begin
      agents[p].reset_port();
      agents[p].ports_open = 1'b0;
    end
    lh_mem_reset();
    first_read = line_burst(1'b0, 1, line, 0);
    reset_with_read(PM_REG_STATUS, 1, first_read, value, error);
    if (value != 0 || error) begin
      errors++;
      $display("ERROR first access after reset %s: PM_STATUS %08h PSLVERR %0d", what, value, error);
    end
    tb_lh_top_configure(1, 1, T_REFI_RESET, T_REFI2_RESET, 0);
    apb_run_queue();
    while (!(phy_init_done[0] && phy_init_done[1])) @(negedge clk);
    tb_lh_top_enable();
    // ENABLE takes effect in the access cycle, a cycle before PREADY, so the ports open first
    foreach (agents[p]) agents[p].ports_open = 1'b1;
    apb_run_queue();
    wait_done(first_read, 10000, {"read queued in the first cycle after reset ", what});
    apb_read(PM_REG_CTRL, value);
    if (value != 0) begin
      errors++;
      $display("ERROR PM_CTRL %08h after reset %s", value, what);
    end
  endtask

  // power state modes
  class pm_modes;

    // traffic into ranks in power-down, one rank at a time and then with random gaps
    task automatic run_pm_pd_traffic();
      longint lines[2][2][$];
      longint fill[$];
      for (int s = 0; s < SUBCH; s++)
        for (int r = 0; r < PM_RANKS; r++) begin
          pm_rank_lines(s, r, 48, 700 + 16 * r, lines[s][r]);
          foreach (lines[s][r][i]) fill.push_back(lines[s][r][i]);
        end
      fill_lines(fill);
      pm_enable(32, 16384, PM_PD_EN);
      for (int round = 0; round < 8; round++) begin
        int s;
        int r;
        s = round % SUBCH;
        r = (round / SUBCH) % PM_RANKS;
        pm_wait_state(s, r, PM_POWER_DOWN, 5000, "power-down entry");
        pm_check_register(PM_REG_STATUS, "in power-down");
        pm_traffic(lines[s][r], 12 + round, 40);
      end
      for (int round = 0; round < 30; round++) begin
        for (int s = 0; s < SUBCH; s++)
          for (int r = 0; r < PM_RANKS; r++)
            if ($urandom % 2) agents[$urandom % 4].queue_burst(line_burst($urandom % 2, 6,
                                                                         lines[s][r][$urandom % 48], 0));
        repeat ($urandom % 120) @(negedge clk);
      end
      wait_idle(20000);
      pm_check_all("power-down traffic");
      apb_set(PM_REG_CTRL, 0);
      repeat (50) @(negedge clk);
      for (int s = 0; s < SUBCH; s++)
        for (int r = 0; r < PM_RANKS; r++)
          if (pm_state[s][r] != PM_ACTIVE) begin
            errors++;
            $display("ERROR subchannel %0d rank %0d still asleep with PD_EN cleared", s, r);
          end
      pm_report("pm_pd_traffic");
      if (pm_pd_entries < 8) begin
        errors++;
        $display("ERROR %0d power-down entries, at least 8 expected", pm_pd_entries);
      end
    endtask

    // traffic into a subchannel in self-refresh, from active and from power-down, then longer timers
    task automatic run_pm_sr_traffic();
      longint lines[2][2][$];
      longint fill[$];
      for (int s = 0; s < SUBCH; s++)
        for (int r = 0; r < PM_RANKS; r++) begin
          pm_rank_lines(s, r, 32, 900 + 16 * r, lines[s][r]);
          foreach (lines[s][r][i]) fill.push_back(lines[s][r][i]);
        end
      fill_lines(fill);
      for (int round = 0; round < 6; round++) begin
        int s;
        longint srx_before;
        s = round % SUBCH;
        if (round == 3) pm_timers(5, 5, 3, 6, 120, 300);
        pm_enable(round % 2 == 0 ? 32 : 1000, 400, round % 2 == 0 ? PM_PD_EN | PM_SR_EN : PM_SR_EN);
        pm_wait_subchannel(s, PM_SELF_REFRESH, 20000, "self-refresh entry");
        pm_check_register(PM_REG_STATUS, "in self-refresh");
        srx_before = pm_srx_count[s];

        // the other subchannel's traffic leaves this one asleep
        if (SUBCH > 1) begin
          pm_traffic(lines[1-s][0], 16, 30);
          if (pm_srx_count[s] != srx_before) begin
            errors++;
            $display("ERROR subchannel %0d left self-refresh for traffic of the other subchannel", s);
          end
        end
        pm_traffic(lines[s][round % PM_RANKS], 16 + round, 40);
        if (pm_srx_count[s] == srx_before) begin
          errors++;
          $display("ERROR subchannel %0d served traffic with no SRX", s);
        end
        apb_set(PM_REG_CTRL, 0);
        repeat (300) @(negedge clk);
      end
      pm_check_all("self-refresh traffic");
      pm_report("pm_sr_traffic");
    endtask

    // refresh stops in self-refresh and its accounting restarts at the SRX
    task automatic run_pm_refresh();
      longint lines[$];
      longint sets_before[2][2];
      longint after_srx;
      pm_rank_lines(0, 0, 32, 1100, lines);
      fill_lines(lines);
      pm_enable(32, 300, PM_PD_EN | PM_SR_EN);
      for (int round = 0; round < 3; round++) begin
        for (int s = 0; s < SUBCH; s++) pm_wait_subchannel(s, PM_SELF_REFRESH, 20000, "self-refresh entry");
        // twenty intervals asleep
        repeat (20 * 256) @(negedge clk);
        if (pm_refresh_in_sleep != 0) begin
          errors++;
          $display("ERROR %0d refreshes issued to ranks in self-refresh", pm_refresh_in_sleep);
        end
        // traffic without idle gaps long enough for self-refresh, for twelve intervals
        apb_set(PM_REG_CTRL, PM_PD_EN);
        sets_before = refresh_sets;
        after_srx = cycle;
        for (int i = 0; i < 24; i++) begin
          agents[i % 4].queue_burst(line_burst(i % 3 == 0, 5, lines[$urandom % lines.size()], 0));
          repeat (128) @(negedge clk);
        end
        wait_idle(20000);
        for (int s = 0; s < SUBCH; s++)
          for (int r = 0; r < PM_RANKS; r++)
            // the count starts a few cycles before the SRX, so one interval more is allowed
            if (refresh_sets[s][r] - sets_before[s][r] < (cycle - after_srx) / 256 - 5) begin
              errors++;
              $display("ERROR subchannel %0d rank %0d: %0d refreshes in %0d cycles after the SRX", s, r,
                       refresh_sets[s][r] - sets_before[s][r], cycle - after_srx);
            end
        apb_set(PM_REG_CTRL, PM_PD_EN | PM_SR_EN);
      end
      pm_report("pm_refresh");
      if (pm_sr_entries < 3 * SUBCH * PM_RANKS) begin
        errors++;
        $display("ERROR %0d self-refresh entries, %0d expected", pm_sr_entries, 3 * SUBCH * PM_RANKS);
      end
    endtask

    // every sub-bank fresh HEAVY after the SRX, then OVERLAP and LIGHT through two windows
    task automatic run_pm_tracker();
      rh_configure(1, 2048, 512, 16384, 4);
      // the REFS change made every sub-bank fresh HEAVY, so two boundaries and a touch retire them
      wait_boundaries(2, 200000);
      pm_touch_sub_banks(0);
      pm_tracker_step("LIGHT before self-refresh", 1, 0, 0, 0);

      // sleep right after a boundary, so the passes after the SRX fit in one window
      wait_boundaries(1, 200000);
      pm_enable(32, 200, PM_SR_EN);
      for (int s = 0; s < SUBCH; s++) pm_wait_subchannel(s, PM_SELF_REFRESH, 20000, "self-refresh entry");
      repeat (500) @(negedge clk);
      apb_set(PM_REG_CTRL, 0);
      for (int s = 0; s < SUBCH; s++) pm_wait_subchannel(s, PM_ACTIVE, 5000, "self-refresh exit");

      pm_tracker_step("fresh HEAVY after the SRX", 2, 0, 0, -1);
      wait_boundaries(1, 200000);
      pm_tracker_step("OVERLAP after one boundary", 3, PM_SUB_BANKS, 0, -1);
      wait_boundaries(1, 200000);
      pm_tracker_step("LIGHT after two boundaries", 4, 0, PM_SUB_BANKS, 0);
      pm_tracker_step("LIGHT again", 5, 0, 0, 0);
      pm_report("pm_tracker");
    endtask

    // window boundaries of one rank, in a test in which other ranks sleep and refresh nothing
    task automatic pm_wait_rank_boundaries(int sub, int rank, longint count, longint limit);
      longint target;
      longint start;
      target = refresh_sets[sub][rank] / rh_window + count;
      start = cycle;
      while (refresh_sets[sub][rank] / rh_window < target) begin
        @(negedge clk);
        if (cycle - start > limit) begin
          errors++;
          $display("ERROR subchannel %0d rank %0d: %0d window boundaries not passed within %0d cycles", sub, rank,
                   count, limit);
          return;
        end
      end
    endtask

    // A rank's refreshes stay within POSTPONE behind and PULLIN ahead of the intervals that have
    // ended (4 each in the test configuration), also after an SRX, which restarts the count. From
    // any cycle, n boundaries of a window of rh_window sets therefore pass within
    // (n x window + 4 + 4 + 1) intervals of T_REFI2.
    function automatic longint pm_boundary_limit(longint count, longint window);
      return (count * window + 9) * T_REFI2_RESET;
    endfunction

    // an attack before self-refresh, and again from the first cycle after the SRX
    task automatic run_pm_attack();
      int samples[2];
      int oracle_violations;
      longint window;
      longint budget;
      longint attack_at;
      longint attack_cycles;

      // Cycle budget: the settling, attack and post-SRX boundaries (3, 1 and 3) by the rule
      // above, the two drains and the self-refresh entry at their limits of 20,000, the 1,000
      // cycles asleep, and 1,000 for the register accesses. The ranks enter self-refresh
      // together, so the entry takes one limit. A window is 16 sets (REFS 8 in fine granularity).
      window = 16;
      budget = 2 * pm_boundary_limit(3, window) + pm_boundary_limit(1, window) + 3 * 20000 + 2 * 1000;
      watchdog = cycle + budget;

      rh_attack_setup(1, 32, 16, 16384, 8, 1'b1);
      many_sided(0, 4000, 8, 2);
      start_attack(0);
      wait_boundaries(1, pm_boundary_limit(1, window));
      stop_attack(0, 20000);

      pm_enable(32, 300, PM_PD_EN | PM_SR_EN);
      for (int s = 0; s < SUBCH; s++) pm_wait_subchannel(s, PM_SELF_REFRESH, 20000, "self-refresh entry");
      repeat (1000) @(negedge clk);
      apb_read(REG_RH_MIT_SAMPLE, samples[0]);

      // subchannel 1 has no demand and stays in self-refresh, so only the attacked rank's
      // boundaries are counted
      attack_at = cycle;
      start_attack(0);
      pm_wait_rank_boundaries(0, 0, 3, pm_boundary_limit(3, window));
      attack_cycles = cycle - attack_at;
      stop_attack(0, 20000);
      apb_read(REG_RH_MIT_SAMPLE, samples[1]);
      oracle_violations = dram0.oracle_violation_total();
`ifndef LH_REDUCED
      oracle_violations += dram1.oracle_violation_total();
`endif
      $display("PM %s: %0d sample mitigations after the SRX, oracle violations %0d, highest count %0d bound %0d",
               test_name("pm_attack"), samples[1] - samples[0], oracle_violations, dram0.oracle_max_count(),
               4 * rh_radius * (rh_threshold + 4));
      if (oracle_violations != 0) begin
        errors++;
        $display("ERROR %0d victims reached the protected bound", oracle_violations);
      end
      if (samples[1] == samples[0] || pm_srx_count[0] == 0) begin
        errors++;
        $display("ERROR the attack after the SRX was not sampled (%0d SRX)", pm_srx_count[0]);
      end
      $display("PM %s: three windows after the SRX in %0d cycles (limit %0d), test budget %0d cycles",
               test_name("pm_attack"), attack_cycles, pm_boundary_limit(3, window), budget);
      pm_report("pm_attack");
    endtask

    task automatic run_pm_reset();
      longint lines[$];
      int off_before;
      int off_after;
      pm_rank_lines(0, 0, 16, 1300, lines);

      // idle with every group gated
      fill_lines(lines);
      apb_read(PM_REG_OFF_QUEUE, off_before);
      repeat (2000) @(negedge clk);
      apb_read(PM_REG_OFF_QUEUE, off_after);
      if (off_after - off_before < 1500 * SUBCH) begin
        errors++;
        $display("ERROR queue group gated on %0d of 2000 idle cycles before the reset", (off_after - off_before) / SUBCH);
      end
      pm_reset_and_access("of an idle gated block", lines[0]);
      pm_traffic(lines, 24, 50);

      // in self-refresh
      fill_lines(lines);
      pm_enable(32, 300, PM_PD_EN | PM_SR_EN);
      for (int s = 0; s < SUBCH; s++) pm_wait_subchannel(s, PM_SELF_REFRESH, 20000, "self-refresh entry");
      repeat (100) @(negedge clk);
      pm_reset_and_access("in self-refresh", lines[1]);
      pm_traffic(lines, 24, 50);

      // in power-down
      fill_lines(lines);
      pm_enable(32, 16384, PM_PD_EN);
      pm_wait_state(0, 0, PM_POWER_DOWN, 5000, "power-down entry");
      pm_reset_and_access("in power-down", lines[2]);
      pm_traffic(lines, 24, 50);
      pm_check_all("after the resets");
      pm_report("pm_reset");
    endtask

    // reset values, counters against the monitor, clears and the lock
    task automatic run_pm_counters();
      longint lines[$];
      int resets[10] = '{0, 256, 16384, 3, 3, 2, 4, 98, 256, 0};
      int offsets[10] = '{PM_REG_CTRL, PM_REG_PD_IDLE, PM_REG_SR_IDLE, PM_REG_T_PD, PM_REG_T_XP, PM_REG_T_CPDED,
                          PM_REG_T_CSL, PM_REG_T_XS, PM_REG_T_XS_DLL, PM_REG_STATUS};
      int counters[8] = '{PM_REG_PD_ENTRIES, PM_REG_SR_ENTRIES, PM_REG_PD_CYCLES, PM_REG_SR_CYCLES, PM_REG_OFF_QUEUE,
                          PM_REG_OFF_SCHED, PM_REG_OFF_TRACKER, PM_REG_OFF_ECC};
      int value;
      int off[4];
      foreach (offsets[i]) apb_check(offsets[i], resets[i], "power register reset value");
      pm_check_all("after bring-up");

      pm_rank_lines(0, 0, 16, 1500, lines);
      if (SUBCH > 1) pm_rank_lines(1, PM_RANKS - 1, 16, 1500, lines);
      fill_lines(lines);
      pm_enable(24, 500, PM_PD_EN | PM_SR_EN);
      for (int round = 0; round < 12; round++) begin
        pm_traffic(lines, 4 + round, 30);
        repeat ((round % 4) * 250) @(negedge clk);
        pm_check_all($sformatf("round %0d", round));
        if (round == 5) begin
          foreach (counters[i]) apb_set(counters[i], 32'hffff_ffff);
          pm_check_all("after the clears");
        end
      end

      // gated cycles only grow while idle, and never faster than the cycles themselves
      foreach (off[g]) apb_read(counters[4+g], off[g]);
      repeat (1000) @(negedge clk);
      foreach (off[g]) begin
        apb_read(counters[4+g], value);
        if (value - off[g] < 0 || value - off[g] > (1000 + 40) * SUBCH) begin
          errors++;
          $display("ERROR power counter %03h rose by %0d in 1000 cycles", counters[4+g], value - off[g]);
        end
      end

      // the lock refuses the power timing registers only
      apb_set(`LH_REG_LOCK, 1);
      for (int i = 3; i < 9; i++) apb_expect_error(offsets[i], resets[i] + 1, 1'b1, "power timer under LOCK");
      apb_expect_error(PM_REG_STATUS, 0, 1'b1, "PM_STATUS write");
      apb_expect_error(PM_REG_PD_IDLE, 40, 1'b0, "PM_PD_IDLE under LOCK");
      apb_expect_error(PM_REG_CTRL, 0, 1'b0, "PM_CTRL under LOCK");
      apb_expect_error(PM_REG_PD_ENTRIES, 0, 1'b0, "counter clear under LOCK");
      for (int i = 3; i < 9; i++) apb_check(offsets[i], resets[i], "power timer after refused writes");
      pm_report("pm_counters");
      if (pm_pd_entries + pm_sr_entries == 0) begin
        errors++;
        $display("ERROR no power command in the counter test");
      end
    endtask

    // gated share of every group over a long idle period with both power states enabled
    task automatic run_pm_idle_regs(longint period, real target);
      string names[4] = '{"queue", "scheduler", "tracker", "ECC"};
      int earlier[4];
      int after[4];
      real share;
      pm_enable(256, 16384, PM_PD_EN | PM_SR_EN);
      repeat (200) @(negedge clk);
      for (int g = 0; g < 4; g++) apb_read(PM_REG_OFF_QUEUE + 4 * g, earlier[g]);
      repeat (period) @(negedge clk);
      for (int g = 0; g < 4; g++) apb_read(PM_REG_OFF_QUEUE + 4 * g, after[g]);
      for (int g = 0; g < 4; g++) begin
        share = 100.0 * real'(after[g] - earlier[g]) / (real'(period) * SUBCH);
        $display("IDLE %s %s group gated %0.1f%% target %0.1f%%", test_name("pm_idle_regs"), names[g], share, target);
        if (share < target) begin
          errors++;
          $display("ERROR %s group gated on %0.1f%% of %0d idle cycles", names[g], share, period);
        end
      end
      pm_report("pm_idle_regs");
    endtask

  endclass
