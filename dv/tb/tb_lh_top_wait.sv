  // wait accounting of port 0's read lines. Every cycle each line in flight adds one to the
  // stage it waits in, so a stage's sum over the lines delivered is its mean wait per line.
  localparam int WAIT_BANK_W = (REDUCED ? 0 : 1) + `LH_BG_BITS + 2;
  localparam int WAIT_STAGES = 19;
  localparam string WAIT_NAMES[WAIT_STAGES] = '{
      "read table, before the split", "VOQ head, port cap", "VOQ head, read queue full", "VOQ head, other port granted",
      "VOQ head, granted", "row, bank open on another row", "row, bank held for mitigation",
      "row, bank timing", "row, rank ACT window", "row, refresh block", "row, pick lost",
      "column, line dependency", "column, rank hold", "column, bank or bus timing", "column, pick lost",
      "CAS to return", "return to R", "hold slot, bank at the port's share", "split to VOQ head"};

  bit wait_on;
  longint wait_cycles;
  longint wait_sum[2][WAIT_STAGES];
  longint wait_ar_lines;
  longint wait_r_lines;
  longint wait_r_start;
  longint wait_inserted[2];
  longint wait_heads[2];
  longint wait_cas[2];
  longint wait_returned[2];
  longint wait_port_entries[2][4];
  longint wait_port_capped[2][4];
  longint wait_acts[2];
  longint wait_mit_acts[2];
  longint wait_faw_closed[2];
  longint wait_split_lines;

  // port 0 front end, sums over the cycles of a span
  localparam int FRONT_ROWS = 9;
  longint front_sum[FRONT_ROWS];

  task automatic wait_start();
    wait_sum = '{default: 0};
    wait_cycles = 0;
    wait_r_start = wait_r_lines;
    wait_port_entries = '{default: 0};
    wait_port_capped = '{default: 0};
    wait_acts = '{default: 0};
    wait_mit_acts = '{default: 0};
    wait_faw_closed = '{default: 0};
    front_sum = '{default: 0};
    wait_on = 1'b1;
  endtask

  // running event counts of the port since reset
  always @(posedge clk)
    if (!rst_n) begin
      wait_inserted = '{default: 0};
      wait_cas = '{default: 0};
      wait_returned = '{default: 0};
      wait_ar_lines = 0;
      wait_r_lines = 0;
      wait_split_lines = 0;
    end else begin
      if (axi0.arvalid && axi0.arready) wait_ar_lines += longint'(axi0.arlen) + 1;
      if (dut.g_port[0].u_axi.rd_line_valid && dut.g_port[0].u_axi.rd_line_take) wait_split_lines++;
      if (axi0.rvalid && axi0.rready) wait_r_lines++;
    end

  // stages outside the queues, from the counts after the edge
  always @(negedge clk)
    if (rst_n && wait_on) begin
      longint in_front;
      longint in_return;
      in_front = wait_ar_lines;
      in_return = 0;
      for (int s = 0; s < SUBCH; s++) begin
        in_front -= wait_inserted[s] + wait_heads[s];
        in_return += wait_cas[s] - wait_returned[s];
      end
      wait_cycles++;
      wait_sum[0][0] += wait_ar_lines - wait_split_lines;
      wait_sum[0][18] += in_front - (wait_ar_lines - wait_split_lines);
      wait_sum[0][15] += in_return;
      for (int s = 0; s < SUBCH; s++) wait_sum[0][16] += wait_returned[s];
      wait_sum[0][16] -= wait_r_lines;

      // front end of port 0
      front_sum[0] += longint'(axi0.arvalid && !axi0.arready);
      front_sum[1] += longint'(agents[0].reads_outstanding);
      front_sum[2] += longint'(dut.g_port[0].u_axi.u_ar.count_reg);
      front_sum[3] += longint'(dut.g_port[0].u_axi.u_ar.count_reg) - longint'(agents[0].reads_outstanding);
      front_sum[4] += longint'(dut.g_port[0].u_axi.u_ar.count_reg == 7'd64);
      front_sum[5] += longint'(dut.g_port[0].u_axi.rd_line_valid && !dut.g_port[0].u_axi.rd_line_take);
      front_sum[6] += longint'(dut.g_port[0].u_axi.rd_line_valid && dut.g_port[0].u_axi.rd_room == 2'd0);
      for (int s = 0; s < SUBCH; s++)
        front_sum[7+s] += longint'(dut.g_port[0].u_axi.u_rob.free_count_reg[s]);
    end

  for (genvar s = 0; s < SUBCH; s++) begin : g_wait
    always @(posedge clk)
      if (rst_n) begin
        int bank;
        int stage;
        int rank;
        wait_heads[s] = longint'(dut.g_sub[s].u_subch.u_sched.rd_voq_valid[0] &&
                                 !dut.g_sub[s].u_subch.u_sched.rd_voq_ready[0]) +
            longint'(dut.g_sub[s].u_subch.u_sched.u_ins.g_hold[0].hold_count_reg);
        if (dut.g_sub[s].u_subch.u_sched.rd_insert && dut.g_sub[s].u_subch.u_sched.rd_insert_port == 2'd0)
          wait_inserted[s]++;
        if (dut.g_sub[s].u_subch.u_sched.rq_take && !dut.g_sub[s].u_subch.u_sched.rq_cas_scrub &&
            dut.g_sub[s].u_subch.u_sched.rq_cas_port == 2'd0)
          wait_cas[s]++;
        if (dut.g_sub[s].u_subch.ret_valid && dut.g_sub[s].u_subch.ret_port == 2'd0) wait_returned[s]++;
        if (wait_on) begin
          // VOQ head
          if (dut.g_sub[s].u_subch.u_sched.rd_voq_valid[0]) begin
            if (dut.g_sub[s].u_subch.u_sched.rd_voq_ready[0]) stage = 4;
            else if (dut.g_sub[s].u_subch.u_sched.rq_port_count[6:0] >=
                     dut.g_sub[s].u_subch.u_sched.cfg_port_cap_rd) stage = 1;
            else if (dut.g_sub[s].u_subch.u_sched.rq_full) stage = 2;
            else stage = 3;
            wait_sum[s][stage]++;
          end
          wait_sum[s][17] += longint'(dut.g_sub[s].u_subch.u_sched.u_ins.g_hold[0].hold_count_reg);

          // queue entries of the port
          for (int i = 0; i < `LH_RQ_DEPTH; i++)
            if (dut.g_sub[s].u_subch.u_sched.u_rq.valid_reg[i] && !dut.g_sub[s].u_subch.u_sched.u_rq.scrub_reg[i] &&
                dut.g_sub[s].u_subch.u_sched.u_rq.port_reg[i] == 2'd0) begin
              bank = int'(dut.g_sub[s].u_subch.u_sched.u_rq.addr_reg[i][`LH_A_BANK+:WAIT_BANK_W]);
              rank = REDUCED ? 0 : bank / `LH_BANKS;
              if (!dut.g_sub[s].u_subch.u_sched.u_rq.hit_reg[i]) begin
                if (dut.g_sub[s].u_subch.bank_open[bank]) stage = 5;
                else if (dut.g_sub[s].u_subch.bank_hold[bank] || dut.g_sub[s].u_subch.bank_busy[bank]) stage = 6;
                else if (!dut.g_sub[s].u_subch.u_bank.act_ready[bank]) stage = 7;
                else if (!dut.g_sub[s].u_subch.act_ok[bank]) stage = 8;
                else if (!dut.g_sub[s].u_subch.u_sched.act_allowed[bank]) stage = 9;
                else stage = 10;
              end else begin
                if (dut.g_sub[s].u_subch.u_sched.u_rq.wdep_reg[i] || dut.g_sub[s].u_subch.u_sched.u_rq.rdep_reg[i])
                  stage = 11;
                else if (dut.g_sub[s].u_subch.u_sched.rank_hold[rank]) stage = 12;
                else if (!dut.g_sub[s].u_subch.u_sched.rd_allowed[bank]) stage = 13;
                else stage = 14;
              end
              wait_sum[s][stage]++;
            end

          // context: queue share of every port, ACTs and the ACT window of rank 0
          for (int p = 0; p < 4; p++) begin
            wait_port_entries[s][p] += dut.g_sub[s].u_subch.u_sched.rq_port_count[p*7+:7];
            if (dut.g_sub[s].u_subch.u_sched.rq_port_count[p*7+:7] >= dut.g_sub[s].u_subch.u_sched.cfg_port_cap_rd)
              wait_port_capped[s][p]++;
          end
          if (dut.g_sub[s].u_subch.cmd0[3:0] == `LH_OP_ACT) begin
            wait_acts[s]++;
            if (dut.g_sub[s].u_subch.cmd0_mit) wait_mit_acts[s]++;
          end
          if (!dut.g_sub[s].u_subch.u_bank.faw_ok[0]) wait_faw_closed[s]++;
        end
      end
  end

  // one column of the report per measured span
  string wait_titles[$];
  real wait_columns[$][WAIT_STAGES + 6 + FRONT_ROWS];

  task automatic wait_stop(string title);
    real column[WAIT_STAGES + 6 + FRONT_ROWS];
    real lines;
    wait_on = 1'b0;
    lines = real'(wait_r_lines - wait_r_start);
    if (lines < 1.0) lines = 1.0;
    column = '{default: 0.0};
    for (int k = 0; k < WAIT_STAGES; k++)
      for (int s = 0; s < SUBCH; s++) column[k] += real'(wait_sum[s][k]) / lines;
    column[WAIT_STAGES] = real'(wait_port_entries[0][0]) / real'(wait_cycles);
    column[WAIT_STAGES + 1] = real'(wait_port_entries[0][1]) / real'(wait_cycles);
    column[WAIT_STAGES + 2] = 100.0 * real'(wait_port_capped[0][1]) / real'(wait_cycles);
    column[WAIT_STAGES + 3] = 1000.0 * real'(wait_acts[0] - wait_mit_acts[0]) / real'(wait_cycles);
    column[WAIT_STAGES + 4] = 1000.0 * real'(wait_mit_acts[0]) / real'(wait_cycles);
    column[WAIT_STAGES + 5] = 100.0 * real'(wait_faw_closed[0]) / real'(wait_cycles);
    for (int k = 0; k < FRONT_ROWS; k++) begin
      column[WAIT_STAGES + 6 + k] = real'(front_sum[k]) / real'(wait_cycles);
      if (k == 0 || k == 4 || k == 5 || k == 6) column[WAIT_STAGES + 6 + k] *= 100.0;
    end
    wait_titles.push_back(title);
    wait_columns.push_back(column);
  endtask

  // mean cycles per line of port 0 in each stage, then the state of subchannel 0
  function automatic void wait_report(string name);
    string extra[6 + FRONT_ROWS] = '{
        "subchannel 0 read queue, port 0 entries", "subchannel 0 read queue, port 1 entries",
        "subchannel 0, port 1 at its cap (% of cycles)", "subchannel 0 demand ACTs per 1000 cycles",
        "subchannel 0 mitigation ACTs per 1000 cycles", "subchannel 0 rank 0 T_FAW closed (% of cycles)",
        "port 0 AR waiting (% of cycles)", "port 0 reads outstanding at the master",
        "port 0 read table entries", "port 0 table entries delivered, not freed",
        "port 0 read table full (% of cycles)", "port 0 split line waiting (% of cycles)",
        "port 0 split line without room (% of cycles)", "port 0 ROB free slots, subchannel 0",
        "port 0 ROB free slots, subchannel 1"};
    string line;
    real total;
    line = $sformatf("WAIT %s %-46s", name, "stage");
    foreach (wait_titles[c]) line = {line, $sformatf(" %12s", wait_titles[c])};
    $display("%s", line);
    for (int k = 0; k < WAIT_STAGES + 6 + FRONT_ROWS; k++) begin
      line = $sformatf("WAIT %s %-46s", name, k < WAIT_STAGES ? WAIT_NAMES[k] : extra[k - WAIT_STAGES]);
      foreach (wait_columns[c]) line = {line, $sformatf(" %12.2f", wait_columns[c][k])};
      $display("%s", line);
      if (k == WAIT_STAGES - 1) begin
        line = $sformatf("WAIT %s %-46s", name, "total");
        foreach (wait_columns[c]) begin
          total = 0.0;
          for (int j = 0; j < WAIT_STAGES; j++) total += wait_columns[c][j];
          line = {line, $sformatf(" %12.2f", total)};
        end
        $display("%s", line);
      end
    end
  endfunction
