  // write burst monitor, every WR owes one burst at the WL of its own cycle
  longint lat_now = 0;
  longint lat_burst_due[$];
  int lat_wr_count = 0;
  int lat_burst_count = 0;
  int lat_applies = 0;
  int lat_rl_active = RL;
  int lat_wl_active = WL;

  always @(posedge clk) begin
    if (!rst_n) begin
      lat_burst_due.delete();
    end else begin
      if (m_phy_wdata_valid) begin
        if (lat_burst_due.size() > 0 && lat_burst_due[0] == lat_now) begin
          void'(lat_burst_due.pop_front());
          lat_burst_count++;
        end else begin
          fail($sformatf("write burst in cycle %0d with no WR due (WL %0d)", lat_now, cfg_lat_wl));
        end
      end
      while (lat_burst_due.size() > 0 && lat_burst_due[0] <= lat_now) begin
        fail($sformatf("write burst due in cycle %0d missing", lat_burst_due[0]));
        void'(lat_burst_due.pop_front());
      end
      if (m_phy_cmd1[`LH_C_OP+:4] == `LH_OP_WR || m_phy_cmd1[`LH_C_OP+:4] == `LH_OP_WRA) begin
        lat_burst_due.push_back(lat_now + longint'(cfg_lat_wl));
        lat_wr_count++;
      end
    end
    lat_now++;
  end

  // Quiescence as the block sees it, with every read returned to its port, or as the
  // subchannel alone sees it.
  function automatic bit lat_quiescent(bit subchannel_only);
    for (int p = 0; p < PORTS; p++)
      if (rd_pending[p].size() != 0 || wr_pending[p].size() != 0 || rd_head[p] != null ||
          wr_head[p] != null)
        return 1'b0;
    if (subchannel_only) return idle;
    return reads_open == 0 && partials_open == 0 && idle;
  endfunction

  // A timing apply as the register block performs it: the new values are active two cycles
  // after the first quiescent cycle, plus a chosen delay.
  task automatic lat_apply(int rl, int wl, int delay, bit subchannel_only = 1'b0);
    int waited;
    waited = 0;
    while (!lat_quiescent(subchannel_only)) begin
      tick();
      waited++;
      if (waited > 2000) begin
        fail($sformatf("apply of RL %0d WL %0d: no quiescence after %0d cycles (idle %0b, flight %0d)",
                       rl, wl, waited, idle, dut.wr_flight_reg));
        return;
      end
    end
    tick(2 + delay);
    cfg_lat_rl = 6'(rl);
    cfg_lat_wl = 6'(wl);
    dram.set_latency(rl, wl);
    lat_rl_active = rl;
    lat_wl_active = wl;
    lat_applies++;
    if (trace) $display("apply %0d: RL %0d WL %0d at cycle %0d", lat_applies, rl, wl, cycle);
  endtask

  // some traffic on every port at the active latency, drained and checked
  task automatic lat_traffic(string what);
    run_random(10, 12, 4, 1'b1, 3);
    drain(what, 20000);
  endtask

  // One full-line write, and the apply requested three cycles after its WR or WRA, so the
  // apply lands as soon as its burst has left.
  task automatic lat_write_then_apply(int rl, int wl, int delay, int index);
    tb_write w;
    w = add_write(index % PORTS, make_addr(index % RANKS, index % BGS, index % 4, 40 + index, index),
                  0, 1'b0, random_line(), '1);
    while (w.issue < 0) tick();
    tick(3);
    lat_apply(rl, wl, delay);
  endtask

  // the same with a read of the written line behind the write
  task automatic lat_read_then_apply(int rl, int wl, int delay, int index, bit late);
    tb_write w;
    tb_read r;
    addr_t a;
    a = make_addr(index % RANKS, (index + 3) % BGS, index % 4, 80 + index, 2 * index);
    w = add_write(index % PORTS, a, 0, 1'b0, random_line(), '1);
    r = add_read((index + 1) % PORTS, a, 0);
    wait_read_inserted(r);
    if (late) dram.phy_fault_at_read(PHY_LATE, dram.reads_issued());
    while (r.issue < 0) tick();
    tick(3);
    lat_apply(rl, wl, delay);
  endtask

  function automatic void lat_report(string what);
    $display("%s: %0d applies, %0d WRs, %0d bursts, %0d PHY errors, final RL %0d WL %0d", what,
             lat_applies, lat_wr_count, lat_burst_count, phy_err_count, lat_rl_active,
             lat_wl_active);
    if (lat_burst_due.size() != 0) fail($sformatf("%0d write bursts still owed", lat_burst_due.size()));
    if (lat_burst_count != lat_wr_count)
      fail($sformatf("%0d bursts for %0d WRs", lat_burst_count, lat_wr_count));
    if (dut.wr_flight_reg != 0) fail($sformatf("write flight count %0d at the end", dut.wr_flight_reg));
  endfunction

  // WL raised and lowered by applies that follow a write burst out of the phy
  task automatic mode_wl_apply();
    int wls[] = '{12, 16, 8, 12, 6, 5, 4, 16, 9, 4, 13, 8};
    lat_traffic("wl_apply reset latency");
    foreach (wls[i]) begin
      lat_write_then_apply(RL, wls[i], i % 3, i);
      lat_traffic($sformatf("wl_apply WL %0d", wls[i]));
      if (errors != 0) break;
    end
    lat_apply(RL, WL, 0);
    lat_traffic("wl_apply back at reset latency");
    lat_report("wl_apply");
    if (lat_applies != wls.size() + 1) fail("an apply did not complete");
  endtask

  // RL raised and lowered, with WL at times, by applies that follow a read, some of whose
  // bursts come late so that the apply lands in the phy's error recovery
  task automatic mode_rl_apply();
    int rls[] = '{14, 30, 6, 10, 3, 12, 20, 4};
    int wls[] = '{12, 8, 8, 16, 4, 6, 12, 8};
    int late_count;
    phy_mode = 1'b1;
    late_count = 0;
    lat_traffic("rl_apply reset latency");
    foreach (rls[i]) begin
      lat_read_then_apply(rls[i], wls[i], i % 3, i, i % 2 == 1);
      if (i % 2 == 1) late_count++;
      lat_traffic($sformatf("rl_apply RL %0d WL %0d", rls[i], wls[i]));
      if (errors != 0) break;
    end
    lat_apply(RL, WL, 0);
    lat_traffic("rl_apply back at reset latency");
    lat_report("rl_apply");
    if (lat_applies != rls.size() + 1) fail("an apply did not complete");
    if (phy_err_count != late_count)
      fail($sformatf("%0d PHY read errors reported, %0d late bursts injected", phy_err_count,
                     late_count));
  endtask

  // RL lowered by an apply that waits only for the subchannel's own idle while a read at the
  // old RL is still in flight, then a stream of reads at the new RL around that read's burst
  task automatic mode_rl_inflight();
    tb_read r;
    int rls[] = '{30, 3, 40, 6, 24, 2};
    lat_apply(30, WL, 0);
    lat_traffic("rl_inflight RL 30");
    for (int round = 0; round < 3; round++) begin
      r = add_read(0, make_addr(0, 0, 0, 200 + round, round), 0);
      while (r.issue < 0) tick();
      lat_apply(rls[2 * round + 1], WL, round, 1'b1);
      for (int i = 0; i < 48; i++)
        void'(add_read(i % PORTS, make_addr(i % RANKS, i % BGS, (i / BGS) % 4, 300 + round, i), 0));
      drain($sformatf("rl_inflight round %0d", round), 20000);
      if (errors != 0) break;
      if (round < 2) begin
        lat_apply(rls[2 * round + 2], WL, 0);
        lat_traffic($sformatf("rl_inflight RL %0d", rls[2 * round + 2]));
      end
    end
    lat_apply(RL, WL, 0);
    lat_traffic("rl_inflight back at reset latency");
    lat_report("rl_inflight");
    if (lat_applies != 7) fail("an apply did not complete");
  endtask
