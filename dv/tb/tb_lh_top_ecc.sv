  import "DPI-C" function void lh_ras_reset(input int reduced);
  import "DPI-C" function void lh_ras_apb_write(input longint at_cycle, input int addr, input int data);
  import "DPI-C" function int lh_ras_burst(input longint at_cycle, input int sub, input int rank,
                                           input int bg, input int bank, input int row, input int col,
                                           input int source, input bit [639:0] burst,
                                           output bit [511:0] line, output int device);
  import "DPI-C" function longint lh_ras_reg(input int addr);
  import "DPI-C" function int lh_ras_irq();
  import "DPI-C" function int lh_ras_mark(input int sub, input int rank);
  import "DPI-C" function int lh_ras_events();

  localparam int RANKS = `LH_RANKS;
  localparam int BGS = `LH_BGS;
  localparam int RAS_CLEAN = 0;
  localparam int RAS_CE = 1;
  localparam int RAS_EC = 2;
  localparam int RAS_UE = 3;
  localparam int RAS_IRQ_MASK = 'h7003;
  localparam int SOURCE_DEMAND = 0;
  localparam int SOURCE_MERGE = 1;
  localparam int SOURCE_SCRUB = 2;
  localparam int DEVICE_NONE = 15;

  int ras_irq_bits[5] = '{0, 1, 12, 13, 14};

  // burst monitor: the ras model sees every apb write and read burst of a cycle
  bit ras_on;
  int ras_source;
  longint ras_last_burst;
  longint ras_outcomes[4];
  int ras_line_outcome[longint];
  bit [511:0] ras_line_data[longint];

  function automatic longint rdata_key(int sub);
`ifndef LH_REDUCED
    if (sub == 1) return dram1.rdata_key;
`endif
    return dram0.rdata_key;
  endfunction

  function automatic void ras_note_burst(int sub);
    longint key;
    int rank;
    int bg;
    int bank;
    int row;
    int col;
    int outcome;
    int device;
    int addr;
    longint line;
    bit [511:0] data;
    key = rdata_key(sub);
    ras_last_burst = cycle;
    if (key < 0) begin
      errors++;
      $display("ERROR subchannel %0d: read burst at cycle %0d with no read behind it", sub, cycle);
      return;
    end
    rank = int'((key >> 28) & 1);
    bg = int'((key >> 25) & 7);
    bank = int'((key >> 23) & 3);
    row = int'((key >> 7) & 16'hffff);
    col = int'(key & 7'h7f);
    outcome = lh_ras_burst(cycle, sub, rank, bg, bank, row, col, ras_source, phy_rdata[sub], data, device);
    addr = (rank << 30) | (bg << 27) | (bank << 25) | (row << 7) | col;
    line = lh_map_dpi_encode(sub, addr);
    ras_outcomes[outcome]++;
    ras_line_outcome[line] = outcome;
    ras_line_data[line] = data;
    lh_mem_poison(line, outcome == RAS_UE);
  endfunction

  always @(posedge clk)
    if (ras_on) begin
      if (!rst_n) begin
        lh_ras_reset(REDUCED);
      end else begin
        if (s_apb_psel && s_apb_penable && !s_apb_pready && s_apb_pwrite && s_apb_pstrb == 4'hf)
          lh_ras_apb_write(cycle, int'(s_apb_paddr), s_apb_pwdata);
        for (int s = 0; s < SUBCH; s++) if (phy_rdata_valid[s]) ras_note_burst(s);
      end
    end

  task automatic ras_start();
    lh_ras_reset(REDUCED);
    ras_source = SOURCE_DEMAND;
    ras_last_burst = 0;
    ras_outcomes = '{default: 0};
    ras_on = 1'b1;
  endtask

  // locations
  function automatic longint line_of(int sub, int rank, int bg, int bank, int row, int col);
    return lh_map_dpi_encode(sub, (rank << 30) | (bg << 27) | (bank << 25) | ((row & 16'hffff) << 7) |
                                      (col & 7'h7f));
  endfunction

  function automatic void location_of(longint line, output int sub, output int rank, output int bg,
                                      output int bank, output int row, output int col);
    int addr;
    int decerr;
    lh_map_dpi_decode(line, sub, addr, decerr);
    rank = (addr >> 30) & 1;
    bg = (addr >> 27) & 7;
    bank = (addr >> 25) & 3;
    row = (addr >> 7) & 16'hffff;
    col = addr & 7'h7f;
  endfunction

  function automatic int mark_register(int sub);
    return sub == 0 ? `LH_REG_MARK0 : `LH_REG_MARK1;
  endfunction

  // device model hooks by subchannel
  function automatic void fault_rank(int sub, int kind, int percent, int device, logic [3:0] value,
                                     int rank);
    if (sub == 0) dram0.fault_device(kind, percent, device, value, rank, -1, -1, 0, 65535);
`ifndef LH_REDUCED
    else dram1.fault_device(kind, percent, device, value, rank, -1, -1, 0, 65535);
`endif
  endfunction

  function automatic void clear_faults();
    dram0.clear_device_faults();
    dram0.clear_one_shots();
`ifndef LH_REDUCED
    dram1.clear_device_faults();
    dram1.clear_one_shots();
`endif
  endfunction

  function automatic void one_shot(longint line, int codeword, int device, logic [7:0] mask);
    int sub;
    int rank;
    int bg;
    int bank;
    int row;
    int col;
    location_of(line, sub, rank, bg, bank, row, col);
    if (sub == 0) dram0.one_shot_error(rank, bg, bank, row, col, codeword, device, mask);
`ifndef LH_REDUCED
    else dram1.one_shot_error(rank, bg, bank, row, col, codeword, device, mask);
`endif
  endfunction

  function automatic int one_shots_left();
    int total;
    total = dram0.one_shots_armed();
`ifndef LH_REDUCED
    total += dram1.one_shots_armed();
`endif
    return total;
  endfunction

  function automatic longint dram_commands(longint line, bit is_write);
    int sub;
    int rank;
    int bg;
    int bank;
    int row;
    int col;
    location_of(line, sub, rank, bg, bank, row, col);
`ifndef LH_REDUCED
    if (sub == 1)
      return is_write ? dram1.write_commands_at(rank, bg, bank, row, col) :
          dram1.read_commands_at(rank, bg, bank, row, col);
`endif
    return is_write ? dram0.write_commands_at(rank, bg, bank, row, col) :
        dram0.read_commands_at(rank, bg, bank, row, col);
  endfunction

  function automatic bit dram_peek(longint line, output burst_t stored);
    int sub;
    int rank;
    int bg;
    int bank;
    int row;
    int col;
    location_of(line, sub, rank, bg, bank, row, col);
`ifndef LH_REDUCED
    if (sub == 1) return dram1.peek(rank, bg, bank, row, col, stored);
`endif
    return dram0.peek(rank, bg, bank, row, col, stored);
  endfunction

  // a stored error in one device of every codeword, corrected. With a second device, codeword 0 holds
  // that device's error instead, so the codewords locate two devices and the burst is uncorrectable.
  // Two wrong symbols in one codeword would give the same syndromes in every codeword and could be
  // miscorrected.
  function automatic void store_error(longint line, int device, int second_device);
    int sub;
    int rank;
    int bg;
    int bank;
    int row;
    int col;
    burst_t mask;
    burst_t stored;
    location_of(line, sub, rank, bg, bank, row, col);
    mask = '0;
    for (int k = 0; k < 8; k++)
      mask[2*k*`LH_BEAT_W+((k == 0 && second_device >= 0) ? second_device : device)*4+:4] = 4'h6;
    if (sub == 0) dram0.flip_bits(rank, bg, bank, row, col, mask);
`ifndef LH_REDUCED
    else dram1.flip_bits(rank, bg, bank, row, col, mask);
`endif
    void'(dram_peek(line, stored));
    if (lh_ecc_check(stored) != (second_device >= 0 ? 2 : 1)) begin
      errors++;
      $display("ERROR stored error pattern on line %h decodes as %0d", line, lh_ecc_check(stored));
    end
  endfunction

  // mark of the rank that holds a line
  task automatic mark_line(longint line, int device);
    int sub;
    int rank;
    int bg;
    int bank;
    int row;
    int col;
    location_of(line, sub, rank, bg, bank, row, col);
    apb_set(mark_register(sub), (1 | (device << 4)) << (8 * rank));
  endtask

  // the last fault that reached a read return, as a line and device
  function automatic void last_injection(int sub, output longint line, output int device);
    longint at_cycle;
    longint key;
    int kind;
    int count;
    line = -1;
    device = -1;
`ifndef LH_REDUCED
    if (sub == 1) begin
      count = dram1.injection_count();
      if (count == 0) return;
      dram1.injection_at(count - 1, at_cycle, key, kind, device);
    end else
`endif
    begin
      count = dram0.injection_count();
      if (count == 0) return;
      dram0.injection_at(count - 1, at_cycle, key, kind, device);
    end
    line = line_of(sub, int'((key >> 28) & 1), int'((key >> 25) & 7), int'((key >> 23) & 3),
                   int'((key >> 7) & 16'hffff), int'(key & 7'h7f));
  endfunction

  // register checks against the ras model, made with no burst in the last eight cycles
  task automatic apb_check(int addr, int expected, string what);
    int value;
    apb_read(addr, value);
    if (value != expected) begin
      errors++;
      $display("ERROR %s: register %03h reads %08h, expected %08h", what, addr, value, expected);
    end
  endtask

  task automatic ras_check(string what);
    int registers[$];
    int status;
    longint last_burst;
    registers = '{`LH_REG_ECC_CE0, `LH_REG_ECC_UE0, `LH_REG_ECC_CE1, `LH_REG_ECC_UE1, `LH_REG_ECC_EC0,
                  `LH_REG_ECC_EC1, `LH_REG_MARK0, `LH_REG_MARK1, `LH_REG_MARK_CFG, `LH_REG_LOG_STATUS,
                  `LH_REG_LOG_FIRST_INFO, `LH_REG_LOG_FIRST_ROW, `LH_REG_LOG_LATEST_INFO,
                  `LH_REG_LOG_LATEST_ROW};
    while (cycle - ras_last_burst < 8) @(negedge clk);
    last_burst = ras_last_burst;
    foreach (registers[i]) apb_check(registers[i], int'(lh_ras_reg(registers[i])), what);
    apb_read(`LH_REG_IRQ_STATUS, status);
    if ((status & RAS_IRQ_MASK) != lh_ras_irq()) begin
      errors++;
      $display("ERROR %s: IRQ_STATUS %08h, expected %04h in bits %04h", what, status, lh_ras_irq(), RAS_IRQ_MASK);
    end
    if (irq != (status != 0)) begin
      errors++;
      $display("ERROR %s: irq %0d with IRQ_STATUS %08h and no bit masked", what, irq, status);
    end
    if (ras_last_burst != last_burst) begin
      errors++;
      $display("ERROR %s: a read burst arrived during the register check", what);
    end
    $display("%s: %0d clean, %0d corrected, %0d erasure-corrected, %0d uncorrectable bursts", what,
             ras_outcomes[RAS_CLEAN], ras_outcomes[RAS_CE], ras_outcomes[RAS_EC], ras_outcomes[RAS_UE]);
  endtask

  // one log record against a location from the map model and a device from the fault
  task automatic check_log_record(bit first, int kind, int source, longint line, int device, string what);
    int info;
    int row_value;
    int sub;
    int rank;
    int bg;
    int bank;
    int row;
    int col;
    int expected;
    location_of(line, sub, rank, bg, bank, row, col);
    expected = kind | (source << 2) | (sub << 4) | (rank << 5) | (device << 8) | (bg << 12) | (bank << 16) |
        (col << 24);
    apb_read(first ? `LH_REG_LOG_FIRST_INFO : `LH_REG_LOG_LATEST_INFO, info);
    apb_read(first ? `LH_REG_LOG_FIRST_ROW : `LH_REG_LOG_LATEST_ROW, row_value);
    if (info != expected || row_value != row) begin
      errors++;
      $display("ERROR %s: %s record %08h row %04h, expected %08h row %04h (line %h)", what,
               first ? "first" : "latest", info, row_value, expected, row, line);
    end
  endtask

  task automatic apb_expect_error(int addr, int data, bit expected, string what);
    int value;
    bit error;
    apb_access(1'b1, addr, data, value, error);
    if (error != expected) begin
      errors++;
      $display("ERROR %s: write %03h = %08h gives PSLVERR %0d, expected %0d", what, addr, data, error,
               expected);
    end
  endtask

  // lines of the test: both subchannels and ranks, every bank group and bank
  longint ecc_lines[$];

  function automatic void pick_lines(int count, int first_row);
    ecc_lines.delete();
    for (int i = 0; i < count; i++)
      ecc_lines.push_back(line_of(i % SUBCH, (i / SUBCH) % RANKS, (i / 4) % BGS, (i / 32) % 4,
                                  first_row + (i / 128) % 8, (i * 37) % 128));
  endfunction

  task automatic fill_lines(longint lines[$]);
    foreach (lines[i]) agents[i % 4].queue_burst(line_burst(1'b1, 1, lines[i], 0));
    wait_idle(50000);
    wait_quiescent(20000);
  endtask

  // random full-line writes and single-line reads over the test lines
  task automatic ecc_traffic(int port, int write_percent);
    while (background_on) begin
      while (agents[port].read_queue.size() + agents[port].write_queue.size() < 6) begin
        longint line;
        line = ecc_lines[$urandom % ecc_lines.size()];
        agents[port].queue_burst(line_burst($urandom % 100 < write_percent, port + 4, line, 0));
      end
      @(negedge clk);
    end
  endtask

  task automatic traffic_on();
    background_on = 1'b1;
    fork
      ecc_traffic(0, 30);
      ecc_traffic(1, 30);
      ecc_traffic(2, 30);
      ecc_traffic(3, 30);
    join_none
  endtask

  // a single read whose burst must reach the DRAM, so that an armed error is used
  task automatic read_one(int port, longint line, output axi_burst burst);
    int armed;
    armed = one_shots_left();
    burst = line_burst(1'b0, 2, line, 0);
    agents[port].queue_burst(burst);
    wait_done(burst, 5000, $sformatf("read of line %h", line));
    if (one_shots_left() == armed && armed > 0) begin
      errors++;
      $display("ERROR read of line %h was not served by a DRAM read", line);
    end
  endtask

  // scrub lines: index i below 128 is column i of row 0, bank 0, bank group 0, rank 0
  function automatic longint scrub_line(int sub, int index);
    return line_of(sub, 0, 0, 0, 0, index);
  endfunction

  task automatic scrub_on(int interval);
    apb_set(`LH_REG_SCRUB_INTERVAL, interval);
    apb_set(`LH_REG_SCRUB_CTRL, 1);
  endtask

  // the scrub read of a line is seen at the DRAM, a line already requested then completes
  task automatic wait_scrub_read(longint line, longint reads_before, longint limit, output bit seen);
    longint start;
    start = cycle;
    seen = 1'b0;
    while (dram_commands(line, 1'b0) == reads_before) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        errors++;
        $display("ERROR no scrub read of line %h within %0d cycles", line, limit);
        return;
      end
    end
    seen = 1'b1;
  endtask

  task automatic scrub_off();
    apb_set(`LH_REG_SCRUB_CTRL, 0);
    repeat (300) @(negedge clk);
  endtask

  // column commands to the scrub lines of subchannel 0 (row 0 of bank 0, bank group 0, rank 0)
  bit race_on;
  int race_bank_row = -1;
  longint race_rd_at[int];
  longint race_wr_at[int][$];
  bit [639:0] race_wr_data[int][$];
  int race_due_col[$];
  longint race_due_at[$];

  always @(negedge clk)
    if (race_on && rst_n) begin
      logic [`LH_CMD_W-1:0] row_word;
      logic [`LH_CMD_W-1:0] column_word;
      bit scrub_bank;
      int op;
      int col;
      row_word = phy_cmd0[0];
      column_word = phy_cmd1[0];
      if (row_word[3:0] == `LH_OP_ACT && row_word[`LH_C_RANK] == 0 && row_word[`LH_C_BG+:3] == 0 &&
          row_word[`LH_C_BANK+:2] == 0)
        race_bank_row = int'(row_word[`LH_C_ROW+:16]);
      op = int'(column_word[3:0]);
      col = int'(column_word[`LH_C_COL+:7]);
      scrub_bank = column_word[`LH_C_RANK] == 0 && column_word[`LH_C_BG+:3] == 0 && column_word[`LH_C_BANK+:2] == 0 &&
          race_bank_row == 0;
      if (scrub_bank && (op == `LH_OP_RD || op == `LH_OP_RDA) && !race_rd_at.exists(col)) race_rd_at[col] = cycle;
      if (scrub_bank && (op == `LH_OP_WR || op == `LH_OP_WRA)) begin
        race_wr_at[col].push_back(cycle);
        race_due_col.push_back(col);
        race_due_at.push_back(cycle + 8);
      end
      // the burst of a WR is on wdata WL cycles later
      while (race_due_at.size() > 0 && race_due_at[0] <= cycle) begin
        race_wr_data[race_due_col[0]].push_back(phy_wdata[0]);
        void'(race_due_col.pop_front());
        void'(race_due_at.pop_front());
      end
    end

  function automatic void race_clear();
    race_rd_at.delete();
    race_wr_at.delete();
    race_wr_data.delete();
    race_due_col.delete();
    race_due_at.delete();
    race_bank_row = -1;
  endfunction

  // order of the port write and the write-back of one line after its scrub read
  // returns 0 for a write-back before the port write, 1 for a drop seen by the scrub before its
  // return, 2 for a drop after the return (the scheduler's drop at insertion)
  function automatic int race_outcome(int col, bit [511:0] original, bit [511:0] port_data, string what);
    bit [639:0] port_code;
    bit [639:0] scrub_code;
    longint port_at;
    longint scrub_at;
    lh_ecc_encode(port_data, port_code);
    lh_ecc_encode(original, scrub_code);
    port_at = -1;
    scrub_at = -1;
    if (!race_rd_at.exists(col)) begin
      errors++;
      $display("ERROR %s: no scrub read of column %0d seen", what, col);
      return -1;
    end
    foreach (race_wr_at[col][i]) begin
      if (race_wr_at[col][i] < race_rd_at[col]) continue;
      if (race_wr_data[col][i] == port_code) begin
        if (port_at < 0) port_at = race_wr_at[col][i];
      end else if (race_wr_data[col][i] == scrub_code) begin
        if (scrub_at < 0) scrub_at = race_wr_at[col][i];
        if (port_at >= 0) begin
          errors++;
          $display("ERROR %s: column %0d written back at cycle %0d after the port write at cycle %0d", what, col,
                   race_wr_at[col][i], port_at);
        end
      end else begin
        errors++;
        $display("ERROR %s: column %0d written at cycle %0d with neither the port data nor the corrected line",
                 what, col, race_wr_at[col][i]);
      end
    end
    if (port_at < 0) begin
      errors++;
      $display("ERROR %s: no port write to column %0d after its scrub read", what, col);
      return -1;
    end
    $display("%s: column %0d scrub RD at %0d, port WR at %0d, write-back WR at %0d", what, col, race_rd_at[col],
             port_at, scrub_at);
    if (scrub_at >= 0 && scrub_at < port_at) return 0;
    // the burst is on rdata RL cycles after the RD and leaves the decoder two cycles later
    return port_at <= race_rd_at[col] + 10 + 2 ? 1 : 2;
  endfunction

  // chipkill modes
  class ecc_modes;

    // a device failed mid-traffic is corrected on every read while no mark is made
    task automatic run_ecc_fail(int kind);
      int device;
      int sub;
      int rank;
      ras_start();
      pick_lines(256, 300);
      fill_lines(ecc_lines);
      traffic_on();
      repeat (1500) @(negedge clk);
      if (ras_outcomes[RAS_CE] + ras_outcomes[RAS_EC] + ras_outcomes[RAS_UE] != 0) begin
        errors++;
        $display("ERROR events before any fault");
      end

      for (int phase = 0; phase < 4; phase++) begin
        device = (3 + 4 * phase) % 10;
        sub = phase % SUBCH;
        rank = (phase / 2) % RANKS;
        $display("fault kind %0d on subchannel %0d rank %0d device %0d at cycle %0d", kind, sub, rank, device,
                 cycle);
        clear_faults();
        fault_rank(sub, kind, kind == FAULT_BIT ? 50 : 100, device, 4'(5 + phase), rank);
        repeat (2500) @(negedge clk);
      end
      clear_faults();
      repeat (500) @(negedge clk);
      stop_background(50000);
      ras_check("device failed mid-traffic");
      if (ras_outcomes[RAS_CE] < 100 || ras_outcomes[RAS_UE] != 0 || ras_outcomes[RAS_EC] != 0) begin
        errors++;
        $display("ERROR expected only corrected events, and at least 100 of them");
      end
      for (int s = 0; s < SUBCH; s++)
        for (int r = 0; r < RANKS; r++)
          if (lh_ras_mark(s, r) >= 0) begin
            errors++;
            $display("ERROR subchannel %0d rank %0d marked with automatic marking off", s, r);
          end
    endtask

    // marks written with no read in flight
    task automatic run_ecc_mark_register();
      int mark_value[2];
      ras_start();
      pick_lines(128, 400);
      fill_lines(ecc_lines);
      mark_value = '{0, 0};

      for (int s = 0; s < SUBCH; s++)
        for (int r = 0; r < RANKS; r++) begin
          int device;
          device = (2 + 3 * (2 * s + r)) % 10;
          fault_rank(s, FAULT_STUCK, 100, device, 4'(9 + r), r);
          mark_value[s] |= (1 | (device << 4)) << (8 * r);
          apb_set(mark_register(s), mark_value[s]);
        end
      traffic_on();
      repeat (3000) @(negedge clk);
      stop_background(50000);
      ras_check("failed devices marked by register");
      if (ras_outcomes[RAS_EC] < 50 || ras_outcomes[RAS_CE] != 0 || ras_outcomes[RAS_UE] != 0) begin
        errors++;
        $display("ERROR expected only erasure-corrected events, and at least 50 of them");
      end

      // a mark on a good device decodes clean, device 12 is not in force, and no mark corrects again
      for (int step = 0; step < 3; step++) begin
        longint earlier[4];
        earlier = ras_outcomes;
        clear_faults();
        for (int s = 0; s < SUBCH; s++) begin
          if (step > 0) fault_rank(s, FAULT_RANDOM, 100, 6, 4'h0, 0);
          case (step)
            0: apb_set(mark_register(s), REDUCED ? 'h0071 : 'h7171);
            1: apb_set(mark_register(s), 'h00c1);
            default: apb_set(mark_register(s), 0);
          endcase
        end
        traffic_on();
        repeat (1500) @(negedge clk);
        stop_background(50000);
        ras_check($sformatf("mark step %0d", step));
        if (step == 0 && (ras_outcomes[RAS_CE] != earlier[RAS_CE] || ras_outcomes[RAS_EC] != earlier[RAS_EC] ||
                          ras_outcomes[RAS_UE] != earlier[RAS_UE])) begin
          errors++;
          $display("ERROR events with good devices marked");
        end
        if (step > 0 && (ras_outcomes[RAS_CE] == earlier[RAS_CE] || ras_outcomes[RAS_EC] != earlier[RAS_EC])) begin
          errors++;
          $display("ERROR with no mark in force the failed device is not corrected as type 1");
        end
      end
    endtask

    // marks set and cleared while reads return
    task automatic run_ecc_mark_traffic();
      ras_start();
      pick_lines(128, 420);
      fill_lines(ecc_lines);
      for (int s = 0; s < SUBCH; s++) fault_rank(s, FAULT_STUCK, 100, 4, 4'ha, 0);
      traffic_on();
      for (int i = 0; i < 40; i++) begin
        repeat (50 + $urandom % 50) @(negedge clk);
        // device 4 or a mark not in force, so that no read of a line can be uncorrectable
        case (i % 3)
          0: apb_set(mark_register($urandom % SUBCH), 'h41);
          1: apb_set(mark_register($urandom % SUBCH), 'h01 | ((10 + $urandom % 6) << 4));
          default: apb_set(mark_register($urandom % SUBCH), 0);
        endcase
      end
      stop_background(50000);
      ras_check("marks written under traffic");
    endtask

    // corrected bursts of one device reach the threshold and mark it
    task automatic run_ecc_mark_auto();
      longint probe_lines[$];
      axi_burst burst;
      int sub;
      int rank;
      int threshold;
      threshold = 6;
      ras_start();
      pick_lines(128, 440);
      fill_lines(ecc_lines);
      sub = SUBCH - 1;
      rank = RANKS - 1;
      foreach (ecc_lines[i]) begin
        int s;
        int r;
        int bg;
        int bank;
        int row;
        int col;
        location_of(ecc_lines[i], s, r, bg, bank, row, col);
        if (s == sub && r == rank) probe_lines.push_back(ecc_lines[i]);
      end
      apb_set(`LH_REG_MARK_CFG, threshold);

      // below the threshold, and a rewrite of MARK_CFG clears the counts
      for (int round = 0; round < 2; round++) begin
        for (int i = 0; i < threshold - 1; i++) begin
          one_shot(probe_lines[i], i % 8, 2, 8'h21);
          read_one(i % 4, probe_lines[i], burst);
        end
        ras_check($sformatf("round %0d below the threshold", round));
        if (lh_ras_mark(sub, rank) >= 0) begin
          errors++;
          $display("ERROR device marked below the threshold");
        end
        apb_set(`LH_REG_MARK_CFG, threshold);
      end

      // a device returning random values reaches the threshold
      fault_rank(sub, FAULT_RANDOM, 100, 7, 4'h0, rank);
      for (int i = 0; i < threshold + 4; i++) begin
        read_one(i % 4, probe_lines[i % probe_lines.size()], burst);
        repeat (4) @(negedge clk);
      end
      ras_check("random device past the threshold");
      if (lh_ras_mark(sub, rank) != 7) begin
        errors++;
        $display("ERROR device 7 not marked in the model after %0d corrected bursts", threshold);
      end

      // a mark that is not in force is replaced, also with LOCK set
      clear_faults();
      apb_set(mark_register(0), 'hd1);
      apb_set(`LH_REG_LOCK, 1);
      apb_expect_error(mark_register(0), 0, 1'b1, "MARK write under LOCK");
      apb_expect_error(`LH_REG_MARK_CFG, 1, 1'b1, "MARK_CFG write under LOCK");
      fault_rank(0, FAULT_STUCK, 100, 1, 4'h7, 0);
      probe_lines.delete();
      foreach (ecc_lines[i]) begin
        int s;
        int r;
        int bg;
        int bank;
        int row;
        int col;
        location_of(ecc_lines[i], s, r, bg, bank, row, col);
        if (s == 0 && r == 0 && probe_lines.size() < threshold + 4) probe_lines.push_back(ecc_lines[i]);
      end
      foreach (probe_lines[i]) begin
        read_one(i % 4, probe_lines[i], burst);
        repeat (4) @(negedge clk);
      end
      ras_check("mark not in force replaced under LOCK");
      if (lh_ras_mark(0, 0) != 1) begin
        errors++;
        $display("ERROR device 1 not marked in the model");
      end
    endtask

    // an erasure plus one more wrong symbol is uncorrectable and returned uncorrected
    task automatic run_ecc_erasure_plus();
      axi_burst burst;
      int runs;
      ras_start();
      pick_lines(256, 460);
      fill_lines(ecc_lines);
      runs = 0;
      for (int s = 0; s < SUBCH; s++)
        for (int r = 0; r < RANKS; r++)
          for (int marked = 0; marked < 10; marked++) begin
            longint targets[$];
            foreach (ecc_lines[i]) begin
              int ts;
              int tr;
              int bg;
              int bank;
              int row;
              int col;
              location_of(ecc_lines[i], ts, tr, bg, bank, row, col);
              if (ts == s && tr == r) targets.push_back(ecc_lines[i]);
            end
            clear_faults();
            if (marked % 2 == 0) fault_rank(s, FAULT_STUCK, 100, marked, 4'(marked), r);
            apb_set(mark_register(s), (1 | (marked << 4)) << (8 * r));
            for (int j = 0; j < 3; j++) begin
              longint line;
              int other;
              int codeword;
              bit [7:0] mask;
              line = targets[(marked * 3 + j) % targets.size()];
              other = (marked + 1 + 3 * j + $urandom % 2) % 10;
              if (other == marked) other = (other + 1) % 10;
              codeword = $urandom % 8;
              mask = 8'(1 + $urandom % 255);
              one_shot(line, codeword, other, mask);
              read_one(runs % 4, line, burst);
              runs++;
              if (!ras_line_outcome.exists(line) || ras_line_outcome[line] != RAS_UE) begin
                errors++;
                $display("ERROR mark %0d and device %0d codeword %0d: the model does not decode uncorrectable",
                         marked, other, codeword);
              end else if (burst.return_okay || burst.return_data != ras_line_data[line]) begin
                errors++;
                $display("ERROR mark %0d and device %0d codeword %0d mask %02h on line %h: %s", marked, other,
                         codeword, mask, line, burst.return_okay ? "returned OKAY" :
                         "data is not the uncorrected data symbols");
              end
              read_one((runs + 1) % 4, line, burst);
              if (!burst.return_okay) begin
                errors++;
                $display("ERROR line %h after the one-shot error: not OKAY", line);
              end
            end

            // a partial write whose merge read has an erasure and one more error is dropped
            if (marked == 5) begin
              longint line;
              axi_burst partial;
              line = targets[0];
              ras_source = SOURCE_MERGE;
              one_shot(line, 3, (marked + 2) % 10, 8'h44);
              partial = make_burst(1'b1, 3, line * 64 + 8, 1, 3, `LH_BURST_INCR, 0);
              agents[1].queue_burst(partial);
              wait_done(partial, 5000, "partial write over an erasure and one more error");
              repeat (20) @(negedge clk);
              ras_source = SOURCE_DEMAND;
              read_one(2, line, burst);
            end
          end
      clear_faults();
      for (int s = 0; s < SUBCH; s++) apb_set(mark_register(s), 0);
      ras_check("erasure plus one more error");
      $display("%0d reads with an erasure and one more error", runs);
    endtask

    // counters, interrupt bits, W1C, mask and clears in the cycle of an event
    task automatic run_ecc_counters();
      axi_burst burst;
      int status;
      int sub;
      ras_start();
      pick_lines(64, 480);
      fill_lines(ecc_lines);
      sub = SUBCH - 1;

      // one of each outcome, then the log overflows on the third event
      one_shot(ecc_lines[0], 1, 3, 8'h10);
      read_one(0, ecc_lines[0], burst);
      ras_check("one corrected event");
      one_shot(ecc_lines[1], 2, 4, 8'h01);
      one_shot(ecc_lines[1], 5, 8, 8'h80);
      read_one(1, ecc_lines[1], burst);
      ras_check("one uncorrectable event");
      mark_line(ecc_lines[2], 9);
      one_shot(ecc_lines[2], 5, 9, 8'h0f);
      read_one(2, ecc_lines[2], burst);
      for (int s = 0; s < SUBCH; s++) apb_set(mark_register(s), 0);
      ras_check("one erasure-corrected event");

      // W1C one bit at a time, then the mask
      foreach (ras_irq_bits[i]) begin
        apb_set(`LH_REG_IRQ_STATUS, 1 << ras_irq_bits[i]);
        ras_check($sformatf("IRQ_STATUS bit %0d cleared", ras_irq_bits[i]));
      end
      one_shot(ecc_lines[3], 0, 0, 8'h01);
      read_one(3, ecc_lines[3], burst);
      apb_set(`LH_REG_IRQ_MASK, -1);
      repeat (2) @(negedge clk);
      if (irq) begin
        errors++;
        $display("ERROR irq high with every bit masked");
      end
      apb_set(`LH_REG_IRQ_MASK, ~1);
      repeat (2) @(negedge clk);
      if (!irq) begin
        errors++;
        $display("ERROR irq low with ECC_CE set and unmasked");
      end
      apb_set(`LH_REG_IRQ_MASK, 0);

      // counters cleared by a write of any value
      apb_set(`LH_REG_ECC_CE0, 0);
      apb_set(`LH_REG_ECC_UE0, 'h1234);
      apb_set(`LH_REG_ECC_EC0, -1);
      apb_set(`LH_REG_LOG_STATUS, 1);
      ras_check("counters and log cleared");

      // clears racing corrected events on a failed device
      fault_rank(sub, FAULT_STUCK, 100, 5, 4'hc, 0);
      traffic_on();
      for (int i = 0; i < 60; i++) begin
        repeat ($urandom % 20) @(negedge clk);
        case (i % 4)
          0: apb_set(sub == 0 ? `LH_REG_ECC_CE0 : `LH_REG_ECC_CE1, 0);
          1: apb_set(`LH_REG_IRQ_STATUS, 1);
          2: apb_set(`LH_REG_LOG_STATUS, 1);
          default: apb_read(`LH_REG_IRQ_STATUS, status);
        endcase
      end
      stop_background(50000);
      clear_faults();
      ras_check("clears under corrected events");
    endtask

    // first and latest records against the faults that the device model injected
    task automatic run_ecc_log();
      axi_burst burst;
      longint lines[6];
      longint injected;
      int device;
      int top_bg;
      ras_start();
      top_bg = BGS - 1;
      lines[0] = line_of(0, 0, 1, 2, 16'h0123, 5);
      lines[1] = line_of(SUBCH - 1, RANKS - 1, top_bg, 3, 16'hfedc, 127);
      lines[2] = line_of(0, RANKS - 1, top_bg, 1, 16'h8001, 64);
      lines[3] = line_of(SUBCH - 1, 0, 0, 0, 16'h7ffe, 0);
      lines[4] = line_of(0, 0, top_bg, 3, 16'h0f0f, 99);
      lines[5] = line_of(SUBCH - 1, RANKS - 1, 1, 2, 16'h4242, 33);
      begin
        longint fill[$];
        foreach (lines[i]) fill.push_back(lines[i]);
        fill_lines(fill);
      end
      apb_set(`LH_REG_LOG_STATUS, 1);
      ras_check("log empty");

      // first event in both records
      one_shot(lines[0], 4, 3, 8'h5a);
      read_one(0, lines[0], burst);
      last_injection(0, injected, device);
      if (injected != lines[0] || device != 3) begin
        errors++;
        $display("ERROR device model injection at line %h device %0d, armed at %h device 3", injected, device,
                 lines[0]);
      end
      check_log_record(1'b1, RAS_CE, SOURCE_DEMAND, injected, device, "first event");
      check_log_record(1'b0, RAS_CE, SOURCE_DEMAND, injected, device, "first event");
      ras_check("first event");

      // uncorrectable with no mark
      one_shot(lines[1], 0, 1, 8'h01);
      one_shot(lines[1], 7, 6, 8'h02);
      read_one(1, lines[1], burst);
      check_log_record(1'b1, RAS_CE, SOURCE_DEMAND, lines[0], 3, "second event");
      check_log_record(1'b0, RAS_UE, SOURCE_DEMAND, lines[1], DEVICE_NONE, "second event");
      ras_check("second event");

      // erasure-corrected, the third event overflows
      apb_set(mark_register(0), (1 | (8 << 4)) << (8 * (RANKS - 1)));
      one_shot(lines[2], 6, 8, 8'hff);
      read_one(2, lines[2], burst);
      last_injection(0, injected, device);
      check_log_record(1'b1, RAS_CE, SOURCE_DEMAND, lines[0], 3, "third event");
      check_log_record(1'b0, RAS_EC, SOURCE_DEMAND, injected, device, "third event");
      ras_check("third event");

      // uncorrectable with the mark in force names the marked device
      one_shot(lines[2], 2, 0, 8'h11);
      read_one(3, lines[2], burst);
      check_log_record(1'b0, RAS_UE, SOURCE_DEMAND, lines[2], 8, "erasure and one more error");
      apb_set(mark_register(0), 0);

      // merge read of a partial write
      ras_source = SOURCE_MERGE;
      one_shot(lines[3], 3, 9, 8'h30);
      begin
        axi_burst partial;
        partial = make_burst(1'b1, 3, lines[3] * 64 + 16, 1, 4, `LH_BURST_INCR, 0);
        agents[0].queue_burst(partial);
        wait_done(partial, 5000, "partial write");
      end
      repeat (20) @(negedge clk);
      ras_source = SOURCE_DEMAND;
      check_log_record(1'b0, RAS_CE, SOURCE_MERGE, lines[3], 9, "merge read");
      ras_check("merge read event");

      // events of both subchannels, then a clear
      one_shot(lines[4], 1, 2, 8'h08);
      one_shot(lines[5], 1, 7, 8'h80);
      agents[0].queue_burst(line_burst(1'b0, 5, lines[4], 0));
      agents[1].queue_burst(line_burst(1'b0, 5, lines[5], 0));
      wait_idle(5000);
      ras_check("two events");
      apb_set(`LH_REG_LOG_STATUS, 1);
      ras_check("log cleared");
      one_shot(lines[5], 5, 4, 8'h44);
      read_one(0, lines[5], burst);
      check_log_record(1'b1, RAS_CE, SOURCE_DEMAND, lines[5], 4, "first event after the clear");
      check_log_record(1'b0, RAS_CE, SOURCE_DEMAND, lines[5], 4, "first event after the clear");
      ras_check("first event after the clear");
    endtask

    // a corrected line is written back and an uncorrectable one is only logged
    task automatic run_ecc_scrub_repair();
      longint lines[$];
      bit [511:0] data[$];
      axi_burst burst;
      bit seen;
      ras_start();
      for (int s = 0; s < SUBCH; s++)
        for (int i = 0; i < 16; i++) lines.push_back(scrub_line(s, i));
      foreach (lines[i]) begin
        bit [511:0] value;
        write_line(i % 4, 1, lines[i], value);
        data.push_back(value);
      end
      wait_quiescent(20000);
      foreach (lines[i]) wait_stored(lines[i], data[i], 5000);
      for (int s = 0; s < SUBCH; s++) begin
        store_error(lines[16*s+5], 3 + s, -1);
        store_error(lines[16*s+9], 1, 6);
      end
      ras_source = SOURCE_SCRUB;
      scrub_on(1);
      wait_scrub_read(lines[16*(SUBCH-1)+12], 0, 20000, seen);
      scrub_off();
      ras_source = SOURCE_DEMAND;
      ras_check("scrub pass over stored errors");

      for (int s = 0; s < SUBCH; s++) begin
        burst_t stored;
        bit [639:0] coded;
        lh_ecc_encode(data[16*s+5], coded);
        void'(dram_peek(lines[16*s+5], stored));
        if (stored != coded || dram_commands(lines[16*s+5], 1'b1) != 2) begin
          errors++;
          $display("ERROR subchannel %0d: corrected line %h not written back (%0d WR)", s, lines[16*s+5],
                   dram_commands(lines[16*s+5], 1'b1));
        end
        if (dram_commands(lines[16*s+9], 1'b1) != 1) begin
          errors++;
          $display("ERROR subchannel %0d: uncorrectable line %h written by the scrub", s, lines[16*s+9]);
        end
      end
      if (SUBCH == 1) begin
        check_log_record(1'b1, RAS_CE, SOURCE_SCRUB, lines[5], 3, "scrub");
        check_log_record(1'b0, RAS_UE, SOURCE_SCRUB, lines[9], DEVICE_NONE, "scrub");
      end

      // the repaired line reads clean, the uncorrectable one still fails
      begin
        longint events;
        events = lh_ras_events();
        read_one(0, lines[5], burst);
        if (lh_ras_events() != events) begin
          errors++;
          $display("ERROR repaired line %h is not clean", lines[5]);
        end
        read_one(1, lines[9], burst);
        if (burst.return_okay) begin
          errors++;
          $display("ERROR uncorrectable line %h read OKAY after the scrub", lines[9]);
        end
      end
      ras_check("reads after the scrub");
    endtask

    // a port write between the scrub read of a line and its write-back wins
    task automatic run_ecc_scrub_race();
      longint lines[$];
      bit [511:0] port_data[$];
      bit [511:0] original[$];
      axi_burst burst;
      int delays[6] = '{0, 1, 2, 4, 6, 10};
      int outcomes[3];
      bit seen;
      ras_start();
      race_clear();
      for (int i = 0; i < 6; i++) lines.push_back(scrub_line(0, 20 + 12 * i));
      foreach (lines[i]) begin
        bit [511:0] value;
        write_line(i % 4, 1, lines[i], value);
        original.push_back(value);
      end
      wait_quiescent(20000);
      repeat (100) @(negedge clk);
      foreach (lines[i]) store_error(lines[i], 2 + i, -1);
      ras_source = SOURCE_SCRUB;
      race_on = 1'b1;
      scrub_on(1);
      foreach (lines[i]) begin
        axi_burst write;
        wait_scrub_read(lines[i], 0, 20000, seen);
        if (!seen) break;
        repeat (delays[i]) @(negedge clk);
        write = line_burst(1'b1, 6, lines[i], 0);
        agents[i % 4].queue_burst(write);
        port_data.push_back(write.line_data[0]);
      end
      wait_idle(20000);
      scrub_off();
      wait_quiescent(20000);
      race_on = 1'b0;
      outcomes = '{default: 0};
      foreach (port_data[i]) begin
        int outcome;
        wait_stored(lines[i], port_data[i], 2000);
        outcome = race_outcome(20 + 12 * i, original[i], port_data[i], "scrub race");
        if (outcome >= 0) outcomes[outcome]++;
        read_one(i % 4, lines[i], burst);
        if (burst.return_data != port_data[i]) begin
          errors++;
          $display("ERROR line %h does not hold the port write after the scrub", lines[i]);
        end
      end
      $display("%0d of %0d lines raced with a port write: %0d written back first, %0d dropped before the return, %0d after it",
               port_data.size(), lines.size(), outcomes[0], outcomes[1], outcomes[2]);
      if (port_data.size() != lines.size()) errors++;
    endtask

    // background reads keep the scheduler in read mode, so a port write waits in the write queue
    // while the scrub read returns and the write-back must be dropped at its insertion
    task automatic run_ecc_scrub_drop();
      longint lines[$];
      longint busy[$];
      bit [511:0] port_data[$];
      bit [511:0] original[$];
      axi_burst burst;
      int delays[8] = '{0, 1, 2, 3, 4, 6, 8, 10};
      int outcomes[3];
      bit seen;
      ras_start();
      race_clear();
      for (int i = 0; i < 8; i++) lines.push_back(scrub_line(0, 24 + 10 * i));
      for (int i = 0; i < 64; i++) busy.push_back(line_of(0, 0, 1, i % 4, 600 + (i / 4) % 8, (i * 7) % 128));
      fill_lines(busy);
      foreach (lines[i]) begin
        bit [511:0] value;
        write_line(i % 4, 1, lines[i], value);
        original.push_back(value);
      end
      wait_quiescent(20000);
      repeat (100) @(negedge clk);
      foreach (lines[i]) store_error(lines[i], i, -1);

      background_on = 1'b1;
      for (int p = 1; p < 4; p++)
        fork
          automatic int port = p;
          while (background_on) begin
            while (agents[port].read_queue.size() < 8)
              agents[port].queue_burst(line_burst(1'b0, port + 4, busy[$urandom % busy.size()], 0));
            @(negedge clk);
          end
        join_none
      ras_source = SOURCE_SCRUB;
      race_on = 1'b1;
      scrub_on(1);
      foreach (lines[i]) begin
        axi_burst write;
        wait_scrub_read(lines[i], 0, 40000, seen);
        if (!seen) break;
        repeat (delays[i]) @(negedge clk);
        write = line_burst(1'b1, 6, lines[i], 0);
        agents[0].queue_burst(write);
        port_data.push_back(write.line_data[0]);
      end
      stop_background(50000);
      scrub_off();
      wait_quiescent(20000);
      race_on = 1'b0;
      outcomes = '{default: 0};
      foreach (port_data[i]) begin
        int outcome;
        wait_stored(lines[i], port_data[i], 2000);
        outcome = race_outcome(24 + 10 * i, original[i], port_data[i], "scrub drop");
        if (outcome >= 0) outcomes[outcome]++;
        read_one(0, lines[i], burst);
        if (burst.return_data != port_data[i]) begin
          errors++;
          $display("ERROR line %h does not hold the port write after the scrub", lines[i]);
        end
      end
      $display("%0d of %0d lines raced with a port write under read traffic: %0d written back first, %0d dropped before the return, %0d after it",
               port_data.size(), lines.size(), outcomes[0], outcomes[1], outcomes[2]);
      if (port_data.size() != lines.size()) errors++;
      if (outcomes[2] == 0) begin
        errors++;
        $display("ERROR no write-back was dropped after its scrub read returned");
      end
    endtask

    // reset while the scrub has a line out, then an access in the first cycle after reset
    task automatic run_ecc_scrub_reset();
      longint lines[$];
      axi_burst first_read;
      int value;
      bit error;
      bit seen;
      ras_start();
      for (int i = 0; i < 8; i++) lines.push_back(scrub_line(0, 40 + i));
      foreach (lines[i]) begin
        bit [511:0] data;
        write_line(i % 4, 1, lines[i], data);
      end
      wait_quiescent(20000);
      repeat (100) @(negedge clk);
      foreach (lines[i]) store_error(lines[i], i, -1);
      ras_source = SOURCE_SCRUB;
      scrub_on(1);
      wait_scrub_read(lines[3], 0, 20000, seen);
      repeat (3) @(negedge clk);
      $display("reset at cycle %0d with the scrub at line %h", cycle, lines[3]);

      foreach (agents[p]) begin
        agents[p].reset_port();
        agents[p].ports_open = 1'b0;
      end
      lh_mem_reset();
      first_read = line_burst(1'b0, 1, lines[0], 0);
      reset_with_read(`LH_REG_SCRUB_CTRL, 0, first_read, value, error);
      if (value != 0 || error) begin
        errors++;
        $display("ERROR first access after reset: SCRUB_CTRL %08h PSLVERR %0d", value, error);
      end
      tb_lh_top_configure(1, 1, 1248, 624, 0);
      apb_run_queue();
      while (!(phy_init_done[0] && phy_init_done[1])) @(negedge clk);
      tb_lh_top_enable();
      // ENABLE takes effect in the access cycle, a cycle before PREADY, so the ports open first
      foreach (agents[p]) agents[p].ports_open = 1'b1;
      apb_run_queue();
      wait_done(first_read, 10000, "read queued in the first cycle after reset");
      ras_check("after reset");

      // the scrub stays off after reset, then starts again at line 0
      repeat (2000) @(negedge clk);
      for (int s = 0; s < SUBCH; s++)
        if (dram_commands(scrub_line(s, 0), 1'b0) != 0) begin
          errors++;
          $display("ERROR subchannel %0d: scrub reads after reset without SCRUB_CTRL.ENABLE", s);
        end
      scrub_on(1);
      for (int s = 0; s < SUBCH; s++) wait_scrub_read(scrub_line(s, 1), 0, 5000, seen);
      scrub_off();
      for (int s = 0; s < SUBCH; s++)
        if (dram_commands(scrub_line(s, 0), 1'b0) != 1) begin
          errors++;
          $display("ERROR subchannel %0d: the scrub did not restart at line 0", s);
        end
      ras_check("scrub after reset");
    endtask

  endclass
