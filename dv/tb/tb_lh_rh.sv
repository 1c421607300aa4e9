`include "lh_defs.vh"

module tb_lh_rh;

  import "DPI-C" function void lh_rh_dpi_reset(
    input int reduced,
    input int seed
  );
  import "DPI-C" function void lh_rh_dpi_cycle(
    input int rst_n,
    input int act_valid,
    input int act_addr,
    input int act_mit,
    input int act_port,
    input int window_tick,
    input int clear_all,
    input int fail_closed,
    input int lfsr_load,
    input int seed,
    input int inject_parity,
    input int row_bits,
    input int t,
    input int l,
    input int prob,
    output int trig_valid,
    output int trig_bank,
    output int trig_row,
    output int trig_widen,
    output int trig_sample,
    output int trig_port,
    output int events,
    output int idle
  );

  localparam int Ranks = `LH_RANKS;
  localparam int Bgs = `LH_BGS;
  localparam int RankBits = Ranks > 1 ? 1 : 0;
  localparam int BankIdxW = RankBits + `LH_BG_BITS + `LH_BANK_W;
`ifdef LH_REDUCED
  localparam int Reduced = 1;
`else
  localparam int Reduced = 0;
`endif
  localparam int CycleLimit = 400000;
  localparam int MaxReports = 12;
  localparam int EvToHeavy = 1;
  localparam int EvHeavyWindow = 2;
  localparam int EvToLight = 4;
  localparam int EvParity = 8;
  localparam logic [31:0] SeedReset = 32'h2545_F491;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [4:0] cfg_row_bits;
  logic [12:0] cfg_rh_t;
  logic [12:0] cfg_rh_l;
  logic [15:0] cfg_rh_prob;
  logic [31:0] cfg_rh_seed;
  logic lfsr_load;
  logic fail_closed;
  logic clear_all;
  logic [Ranks-1:0] window_tick;
  logic inject_parity;
  logic act_valid;
  logic [`LH_A_W-1:0] act_addr;
  logic act_mit;
  logic [1:0] act_port;
  logic trig_valid;
  logic [BankIdxW-1:0] trig_bank;
  logic [15:0] trig_row;
  logic trig_widen;
  logic trig_sample;
  logic [1:0] trig_port;
  logic ev_to_heavy;
  logic ev_heavy_window;
  logic ev_to_light;
  logic ev_parity_err;
  logic idle;

  lh_rh dut (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_row_bits(cfg_row_bits),
    .cfg_rh_t(cfg_rh_t),
    .cfg_rh_l(cfg_rh_l),
    .cfg_rh_prob(cfg_rh_prob),
    .cfg_rh_seed(cfg_rh_seed),
    .lfsr_load(lfsr_load),
    .fail_closed(fail_closed),
    .clear_all(clear_all),
    .window_tick(window_tick),
    .inject_parity(inject_parity),
    .act_valid(act_valid),
    .act_addr(act_addr),
    .act_mit(act_mit),
    .act_port(act_port),
    .trig_valid(trig_valid),
    .trig_bank(trig_bank),
    .trig_row(trig_row),
    .trig_widen(trig_widen),
    .trig_sample(trig_sample),
    .trig_port(trig_port),
    .ev_to_heavy(ev_to_heavy),
    .ev_heavy_window(ev_heavy_window),
    .ev_to_light(ev_to_light),
    .ev_parity_err(ev_parity_err),
    .idle(idle)
  );

  always #5 clk = ~clk;

  longint unsigned rng_state = 64'h6a09_e667_f3bc_c908;
  int errors = 0;
  int cycles = 0;
  int reset_steps = 0;
  string mode = "random";
  bit trace = 1'b0;

  // persistent inputs, changed by the stimulus between cycles
  int row_bits = 16;
  int thresh = 2048;
  int limit = 512;
  int prob = 'h0800;
  logic [31:0] seed = SeedReset;
  logic fail_level = 1'b0;

  // one-cycle pulses for the next cycle
  logic pulse_load = 1'b0;
  logic pulse_clear = 1'b0;
  logic [Ranks-1:0] pulse_tick = '0;
  logic pulse_inject = 1'b0;

  // what the tests reached
  int acts = 0;
  int trig_count = 0;
  int trig_sampled = 0;
  int trig_widened = 0;
  int ev_seen[4];
  int back_to_back = 0;
  logic last_valid = 1'b0;
  logic [`LH_A_W-1:0] last_addr = '0;

  function automatic logic [7:0] subbank_of(logic [`LH_A_W-1:0] addr);
    return {addr[`LH_A_RANK], addr[`LH_A_BG+:`LH_BGF_W], addr[`LH_A_BANK+:`LH_BANK_W], addr[`LH_A_SB+:`LH_SB_W]};
  endfunction

  // ACTs to one sub-bank in consecutive cycles
  c_back_to_back :
  cover property (@(posedge clk) rst_n && act_valid && $past(act_valid) &&
                  subbank_of(act_addr) == subbank_of($past(act_addr)));

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int rand_below(int limit_value);
    return int'(rand64() % longint'(limit_value));
  endfunction

  function automatic bit chance(int one_in);
    return rand_below(one_in) == 0;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= MaxReports) $display("ERROR cycle %0d: %s", cycles, what);
  endtask

  function automatic logic [`LH_A_W-1:0] make_addr(int rank, int bg, int bank, int row);
    logic [`LH_A_W-1:0] addr = '0;
    addr[`LH_A_ROW+:`LH_ROW_W] = `LH_ROW_W'(row);
    addr[`LH_A_SB+:`LH_SB_W] = 2'(row >> (row_bits - 2));
    addr[`LH_A_BANK+:`LH_BANK_W] = 2'(bank);
    addr[`LH_A_BG+:`LH_BGF_W] = 3'(bg);
    addr[`LH_A_RANK] = 1'(rank);
    return addr;
  endfunction

  // row in sub-bank sb with a small tag index
  function automatic int sb_row(int sb, int index);
    return (sb << (row_bits - 2)) | index;
  endfunction

  // drive one cycle, run the model, compare
  task automatic step(bit valid, logic [`LH_A_W-1:0] addr, bit mit, logic [1:0] port);
    int exp_valid;
    int exp_bank;
    int exp_row;
    int exp_widen;
    int exp_sample;
    int exp_port;
    int exp_events;
    int exp_idle;
    int seen_events;

    @(negedge clk);
    act_valid = valid && rst_n;
    act_addr = valid ? addr : `LH_A_W'(rand64());
    act_mit = valid ? mit : 1'(rand64());
    act_port = valid ? port : 2'(rand64());
    cfg_row_bits = 5'(row_bits);
    cfg_rh_t = 13'(thresh);
    cfg_rh_l = 13'(limit);
    cfg_rh_prob = 16'(prob);
    cfg_rh_seed = seed;
    fail_closed = fail_level;
    lfsr_load = pulse_load || !rst_n;
    clear_all = pulse_clear;
    window_tick = pulse_tick;
    inject_parity = pulse_inject;
    pulse_load = 1'b0;
    pulse_clear = 1'b0;
    pulse_tick = '0;
    pulse_inject = 1'b0;
    if (act_valid) acts++;
    if (act_valid && last_valid && subbank_of(act_addr) == subbank_of(last_addr)) back_to_back++;
    last_valid = act_valid;
    last_addr = act_addr;

    lh_rh_dpi_cycle(int'(rst_n), int'(act_valid), int'(act_addr), int'(act_mit), int'(act_port),
                    int'(window_tick), int'(clear_all), int'(fail_closed), int'(lfsr_load),
                    int'(cfg_rh_seed), int'(inject_parity), row_bits, thresh, limit, prob,
                    exp_valid, exp_bank, exp_row, exp_widen, exp_sample, exp_port, exp_events,
                    exp_idle);
    #1;
    if (trace && (act_valid || lfsr_load || clear_all || window_tick != 0 || inject_parity ||
                  exp_valid != 0 || trig_valid === 1'b1 || exp_events != 0))
      $display("%0d: act %b %h mit %b | load %b clear %b tick %b inject %b fail %b t %0d l %0d prob %h | exp %0d %0d %h s%0d e%b | dut %b %0d %h s%b",
               cycles, act_valid, act_addr, act_mit, lfsr_load, clear_all, window_tick,
               inject_parity, fail_closed, thresh, limit, prob, exp_valid, exp_bank, exp_row,
               exp_sample, 4'(exp_events), trig_valid, trig_bank, trig_row, trig_sample);
    // a reset cycle shows the reset values, which a consumer samples at the release edge
    if (!rst_n) begin
      if (reset_steps > 0 &&
          {trig_valid, ev_parity_err, ev_to_light, ev_heavy_window, ev_to_heavy} !== '0)
        fail($sformatf("trig_valid %b, events %b in reset", trig_valid,
                       {ev_parity_err, ev_to_light, ev_heavy_window, ev_to_heavy}));
      if (reset_steps > 0 && {trig_bank, trig_row, trig_widen, trig_sample, trig_port} !== '0)
        fail($sformatf("trigger bank %0d row %h widen %b sample %b port %0d in reset", trig_bank,
                       trig_row, trig_widen, trig_sample, trig_port));
      reset_steps++;
      return;
    end
    reset_steps = 0;

    // trigger, three cycles after its act
    if (trig_valid !== 1'(exp_valid)) begin
      fail($sformatf("trig_valid %b, expected %0d (bank %0d row %h sample %0d widen %0d)",
                     trig_valid, exp_valid, exp_bank, exp_row, exp_sample, exp_widen));
    end else if (exp_valid != 0) begin
      trig_count += int'(!exp_sample);
      trig_sampled += exp_sample;
      trig_widened += exp_widen;
      if (trig_bank !== BankIdxW'(exp_bank) || trig_row !== 16'(exp_row) ||
          trig_widen !== 1'(exp_widen) || trig_sample !== 1'(exp_sample) ||
          trig_port !== 2'(exp_port))
        fail($sformatf("trigger bank %0d row %h widen %b sample %b port %0d, expected %0d %h %0d %0d %0d",
                       trig_bank, trig_row, trig_widen, trig_sample, trig_port, exp_bank, exp_row,
                       exp_widen, exp_sample, exp_port));
    end

    // event pulses in the cycle of the trigger
    seen_events = int'({ev_parity_err, ev_to_light, ev_heavy_window, ev_to_heavy});
    if ($isunknown({ev_parity_err, ev_to_light, ev_heavy_window, ev_to_heavy}) ||
        seen_events != exp_events)
      fail($sformatf("events %b (parity, to light, heavy window, to heavy), expected %b",
                     {ev_parity_err, ev_to_light, ev_heavy_window, ev_to_heavy}, 4'(exp_events)));
    for (int i = 0; i < 4; i++) if ((exp_events >> i) & 1) ev_seen[i]++;

    if (idle !== 1'(exp_idle)) fail($sformatf("idle %b, expected %0d", idle, exp_idle));
  endtask

  task automatic idle_cycles(int count);
    repeat (count) step(1'b0, '0, 1'b0, 2'd0);
  endtask

  task automatic act_at(int rank, int bg, int bank, int row, bit mit = 1'b0);
    step(1'b1, make_addr(rank, bg, bank, row), mit, 2'(rand64()));
  endtask

  task automatic reset_dut(int length);
    rst_n = 1'b0;
    repeat (length) step(1'b0, '0, 1'b0, 2'd0);
    rst_n = 1'b1;
    // seed loaded in the first cycle after reset as well
    pulse_load = 1'b1;
  endtask

  // an accepted apply: new active values, seed reloaded, fresh heavy where the rules ask
  task automatic apply(int new_t, int new_l, int new_prob, logic [31:0] new_seed);
    pulse_clear = new_t < thresh;
    thresh = new_t;
    limit = new_l;
    prob = new_prob;
    seed = new_seed;
    pulse_load = 1'b1;
  endtask

  function automatic int min_prob(int t_value);
    return ((1 << 19) + t_value - 1) / t_value;
  endfunction

  task automatic random_cfg(bit narrow);
    int new_t = narrow ? 32 + rand_below(32) : 64 + rand_below(4000);
    int new_l = 1 + rand_below(narrow ? (new_t / 2 < 6 ? new_t / 2 : 6) : new_t / 2);
    int low = min_prob(new_t);
    int new_prob = low + rand_below(16384 - low + 1);
    logic [31:0] new_seed = 32'(rand64()) | 32'd1;
    apply(new_t, new_l, new_prob, new_seed);
  endtask

  // mixed traffic over a few banks with hot and cold rows
  task automatic random_traffic(int count, int clear_one_in, int fail_one_in, int cfg_one_in,
                                int reset_one_in);
    int rank;
    int bg;
    int bank;
    int row;
    int pick;
    for (int i = 0; i < count; i++) begin
      if (chance(1200)) pulse_tick = Ranks'(rand64());
      if (clear_one_in > 0 && chance(clear_one_in)) begin
        pulse_clear = 1'b1;
        pulse_tick = '0;
      end
      if (fail_one_in > 0 && chance(fail_one_in)) fail_level = !fail_level;
      if (cfg_one_in > 0 && chance(cfg_one_in)) begin
        random_cfg(rand_below(4) != 0);
        if (pulse_clear) pulse_tick = '0;
      end
      if (reset_one_in > 0 && chance(reset_one_in)) reset_dut(1 + rand_below(20));
      if (rand_below(10) < 6) begin
        pick = rand_below(20);
        rank = rand_below(Ranks);
        bg = rand_below(2);
        bank = rand_below(2);
        if (pick < 9) begin
          rank = 0;
          bg = 0;
          row = sb_row(bank, rand_below(2));
        end else if (pick < 17) begin
          bg = 0;
          row = sb_row(bank, 16 + rand_below(40));
        end else begin
          bg = rand_below(Bgs);
          bank = rand_below(4);
          row = rand_below(1 << row_bits);
        end
        act_at(rank, bg, bank, row, chance(5));
      end else begin
        idle_cycles(1);
      end
    end
  endtask

  // acts to one sub-bank spaced gap cycles apart, other sub-banks in between
  task automatic spaced(int gap, int count, int hot_rows, int cold_rows);
    int row;
    for (int i = 0; i < count; i++) begin
      row = rand_below(hot_rows + cold_rows);
      row = row < hot_rows ? sb_row(1, row) : sb_row(1, 64 + row);
      act_at(0, 1, 2, row, chance(6));
      for (int k = 1; k < gap; k++) begin
        if (chance(2)) act_at(Ranks - 1, 0, 3, sb_row(2, rand_below(30)), chance(6));
        else idle_cycles(1);
      end
    end
  endtask

  task automatic mode_b2b();
    apply(32, 3, min_prob(32), 32'h1357_9bdf);
    idle_cycles(4);
    for (int gap = 1; gap <= 5; gap++) begin
      spaced(gap, 400, 2, 0);
      spaced(gap, 400, 3, 40);
      pulse_clear = 1'b1;
      spaced(gap, 300, 2, 30);
      pulse_tick = '1;
      spaced(gap, 300, 1, 30);
    end
  endtask

  task automatic mode_hot();
    // single- and double-sided at several thresholds, up to the largest
    int t_list[4] = '{32, 100, 2048, 8191};
    foreach (t_list[j]) begin
      apply(t_list[j], t_list[j] / 2, min_prob(t_list[j]), 32'(rand64()) | 32'd1);
      pulse_clear = 1'b1;
      idle_cycles(4);
      for (int i = 0; i < t_list[j] * 2 + 5; i++) act_at(0, 0, 1, sb_row(3, 7 + 2 * (i & 1)));
      for (int i = 0; i < 40; i++) act_at(0, 0, 1, sb_row(3, 8), 1'b1);
      idle_cycles(6);
    end
  endtask

  task automatic mode_spill();
    int t_list[3] = '{32, 64, 512};
    foreach (t_list[j]) begin
      for (int l_pick = 0; l_pick < 2; l_pick++) begin
        apply(t_list[j], l_pick == 0 ? 1 + rand_below(4) : t_list[j] / 2, min_prob(t_list[j]),
              32'(rand64()) | 32'd1);
        pulse_tick = '1;
        idle_cycles(1);
        pulse_tick = '1;
        idle_cycles(4);
        // many rows then one hot row, light and heavy
        for (int i = 0; i < 60 * limit + 200; i++) begin
          if (i % 3 == 0) act_at(0, 1, 0, sb_row(0, 1), chance(8));
          else act_at(0, 1, 0, sb_row(0, 100 + rand_below(200)), chance(8));
        end
        for (int i = 0; i < 3 * t_list[j]; i++) act_at(0, 1, 0, sb_row(0, 1));
        idle_cycles(4);
      end
    end
  endtask

  // one sub-bank taken to heavy, then acts and boundaries at every offset
  task automatic mode_window();
    apply(32, 2, min_prob(32), 32'h0bad_cafe);
    idle_cycles(4);
    for (int round = 0; round < 60; round++) begin
      for (int i = 0; i < 80; i++) act_at(Ranks - 1, 2 % Bgs, 3, sb_row(1, 1 + rand_below(60)));
      for (int i = 0; i < 40; i++) act_at(Ranks - 1, 2 % Bgs, 3, sb_row(1, 0));
      for (int offset = 0; offset < 6; offset++) begin
        for (int i = 0; i < 6; i++) begin
          if (i == offset) pulse_tick = Ranks'(round % 3 == 0 ? 1 : (1 << (Ranks - 1)));
          if (i == offset + 1 && round % 4 == 0) pulse_tick = '1;
          if (chance(3)) idle_cycles(1);
          else act_at(Ranks - 1, 2 % Bgs, 3, sb_row(1, 1 + rand_below(30)), chance(6));
        end
      end
      idle_cycles(rand_below(5));
    end
  endtask

  // clear and fail-closed at every offset from a hot act
  task automatic mode_clear();
    apply(32, 3, min_prob(32), 32'h2468_ace1);
    idle_cycles(4);
    for (int round = 0; round < 200; round++) begin
      for (int i = 0; i < 40; i++)
        act_at(0, 0, 0, sb_row(0, i % 3 == 0 ? 5 : 10 + rand_below(40)), chance(6));
      for (int offset = 0; offset < 6; offset++) begin
        for (int i = 0; i < 6; i++) begin
          if (i == offset) begin
            if (round % 3 == 2) fail_level = !fail_level;
            else pulse_clear = 1'b1;
            if (round % 5 == 4) pulse_tick = '1;
          end
          act_at(0, 0, 0, sb_row(0, 5), chance(8));
        end
      end
    end
  endtask

  // configuration changes and seed loads with acts in flight
  task automatic mode_cfg();
    apply(40, 4, min_prob(40), 32'h1111_2222);
    idle_cycles(4);
    for (int round = 0; round < 300; round++) begin
      // a map apply changes the row width only when quiescent, and clears the words only then
      if (round % 50 == 49) begin
        int new_row_bits;
        idle_cycles(4);
        new_row_bits = 12 + rand_below(5);
        pulse_clear = new_row_bits != row_bits;
        row_bits = new_row_bits;
        idle_cycles(1);
      end
      // S of a light sub-bank left above a lowered L
      if (round % 25 == 12) begin
        apply(thresh, thresh / 2, prob, seed);
        pulse_tick = '1;
        idle_cycles(1);
        pulse_tick = '1;
        idle_cycles(1);
        for (int r = 0; r < 3; r++)
          for (int i = 0; i <= 24; i++) act_at(0, 1, 3, sb_row(0, 100 * r + i));
        apply(thresh, 1 + rand_below(2), prob, seed);
        idle_cycles(1);
        act_at(0, 1, 3, sb_row(0, 7));
      end
      for (int i = 0; i < 30; i++)
        act_at(0, 1, 1, sb_row(2, i % 4 == 0 ? 9 : 12 + rand_below(40)), chance(6));
      case (round % 4)
        0: apply(thresh + 1 + rand_below(8), limit, prob, seed);
        1: apply(thresh, 1 + rand_below(thresh / 2), prob, seed);
        2: apply(thresh, limit, min_prob(thresh) + rand_below(16384 - min_prob(thresh) + 1),
                 32'(rand64()) | 32'd1);
        default: begin
          int new_t = 32 + rand_below(32);
          apply(new_t, 1 + rand_below(new_t / 2), min_prob(new_t), seed);
        end
      endcase
      for (int i = 0; i < 6; i++) act_at(0, 1, 1, sb_row(2, 9), chance(6));
    end
  endtask

  // corrupted header parity read back at each distance
  task automatic mode_parity();
    apply(32, 4, min_prob(32), 32'h5555_aaa1);
    idle_cycles(4);
    for (int round = 0; round < 120; round++) begin
      int gap = 1 + round % 7;
      for (int i = 0; i < 30; i++) act_at(0, 0, 2, sb_row(3, i % 3 != 0 ? 2 : 3 + rand_below(30)));
      idle_cycles(5);
      pulse_inject = 1'b1;
      idle_cycles(1);
      act_at(0, 0, 2, sb_row(3, 2));
      // a boundary or a clear after the corrupted write
      if (gap > 4) begin
        idle_cycles(3);
        if (round % 3 == 1) pulse_tick = '1;
        if (round % 5 == 2) pulse_clear = 1'b1;
        for (int i = 4; i < gap; i++) idle_cycles(1);
      end else begin
        for (int i = 1; i < gap; i++) idle_cycles(1);
      end
      act_at(0, 0, 2, sb_row(3, 2));
      idle_cycles(8);
      act_at(0, 0, 2, sb_row(3, 2));
      idle_cycles(5);
    end
  endtask

  task automatic mode_reset();
    apply(32, 2, min_prob(32), 32'h7777_1235);
    idle_cycles(4);
    for (int round = 0; round < 40; round++) begin
      random_traffic(200 + rand_below(200), 0, 0, 0, 0);
      reset_dut(1 + rand_below(20));
      // an act in the first cycle after reset, then a hot row
      act_at(0, 0, 0, sb_row(0, 5));
      if (round % 4 == 0) repeat (40) act_at(0, 0, 0, sb_row(0, 5));
    end
  endtask

  initial begin
    int stim_seed;

    if ($value$plusargs("seed=%d", stim_seed)) rng_state ^= 64'(stim_seed) * 64'h9e37_79b9_7f4a_7c15;
    void'($value$plusargs("mode=%s", mode));
    trace = $test$plusargs("trace");
    foreach (ev_seen[i]) ev_seen[i] = 0;
    lh_rh_dpi_reset(Reduced, int'(seed));
    act_valid = 1'b0;
    reset_dut(16);

    case (mode)
      "random": begin
        random_cfg(1'b1);
        idle_cycles(4);
        random_traffic(30000, 3000, 4000, 1500, 0);
      end
      "b2b": mode_b2b();
      "hot": mode_hot();
      "spill": mode_spill();
      "window": mode_window();
      "clear": mode_clear();
      "cfg": mode_cfg();
      "parity": mode_parity();
      "reset": mode_reset();
      default: $fatal(1, "unknown mode %s", mode);
    endcase
    idle_cycles(8);

    $display("%0d acts, %0d count triggers, %0d samples, %0d widening triggers", acts, trig_count,
             trig_sampled, trig_widened);
    $display("events: %0d to heavy, %0d heavy windows, %0d to light, %0d parity", ev_seen[0],
             ev_seen[1], ev_seen[2], ev_seen[3]);

    // every mode must reach what it is for
    if (trig_count == 0) fail("no count trigger reached");
    if (mode != "hot" && mode != "parity" && trig_sampled == 0) fail("no sample reached");
    if (mode == "parity" && ev_seen[3] == 0) fail("no parity error reached");
    $display("%0d ACTs to one sub-bank in consecutive cycles", back_to_back);
    if (mode == "b2b" && back_to_back == 0) fail("no ACTs to one sub-bank in consecutive cycles");
    if ((mode == "random" || mode == "window" || mode == "spill") &&
        (ev_seen[0] == 0 || ev_seen[1] == 0 || ev_seen[2] == 0))
      fail("a mode transition was not reached");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
