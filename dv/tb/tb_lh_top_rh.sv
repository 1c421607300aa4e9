`ifndef LH_GATE
`include "tb_lh_top_wait.sv"
`endif

  // tracker registers
  localparam int REG_RH_CFG = 'h140;
  localparam int REG_RH_THRESH = 'h144;
  localparam int REG_RH_PROB = 'h148;
  localparam int REG_RH_SEED = 'h14C;
  localparam int REG_RH_WINDOW = 'h150;
  localparam int REG_RH_STATUS = 'h160;
  localparam int REG_RH_MIT_COUNT = 'h180;
  localparam int REG_RH_MIT_SAMPLE = 'h184;
  localparam int REG_RH_MIT_ACTS = 'h188;
  localparam int REG_RH_TO_HEAVY = 'h18C;
  localparam int REG_RH_HEAVY_WINDOWS = 'h190;
  localparam int REG_RH_TO_LIGHT = 'h194;
  localparam int REG_RH_ACT_STALLS = 'h198;
  localparam int REG_RH_THROTTLES = 'h19C;
  localparam int REG_RH_PARITY_ERRS = 'h1A0;
  localparam int REG_METER_IVL = 'h154;
  localparam int REG_METER_BUDGET = 'h158;
  localparam int REG_RH_INJECT = 'h164;
  localparam int IRQ_RH_BITS = 'hF10;
  localparam int APPLY_TIMING = 2;
  localparam int APPLY_TRACKER = 4;
  localparam int ROWS = 65536;
  localparam int SUB_BANK_ROWS = ROWS / 4;

  // active tracker configuration of the test and its counters at the end
  int rh_mitigations;
  int rh_mitigation_acts;
  int rh_to_heavy;
  int rh_radius;
  int rh_threshold;
  int rh_window;

  // tracker scoreboard: the C tracker and mitigation model driven from the row slots
  import "DPI-C" function void tb_rh_sb_reset(input int reduced, input int armed);
  import "DPI-C" function void tb_rh_sb_cycle(input longint cycle, input int apb_write_valid, input int apb_addr,
                                              input int apb_data, input longint cmd0_0, input longint cmd0_1,
                                              input int port0, input int port1, input int demand0,
                                              input int demand1);
  import "DPI-C" function void tb_rh_sb_phase(input int phase);
  import "DPI-C" function void tb_rh_sb_escapes(input int phase, output longint eligible,
                                                output longint mitigated, output longint escapes);
  import "DPI-C" function int tb_rh_sb_register(input int addr);
  import "DPI-C" function int tb_rh_sb_throttles_near_edge();
  import "DPI-C" function int tb_rh_sb_throttled();
  import "DPI-C" function int tb_rh_sb_fail_closed();
  import "DPI-C" function int tb_rh_sb_mode(input int sub, input int rank, input int bg, input int bank,
                                            input int row);
  import "DPI-C" function int tb_rh_sb_pending();
  import "DPI-C" function int tb_rh_sb_errors();
  import "DPI-C" function void tb_rh_sb_summary();

  // ACT monitor
  bit rh_watch;
  bit demand_rows[longint];
  int demand_port[longint];
  longint foreign_acts;
  int foreign_bank_acts[longint];
  longint acts_seen;
  longint last_act[longint];
  longint act_gaps[int];

  // ACTs of each row and sub-bank in the current window of its rank
  int row_window_acts[longint];
  longint row_window[longint];
  int most_row_acts;
  int most_subbank_acts;

  // last ACTs of each subchannel, for pairs to one sub-bank tight_gap cycles apart with
  // ACTs to other sub-banks in every cycle between
  int tight_gap;
  longint tight_pairs;
  longint recent_cycle[2][$];
  longint recent_subbank[2][$];
  longint refresh_sets[2][2];
  longint watch_bank = -1;
  int watch_log[$];
  longint watch_cycle[$];
  int watch_op[$];
  int watch_row[$];
  longint watch_other_refresh[$];

  // row timing in cycles as programmed, for the mitigation bound
  int timing_rcd = 5;
  int timing_ras = 11;
  int timing_rp = 6;
  int timing_rc = 16;
  int timing_rtp = 3;
  int attacked_banks = 1;

  function automatic longint row_key(int sub, int rank, int bg, int bank, int row);
    return (longint'(sub) << 40) | (longint'(rank) << 30) | (longint'(bg) << 27) | (longint'(bank) << 25) |
        longint'(row);
  endfunction

  function automatic longint bank_key(longint key);
    return key & ~longint'(32'h1ff_ffff);
  endfunction

  function automatic void note_act(int sub, logic [`LH_CMD_W-1:0] word);
    longint key;
    longint sub_bank;
    key = row_key(sub, int'(word[`LH_C_RANK]), int'(word[`LH_C_BANK-1:`LH_C_BG]),
                  int'(word[`LH_C_ROW-1:`LH_C_BANK]), int'(word[`LH_C_COL-1:`LH_C_ROW]));
    acts_seen++;
    if (!demand_rows.exists(key)) begin
      foreign_acts++;
      foreign_bank_acts[bank_key(key)]++;
    end
    if (bank_key(key) == watch_bank) watch_log.push_back(int'(word[`LH_C_COL-1:`LH_C_ROW]));
    sub_bank = bank_key(key) | (key & 16'hffff) / SUB_BANK_ROWS;
    if (last_act.exists(sub_bank) && cycle - last_act[sub_bank] < 8) act_gaps[int'(cycle - last_act[sub_bank])]++;
    last_act[sub_bank] = cycle;
    count_window_act(key, int'(word[`LH_C_RANK]), sub);
    count_window_act(sub_bank | (longint'(1) << 48), int'(word[`LH_C_RANK]), sub);
    note_tight_pair(sub, sub_bank);
  endfunction

  function automatic void count_window_act(longint key, int rank, int sub);
    longint window;
    if (rh_window == 0) return;
    window = refresh_sets[sub][rank] / rh_window;
    if (!row_window.exists(key) || row_window[key] != window) begin
      row_window[key] = window;
      row_window_acts[key] = 0;
    end
    row_window_acts[key]++;
    if (key >> 48) begin
      if (row_window_acts[key] > most_subbank_acts) most_subbank_acts = row_window_acts[key];
    end else if (row_window_acts[key] > most_row_acts) begin
      most_row_acts = row_window_acts[key];
    end
  endfunction

  function automatic void note_tight_pair(int sub, longint sub_bank);
    int size;
    bit tight;
    size = recent_cycle[sub].size();
    if (tight_gap > 0 && size >= tight_gap) begin
      tight = 1'b1;
      for (int i = 1; i <= tight_gap; i++) begin
        if (recent_cycle[sub][size-i] != cycle - i) tight = 1'b0;
        else if ((recent_subbank[sub][size-i] == sub_bank) != (i == tight_gap)) tight = 1'b0;
      end
      if (tight) tight_pairs++;
    end
    recent_cycle[sub].push_back(cycle);
    recent_subbank[sub].push_back(sub_bank);
    if (size >= 8) begin
      void'(recent_cycle[sub].pop_front());
      void'(recent_subbank[sub].pop_front());
    end
  endfunction

  // row commands that touch the watched bank
  function automatic void note_row_command(int sub, logic [`LH_CMD_W-1:0] word);
    int op;
    bit same_rank;
    bit hit;
    op = int'(word[3:0]);
    same_rank = (sub == int'(watch_bank >> 40)) && (int'(word[`LH_C_RANK]) == int'((watch_bank >> 30) & 1));
    case (op)
      `LH_OP_ACT, `LH_OP_PRE:
      hit = row_key(sub, int'(word[`LH_C_RANK]), int'(word[`LH_C_BANK-1:`LH_C_BG]),
                    int'(word[`LH_C_ROW-1:`LH_C_BANK]), 0) == watch_bank;
      `LH_OP_PREAB, `LH_OP_REFAB: hit = same_rank;
      `LH_OP_REFSB: hit = same_rank && int'(word[`LH_C_ROW-1:`LH_C_BANK]) == int'((watch_bank >> 25) & 3);
      default: hit = 1'b0;
    endcase
    if (hit) begin
      watch_cycle.push_back(cycle);
      watch_op.push_back(op);
      watch_row.push_back(int'(word[`LH_C_COL-1:`LH_C_ROW]));
    end else if (sub == int'(watch_bank >> 40) &&
                 (op == `LH_OP_REFAB || op == `LH_OP_REFSB || op == `LH_OP_PREAB)) begin
      watch_other_refresh.push_back(cycle);
    end
  endfunction

  always @(posedge clk)
    if (!rst_n) begin
      refresh_sets = '{default: 0};
    end else begin
      for (int s = 0; s < SUBCH; s++) begin
        if (rh_watch && phy_cmd0[s][3:0] == `LH_OP_ACT) note_act(s, phy_cmd0[s]);
        if (rh_watch && phy_cmd0[s][3:0] != `LH_OP_NOP) note_row_command(s, phy_cmd0[s]);
        // a set of four REFSB counts once, at its last
        if (phy_cmd0[s][3:0] == `LH_OP_REFAB ||
            (phy_cmd0[s][3:0] == `LH_OP_REFSB && phy_cmd0[s][`LH_C_ROW-1:`LH_C_BANK] == 2'd3))
          refresh_sets[s][phy_cmd0[s][`LH_C_RANK]]++;
      end
    end

  // every line of a planned burst is a demand row
  // a row asked for by two ports charges either, so it is marked with port -1
  function automatic void note_line(longint line, int port);
    int sub;
    int addr;
    int decerr;
    longint key;
    lh_map_dpi_decode(line, sub, addr, decerr);
    if (decerr) return;
    key = row_key(sub, addr >> 30, (addr >> 27) & 7, (addr >> 25) & 3, (addr >> 7) & 16'hffff);
    demand_rows[key] = 1'b1;
    if (!demand_port.exists(key)) demand_port[key] = port;
    else if (demand_port[key] != port) demand_port[key] = -1;
  endfunction

  function automatic void note_demand(int port, axi_burst burst);
    foreach (burst.line[i]) note_line(burst.line[i], port);
  endfunction

  function automatic void queue_demand(int port, axi_burst burst);
    agents[port].queue_burst(burst);
    note_demand(port, burst);
  endfunction

  function automatic longint act_key(int sub, logic [`LH_CMD_W-1:0] word);
    return row_key(sub, int'(word[`LH_C_RANK]), int'(word[`LH_C_BANK-1:`LH_C_BG]),
                   int'(word[`LH_C_ROW-1:`LH_C_BANK]), int'(word[`LH_C_COL-1:`LH_C_ROW]));
  endfunction

  function automatic int act_port(int sub);
    longint key;
    if (sub >= SUBCH || phy_cmd0[sub][3:0] != `LH_OP_ACT) return 0;
    key = act_key(sub, phy_cmd0[sub]);
    return demand_port.exists(key) ? demand_port[key] : -1;
  endfunction

  function automatic int act_demand(int sub);
    if (sub >= SUBCH || phy_cmd0[sub][3:0] != `LH_OP_ACT) return 0;
    return int'(demand_rows.exists(act_key(sub, phy_cmd0[sub])));
  endfunction

  // armed in the tracker modes only, where every port's demand rows are noted
  bit sb_armed;

  // the block leaves reset one cycle after rst_n is released
  bit sb_block_rst_n;

  always @(posedge clk) sb_block_rst_n <= rst_n;

  always @(posedge clk)
    if (!rst_n || !sb_block_rst_n) begin
      sb_armed = mode.len() > 3 && mode.substr(0, 2) == "rh_";
      tb_rh_sb_reset(int'(REDUCED), int'(sb_armed));
    end else if (sb_armed) begin
      tb_rh_sb_cycle(cycle, int'(s_apb_psel && s_apb_penable && s_apb_pwrite && !s_apb_pready),
                     int'(s_apb_paddr), int'(s_apb_pwdata), longint'(phy_cmd0[0]), longint'(phy_cmd0[1]),
                     act_port(0), act_port(1), act_demand(0), act_demand(1));
    end

  // window boundaries that every rank has passed
  function automatic longint boundaries_passed();
    longint lowest;
    lowest = -1;
    for (int s = 0; s < SUBCH; s++)
      for (int r = 0; r < (REDUCED ? 1 : 2); r++)
        if (lowest < 0 || refresh_sets[s][r] / rh_window < lowest) lowest = refresh_sets[s][r] / rh_window;
    return lowest;
  endfunction

  task automatic wait_boundaries(longint count, longint limit);
    longint target;
    longint start;
    target = boundaries_passed() + count;
    start = cycle;
    waiting_for = $sformatf("%0d window boundaries, from cycle %0d at boundary %0d", count, start,
                            boundaries_passed());
    while (boundaries_passed() < target) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        errors++;
        $display("ERROR %0d window boundaries not passed within %0d cycles", count, limit);
        return;
      end
    end
  endtask

  // refreshes of subchannel 0 rank 0 until its next boundary
  function automatic longint refreshes_to_boundary();
    return rh_window - refresh_sets[0][0] % rh_window;
  endfunction

  // tracker group, then the oracle with the protected bound of the specification
  task automatic rh_configure(int radius, int threshold, int spill, int probability, int refs);
    apb_set(REG_RH_CFG, radius);
    apb_set(REG_RH_THRESH, threshold | (spill << 16));
    apb_set(REG_RH_PROB, probability);
    apb_set(REG_RH_WINDOW, refs);
    apb_set(`LH_REG_APPLY, APPLY_TRACKER);
    rh_radius = radius;
    rh_threshold = threshold;
    // the test configuration runs fine-granularity refresh, so a window is 2 x REFS
    rh_window = 2 * refs;
    oracle_config(radius, 4 * radius * (threshold + 4));
  endtask

  function automatic void oracle_config(int radius, int bound);
    dram0.set_oracle(1'b1, radius, bound, rh_window, ROWS);
    dram0.clear_oracle();
`ifndef LH_REDUCED
    dram1.set_oracle(1'b1, radius, bound, rh_window, ROWS);
    dram1.clear_oracle();
`endif
  endfunction

  // timing values in cycles with the device model set to the nCK that they allow
  task automatic short_timing(int rcd, int ras, int rp, int rc, int rtp);
    int kinds[5] = '{T_RCD, T_RAS, T_RP, T_RC, T_RTP};
    int nck[5];
    nck = '{8 * rcd + 4, 8 * ras, 8 * rp, 8 * rc, 8 * rtp - 4};
    foreach (kinds[k]) begin
      dram0.set_timing(kinds[k], nck[k]);
`ifndef LH_REDUCED
      dram1.set_timing(kinds[k], nck[k]);
`endif
    end
    timing_rcd = rcd;
    timing_ras = ras;
    timing_rp = rp;
    timing_rc = rc;
    timing_rtp = rtp;
    apb_set(`LH_REG_T_RCD, rcd);
    apb_set(`LH_REG_T_RAS, ras);
    apb_set(`LH_REG_T_RP, rp);
    apb_set(`LH_REG_T_RC, rc);
    apb_set(`LH_REG_T_RTP, rtp);
    apb_set(`LH_REG_APPLY, APPLY_TIMING);
    wait_quiescent(5000);
  endtask

  // every access of a closed page needs its own ACT
  task automatic closed_page();
    apb_set(`LH_REG_PAGE, (64 << 16) | 2);
  endtask

  // attacker: reads, or full-line writes, that cycle through its lines
  bit attack_on[4];
  bit attack_writes[4];
  longint attack_lines[4][$];

  task automatic hammer(int port, int depth);
    int n;
    n = 0;
    foreach (attack_lines[port][i]) note_line(attack_lines[port][i], port);
    while (attack_on[port]) begin
      while ((attack_writes[port] ? agents[port].write_queue.size() : agents[port].read_queue.size()) < depth &&
             attack_lines[port].size() > 0) begin
        agents[port].queue_burst(line_burst(attack_writes[port], port + 4 * (n % 2),
                                            attack_lines[port][n % attack_lines[port].size()], 0));
        n++;
      end
      @(negedge clk);
    end
  endtask

  task automatic start_attack(int port);
    attack_on[port] = 1'b1;
    fork
      hammer(port, 16);
    join_none
  endtask

  // other ports may still be streaming, so only the attacker's port has to drain
  task automatic stop_attack(int port, longint limit);
    longint start;
    attack_on[port] = 1'b0;
    @(negedge clk);
    agents[port].read_queue.delete();
    if (attack_writes[port]) agents[port].write_queue.delete();
    start = cycle;
    waiting_for = $sformatf("port %0d to drain, from cycle %0d", port, start);
    while (!agents[port].idle()) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        errors++;
        $display("ERROR port %0d did not drain within %0d cycles", port, limit);
        report_state();
        return;
      end
    end
  endtask

  // aggressor sets in bank group 1, bank 0 of subchannel 0, rank 0
  function automatic void set_attack(int port, int rows[$]);
    attack_lines[port].delete();
    foreach (rows[i]) attack_lines[port].push_back(line_at(0, 1, 0, rows[i], i % 128));
  endfunction

  function automatic void many_sided(int port, int first, int count, int spacing);
    int rows[$];
    for (int i = 0; i < count; i++) rows.push_back(first + spacing * i);
    set_attack(port, rows);
  endfunction

  task automatic read_counter(int address, output int value);
    apb_read(address, value);
  endtask

  // counters and status against the scoreboard once its queues are empty
  task automatic rh_scoreboard_check(string name);
    int counters[8] = '{REG_RH_MIT_COUNT, REG_RH_MIT_SAMPLE, REG_RH_MIT_ACTS, REG_RH_TO_HEAVY,
                        REG_RH_HEAVY_WINDOWS, REG_RH_TO_LIGHT, REG_RH_THROTTLES, REG_RH_PARITY_ERRS};
    longint start;
    int value;
    int expected;
    start = cycle;
    waiting_for = $sformatf("%0d mitigations that the tracker model predicts", tb_rh_sb_pending());
    while (tb_rh_sb_pending() != 0 && cycle - start < 20000) @(negedge clk);
    if (tb_rh_sb_pending() != 0) begin
      errors++;
      $display("ERROR %0d predicted mitigations were never issued", tb_rh_sb_pending());
    end
    repeat (8) @(negedge clk);
    foreach (counters[k]) begin
      apb_read(counters[k], value);
      expected = tb_rh_sb_register(counters[k]);
      // a port throttled within a cycle of an interval edge may fall in either interval
      if (counters[k] == REG_RH_THROTTLES && value != expected &&
          value >= expected - tb_rh_sb_throttles_near_edge() && value <= expected + tb_rh_sb_throttles_near_edge())
        expected = value;
      if (value != expected) begin
        errors++;
        $display("ERROR register %h reads %0d, the tracker model gives %0d", counters[k], value, expected);
      end
    end
    check_register(REG_RH_STATUS, 'hF3);
    check_register(`LH_REG_IRQ_STATUS, IRQ_RH_BITS);
    errors += tb_rh_sb_errors();
    tb_rh_sb_summary();
  endtask

  task automatic check_register(int address, int mask);
    int value;
    apb_read(address, value);
    if ((value & mask) != (tb_rh_sb_register(address) & mask)) begin
      errors++;
      $display("ERROR register %h reads %h under mask %h, the tracker model gives %h", address, value & mask,
               mask, tb_rh_sb_register(address) & mask);
    end
  endtask

  // counters, oracle and ACT monitor at the end of a tracker test
  task automatic rh_report(string name);
    int mit_count;
    int mit_sample;
    int mit_acts;
    int to_heavy;
    int heavy_windows;
    int to_light;
    int stalls;
    int oracle_violations;
    int oracle_max;
    rh_scoreboard_check(name);
    read_counter(REG_RH_MIT_COUNT, mit_count);
    read_counter(REG_RH_MIT_SAMPLE, mit_sample);
    read_counter(REG_RH_MIT_ACTS, mit_acts);
    read_counter(REG_RH_TO_HEAVY, to_heavy);
    read_counter(REG_RH_HEAVY_WINDOWS, heavy_windows);
    read_counter(REG_RH_TO_LIGHT, to_light);
    read_counter(REG_RH_ACT_STALLS, stalls);
    oracle_violations = dram0.oracle_violation_total();
    oracle_max = dram0.oracle_max_count();
`ifndef LH_REDUCED
    oracle_violations += dram1.oracle_violation_total();
    if (dram1.oracle_max_count() > oracle_max) oracle_max = dram1.oracle_max_count();
`endif
    $display("RH %s oracle violations %0d highest %0d bound %0d", test_name(name), oracle_violations,
             oracle_max, 4 * rh_radius * (rh_threshold + 4));
    $display("RH %s mitigations %0d count %0d sample, %0d mitigation ACTs, %0d ACTs seen, %0d not of a demand row",
             test_name(name), mit_count, mit_sample, mit_acts, acts_seen, foreign_acts);
    $display("RH %s %0d to heavy, %0d heavy windows, %0d to light, %0d stall cycles", test_name(name),
             to_heavy, heavy_windows, to_light, stalls);
    if (oracle_violations != 0) begin
      errors++;
      $display("ERROR %0d victims reached the protected bound", oracle_violations);
    end
    check_mitigation_bound(name);
    rh_mitigations = mit_count + mit_sample;
    rh_mitigation_acts = mit_acts;
    rh_to_heavy = to_heavy;
  endtask

  // in the watched bank, every run of mitigation ACTs follows the demand ACT that raised it,
  // because the bank takes no demand ACT while its queue holds an entry; the PRE after the
  // last victim of the run must come within B_MIT of that demand ACT
  function automatic void check_mitigation_bound(string name);
    longint trigger_at;
    longint last_pre;
    int victims;
    int refreshes;
    longint refresh_cost;
    int runs;
    longint worst;
    longint worst_bound;
    bit in_run;
    trigger_at = -1;
    in_run = 1'b0;
    runs = 0;
    worst = 0;
    worst_bound = 0;
    for (int i = 0; i <= watch_cycle.size(); i++) begin
      bit demand;
      demand = (i == watch_cycle.size()) ||
          (watch_op[i] == `LH_OP_ACT && demand_rows.exists(bank_key(watch_bank) | longint'(watch_row[i])));
      if (demand && in_run) begin
        longint bound;
        int others;
        others = 0;
        foreach (watch_other_refresh[k])
          if (watch_other_refresh[k] > trigger_at && watch_other_refresh[k] <= last_pre) others++;
        // B_MIT at the reset T_WR 17, T_FAW 4, T_RRD_S 1, T_RRD_L 2, T_RFC1 95 and T_RFCSB 42,
        // with the attacked banks as N_MIT
        bound = 8 + 17 + timing_ras + timing_rp +
            victims * (timing_rc + timing_ras + timing_rp + 4 + 2 + attacked_banks * (2 + 1 + 2)) +
            refresh_cost + others;
        runs++;
        if (last_pre - trigger_at > worst) begin
          worst = last_pre - trigger_at;
          worst_bound = bound;
        end
        if (last_pre - trigger_at > bound) begin
          errors++;
          if (errors < 10)
            $display("ERROR mitigation of %0d victims ends %0d cycles after its trigger ACT at cycle %0d, B_MIT %0d",
                     victims, last_pre - trigger_at, trigger_at, bound);
        end
        in_run = 1'b0;
      end
      if (i == watch_cycle.size()) break;
      if (demand) trigger_at = watch_cycle[i];
      else if (watch_op[i] == `LH_OP_ACT && trigger_at >= 0) begin
        if (!in_run) begin
          victims = 0;
          refreshes = 0;
          refresh_cost = 0;
          in_run = 1'b1;
        end
        victims++;
      end else if (in_run && (watch_op[i] == `LH_OP_PRE || watch_op[i] == `LH_OP_PREAB)) begin
        last_pre = watch_cycle[i];
      end else if (in_run) begin
        refreshes++;
        refresh_cost += (watch_op[i] == `LH_OP_REFSB ? 42 : 95) + timing_rp + timing_ras + 17 + 8;
      end
    end
    $display("RH %s %0d mitigation runs in the watched bank, longest %0d cycles from trigger to last PRE (B_MIT %0d)",
             test_name(name), runs, worst, worst_bound);
  endfunction

  task automatic expect_mitigations(string what);
    if (rh_mitigations == 0 || foreign_acts == 0) begin
      errors++;
      $display("ERROR %s raised no mitigation (%0d by the counters, %0d ACTs of other rows)", what,
               rh_mitigations, foreign_acts);
    end
  endtask

  // attack bring-up: short window, short row timing, closed page, and two idle windows so that
  // the sub-banks made fresh HEAVY by the window change are LIGHT again
  task automatic rh_attack_setup(int radius, int threshold, int spill, int probability, int refs,
                                 bit settle);
    short_timing(1, 2, 2, 4, 1);
    closed_page();
    rh_configure(radius, threshold, spill, probability, refs);
    rh_watch = 1'b1;
    watch_bank = row_key(0, 0, 1, 0, 0);
    if (settle) wait_boundaries(3, 200000);
    dram0.clear_oracle();
`ifndef LH_REDUCED
    dram1.clear_oracle();
`endif
  endtask

  // benign port: random lines, or 16-line bursts that walk through its own region
  task automatic benign_reads(int port, bit sequential = 1'b0);
    int n;
    n = 0;
    while (background_on) begin
      while (agents[port].read_queue.size() < (sequential ? 8 : 16)) begin
        if (sequential)
          queue_demand(port, make_burst(1'b0, n % 8, (longint'(port) << 24) + longint'(n % 16384) * 1024, 16, 6,
                                        `LH_BURST_INCR, 0));
        else
          queue_demand(port, make_burst(1'b0, n % 8, ({$urandom, $urandom} % capacity_lines()) * 64, 1, 6,
                                        `LH_BURST_INCR, 0));
        n++;
      end
      @(negedge clk);
    end
  endtask

  // metering of the metered span: a budget of mitigation ACTs per interval, and the line
  // interval of a throttled port
  localparam int BENIGN_METER_IVL = 4096;
  localparam int BENIGN_METER_BUDGET = 16;
  localparam int BENIGN_THROTTLE_INTERVAL = 16;

  task automatic rh_metering(int interval, int budget, int throttle_interval);
    apb_set(REG_METER_IVL, interval);
    apb_set(REG_METER_BUDGET, budget);
    apb_set(`LH_REG_APPLY, APPLY_TRACKER);
    apb_set(`LH_REG_THROTTLE, throttle_interval);
  endtask

  // smallest count b with P(X > b) below 1e-4 for X binomial over n runs of escape probability q
  function automatic int binomial_bound(longint n, real q);
    real term;
    real tail;
    int b;
    term = (1.0 - q) ** real'(n);
    tail = 1.0 - term;
    b = 0;
    while (tail > 1.0e-4 && b < n) begin
      term = term * real'(n - b) / real'(b + 1) * q / (1.0 - q);
      b++;
      tail -= term;
    end
    return b;
  endfunction

  task automatic wait_heavy(longint limit);
    int heavy_before;
    int heavy_now;
    longint start;
    read_counter(REG_RH_TO_HEAVY, heavy_before);
    start = cycle;
    do begin
      repeat (200) @(negedge clk);
      read_counter(REG_RH_TO_HEAVY, heavy_now);
    end while (heavy_now == heavy_before && cycle - start < limit);
    if (heavy_now == heavy_before) begin
      errors++;
      $display("ERROR the attacked sub-bank did not reach HEAVY within %0d cycles", limit);
    end
  endtask

`ifndef LH_GATE
  // tracker and mitigation modes
  class rh_modes;

    // single-sided: one row, every read a new ACT
    task automatic run_rh_single();
      rh_attack_setup(1, 32, 16, 16384, 8, 1'b1);
      set_attack(0, {5000});
      start_attack(0);
      wait_boundaries(3, 200000);
      stop_attack(0, 20000);
      rh_report("rh_single");
      expect_mitigations("single-sided attack");
    endtask

    // double-sided on a victim, and on a victim whose aggressors lie in two sub-banks
    task automatic run_rh_double();
      rh_attack_setup(1, 32, 16, 16384, 8, 1'b1);
      set_attack(0, {5000, 5002});
      start_attack(0);
      wait_boundaries(2, 200000);
      stop_attack(0, 20000);
      set_attack(0, {SUB_BANK_ROWS - 1, SUB_BANK_ROWS + 1});
      start_attack(0);
      wait_boundaries(2, 200000);
      stop_attack(0, 20000);
      rh_report("rh_double");
      expect_mitigations("double-sided attack");
    endtask

    // many-sided: more aggressors than table entries in one sub-bank, so it spills into HEAVY
    task automatic run_rh_many();
      rh_attack_setup(1, 32, 16, 16384, 8, 1'b1);
      many_sided(0, 6000, 25, 2);
      start_attack(0);
      wait_boundaries(3, 200000);
      stop_attack(0, 20000);
      rh_report("rh_many");
      expect_mitigations("many-sided attack");
      if (rh_to_heavy == 0) begin
        errors++;
        $display("ERROR the many-sided attack never took its sub-bank to HEAVY");
      end
    endtask

    // double-sided attacks that move across the four sub-banks of a bank, at the sub-bank edges
    task automatic run_rh_rotate();
      rh_attack_setup(1, 32, 16, 16384, 8, 1'b1);
      for (int round = 0; round < 12; round++) begin
        int edge_row;
        edge_row = SUB_BANK_ROWS * (round % 4);
        if (round % 4 == 0) set_attack(0, {100 + round, 102 + round});
        else set_attack(0, {edge_row - 1, edge_row + 1});
        start_attack(0);
        repeat (2500) @(negedge clk);
        stop_attack(0, 20000);
      end
      rh_report("rh_rotate");
      expect_mitigations("rotating attack");
    endtask

    // a sub-bank is taken to HEAVY, then a double-sided attack on it starts at refresh offsets
    // around the boundaries at which it leaves HEAVY and OVERLAP
    task automatic run_rh_heavy_exit();
      int offsets[4] = '{-1, 0, 1, 4};
      rh_attack_setup(1, 32, 16, 16384, 4, 1'b1);
      foreach (offsets[k]) begin
        longint target;
        many_sided(0, 8000, 28, 2);
        start_attack(0);
        wait_boundaries(1, 200000);
        repeat (2500) @(negedge clk);
        stop_attack(0, 20000);
        // one boundary takes it to OVERLAP and the next to LIGHT
        target = refresh_sets[0][0] + refreshes_to_boundary() + rh_window + offsets[k];
        while (refresh_sets[0][0] < target) @(negedge clk);
        set_attack(0, {8001 + 2 * k, 8003 + 2 * k});
        start_attack(0);
        wait_boundaries(1, 200000);
        repeat (1000) @(negedge clk);
        stop_attack(0, 20000);
      end
      rh_report("rh_heavy_exit");
      expect_mitigations("attack across heavy exit");
    endtask

    // ACTs to one sub-bank T_RC apart with ACTs to other sub-banks in every cycle between, so that
    // the tracker pipeline holds other sub-banks whenever one comes back. Four attackers on banks of
    // four bank groups read with closed pages at T_RCD, T_RAS, T_RP and T_RTP of one cycle, which
    // let a bank take an ACT three cycles after the last. At T_RC 4 four banks fill the cycles
    // between, and T_RC 3 asks for the shortest spacing that the timing rules allow.
    task automatic run_rh_back_to_back(int row_cycle);
      string name;
      name = row_cycle == 4 ? "rh_back_to_back" : $sformatf("rh_back_to_back_trc%0d", row_cycle);
      watchdog = 1000000;
      short_timing(1, 1, 1, row_cycle, 1);
      closed_page();
      rh_configure(2, 32, 16, 16384, 8);
      rh_watch = 1'b1;
      watch_bank = row_key(0, 0, 1, 0, 0);
      attacked_banks = 4;
      wait_boundaries(3, 200000);
      dram0.clear_oracle();
      tight_gap = timing_rc;
      tight_pairs = 0;
      set_attack(0, {7000, 7003});
      for (int port = 1; port < 4; port++) begin
        attack_lines[port].delete();
        attack_lines[port].push_back(line_at(0, port + 1, port, 7100 + port, 0));
        attack_lines[port].push_back(line_at(0, port + 1, port, 7104 + port, 1));
      end
      for (int port = 0; port < 4; port++) start_attack(port);
      wait_boundaries(2, 200000);
      for (int port = 0; port < 4; port++) stop_attack(port, 20000);
      rh_report(name);
      expect_mitigations("back-to-back attack");
      foreach (act_gaps[g]) $display("RH %s %0d ACT pairs to one sub-bank %0d cycles apart",
                                     test_name(name), act_gaps[g], g);
      $display("RH %s %0d ACT pairs to one sub-bank %0d cycles apart with other sub-banks in every cycle between",
               test_name(name), tight_pairs, tight_gap);
      if (tight_pairs == 0) begin
        errors++;
        $display("ERROR no two ACTs to one sub-bank %0d cycles apart with ACTs to other sub-banks between",
                 tight_gap);
      end
    endtask

    // thresholds and spill limits applied through the shadows while a double-sided attack runs;
    // a shadow write alone changes nothing, and the oracle uses the highest threshold
    task automatic run_rh_thresholds();
      int thresholds[6] = '{48, 32, 64, 40, 32, 56};
      rh_attack_setup(1, 32, 16, 16384, 8, 1'b1);
      oracle_config(1, 4 * (64 + 4));
      set_attack(0, {9000, 9002});
      start_attack(0);
      foreach (thresholds[k]) begin
        repeat (3000) @(negedge clk);
        apb_set(REG_RH_THRESH, thresholds[k] | ((thresholds[k] / 4) << 16));
        repeat (500) @(negedge clk);
        apb_set(`LH_REG_APPLY, APPLY_TRACKER);
      end
      wait_boundaries(2, 200000);
      stop_attack(0, 20000);
      rh_threshold = 64;
      rh_report("rh_thresholds");
      expect_mitigations("attack under threshold changes");
    endtask

    // streams on every bank keep refresh postponed to its bound while two attackers at radius 2
    // keep mitigation queued in their banks
    task automatic run_rh_refresh_bound();
      longint worst;
      rh_configure(2, 32, 16, 16384, 8);
      closed_page();
      rh_watch = 1'b1;
      watch_bank = row_key(0, 0, 1, 0, 0);
      attacked_banks = 2;
      wait_boundaries(3, 200000);
      dram0.clear_oracle();
      background_on = 1'b1;
      fork
        stream(2, 1'b0, 0, 8, 16, 0);
        stream(3, 1'b1, 0, 8, 16, 0);
      join_none
      set_attack(0, {10000, 10002});
      attack_lines[1].delete();
      attack_lines[1].push_back(line_at(0, 1, 1, 11000, 0));
      attack_lines[1].push_back(line_at(0, 1, 1, 11002, 0));
      start_attack(0);
      start_attack(1);
      wait_boundaries(2, 300000);
      stop_attack(0, 20000);
      stop_attack(1, 20000);
      stop_background(50000);
      rh_report("rh_refresh_bound");
      expect_mitigations("attack beside refresh at its bound");
    endtask

    // radius 2: mitigation ACTs of the victims trigger in turn and widen the entry in service
    task automatic run_rh_radius2();
      rh_attack_setup(2, 32, 16, 16384, 8, 1'b1);
      set_attack(0, {12000, 12004});
      start_attack(0);
      wait_boundaries(3, 200000);
      stop_attack(0, 20000);
      rh_report("rh_radius2");
      expect_mitigations("radius 2 attack");
    endtask

    // port 0 reads alone, then beside a many-sided attack from port 1 with metering off and under
    // a budget. Both attacked spans are held to the target.
    task automatic run_rh_benign_bandwidth(bit sequential, real target);
      string name;
      string titles[3] = '{"alone", "attacked", "metered"};
      longint window;
      longint bytes[3];
      real percent[3];
      int meter_interval;
      int budget;
      int throttle_interval;
      name = sequential ? "rh_benign_bw_seq" : "rh_benign_bw";
      if (!$value$plusargs("meter_ivl=%d", meter_interval)) meter_interval = BENIGN_METER_IVL;
      if (!$value$plusargs("meter_budget=%d", budget)) budget = BENIGN_METER_BUDGET;
      if (!$value$plusargs("throttle_interval=%d", throttle_interval)) throttle_interval = BENIGN_THROTTLE_INTERVAL;
      rh_configure(1, 32, 16, 16384, 8);
      rh_watch = 1'b1;
      watch_bank = row_key(0, 0, 1, 0, 0);
      wait_boundaries(3, 200000);
      window = 2 * rh_window * T_REFI2_RESET;
      many_sided(1, 6000, 28, 2);
      for (int span = 0; span < 3; span++) begin
        longint start;
        if (span == 2) rh_metering(meter_interval, budget, throttle_interval);
        background_on = 1'b1;
        fork
          benign_reads(0, sequential);
        join_none
        if (span > 0) start_attack(1);
        repeat (2000) @(negedge clk);
        start = agents[0].read_bytes;
        wait_start();
        repeat (window) @(negedge clk);
        wait_stop(titles[span]);
        bytes[span] = agents[0].read_bytes - start;
        if (span > 0) stop_attack(1, 20000);
        stop_background(50000);
      end
      rh_metering('h10000, 0, 16);
      rh_report(name);
      wait_report(test_name(name));
      $display("benign port: %0d bytes alone, %0d beside the attack and %0d beside the metered attack in %0d cycles",
               bytes[0], bytes[1], bytes[2], window);
      $display("metering: METER_IVL %0d, METER_BUDGET %0d, THROTTLE.INTERVAL %0d", meter_interval, budget,
               throttle_interval);
      for (int span = 1; span < 3; span++) begin
        percent[span] = 100.0 * real'(bytes[span]) / real'(bytes[0]);
        $display("BANDWIDTH %s%s %0.1f%% target %0.1f%%", test_name(name), span == 2 ? " metered" : "",
                 percent[span], target);
        if (percent[span] < target) begin
          errors++;
          $display("ERROR benign port keeps %0.1f%% of its bandwidth%s, target %0.1f%%", percent[span],
                   span == 2 ? " under metering" : "", target);
        end
      end
      if (rh_to_heavy == 0) begin
        errors++;
        $display("ERROR the attack never took its sub-bank to HEAVY");
      end
    endtask

    // heavy-mode escapes. In a sampled sub-bank (HEAVY, OVERLAP or failed closed, as the tracker
    // model has it) a run of an aggressor's demand ACTs ends at the first victim ACT of a
    // mitigation that it raised, and a run that reaches T without one is an escape, which a valid
    // configuration allows with probability (1 - p)^T. Phase 1 rotates over 28 rows, phase 2
    // hammers one row after a spill has made its sub-bank HEAVY.
    task automatic run_rh_escape();
      int threshold;
      int probability;
      int samples_before;
      int samples_after;
      longint eligible[3];
      longint mitigated[3];
      longint escapes[3];
      longint all_eligible;
      real p;
      real q;
      real sigma;
      watchdog = 1500000;
      threshold = 64;
      probability = 8192;
      p = real'(probability) / 65536.0;
      q = (1.0 - p) ** threshold;
      rh_attack_setup(1, threshold, 16, probability, 8, 1'b1);
      read_counter(REG_RH_MIT_SAMPLE, samples_before);

      many_sided(0, 20000, 28, 4);
      start_attack(0);
      wait_heavy(20000);
      tb_rh_sb_phase(1);
      wait_boundaries(4, 400000);
      tb_rh_sb_phase(0);
      stop_attack(0, 20000);

      for (int round = 0; round < 4; round++) begin
        many_sided(0, 24000 + 512 * round, 28, 4);
        start_attack(0);
        wait_heavy(20000);
        stop_attack(0, 20000);
        set_attack(0, {24000 + 512 * round + 201});
        tb_rh_sb_phase(2);
        start_attack(0);
        wait_boundaries(2, 200000);
        tb_rh_sb_phase(0);
        stop_attack(0, 20000);
      end
      read_counter(REG_RH_MIT_SAMPLE, samples_after);

      rh_report("rh_escape");
      // samples are compared with every sampled demand ACT since the setup, phases or not
      tb_rh_sb_escapes(0, eligible[0], mitigated[0], escapes[0]);
      all_eligible = eligible[0];
      for (int phase = 1; phase <= 2; phase++) begin
        int bound;
        tb_rh_sb_escapes(phase, eligible[phase], mitigated[phase], escapes[phase]);
        all_eligible += eligible[phase];
        bound = binomial_bound(mitigated[phase] + escapes[phase], q);
        $display("RH %s %s: %0d sampled demand ACTs, %0d runs ended by a mitigation, %0d escapes, binomial bound %0d",
                 test_name("rh_escape"), phase == 1 ? "rotating rows" : "one row", eligible[phase],
                 mitigated[phase], escapes[phase], bound);
        if (escapes[phase] > bound) begin
          errors++;
          $display("ERROR %0d escapes, binomial bound %0d", escapes[phase], bound);
        end
        if (eligible[phase] < 1000) begin
          errors++;
          $display("ERROR only %0d demand ACTs in sampled sub-banks", eligible[phase]);
        end
      end
      sigma = $sqrt(real'(all_eligible) * p * (1.0 - p));
      $display("RH %s %0d samples, expected %0.1f +- %0.1f", test_name("rh_escape"),
               samples_after - samples_before, real'(all_eligible) * p, sigma);
      if (real'(samples_after - samples_before) > real'(all_eligible) * p + 5.0 * sigma ||
          real'(samples_after - samples_before) < real'(all_eligible) * p - 5.0 * sigma) begin
        errors++;
        $display("ERROR sample count outside five standard deviations of the sampling probability");
      end
    endtask

    // map registers and an apply that has taken effect, the model's map following it
    task automatic map_apply(int map_cfg, int masks[4], string what);
      int status;
      longint start;
      apb_set(`LH_REG_MAP_XOR0, masks[0]);
      apb_set(`LH_REG_MAP_XOR1, masks[1]);
      apb_set(`LH_REG_MAP_XOR2, masks[2]);
      apb_set(`LH_REG_MAP_XOR3, masks[3]);
      apb_set(`LH_REG_MAP_CFG, map_cfg);
      apb_set(`LH_REG_APPLY, 1);
      start = cycle;
      do begin
        apb_read(`LH_REG_STATUS, status);
        if (cycle - start > 20000) begin
          errors++;
          $display("ERROR %s still pending after 20000 cycles", what);
          return;
        end
      end while (status[2]);
      if (status[4]) begin
        errors++;
        $display("ERROR %s refused, STATUS %h", what, status);
      end
      lh_map_dpi_set_cfg(REDUCED, map_cfg, masks[0], masks[1], masks[2], masks[3]);
      foreach (agents[p]) agents[p].capacity = capacity_lines();
      // a line now lies at another DRAM location, so the reference memory starts again
      lh_mem_reset();
      $display("RH %s %s at cycle %0d, MAP_CFG %h, masks %h %h %h %h", test_name("rh_map_apply"), what, cycle,
               map_cfg, masks[0], masks[1], masks[2], masks[3]);
    endtask

    task automatic read_modes(output int counts[6]);
      int addresses[6] = '{REG_RH_MIT_COUNT, REG_RH_MIT_SAMPLE, REG_RH_MIT_ACTS, REG_RH_TO_HEAVY,
                           REG_RH_HEAVY_WINDOWS, REG_RH_TO_LIGHT};
      foreach (addresses[k]) read_counter(addresses[k], counts[k]);
    endtask

    task automatic benign_span(longint cycles);
      background_on = 1'b1;
      fork
        random_stream(1);
        random_stream(2);
        random_stream(3);
      join_none
      repeat (cycles) @(negedge clk);
      stop_background(50000);
    endtask

    // the row of the hammer, in the current map, until it has taken a number of ACTs
    // the ACT count at the first mitigation ACT in the bank is taken, as the counter is polled
    task automatic hammer_row(int row, longint target, longint limit, bit until_trigger, output bit triggered,
                              output int acts_at_trigger);
      longint key;
      longint start;
      int mitigations;
      key = row_key(0, 0, 1, 0, row);
      set_attack(0, {row});
      foreign_bank_acts.delete();
      start_attack(0);
      start = cycle;
      triggered = 1'b0;
      acts_at_trigger = 0;
      while (row_window_acts[key] < target && cycle - start < limit && !triggered) begin
        @(negedge clk);
        if (until_trigger && foreign_bank_acts.exists(bank_key(key))) begin
          if (acts_at_trigger == 0) acts_at_trigger = row_window_acts[key];
          read_counter(REG_RH_MIT_COUNT, mitigations);
          triggered = mitigations != 0;
        end
      end
      stop_attack(0, 20000);
    endtask

    // Map applies after traffic at the reset T and L and a window longer than the test. An apply
    // of new masks and COL_LOW must keep every tracker word, so a row hammered to 3,000 ACTs before
    // it reaches T with its next 1,096 or so, and benign traffic after it changes no mode counter.
    // An apply of new ROW_BITS makes every sub-bank fresh HEAVY, so one row in each of the 128 banks
    // is sampled at PROB 1/4 and its bank sees mitigation ACTs.
    task automatic run_rh_map_apply();
      int masks[4] = '{'h0022_0011, 'h0208_0104, 'h0840_0410, 'h0081};
      int counts_before[6];
      int counts_after[6];
      int threshold;
      int first_acts;
      int second_acts;
      longint key;
      bit triggered;
      int trigger_acts;
      int missing;
      watchdog = 2000000;
      threshold = 4096;
      short_timing(1, 2, 2, 4, 1);
      closed_page();
      apb_set(REG_RH_PROB, 16384);
      apb_set(`LH_REG_APPLY, APPLY_TRACKER);
      rh_radius = 1;
      rh_threshold = threshold;
      rh_window = 2 * 8192;
      oracle_config(1, 4 * (threshold + 4));
      rh_watch = 1'b1;
      watch_bank = row_key(0, 0, 1, 0, 0);
      key = row_key(0, 0, 1, 0, 5000);

      // traffic before the apply
      background_on = 1'b1;
      fork
        random_stream(1);
        random_stream(2);
        random_stream(3);
      join_none
      hammer_row(5000, 3000, 200000, 1'b0, triggered, trigger_acts);
      stop_background(50000);
      first_acts = row_window_acts[key];
      read_modes(counts_before);
      $display("RH %s row 5000 took %0d ACTs before the apply, counters %p", test_name("rh_map_apply"),
               first_acts, counts_before);
      if (counts_before.sum() != 0) begin
        errors++;
        $display("ERROR tracker counters moved before the apply: %p", counts_before);
      end

      // masks and COL_LOW only
      map_apply(16 | (REDUCED ? 0 : MAP_CFG_TWO_RANKS) | (1 << MAP_CFG_COL_LOW_SHIFT), masks, "apply of masks and COL_LOW 1");
      benign_span(30000);
      read_modes(counts_after);
      $display("RH %s after benign traffic on the new map, counters %p", test_name("rh_map_apply"), counts_after);
      if (counts_after != counts_before) begin
        errors++;
        $display("ERROR a map apply that keeps ROW_BITS and TWO_RANKS moved the tracker counters: %p before, %p after",
                 counts_before, counts_after);
      end
      if (foreign_acts != 0) begin
        errors++;
        $display("ERROR %0d ACTs of rows that no port asked for after the apply", foreign_acts);
      end

      // the same DRAM row through the new map, which reaches T only with its count kept
      hammer_row(5000, threshold + 200, 200000, 1'b1, triggered, trigger_acts);
      second_acts = row_window_acts[key] - first_acts;
      $display("RH %s row 5000 took %0d ACTs after the apply, the first mitigation ACT in its bank at %0d in all (%0s)",
               test_name("rh_map_apply"), second_acts, trigger_acts, triggered ? "count trigger" : "no count trigger");
      if (!triggered || trigger_acts > threshold + 2 || trigger_acts - first_acts >= threshold) begin
        errors++;
        $display("ERROR the hammered row was not mitigated at T %0d over the apply (%0d ACTs before it, %0d in all at the first mitigation ACT)",
                 threshold, first_acts, trigger_acts);
      end
      wait_idle(20000);

      // ROW_BITS 15
      read_modes(counts_before);
      foreign_bank_acts.delete();
      map_apply(15 | (REDUCED ? 0 : MAP_CFG_TWO_RANKS) | (1 << MAP_CFG_COL_LOW_SHIFT), masks, "apply of ROW_BITS 15");
      missing = 0;
      foreach (attack_lines[port]) attack_lines[port].delete();
      for (int b = 0; b < (REDUCED ? 8 : 128); b++) begin
        int sub;
        int rank;
        int bg;
        int bank;
        int row;
        longint line;
        sub = REDUCED ? 0 : b % 2;
        rank = REDUCED ? 0 : (b / 2) % 2;
        bg = REDUCED ? b % 2 : (b / 4) % 8;
        bank = REDUCED ? b / 2 : b / 32;
        // every sub-bank index in turn, away from its edges
        row = (b % 4) * (1 << 13) + 1000 + b;
        line = line_of(sub, rank, bg, bank, row, 0);
        attack_lines[b % 4].push_back(line);
      end
      for (int port = 0; port < 4; port++) start_attack(port);
      repeat (40000) @(negedge clk);
      for (int port = 0; port < 4; port++) stop_attack(port, 20000);
      for (int b = 0; b < (REDUCED ? 8 : 128); b++) begin
        longint bank;
        int sub;
        int rank;
        int bg;
        int bank_index;
        sub = REDUCED ? 0 : b % 2;
        rank = REDUCED ? 0 : (b / 2) % 2;
        bg = REDUCED ? b % 2 : (b / 4) % 8;
        bank_index = REDUCED ? b / 2 : b / 32;
        bank = row_key(sub, rank, bg, bank_index, 0);
        if (!foreign_bank_acts.exists(bank)) missing++;
      end
      read_modes(counts_after);
      $display("RH %s after the apply of ROW_BITS 15, counters %p, %0d of %0d banks without a mitigation ACT",
               test_name("rh_map_apply"), counts_after, missing, REDUCED ? 8 : 128);
      if (missing != 0 || counts_after[1] == counts_before[1]) begin
        errors++;
        $display("ERROR %0d banks saw no sampled mitigation after the apply of new ROW_BITS (%0d samples)", missing,
                 counts_after[1] - counts_before[1]);
      end
      rh_report("rh_map_apply");
    endtask

  endclass

`include "tb_lh_top_rh_modes.sv"
`endif
