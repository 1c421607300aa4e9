  // rows opened for one mode and the bus turning to the other before their column command

  int knob;
  bit cas_watch;
  int cas_gap_limit;
  longint cas_gap_worst;

  function automatic bit work_queued();
    if (reads_open != 0 || partials_open != 0) return 1'b1;
    foreach (all_writes[i])
      if (all_writes[i].ins >= 0 && all_writes[i].issue < 0 && all_writes[i].state != W_DROPPED)
        return 1'b1;
    return 1'b0;
  endfunction

  // longest run of cycles with queued work and no column command
  task automatic cas_gap_monitor();
    longint seen;
    longint last;
    bit reported;
    seen = cas_count;
    last = cycle;
    reported = 1'b0;
    cas_gap_worst = 0;
    while (cas_watch) begin
      tick();
      if (cas_count != seen || !work_queued()) begin
        seen = cas_count;
        last = cycle;
      end else begin
        if (cycle - last > cas_gap_worst) cas_gap_worst = cycle - last;
        if (cycle - last > cas_gap_limit && !reported) begin
          fail($sformatf("%0d cycles with queued work and no column command (%0d ACTs so far)",
                         cas_gap_limit, act_count));
          reported = 1'b1;
        end
      end
    end
  endtask

  task automatic mode_idle_close_run();
    longint start_acts;
    longint start_cas;
    longint stop;
    cas_gap_limit = 2000;
    cas_watch = 1'b1;
    fork
      cas_gap_monitor();
    join_none
    run_random(75, 0, 16, 1'b1, 0);
    stop = cycle;
    start_acts = act_count;
    start_cas = cas_count;
    drain("idle_close_run", 20000);
    cas_watch = 1'b0;
    tick(2);
    $display("idle_close_run: last line queued at %0d, %0d ACTs and %0d column commands after it, longest gap %0d cycles",
             stop, act_count - start_acts, cas_count - start_cas, cas_gap_worst);
  endtask

  task automatic mode_slow_timing();
    int hung;
    hung = 0;
    for (int round = 1; round <= 4; round++) begin
      longint start;
      int errors_before;
      void'($urandom(round));
      start = cycle;
      errors_before = errors;
      for (int p = 0; p < PORTS; p++) begin
        addr_t a;
        int col;
        col = 2 * $urandom_range(63);
        a = make_addr($urandom_range(RANKS - 1), $urandom_range(BGS - 1), $urandom_range(3),
                      $urandom_range(4095), col);
        void'(add_write(p, a, random_class(), 1'b0, random_line(), '1));
        a[`LH_A_ROW-1:`LH_A_COL] = `LH_COL_W'(col + 1);
        void'(add_write(p, a, random_class(), 1'b0, random_line(), '1));
        col = 2 * $urandom_range(63);
        a = make_addr($urandom_range(RANKS - 1), $urandom_range(BGS - 1), $urandom_range(3),
                      $urandom_range(4095), col);
        void'(add_read(p, a, random_class()));
        a[`LH_A_ROW-1:`LH_A_COL] = `LH_COL_W'(col + 1);
        void'(add_read(p, a, random_class()));
      end
      drain($sformatf("slow_timing seed %0d", round), 12000);
      if (errors != errors_before) begin
        $display("slow_timing seed %0d: no drain within 12000 cycles", round);
        hung++;
        break;
      end
      $display("slow_timing seed %0d: 16 lines done in %0d cycles", round, cycle - start);
    end
    if (hung != 0) fail("slow_timing: a seed did not complete, later seeds not run");
  endtask

  // The aged read misses row 10 while writes stream to it, and the aged write misses row 20
  // while reads stream to it. Each stream keeps its row busy with hits of the other mode.
  task automatic stream_port(int port, bit writes, int row, int count);
    for (int i = 0; i < count; i++) begin
      addr_t a;
      wait_room(port, 4);
      a = make_addr(0, 0, 0, row, i % 64);
      if (writes) void'(add_write(port, a, 0, 1'b0, random_line(), '1));
      else void'(add_read(port, a, 0));
    end
  endtask

  // ACTs of the two aged rows of bank 0 of bank group 0, rank 0
  bit pair_watch;
  int pair_acts[2];

  always @(posedge clk)
    if (rst_n && pair_watch && m_phy_cmd0[`LH_C_PHASE-1:`LH_C_OP] == `LH_OP_ACT && m_phy_cmd0[`LH_C_RANK] == 0 &&
        m_phy_cmd0[`LH_C_BANK-1:`LH_C_BG] == 0 && m_phy_cmd0[`LH_C_ROW-1:`LH_C_BANK] == 0) begin
      if (m_phy_cmd0[`LH_C_COL-1:`LH_C_ROW] == 10) pair_acts[0]++;
      if (m_phy_cmd0[`LH_C_COL-1:`LH_C_ROW] == 20) pair_acts[1]++;
    end

  longint streams_end;

  function automatic void stream_done();
    if (ports_done == 0) streams_end = cycle;
    ports_done++;
  endfunction

  // +offset sets the stream cycles before the first pair, +pairs the number of pairs in turn,
  // +writers 2 adds port 1 to the writes of row 10, +stream the lines of each stream and
  // +limit the wait allowed to an aged request. +turnaround sets T_WTR_S, T_WTR_L and T_RTW. A
  // turnaround longer than the rank run keeps the bus away from the opener's kind while the
  // other kind streams hits to its row.
  task automatic mode_aged_pair();
    int offset;
    int pairs;
    int writers;
    int streams;
    int stream_lines;
    int limit;
    int turnaround;
    if (!$value$plusargs("offset=%d", offset)) offset = 300;
    if (!$value$plusargs("pairs=%d", pairs)) pairs = 6;
    if (!$value$plusargs("writers=%d", writers)) writers = 1;
    if (!$value$plusargs("stream=%d", stream_lines)) stream_lines = 1500;
    if (!$value$plusargs("limit=%d", limit)) limit = 2000;
    if ($value$plusargs("turnaround=%d", turnaround)) begin
      cfg_t_wtr_s = 8'(turnaround);
      cfg_t_wtr_l = 8'(turnaround);
      cfg_t_rtw = 8'(turnaround);
    end
    $display("aged_pair: AGE_CAP %0d, RANK_RUN %0d, T_RCD %0d, T_WTR_L %0d, T_RTW %0d", cfg_age_cap, cfg_rank_run,
             cfg_t_rcd, cfg_t_wtr_l, cfg_t_rtw);
    streams = writers + 1;
    ports_done = 0;
    streams_end = -1;
    pair_watch = 1'b1;
    fork
      begin
        stream_port(2, 1'b1, 10, stream_lines);
        stream_done();
      end
      begin
        stream_port(3, 1'b0, 20, stream_lines);
        stream_done();
      end
      if (writers > 1) begin
        stream_port(1, 1'b1, 10, stream_lines);
        stream_done();
      end
    join_none
    tick(offset);
    for (int k = 0; k < pairs && ports_done == 0; k++) begin
      tb_read aged_read;
      tb_write aged_write;
      longint read_wait;
      longint write_wait;
      aged_read = add_read(0, make_addr(0, 0, 0, 10, 64 + k), 0);
      aged_write = add_write(1, make_addr(0, 0, 0, 20, 96 + k), 0, 1'b0, random_line(), '1);
      wait_read_inserted(aged_read);
      wait_write_inserted(aged_write);
      pair_acts = '{0, 0};
      while ((aged_read.issue < 0 || aged_write.issue < 0) &&
             cycle <= aged_read.ins + limit && cycle <= aged_write.ins + limit)
        tick();
      read_wait = aged_read.issue < 0 ? -1 : aged_read.issue - aged_read.ins;
      write_wait = aged_write.issue < 0 ? -1 : aged_write.issue - aged_write.ins;
      $display("aged_pair %0d: read inserted %0d RD after %0d cycles, write inserted %0d WR after %0d cycles (-1: none within %0d), %0d ACTs of row 10 and %0d of row 20, %0d streams done",
               k, aged_read.ins, read_wait, aged_write.ins, write_wait, limit, pair_acts[0], pair_acts[1],
               ports_done);
      if (read_wait < 0 || read_wait > limit)
        fail($sformatf("aged_pair %0d: the aged read had no RD within %0d cycles", k, limit));
      if (write_wait < 0 || write_wait > limit)
        fail($sformatf("aged_pair %0d: the aged write had no WR within %0d cycles", k, limit));

      // served only once a stream ran out, so a longer stream would hold it without limit
      if (streams_end >= 0 && aged_read.issue > streams_end)
        fail($sformatf("aged_pair %0d: the aged read had its RD only after a stream ended in cycle %0d", k,
                       streams_end));
      if (streams_end >= 0 && aged_write.issue > streams_end)
        fail($sformatf("aged_pair %0d: the aged write had its WR only after a stream ended in cycle %0d", k,
                       streams_end));
      if (errors != 0) return;
      tick(37 * k);
    end
    pair_watch = 1'b0;
    while (ports_done < streams) tick();
    drain("aged_pair", 20000);
  endtask
