  // read latency of port 0, split by the attacked bank
  bit attack_timing;
  longint attack_bank = -1;
  int attack_sub;
  int attack_rank;
  int attack_group = 1;
  int attack_bank_in_group;
  int attack_quarter;
  int attack_bank_index = 4;
  longint read_issue[int][$];
  bit read_attacked[int][$];
  longint latency_sum[2];
  longint latency_count[2];
  longint latency_worst[2];
  localparam int LATENCY_BINS = 6;
  longint latency_bins[2][LATENCY_BINS];

  // column direction changes and mitigation ACTs of the attacked subchannel
  longint bus_turns;
  longint column_reads;
  longint column_writes;
  longint row_slot_acts;
  longint row_slot_mit_acts;
  longint row_slot_busy;
  bit last_column_write;

  function automatic bit line_in_bank(longint line, longint bank);
    int sub;
    int addr;
    int decerr;
    lh_map_dpi_decode(line, sub, addr, decerr);
    if (decerr) return 1'b0;
    return row_key(sub, addr >> 30, (addr >> 27) & 7, (addr >> 25) & 3, 0) == bank;
  endfunction

  // latency bins of 0 to 63, 64 to 127, 128 to 255, 256 to 511, 512 to 1023 and 1024 cycles or more
  function automatic int latency_bin(longint latency);
    for (int b = 0; b < LATENCY_BINS - 1; b++)
      if (latency < (longint'(64) << b)) return b;
    return LATENCY_BINS - 1;
  endfunction

  function automatic int line_row(longint line);
    int sub;
    int addr;
    int decerr;
    lh_map_dpi_decode(line, sub, addr, decerr);
    return (addr >> 7) & 16'hffff;
  endfunction

  always @(posedge clk)
    if (rst_n && attack_bank >= 0) begin
      if (axi0.arvalid && axi0.arready) begin
        bit hit;
        hit = 1'b0;
        for (int i = 0; i <= int'(axi0.arlen); i++)
          if (line_in_bank(longint'(axi0.araddr) / 64 + i, attack_bank)) hit = 1'b1;
        read_issue[int'(axi0.arid)].push_back(cycle);
        read_attacked[int'(axi0.arid)].push_back(hit);
      end
      if (axi0.rvalid && axi0.rready && axi0.rlast && read_issue.exists(int'(axi0.rid)) &&
          read_issue[int'(axi0.rid)].size() > 0) begin
        longint latency;
        int kind;
        latency = cycle - read_issue[int'(axi0.rid)].pop_front();
        kind = int'(read_attacked[int'(axi0.rid)].pop_front());
        if (attack_timing) begin
          latency_sum[kind] += latency;
          latency_count[kind]++;
          if (latency > latency_worst[kind]) latency_worst[kind] = latency;
          latency_bins[kind][latency_bin(latency)]++;
        end
      end
    end

  // probes of the attacked subchannel
`ifdef LH_REDUCED
`define ATTACK_SUB(path) dut.g_sub[0].path
`else
`define ATTACK_SUB(path) (attack_sub != 0 ? dut.g_sub[1].path : dut.g_sub[0].path)
`endif

  always @(posedge clk)
    if (rst_n && wait_on) begin
      logic [3:0] ops[2];
      ops = '{phy_cmd0[attack_sub][3:0], phy_cmd1[attack_sub][3:0]};
      foreach (ops[k])
        if (is_column_op(ops[k])) begin
          bit write;
          write = ops[k] == `LH_OP_WR || ops[k] == `LH_OP_WRA;
          if (write) column_writes++;
          else column_reads++;
          if (write != last_column_write) bus_turns++;
          last_column_write = write;
        end
      if (phy_cmd0[attack_sub][3:0] != `LH_OP_NOP) row_slot_busy++;
      if (phy_cmd0[attack_sub][3:0] == `LH_OP_ACT) begin
        row_slot_acts++;
        if (`ATTACK_SUB(u_subch.cmd0_mit)) row_slot_mit_acts++;
      end
    end

  // where port 0 waits in the attacked subchannel: its read table, ROB, hold slots and read
  // queue, and the state of the attacked bank while one of its reads of that bank is queued
  localparam int BANK_STATES = 7;
  longint occupancy_table;
  longint occupancy_rob[2];
  longint occupancy_hold;
  longint voq_wait;
  longint queue_attacked;
  longint queue_other;
  longint queue_all;
  longint queue_port1;
  longint inserts_attacked;
  longint inserts_other;
  longint write_mode_cycles;
  longint bank_state[BANK_STATES];
  longint attacked_bank_acts[3];
  longint attacked_bank_columns[2];

  // read queue cycles of port 0's entries of the attacked bank, by what the entry waits for
  localparam int QUEUE_STAGES = 10;
  localparam string QUEUE_STAGE_NAMES[QUEUE_STAGES] = '{
      "bank open on another row", "bank held for mitigation", "bank timing", "rank ACT window", "refresh block",
      "ACT pick lost", "line dependency", "rank hold", "column timing", "column pick lost"};
  longint attacked_stage[QUEUE_STAGES];

  function automatic int queue_stage(int i);
    if (!`ATTACK_SUB(u_subch.u_sched.u_rq.hit_reg[i])) begin
      if (`ATTACK_SUB(u_subch.bank_open[attack_bank_index])) return 0;
      if (`ATTACK_SUB(u_subch.bank_hold[attack_bank_index]) || `ATTACK_SUB(u_subch.bank_busy[attack_bank_index]))
        return 1;
      if (!`ATTACK_SUB(u_subch.u_bank.act_ready[attack_bank_index])) return 2;
      if (!`ATTACK_SUB(u_subch.act_ok[attack_bank_index])) return 3;
      if (!`ATTACK_SUB(u_subch.u_sched.act_allowed[attack_bank_index])) return 4;
      return 5;
    end
    if (`ATTACK_SUB(u_subch.u_sched.u_rq.wdep_reg[i]) || `ATTACK_SUB(u_subch.u_sched.u_rq.rdep_reg[i])) return 6;
    if (`ATTACK_SUB(u_subch.u_sched.rank_hold[attack_rank])) return 7;
    if (!`ATTACK_SUB(u_subch.u_sched.rd_allowed[attack_bank_index])) return 8;
    return 9;
  endfunction

  // closes of rows that port 0 opened in the attacked bank: auto-precharge, mitigation, other PRE
  int row_opener = -1;
  longint port0_closes[3];
  longint port0_row_columns;

  always @(posedge clk)
    if (rst_n && attack_timing) begin
      int attacked;
      int other;
      int all;
      int port1;
      int state;
      int insert_bank;
      occupancy_table += longint'(dut.g_port[0].u_axi.u_ar.count_reg);
      occupancy_rob[0] += `LH_ROB_SLOTS - longint'(dut.g_port[0].u_axi.u_rob.free_count_reg[0]);
      occupancy_rob[1] += `LH_ROB_SLOTS - longint'(dut.g_port[0].u_axi.u_rob.free_count_reg[1]);
      occupancy_hold += longint'(`ATTACK_SUB(u_subch.u_sched.u_ins.g_hold[0].hold_count_reg));
      if (`ATTACK_SUB(u_subch.u_sched.rd_voq_valid[0]) && !`ATTACK_SUB(u_subch.u_sched.rd_voq_ready[0]))
        voq_wait++;
      if (`ATTACK_SUB(u_subch.u_sched.u_col.write_mode_reg)) write_mode_cycles++;
      attacked = 0;
      other = 0;
      all = 0;
      port1 = 0;
      for (int i = 0; i < `LH_RQ_DEPTH; i++)
        if (`ATTACK_SUB(u_subch.u_sched.u_rq.valid_reg[i])) begin
          all++;
          if (`ATTACK_SUB(u_subch.u_sched.u_rq.port_reg[i]) == 2'd1) port1++;
          if (`ATTACK_SUB(u_subch.u_sched.u_rq.port_reg[i]) == 2'd0 && !`ATTACK_SUB(u_subch.u_sched.u_rq.scrub_reg[i])) begin
            if (int'(`ATTACK_SUB(u_subch.u_sched.u_rq.addr_reg[i][`LH_A_BANK+:6])) == attack_bank_index) begin
              attacked++;
              attacked_stage[queue_stage(i)]++;
            end else other++;
          end
        end
      queue_attacked += attacked;
      queue_other += other;
      queue_all += all;
      queue_port1 += port1;
      if (`ATTACK_SUB(u_subch.u_sched.rd_insert) && `ATTACK_SUB(u_subch.u_sched.rd_insert_port) == 2'd0) begin
        insert_bank = int'(`ATTACK_SUB(u_subch.u_sched.rd_insert_req[`LH_RQ_ADDR+`LH_A_BANK+:6]));
        if (insert_bank == attack_bank_index) inserts_attacked++;
        else inserts_other++;
      end

      // 0 open for writes, 1 open for reads, 2 open unclaimed, 3 closed on timing, 4 closed and
      // held, 5 closed and owed to writes, 6 closed and free
      if (attacked > 0) begin
        if (`ATTACK_SUB(u_subch.u_sched.bank_open[attack_bank_index])) begin
          if (!`ATTACK_SUB(u_subch.u_sched.u_row.claim_reg[attack_bank_index])) state = 2;
          else if (`ATTACK_SUB(u_subch.u_sched.u_row.claim_write_reg[attack_bank_index])) state = 0;
          else state = 1;
        end else if (!`ATTACK_SUB(u_subch.u_sched.act_allowed[attack_bank_index])) state = 3;
        else if (`ATTACK_SUB(u_subch.u_sched.bank_hold[attack_bank_index])) state = 4;
        else if (`ATTACK_SUB(u_subch.u_sched.owed_bank[attack_bank_index])) state = 5;
        else state = 6;
        bank_state[state]++;
      end

      if (phy_cmd0[attack_sub][3:0] == `LH_OP_ACT && int'(act_key(attack_sub, phy_cmd0[attack_sub]) >> 25 & 'h3f) == attack_bank_index) begin
        if (`ATTACK_SUB(u_subch.cmd0_mit)) attacked_bank_acts[2]++;
        else if (`ATTACK_SUB(u_subch.cmd0_port) == 2'd1) attacked_bank_acts[1]++;
        else attacked_bank_acts[0]++;
        row_opener = `ATTACK_SUB(u_subch.cmd0_mit) ? 2 : int'(`ATTACK_SUB(u_subch.cmd0_port));
      end
      if (is_column_op(phy_cmd1[attack_sub][3:0]) &&
          int'({phy_cmd1[attack_sub][`LH_C_RANK], phy_cmd1[attack_sub][`LH_C_BG+:3], phy_cmd1[attack_sub][`LH_C_BANK+:2]}) == attack_bank_index) begin
        if (phy_cmd1[attack_sub][3:0] == `LH_OP_WR || phy_cmd1[attack_sub][3:0] == `LH_OP_WRA) attacked_bank_columns[1]++;
        else attacked_bank_columns[0]++;
        if (row_opener == 0) port0_row_columns++;
        if (row_opener == 0 && (phy_cmd1[attack_sub][3:0] == `LH_OP_RDA || phy_cmd1[attack_sub][3:0] == `LH_OP_WRA)) begin
          port0_closes[0]++;
          row_opener = -1;
        end
      end
      if (row_opener == 0 && ((phy_cmd0[attack_sub][3:0] == `LH_OP_PRE &&
          int'({phy_cmd0[attack_sub][`LH_C_RANK], phy_cmd0[attack_sub][`LH_C_BG+:3], phy_cmd0[attack_sub][`LH_C_BANK+:2]}) == attack_bank_index) ||
          (phy_cmd0[attack_sub][3:0] == `LH_OP_PREAB && int'(phy_cmd0[attack_sub][`LH_C_RANK]) == attack_rank))) begin
        if (`ATTACK_SUB(u_subch.u_sched.bank_busy[attack_bank_index])) port0_closes[1]++;
        else port0_closes[2]++;
        row_opener = -1;
      end
    end

  // ACTs of the attacked sub-bank in each tracker window of its rank, by source
  localparam int SOURCE_BENIGN = 0;
  localparam int SOURCE_ATTACK = 1;
  localparam int SOURCE_MITIGATION = 2;
  longint window_acts[longint][3];
  int window_row_acts[longint][int];
  bit window_heavy[longint];

  always @(posedge clk)
    if (rst_n && attack_timing && rh_window > 0 && phy_cmd0[attack_sub][3:0] == `LH_OP_ACT) begin
      longint key;
      longint window;
      int row;
      int source;
      key = act_key(attack_sub, phy_cmd0[attack_sub]);
      row = int'(key & 'hffff);
      if (bank_key(key) == attack_bank && row / SUB_BANK_ROWS == attack_quarter) begin
        window = refresh_sets[attack_sub][attack_rank] / rh_window;
        if (`ATTACK_SUB(u_subch.cmd0_mit)) source = SOURCE_MITIGATION;
        else if (demand_port.exists(key) && demand_port[key] == 1) source = SOURCE_ATTACK;
        else source = SOURCE_BENIGN;
        if (!window_acts.exists(window)) begin
          window_acts[window] = '{default: 0};
          window_heavy[window] = 1'b0;
        end
        window_acts[window][source]++;
        if (source == SOURCE_ATTACK) window_row_acts[window][row]++;
        if (tb_rh_sb_mode(attack_sub, attack_rank, attack_group, attack_bank_in_group, row) != 0)
          window_heavy[window] = 1'b1;
      end
    end

  function automatic void attack_windows_report(string name, string title);
    foreach (window_acts[w]) begin
      int fewest;
      int most;
      string state;
      fewest = -1;
      most = 0;
      foreach (window_row_acts[w][row]) begin
        if (fewest < 0 || window_row_acts[w][row] < fewest) fewest = window_row_acts[w][row];
        if (window_row_acts[w][row] > most) most = window_row_acts[w][row];
      end
      state = "LIGHT throughout";
      if (window_heavy[w]) state = "sampled";
      $display("ATTACK %s %s window %0d: %0d attacker ACTs over %0d rows (%0d to %0d a row), %0d other demand ACTs, %0d mitigation ACTs, %s",
               name, title, w, window_acts[w][SOURCE_ATTACK], window_row_acts[w].num(), fewest < 0 ? 0 : fewest,
               most, window_acts[w][SOURCE_BENIGN], window_acts[w][SOURCE_MITIGATION], state);
    end
    window_acts.delete();
    window_row_acts.delete();
    window_heavy.delete();
  endfunction

  function automatic void attack_counts_clear();
    latency_sum = '{default: 0};
    latency_count = '{default: 0};
    latency_worst = '{default: 0};
    latency_bins = '{default: '{default: 0}};
    bus_turns = 0;
    column_reads = 0;
    column_writes = 0;
    row_slot_acts = 0;
    row_slot_mit_acts = 0;
    row_slot_busy = 0;
    occupancy_table = 0;
    occupancy_rob = '{default: 0};
    occupancy_hold = 0;
    voq_wait = 0;
    queue_attacked = 0;
    queue_other = 0;
    queue_all = 0;
    queue_port1 = 0;
    inserts_attacked = 0;
    inserts_other = 0;
    write_mode_cycles = 0;
    bank_state = '{default: 0};
    attacked_bank_acts = '{default: 0};
    attacked_bank_columns = '{default: 0};
    port0_closes = '{default: 0};
    port0_row_columns = 0;
    attacked_stage = '{default: 0};
  endfunction

  function automatic void attack_counts_report(string name, string title, longint window);
    string kinds[2] = '{"other banks", "attacked bank"};
    for (int k = 0; k < 2; k++)
      $display("ATTACK %s %s: %0d port 0 reads to the %s, mean latency %0.1f cycles, worst %0d", name, title,
               latency_count[k], kinds[k], latency_count[k] ? real'(latency_sum[k]) / real'(latency_count[k]) : 0.0,
               latency_worst[k]);
    for (int k = 0; k < 2; k++)
      $display("ATTACK %s %s: port 0 reads to the %s by latency: %0d under 64, %0d under 128, %0d under 256, %0d under 512, %0d under 1024, %0d from 1024",
               name, title, kinds[k], latency_bins[k][0], latency_bins[k][1], latency_bins[k][2], latency_bins[k][3],
               latency_bins[k][4], latency_bins[k][5]);
    $display("ATTACK %s %s: subchannel %0d has %0d RD, %0d WR, %0d bus turns, row slot busy %0.1f%%", name, title,
             attack_sub, column_reads, column_writes, bus_turns, 100.0 * real'(row_slot_busy) / real'(window));
    $display("ATTACK %s %s: subchannel %0d row slot ACTs %0d, of them %0d mitigation (%0.1f%%)", name, title,
             attack_sub, row_slot_acts, row_slot_mit_acts,
             row_slot_acts ? 100.0 * real'(row_slot_mit_acts) / real'(row_slot_acts) : 0.0);
    $display("ATTACK %s %s: port 0 mean occupancy: read table %0.1f, ROB banks %0.1f and %0.1f, hold slots %0.2f, VOQ head waiting %0.1f%%",
             name, title, real'(occupancy_table) / real'(window), real'(occupancy_rob[0]) / real'(window),
             real'(occupancy_rob[1]) / real'(window), real'(occupancy_hold) / real'(window),
             100.0 * real'(voq_wait) / real'(window));
    $display("ATTACK %s %s: subchannel %0d read queue mean %0.1f entries, port 1 %0.1f, write mode %0.1f%%", name,
             title, attack_sub, real'(queue_all) / real'(window), real'(queue_port1) / real'(window),
             100.0 * real'(write_mode_cycles) / real'(window));
    $display("ATTACK %s %s: port 0 in subchannel %0d: %0d attacked-bank inserts, mean queue time %0.1f; %0d other inserts, mean queue time %0.1f",
             name, title, attack_sub, inserts_attacked, inserts_attacked ? real'(queue_attacked) / real'(inserts_attacked) : 0.0,
             inserts_other, inserts_other ? real'(queue_other) / real'(inserts_other) : 0.0);
    if (inserts_attacked > 0) begin
      string line;
      line = "";
      for (int k = 0; k < QUEUE_STAGES; k++)
        line = {line, $sformatf("%s%s %0.1f", k > 0 ? ", " : "", QUEUE_STAGE_NAMES[k],
                                real'(attacked_stage[k]) / real'(inserts_attacked))};
      $display("ATTACK %s %s: port 0 attacked-bank read queue cycles per insert: %s", name, title, line);
    end
    $display("ATTACK %s %s: attacked bank while port 0 waits: open for writes %0d, for reads %0d, unclaimed %0d, closed on timing %0d, held %0d, owed %0d, free %0d",
             name, title, bank_state[0], bank_state[1], bank_state[2], bank_state[3], bank_state[4], bank_state[5],
             bank_state[6]);
    $display("ATTACK %s %s: attacked bank ACTs: port 0 %0d, port 1 %0d, mitigation %0d; RD %0d, WR %0d", name, title,
             attacked_bank_acts[0], attacked_bank_acts[1], attacked_bank_acts[2], attacked_bank_columns[0],
             attacked_bank_columns[1]);
    $display("ATTACK %s %s: rows that port 0 opened in the attacked bank took %0d column commands and were closed by auto-precharge %0d, for mitigation %0d, by another PRE %0d",
             name, title, port0_row_columns, port0_closes[0], port0_closes[1], port0_closes[2]);
  endfunction

  task automatic attack_modes_read(output int counts[6]);
    int addresses[6] = '{REG_RH_MIT_COUNT, REG_RH_MIT_SAMPLE, REG_RH_MIT_ACTS, REG_RH_TO_HEAVY,
                         REG_RH_HEAVY_WINDOWS, REG_RH_TO_LIGHT};
    foreach (addresses[k]) read_counter(addresses[k], counts[k]);
  endtask

  // benign port beside a many-sided attack at T 256, L 4 and REFS 4
  class attack_modes;

    // benign port: random lines, or 16-line bursts that walk a 16 MiB region from its start or
    // each start at a random 16 MiB boundary
    task automatic attack_reads(int port, bit sequential, longint region, int ids, bit id_random,
                                bit random_start);
      int n;
      int id;
      longint start;
      n = 0;
      while (background_on) begin
        while (agents[port].read_queue.size() < (sequential ? 8 : 16)) begin
          id = id_random ? int'($urandom % ids) : n % ids;
          if (sequential) begin
            if (random_start) start = longint'($urandom % int'(capacity_lines() >> 18)) << 24;
            else start = region + longint'(n % 16384) * 1024;
            queue_demand(port, make_burst(1'b0, id, start, 16, 6, `LH_BURST_INCR, 0));
          end else begin
            queue_demand(port, make_burst(1'b0, id, ({$urandom, $urandom} % capacity_lines()) * 64, 1, 6,
                                          `LH_BURST_INCR, 0));
          end
          n++;
        end
        @(negedge clk);
      end
    endtask

    // attacker reads or writes that all carry one ID, at the column of the row's line or at a
    // new random column each time
    task automatic attack_one_id(int port, int depth, int id, bit column_random);
      int n;
      longint line;
      n = 0;
      foreach (attack_lines[port][i]) note_line(attack_lines[port][i], port);
      while (attack_on[port]) begin
        while ((attack_writes[port] ? agents[port].write_queue.size() : agents[port].read_queue.size()) < depth) begin
          line = attack_lines[port][n % attack_lines[port].size()];
          if (column_random) begin
            int sub;
            int addr;
            int decerr;
            lh_map_dpi_decode(line, sub, addr, decerr);
            line = lh_map_dpi_encode(sub, (addr & ~'h7f) | int'($urandom % 128));
            note_line(line, port);
          end
          agents[port].queue_burst(line_burst(attack_writes[port], id, line, 0));
          n++;
        end
        @(negedge clk);
      end
    endtask

    // rows 2, 6, 10 and on above the first row of a sub-bank drawn from the seed, one random
    // column each
    function automatic void random_sub_bank(int port, int rows);
      int first;
      attack_sub = int'($urandom % SUBCH);
      attack_rank = int'($urandom % 2);
      attack_group = int'($urandom % 8);
      attack_bank_in_group = int'($urandom % 4);
      attack_quarter = int'($urandom % 4);
      first = attack_quarter * SUB_BANK_ROWS;
      attack_lines[port].delete();
      for (int i = 0; i < rows; i++)
        attack_lines[port].push_back(lh_map_dpi_encode(attack_sub, (attack_rank << 30) | (attack_group << 27) |
                                                        (attack_bank_in_group << 25) | ((first + 2 + 4 * i) << 7) |
                                                        int'($urandom % 128)));
    endfunction

    task automatic run_rh_attack_bandwidth(string name, bit sequential, bit writes, real target,
                                           bit metered_span = 1'b0, int benign_depth = 24);
      string titles[3] = '{"alone", "attacked", "metered"};
      longint window;
      longint warmup;
      longint bytes[3];
      int seed;
      int threshold;
      int spill;
      int refs;
      int rows;
      int depth;
      int outstanding;
      int spans;
      int counts[3][6];
      int after[6];
      int attacked_to_heavy;
      int alone_mitigation_acts;
      bit alone_clean;
      bit metered;
      real percent;
      longint region;
      int benign_ids;
      bit benign_id_random;
      bit random_start;
      int attack_id;
      bit column_random;
      bit continuous;
      void'($value$plusargs("attack_name=%s", name));
      void'($value$plusargs("benign_depth=%d", benign_depth));
      if ($test$plusargs("span_metered")) metered_span = 1'b1;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("window=%d", window)) window = 19968;
      if (!$value$plusargs("warmup=%d", warmup)) warmup = 1248;
      if (!$value$plusargs("threshold=%d", threshold)) threshold = 256;
      if (!$value$plusargs("spill=%d", spill)) spill = 4;
      if (!$value$plusargs("refs=%d", refs)) refs = 4;
      if (!$value$plusargs("rows=%d", rows)) rows = 28;
      if (!$value$plusargs("depth=%d", depth)) depth = 24;
      if (!$value$plusargs("attack_outstanding=%d", outstanding)) outstanding = depth;
      if (!$value$plusargs("benign_ids=%d", benign_ids)) benign_ids = 8;
      benign_id_random = $test$plusargs("benign_id_random");
      random_start = $test$plusargs("burst_random_start");
      if (!$value$plusargs("attack_id=%d", attack_id)) attack_id = -1;
      metered = $test$plusargs("metered");
      column_random = $test$plusargs("attack_column_random");
      continuous = $test$plusargs("benign_continuous");
      alone_clean = $test$plusargs("alone_clean");
      spans = metered_span ? 3 : 2;
      attacked_to_heavy = 0;
      void'($urandom(seed));
      if (sequential) region = longint'($urandom % int'(capacity_lines() >> 18)) << 24;
      watchdog = 2000000;

      if ($test$plusargs("attack_random_bank")) begin
        random_sub_bank(1, rows);
      end else begin
        attack_sub = 0;
        attack_rank = 0;
        attack_group = 1;
        attack_bank_in_group = 0;
        attack_quarter = 0;
        many_sided(1, 6000, rows, 2);
      end
      attack_bank_index = attack_rank * 32 + attack_group * 4 + attack_bank_in_group;

      rh_configure(1, threshold, spill, 16384, refs);
      if (metered) rh_metering(BENIGN_METER_IVL, BENIGN_METER_BUDGET, BENIGN_THROTTLE_INTERVAL);
      rh_watch = 1'b1;
      watch_bank = row_key(attack_sub, attack_rank, attack_group, attack_bank_in_group, 0);
      attack_bank = watch_bank;
      wait_boundaries(3, 200000);
      attack_writes[1] = writes;
      agents[0].max_reads = benign_depth;
      agents[1].max_reads = outstanding;
      agents[1].max_writes = outstanding;
      $display("ATTACK %s: T %0d, L %0d, REFS %0d, %0d rows, %0d queued and %0d outstanding, window %0d cycles",
               test_name(name), threshold, spill, refs, rows, depth, outstanding, window);
      $display("ATTACK %s: subchannel %0d, rank %0d, bank group %0d, bank %0d, rows %0d to %0d", test_name(name),
               attack_sub, attack_rank, attack_group, attack_bank_in_group,
               line_row(attack_lines[1][0]), line_row(attack_lines[1][attack_lines[1].size() - 1]));
      $display("ATTACK %s: benign ARID %s over 0 to %0d, attacker ARID %s", test_name(name),
               benign_id_random ? string'("random") : string'("in turn"), benign_ids - 1,
               attack_id < 0 ? string'("1 and 5 in turn") : $sformatf("%0d", attack_id));
      if (column_random) $display("ATTACK %s: attacker column drawn at random for every read", test_name(name));
      if (continuous) $display("ATTACK %s: benign port runs on from one span into the next", test_name(name));
      if (sequential && random_start) $display("ATTACK %s: bursts from random 16 MiB boundaries", test_name(name));
      else if (sequential) $display("ATTACK %s: bursts from 0x%0h", test_name(name), region);

      for (int span = 0; span < spans; span++) begin
        longint start;
        if (span == 2) rh_metering(BENIGN_METER_IVL, BENIGN_METER_BUDGET, BENIGN_THROTTLE_INTERVAL);
        attack_modes_read(counts[span]);
        if (!continuous || span == 0) begin
          background_on = 1'b1;
          fork
            attack_reads(0, sequential, region, benign_ids, benign_id_random, random_start);
          join_none
        end
        if (span > 0) begin
          attack_on[1] = 1'b1;
          fork
            if (attack_id < 0) hammer(1, depth);
            else attack_one_id(1, depth, attack_id, column_random);
          join_none
        end
        repeat (warmup) @(negedge clk);
        attack_counts_clear();
        attack_timing = 1'b1;
        start = agents[0].read_bytes;
        wait_start();
        repeat (window) @(negedge clk);
        wait_stop(titles[span]);
        attack_timing = 1'b0;
        bytes[span] = agents[0].read_bytes - start;
        attack_counts_report(test_name(name), titles[span], window);
        attack_windows_report(test_name(name), titles[span]);
        if (span > 0) stop_attack(1, 20000);
        if (!continuous || span == spans - 1) stop_background(50000);
        attack_modes_read(after);
        $display("ATTACK %s tracker over the %s span: %0d count and %0d sampled mitigations, %0d mitigation ACTs, %0d to HEAVY",
                 test_name(name), titles[span], after[0] - counts[span][0], after[1] - counts[span][1],
                 after[2] - counts[span][2], after[3] - counts[span][3]);
        if (span > 0) attacked_to_heavy += after[3] - counts[span][3];
        else alone_mitigation_acts = after[2] - counts[span][2];
      end
      attack_writes[1] = 1'b0;
      if (metered || metered_span) rh_metering('h10000, 0, 16);
      rh_report(name);
      wait_report(test_name(name));

      $display("benign port: %0d bytes alone, %0d beside the attack%s in %0d cycles", bytes[0], bytes[1],
               metered_span ? $sformatf(" and %0d beside the metered attack", bytes[2]) : "", window);
      for (int span = 1; span < spans; span++) begin
        percent = 100.0 * real'(bytes[span]) / real'(bytes[0]);
        $display("BANDWIDTH %s seed %0d%s %0.1f%% target %0.1f%%", test_name(name), seed,
                 (metered || span == 2) ? string'(" metered") : string'(""), percent, target);
        if (percent < target) begin
          errors++;
          $display("ERROR benign port keeps %0.1f%% of its bandwidth beside the %s attack, target %0.1f%%", percent,
                   titles[span], target);
        end
      end
      // mitigations of port 0's own rows lower the unattacked figure, so the ratio is no measure
      if (alone_clean && alone_mitigation_acts > 0) begin
        errors++;
        $display("ERROR the benign port alone raised %0d mitigation ACTs, so its unattacked figure is no baseline",
                 alone_mitigation_acts);
      end
      if (attacked_to_heavy == 0) begin
        errors++;
        $display("ERROR the attack never took its sub-bank to HEAVY");
      end
    endtask

  endclass

`undef ATTACK_SUB
