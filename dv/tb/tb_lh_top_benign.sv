  // benign generators, their ACTs at the reset tracker configuration and the scaled mode
  localparam longint BenignSpan = 640000;
  localparam int BenignHugeLines = 32768;
  localparam int BenignThinnedLines = 256;
  localparam int BenignArrayPages = 128;
  localparam int BenignPageLines = 64;
  localparam int BenignHotPages = 65536;
  localparam int BenignCachedPages = 2048;
  localparam real BenignSkew = 0.99;

  import "DPI-C" function void tb_benign_acts_reset();
  import "DPI-C" function void tb_benign_acts_note(input longint cycle, input int sub, input int slot,
                                                   input longint word);
  import "DPI-C" function int tb_benign_acts_replay(input string name, input int move_on, input longint span,
                                                    input string path);

  bit benign_recording;
  longint benign_start;
  bit benign_frames[longint];

  // every ACT of the span in either slot, so an ACT out of the row slot is seen too
  always @(posedge clk)
    if (benign_recording && rst_n)
      for (int s = 0; s < SUBCH; s++) begin
        if (phy_cmd0[s][3:0] == `LH_OP_ACT)
          tb_benign_acts_note(cycle - benign_start, s, 0, longint'(phy_cmd0[s]));
        if (phy_cmd1[s][3:0] == `LH_OP_ACT)
          tb_benign_acts_note(cycle - benign_start, s, 1, longint'(phy_cmd1[s]));
      end

  // a free frame of the given size in lines, anywhere in the capacity
  function automatic longint benign_frame(longint lines);
    longint frame;
    do frame = {$urandom, $urandom} % (capacity_lines() / lines);
    while (benign_frames.exists(frame * lines));
    benign_frames[frame*lines] = 1'b1;
    return frame * lines;
  endfunction

  // benign ACT modes
  class benign_modes;

    // a thinned burst of 16 lines: column 0 of every sub and bank group of one bank, rank and row
    // of a 2 MiB page, as the map places them
    function automatic longint thinned_offset(longint page, int burst);
      int sub;
      int rank;
      int bg;
      int bank;
      int row;
      int col;
      location_of(page, sub, rank, bg, bank, row, col);
      return line_of(0, (burst / 4) % 2, 0, burst % 4, row + burst / 8, 0) - page;
    endfunction

    // triad a = b + s c over three arrays of 2 MiB pages, in 1 KiB bursts. A thinned triad
    // keeps column 0 of every row of its pages, so each row pass takes one line instead of 128.
    task automatic triad_stream(int port, bit thinned = 1'b0);
      longint pages[3][BenignArrayPages];
      longint n;
      foreach (pages[a, k]) pages[a][k] = benign_frame(BenignHugeLines);
      n = 0;
      while (background_on) begin
        while (agents[port].read_queue.size() < 8 && agents[port].write_queue.size() < 4) begin
          longint offset;
          longint page;
          if (thinned) begin
            page = (n * 16 / BenignThinnedLines) % BenignArrayPages;
            offset = thinned_offset(pages[0][page], n % (BenignThinnedLines / 16));
          end else begin
            offset = (n * 16) % BenignHugeLines;
            page = (n * 16 / BenignHugeLines) % BenignArrayPages;
          end
          queue_demand(port, make_burst(1'b0, n % 8, (pages[1][page] + offset) * 64, 16, 6, `LH_BURST_INCR, 0));
          queue_demand(port, make_burst(1'b0, (n + 4) % 8, (pages[2][page] + offset) * 64, 16, 6,
                                        `LH_BURST_INCR, 0));
          queue_demand(port, make_burst(1'b1, n % 8, (pages[0][page] + offset) * 64, 16, 6, `LH_BURST_INCR, 0));
          n++;
        end
        @(negedge clk);
      end
    endtask

    // Zipf over 4 KiB pages at random frames; the hottest pages stay in the last-level cache
    task automatic hot_page_stream(int port);
      longint pages[BenignHotPages];
      real cumulative[BenignHotPages];
      real total;
      int n;
      foreach (pages[k]) pages[k] = benign_frame(BenignPageLines);
      total = 0.0;
      for (int k = 0; k < BenignHotPages; k++) begin
        if (k >= BenignCachedPages) total += 1.0 / (real'(k + 1) ** BenignSkew);
        cumulative[k] = total;
      end
      n = 0;
      while (background_on) begin
        while (agents[port].read_queue.size() < 16 && agents[port].write_queue.size() < 8) begin
          real draw;
          int low;
          int high;
          draw = total * (real'($urandom) + 0.5) / 4294967296.0;
          low = BenignCachedPages;
          high = BenignHotPages - 1;
          while (low < high) begin
            int middle;
            middle = (low + high) / 2;
            if (cumulative[middle] < draw) low = middle + 1;
            else high = middle;
          end
          queue_demand(port, make_burst((n % 3) == 2, n % 8, (pages[low] + $urandom % BenignPageLines) * 64, 1, 6,
                                        `LH_BURST_INCR, 0));
          n++;
        end
        @(negedge clk);
      end
    endtask

    // the span after a warm-up of two intervals, then the tracker model over two real windows
    task automatic run_rh_benign_acts(string kind);
      string name;
      string path;
      longint span;
      longint read_start;
      longint write_start;
      longint bytes;
      real percent;
      name = {"rh_benign_acts_", kind};
      if (!$value$plusargs("acts_file=%s", path)) path = "";
      if (!$value$plusargs("benign_span=%d", span)) span = BenignSpan;
      watchdog = span + 200000;
      rh_watch = 1'b1;
      tb_benign_acts_reset();
      background_on = 1'b1;
      case (kind)
        "seq":
        fork
          triad_stream(0);
          triad_stream(1);
          triad_stream(2);
          triad_stream(3);
        join_none
        "random":
        fork
          random_stream(0);
          random_stream(1);
          random_stream(2);
          random_stream(3);
        join_none
        "seqbw":
        fork
          sequential_stream(0);
          sequential_stream(1);
          sequential_stream(2);
          sequential_stream(3);
        join_none
        default:
        fork
          hot_page_stream(0);
          hot_page_stream(1);
          hot_page_stream(2);
          hot_page_stream(3);
        join_none
      endcase
      repeat (2 * T_REFI_RESET) @(negedge clk);

      read_start = 0;
      write_start = 0;
      foreach (agents[p]) begin
        read_start += agents[p].read_bytes;
        write_start += agents[p].write_bytes;
      end
      benign_start = cycle;
      benign_recording = 1'b1;
      repeat (span) @(negedge clk);
      benign_recording = 1'b0;
      bytes = -read_start - write_start;
      foreach (agents[p]) bytes += agents[p].read_bytes + agents[p].write_bytes;
      percent = 100.0 * real'(bytes) / real'(span * (REDUCED ? 64 : 128));
      $display("RH %s: %0d bytes in %0d cycles, %0.1f%% of peak", test_name(name), bytes, span, percent);
      stop_background(100000);

      rh_report(name);
      if (foreign_acts != 0 || rh_mitigations != 0 || rh_mitigation_acts != 0 || rh_to_heavy != 0) begin
        errors++;
        $display("ERROR the block did tracker work at the reset configuration: %0d ACTs of other rows, %0d mitigations, %0d mitigation ACTs, %0d entries into HEAVY",
                 foreign_acts, rh_mitigations, rh_mitigation_acts, rh_to_heavy);
      end
      // the hot set and the regions of seq_bw stay where they are, so their rows are not moved
      errors += tb_benign_acts_replay(test_name(name), kind != "zipf" && kind != "seqbw", span, path);
    endtask

    // two boundaries of every rank after the apply, so that the sub-banks that the new REFS made
    // fresh HEAVY are LIGHT again at their next ACT
    task automatic wait_two_boundaries(longint limit);
      longint first[2][2];
      longint start;
      bit done;
      start = cycle;
      foreach (first[s, r]) first[s][r] = refresh_sets[s][r] / rh_window;
      do begin
        @(negedge clk);
        done = 1'b1;
        for (int s = 0; s < SUBCH; s++)
          for (int r = 0; r < (REDUCED ? 1 : 2); r++)
            if (refresh_sets[s][r] / rh_window < first[s][r] + 2) done = 1'b0;
        if (cycle - start > limit) begin
          errors++;
          $display("ERROR two window boundaries of every rank not passed within %0d cycles", limit);
          return;
        end
      end while (!done);
    endtask

    // T and L follow the window as the reset values follow the real one (L at least W / 5120, T
    // twice L), so a window of 128 refreshes of T_REFI2 gives L 16 and T 32. The window is 1/128
    // of the real one, and the thinned triad divides each row's ACTs by the 128 columns.
    task automatic run_rh_benign();
      string kinds[3] = '{"triad", "uniform random", "zipf"};
      rh_configure(1, 32, 16, 16384, 64);
      rh_watch = 1'b1;
      watchdog = cycle + 200000 + 3 * (100000 + 50000) + 50000;
      wait_two_boundaries(200000);

      for (int kind = 0; kind < 3; kind++) begin
        $display("RH %s %s generators from cycle %0d", test_name("rh_benign"), kinds[kind], cycle);
        $fflush();
        most_row_acts = 0;
        most_subbank_acts = 0;
        background_on = 1'b1;
        case (kind)
          0:
          fork
            triad_stream(0, 1'b1);
            triad_stream(1, 1'b1);
            triad_stream(2, 1'b1);
            triad_stream(3, 1'b1);
          join_none
          1:
          fork
            random_stream(0);
            random_stream(1);
            random_stream(2);
            random_stream(3);
          join_none
          default:
          fork
            hot_page_stream(0);
            hot_page_stream(1);
            hot_page_stream(2);
            hot_page_stream(3);
          join_none
        endcase
        wait_boundaries(1, 100000);
        stop_background(50000);
        $display("RH %s %s: most ACTs in one window %0d of a row, %0d of a sub-bank (T %0d, L %0d)",
                 test_name("rh_benign"), kinds[kind], most_row_acts, most_subbank_acts, 32, 16);
        $display("RH %s %0d ACTs of other rows so far", test_name("rh_benign"), foreign_acts);
        $fflush();
      end

      rh_report("rh_benign");
      if (foreign_acts != 0 || rh_mitigations != 0 || rh_mitigation_acts != 0 || rh_to_heavy != 0) begin
        errors++;
        $display("ERROR benign traffic caused tracker work: %0d ACTs of other rows, %0d mitigations, %0d mitigation ACTs, %0d entries into HEAVY",
                 foreign_acts, rh_mitigations, rh_mitigation_acts, rh_to_heavy);
      end
    endtask

  endclass
