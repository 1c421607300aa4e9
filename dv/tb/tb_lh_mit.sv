`include "lh_defs.vh"

module tb_lh_mit;

  localparam int Ranks = `LH_RANKS;
  localparam int Banks = `LH_RANKS * `LH_BANKS;
  localparam int BankIdxW = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2;
  localparam int Depth = `LH_MIT_DEPTH;
  localparam int RowW = `LH_ROW_W;
  localparam int CmdW = `LH_CMD_W;
  localparam int Latency = 3;
  localparam int MaxReports = 12;

  localparam logic [3:0] OpNop = `LH_OP_NOP;
  localparam logic [3:0] OpAct = `LH_OP_ACT;
  localparam logic [3:0] OpPre = `LH_OP_PRE;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [4:0] cfg_row_bits;
  logic [1:0] cfg_radius;
  logic trig_valid;
  logic [BankIdxW-1:0] trig_bank;
  logic [RowW-1:0] trig_row;
  logic trig_widen;
  logic trig_sample;
  logic [1:0] trig_port;
  logic [CmdW-1:0] cmd0;
  logic cmd0_mit;
  logic [Banks-1:0] bank_open;
  logic [Banks-1:0] act_allowed;
  logic [Banks-1:0] bank_work;

  logic mit_valid;
  logic [CmdW-1:0] mit_cmd;
  logic [1:0] mit_port;
  logic [Banks-1:0] bank_hold;
  logic [Banks-1:0] bank_busy;
  logic charge_valid;
  logic [1:0] charge_port;
  logic ev_mit_count;
  logic ev_mit_sample;
  logic ev_stall;
  logic idle;

  lh_mit u_mit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_row_bits(cfg_row_bits),
      .cfg_radius(cfg_radius),
      .trig_valid(trig_valid),
      .trig_bank(trig_bank),
      .trig_row(trig_row),
      .trig_widen(trig_widen),
      .trig_sample(trig_sample),
      .trig_port(trig_port),
      .cmd0(cmd0),
      .cmd0_mit(cmd0_mit),
      .bank_open(bank_open),
      .act_allowed(act_allowed),
      .bank_work(bank_work),
      .mit_valid(mit_valid),
      .mit_cmd(mit_cmd),
      .mit_port(mit_port),
      .bank_hold(bank_hold),
      .bank_busy(bank_busy),
      .charge_valid(charge_valid),
      .charge_port(charge_port),
      .ev_mit_count(ev_mit_count),
      .ev_mit_sample(ev_mit_sample),
      .ev_stall(ev_stall),
      .idle(idle)
  );

  always #5 clk = ~clk;

  // test settings, chosen by the mode
  string mode;
  int seed;
  int cycles;
  int demand_trigger_pct;
  int widen_trigger_pct;
  int take_pct;
  int close_pct;
  int act_pct;
  int edge_pct;
  int hot_pct;
  int ready_delay_max;
  int reset_period;
  bit back_to_back;
  bit order_rounds;

  int errors;
  longint cycle;

  // stop at the last report, so that a broken build fails in seconds
  task automatic report(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
    if (errors >= MaxReports) begin
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endtask

  // command words and bank fields
  function automatic logic [CmdW-1:0] row_command(logic [3:0] op, int bank, int row);
    logic [CmdW-1:0] word;
    logic [5:0] wide;
    word = '0;
    wide = 6'(bank);
    word[`LH_C_OP+:4] = op;
    word[`LH_C_PHASE+:3] = `LH_ROW_PHASE;
    word[`LH_C_RANK] = (Ranks > 1) ? wide[BankIdxW-1] : 1'b0;
    word[`LH_C_BG+:`LH_BG_BITS] = wide[2+:`LH_BG_BITS];
    word[`LH_C_BANK+:2] = wide[1:0];
    if (op == OpAct) word[`LH_C_ROW+:RowW] = RowW'(row);
    return word;
  endfunction

  function automatic int bank_of(logic [CmdW-1:0] word);
    logic [5:0] wide;
    wide = {word[`LH_C_RANK], word[`LH_C_BG+:3], word[`LH_C_BANK+:2]};
    return int'(wide[BankIdxW-1:0]);
  endfunction

  // reference model of the queues, from the interface specification
  typedef struct {
    int count;
    int aggressor[Depth];
    int port[Depth];
    int low;
    int high;
    bit skip;
    int owed[$];
  } queue_t;

  queue_t queue[Banks];
  int order[$];
  int radius;
  int row_top;

  // issue register of the last cycles, index 0 is the current cycle
  logic [CmdW-1:0] cmd_hist[Latency+1];
  bit mit_hist[Latency+1];

  function automatic bit is_act(int age, int bank);
    return cmd_hist[age][`LH_C_OP+:4] == OpAct && bank_of(cmd_hist[age]) == bank;
  endfunction

  function automatic int demand_pending(int bank);
    int n = 0;
    for (int age = 0; age <= Latency; age++) if (is_act(age, bank) && !mit_hist[age]) n++;
    return n;
  endfunction

  function automatic bit mit_in_flight(int bank);
    for (int age = 0; age < Latency; age++) if (is_act(age, bank) && mit_hist[age]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int clip_low(int row);
    return (row >= radius) ? row - radius : 0;
  endfunction

  function automatic int clip_high(int row);
    return (row + radius <= row_top) ? row + radius : row_top;
  endfunction

  // victims of a row: within the radius, inside the bank, not the row itself
  task automatic owe_victims(int bank, int row);
    for (int v = clip_low(row); v <= clip_high(row); v++) begin
      bit seen = 1'b0;
      if (v == row) continue;
      foreach (queue[bank].owed[i]) if (queue[bank].owed[i] == v) seen = 1'b1;
      if (!seen) queue[bank].owed.push_back(v);
    end
  endtask

  // the head's range starts at its lowest victim and skips its aggressor
  task automatic form_head(int bank);
    int row = queue[bank].aggressor[0];
    queue[bank].low = clip_low(row);
    queue[bank].high = clip_high(row);
    queue[bank].skip = 1'b1;
    if (queue[bank].low == row) queue[bank].low++;
    queue[bank].owed.delete();
    owe_victims(bank, row);
  endtask

  function automatic bit head_ready(int bank, bit widen);
    return queue[bank].count > 0 && queue[bank].low <= queue[bank].high && !widen;
  endfunction

  task automatic model_reset();
    for (int b = 0; b < Banks; b++) begin
      queue[b].count = 0;
      queue[b].owed.delete();
    end
    order.delete();
    for (int b = 0; b < Banks; b++) begin
      order.push_back(b);
      passed_over[b] = 1'b0;
      overtaken[b] = '0;
    end
    first_offer = 1'b1;
    for (int age = 0; age <= Latency; age++) begin
      cmd_hist[age] = '0;
      mit_hist[age] = 1'b0;
    end
  endtask

  // coverage of the run
  int cov_push;
  int cov_widen;
  int cov_widen_lowered;
  int cov_unskip;
  int cov_retire;
  int cov_full;
  int cov_pending_hold;
  int cov_edge_low;
  int cov_edge_high;
  int cov_mit_acts;
  int cov_first_pick;
  int cov_passed_over;
  int cov_kept_place;
  int cov_rejoin;
  int cov_rejoin_passed;
  int cov_join_together;
  int cov_resets;
  int cov_radius2;
  int cov_offer_declined;

  // environment: bank state, tracker pipe and the row slot
  bit open_state[Banks];
  int closed_for[Banks];
  int ready_delay[Banks];
  bit gate_closed;
  int stall_left;
  int round_cycle;
  int order_banks[$];
  int order_set[$];
  bit first_offer;

  // request order history for the covers
  bit passed_over[Banks];
  logic [Banks-1:0] overtaken[Banks];

  typedef struct {
    bit valid;
    int bank;
    int row;
    bit widen;
    bit sample;
    int port;
  } trigger_t;

  trigger_t pipe[Latency];
  logic [CmdW-1:0] next_cmd;
  bit next_mit;
  int next_port;
  int cmd0_port;

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int pick_row();
    if (chance(edge_pct)) begin
      int offset = $urandom_range(2);
      return chance(50) ? offset : row_top - offset;
    end
    return $urandom_range(row_top);
  endfunction

  task automatic env_reset();
    for (int b = 0; b < Banks; b++) begin
      open_state[b] = 1'b0;
      closed_for[b] = 0;
      ready_delay[b] = 0;
    end
    for (int i = 0; i < Latency; i++) pipe[i].valid = 1'b0;
    next_cmd = '0;
    next_mit = 1'b0;
    next_port = 0;
    cmd0_port = 0;
    stall_left = 0;
    radius = 1 + int'((cycle / reset_period) % 2);
    row_top = (1 << $urandom_range(16, 12)) - 1;
  endtask

  // banks that take part in an ordering round
  task automatic order_round_start();
    order_banks.delete();
    order_banks.push_back(0);
    while (order_banks.size() < 4) begin
      int b = $urandom_range(Banks - 1);
      bit seen = 1'b0;
      foreach (order_banks[i]) if (order_banks[i] == b) seen = 1'b1;
      if (!seen) order_banks.push_back(b);
    end
    order_banks.shuffle();
    order_set = order_banks;
    gate_closed = 1'b1;
    round_cycle = 0;
  endtask

  // inputs of the current cycle
  task automatic drive_inputs();
    cmd0 = next_cmd;
    cmd0_mit = next_mit;
    cmd0_port = next_port;
    cfg_radius = 2'(radius);
    cfg_row_bits = 5'($clog2(row_top + 1));
    trig_valid = pipe[Latency-1].valid;
    trig_bank = BankIdxW'(pipe[Latency-1].bank);
    trig_row = RowW'(pipe[Latency-1].row);
    trig_widen = pipe[Latency-1].widen;
    trig_sample = pipe[Latency-1].sample;
    trig_port = 2'(pipe[Latency-1].port);
    for (int b = 0; b < Banks; b++) begin
      bit row_here = (cmd0[`LH_C_OP+:4] == OpAct || cmd0[`LH_C_OP+:4] == OpPre) && bank_of(cmd0) == b;
      bank_open[b] = open_state[b];
      act_allowed[b] = !open_state[b] && !row_here && closed_for[b] >= ready_delay[b] && !gate_closed &&
          chance(order_rounds ? 75 : 90);
      bank_work[b] = chance(30);
    end
    if (!rst_n) begin
      trig_valid = 1'b0;
      cmd0 = '0;
      cmd0_mit = 1'b0;
    end
    cmd_hist[0] = cmd0;
    mit_hist[0] = cmd0_mit;
  endtask

  // outputs of the current cycle against the model
  task automatic check_outputs();
    bit widen_here[Banks];
    logic [Banks-1:0] exp_hold;
    logic [Banks-1:0] exp_busy;
    int pick = -1;
    bit exp_charge;
    bit exp_idle = 1'b1;

    for (int b = 0; b < Banks; b++) begin
      widen_here[b] = trig_valid && trig_widen && int'(trig_bank) == b;
      exp_busy[b] = queue[b].count > 0;
      exp_hold[b] = queue[b].count > 0 || queue[b].count + demand_pending(b) >= Depth;
      if (queue[b].count > 0) exp_idle = 1'b0;
      if (queue[b].count == 0 && exp_hold[b]) cov_pending_hold++;
    end

    // first ready bank in request order
    foreach (order[i]) begin
      int b = order[i];
      if (head_ready(b, widen_here[b]) && act_allowed[b]) begin
        pick = b;
        break;
      end
    end

    if (pick >= 0) begin
      int others = 0;
      bit ahead = 1'b1;
      foreach (order[i]) begin
        int b = order[i];
        if (b == pick) begin
          ahead = 1'b0;
        end else if (ahead && queue[b].count > 0 && queue[b].low <= queue[b].high) begin
          passed_over[b] = 1'b1;
          cov_passed_over++;
        end
        if (b != pick && head_ready(b, widen_here[b]) && act_allowed[b]) begin
          others++;
          if (overtaken[b][pick]) cov_rejoin_passed++;
        end
      end
      if (passed_over[pick] && others > 0) cov_kept_place++;
    end

    if (mit_valid !== (pick >= 0)) begin
      report($sformatf("mit_valid %0b, model offers bank %0d", mit_valid, pick));
    end else if (pick >= 0) begin
      logic [CmdW-1:0] exp_cmd = row_command(OpAct, pick, queue[pick].low);
      if (mit_cmd !== exp_cmd) begin
        report($sformatf("offer bank %0d row %0d, model bank %0d row %0d", bank_of(mit_cmd),
                         mit_cmd[`LH_C_ROW+:RowW], pick, queue[pick].low));
      end
      if (mit_port !== 2'(queue[pick].port[0])) begin
        report($sformatf("offer of bank %0d charges port %0d, entry port %0d", pick, mit_port,
                         queue[pick].port[0]));
      end
    end

    if (bank_hold !== exp_hold) report($sformatf("bank_hold %h, model %h", bank_hold, exp_hold));
    if (bank_busy !== exp_busy) report($sformatf("bank_busy %h, model %h", bank_busy, exp_busy));
    if (idle !== exp_idle) report($sformatf("idle %0b, model %0b", idle, exp_idle));

    exp_charge = cmd0[`LH_C_OP+:4] == OpAct && cmd0_mit;
    if (charge_valid !== exp_charge) report($sformatf("charge_valid %0b, model %0b", charge_valid, exp_charge));
    if (exp_charge) begin
      int b = bank_of(cmd0);
      if (charge_port !== 2'(queue[b].port[0]) || charge_port !== 2'(cmd0_port)) begin
        report($sformatf("mitigation ACT of bank %0d charged to port %0d, entry port %0d", b, charge_port,
                         queue[b].port[0]));
      end
    end

    if (ev_mit_count !== (trig_valid && !trig_sample)) report("ev_mit_count");
    if (ev_mit_sample !== (trig_valid && trig_sample)) report("ev_mit_sample");
    if (ev_stall !== |(exp_hold & bank_work)) report("ev_stall");

    // the first offer after reset, with a choice to make
    if (pick >= 0 && first_offer) begin
      int ready = 0;
      for (int b = 0; b < Banks; b++) if (head_ready(b, widen_here[b]) && act_allowed[b]) ready++;
      if (ready > 1) cov_first_pick++;
      first_offer = 1'b0;

      // the round's queues took their entries in the order of its demand ACTs, so the first
      // offer is checked once more without the model's order
      if (order_rounds) begin
        int first = -1;
        foreach (order_set[i]) begin
          int b = order_set[i];
          if (first < 0 && head_ready(b, widen_here[b]) && act_allowed[b]) first = b;
        end
        if (!mit_valid || bank_of(mit_cmd) != first) begin
          report($sformatf("first offer of the round to bank %0d, round order %p gives bank %0d",
                           mit_valid ? bank_of(mit_cmd) : -1, order_set, first));
        end
      end
    end
  endtask

  // queue update at the end of the cycle
  task automatic model_step();
    logic [Banks-1:0] join_now = '0;

    for (int b = 0; b < Banks; b++) begin
      bit serve = is_act(0, b) && mit_hist[0];
      bit widen = trig_valid && trig_widen && int'(trig_bank) == b;
      bit push = trig_valid && !trig_widen && int'(trig_bank) == b;
      bit retire;

      if (serve || (push && queue[b].count == 0)) join_now[b] = 1'b1;

      if (serve) begin
        int row = int'(cmd0[`LH_C_ROW+:RowW]);
        if (queue[b].count == 0 || row != queue[b].low) begin
          report($sformatf("mitigation ACT of bank %0d row %0d, head low end %0d", b, row, queue[b].low));
        end
        foreach (queue[b].owed[i]) begin
          if (queue[b].owed[i] == row) begin
            queue[b].owed.delete(i);
            break;
          end
        end
        queue[b].low++;
        if (queue[b].skip && queue[b].low == queue[b].aggressor[0]) queue[b].low++;
        cov_mit_acts++;
        if (row == 0) cov_edge_low++;
        if (row == row_top) cov_edge_high++;
      end

      if (widen) begin
        int low = clip_low(int'(trig_row));
        int high = clip_high(int'(trig_row));
        cov_widen++;
        if (queue[b].count == 0) begin
          report($sformatf("widening trigger of bank %0d without a head entry", b));
        end else begin
          if (low < queue[b].low) begin
            queue[b].low = low;
            cov_widen_lowered++;
          end
          if (high > queue[b].high) queue[b].high = high;
          if (queue[b].skip && queue[b].aggressor[0] >= low && queue[b].aggressor[0] <= high) begin
            queue[b].skip = 1'b0;
            cov_unskip++;
          end
          owe_victims(b, int'(trig_row));
        end
      end

      retire = queue[b].count > 0 && queue[b].low > queue[b].high && !bank_open[b] && !mit_in_flight(b) &&
          !widen;
      if (retire) begin
        if (queue[b].owed.size() != 0) begin
          report($sformatf("entry of bank %0d aggressor %0d retires with %0d victims not activated, first %0d", b,
                           queue[b].aggressor[0], queue[b].owed.size(), queue[b].owed[0]));
        end
        for (int e = 0; e < Depth - 1; e++) begin
          queue[b].aggressor[e] = queue[b].aggressor[e+1];
          queue[b].port[e] = queue[b].port[e+1];
        end
        queue[b].count--;
        cov_retire++;
        if (queue[b].count > 0) form_head(b);
      end

      if (push) begin
        cov_push++;
        if (queue[b].count == Depth) begin
          report($sformatf("trigger of bank %0d meets a full queue", b));
        end else begin
          queue[b].aggressor[queue[b].count] = int'(trig_row);
          queue[b].port[queue[b].count] = int'(trig_port);
          queue[b].count++;
          if (queue[b].count == Depth) cov_full++;
          if (queue[b].count == 1) form_head(b);
        end
      end
    end

    // joining banks go to the back, lowest index first
    if (join_now != '0) begin
      if ($countones(join_now) > 1) cov_join_together++;
      for (int b = 0; b < Banks; b++) begin
        if (!join_now[b]) continue;
        overtaken[b] = '0;
        if (is_act(0, b) && mit_hist[0]) begin
          bit ahead = 1'b1;
          foreach (order[i]) begin
            int other = order[i];
            if (other == b) ahead = 1'b0;
            else if (!ahead && !join_now[other] && queue[other].count > 0) overtaken[b][other] = 1'b1;
          end
          if (overtaken[b] != '0) cov_rejoin++;
        end
      end
      for (int b = 0; b < Banks; b++) begin
        if (!join_now[b]) continue;
        foreach (order[i]) begin
          if (order[i] == b) begin
            order.delete(i);
            break;
          end
        end
        order.push_back(b);
        passed_over[b] = 1'b0;
        for (int other = 0; other < Banks; other++) overtaken[other][b] = 1'b0;
      end
    end

    if (radius == 2 && trig_valid) cov_radius2++;

    for (int age = Latency; age > 0; age--) begin
      cmd_hist[age] = cmd_hist[age-1];
      mit_hist[age] = mit_hist[age-1];
    end
  endtask

  // bank state, triggers and the next row command
  task automatic env_step();
    bit is_row_act = cmd0[`LH_C_OP+:4] == OpAct;
    int bank = bank_of(cmd0);
    int open_busy[$];
    int open_idle[$];
    int act_ok[$];

    for (int i = Latency - 1; i > 0; i--) pipe[i] = pipe[i-1];
    pipe[0].valid = 1'b0;
    if (is_row_act) begin
      bit order_act = order_rounds && !cmd0_mit;
      pipe[0].valid = order_act || chance(cmd0_mit ? widen_trigger_pct : demand_trigger_pct);
      pipe[0].bank = bank;
      pipe[0].row = int'(cmd0[`LH_C_ROW+:RowW]);
      pipe[0].widen = cmd0_mit;
      pipe[0].sample = !cmd0_mit && chance(30);
      pipe[0].port = cmd0_port;
    end

    for (int b = 0; b < Banks; b++) begin
      if (is_row_act && bank == b) begin
        open_state[b] = 1'b1;
      end else if (cmd0[`LH_C_OP+:4] == OpPre && bank == b) begin
        open_state[b] = 1'b0;
        closed_for[b] = 0;
        ready_delay[b] = $urandom_range(ready_delay_max);
      end else if (!open_state[b] && closed_for[b] < 1000) begin
        closed_for[b]++;
      end
    end

    // row slot: precharge of a mitigating bank, the offer, then demand commands
    next_cmd = '0;
    next_mit = 1'b0;
    next_port = 0;
    for (int b = 0; b < Banks; b++) begin
      bit row_here = (cmd0[`LH_C_OP+:4] == OpAct || cmd0[`LH_C_OP+:4] == OpPre) && bank == b;
      if (open_state[b] && !row_here && bank_busy[b]) open_busy.push_back(b);
      if (open_state[b] && !row_here && !bank_busy[b]) open_idle.push_back(b);
      if (!bank_hold[b] && (back_to_back || act_allowed[b])) act_ok.push_back(b);
    end

    if (stall_left > 0) begin
      stall_left--;
      if (mit_valid) cov_offer_declined++;
    end else if (open_busy.size() > 0 && chance(close_pct)) begin
      next_cmd = row_command(OpPre, open_busy[$urandom_range(open_busy.size() - 1)], 0);
    end else if (mit_valid && chance(take_pct)) begin
      next_cmd = mit_cmd;
      next_mit = 1'b1;
      next_port = int'(mit_port);
    end else begin
      if (mit_valid) cov_offer_declined++;
      if (order_rounds) begin
        if (order_banks.size() > 0 && round_cycle >= 2) begin
          int b = order_banks[0];
          if (!bank_hold[b] && !open_state[b] && !(bank == b && is_row_act)) begin
            next_cmd = row_command(OpAct, b, pick_row());
            next_port = $urandom_range(3);
            void'(order_banks.pop_front());
          end
        end
      end else if (open_idle.size() > 0 && chance(20)) begin
        next_cmd = row_command(OpPre, open_idle[$urandom_range(open_idle.size() - 1)], 0);
      end else if (act_ok.size() > 0 && chance(act_pct)) begin
        int b = act_ok[$urandom_range(act_ok.size() - 1)];
        if (chance(hot_pct)) begin
          foreach (act_ok[i]) if (act_ok[i] < 2) b = act_ok[i];
        end
        next_cmd = row_command(OpAct, b, pick_row());
        next_port = $urandom_range(3);
      end
      if (chance(1) && !order_rounds) stall_left = $urandom_range(40, 1);
    end
  endtask

  task automatic apply_mode();
    demand_trigger_pct = 10;
    widen_trigger_pct = 10;
    take_pct = 90;
    close_pct = 70;
    act_pct = 60;
    edge_pct = 10;
    hot_pct = 0;
    ready_delay_max = 6;
    reset_period = 40000;
    back_to_back = 1'b0;
    order_rounds = 1'b0;
    cycles = 200000;
    case (mode)
      "random": ;
      "edge": begin
        edge_pct = 100;
        demand_trigger_pct = 30;
        widen_trigger_pct = 40;
        reset_period = 5000;
      end
      "widen": begin
        demand_trigger_pct = 20;
        widen_trigger_pct = 60;
        reset_period = 20000;
      end
      "full": begin
        back_to_back = 1'b1;
        demand_trigger_pct = 80;
        widen_trigger_pct = 20;
        take_pct = 40;
        act_pct = 90;
        hot_pct = 60;
        ready_delay_max = 12;
      end
      "order": begin
        order_rounds = 1'b1;
        cycles = 60000;
        reset_period = 300;
        ready_delay_max = 0;
      end
      default: begin
        $display("ERROR unknown mode %s", mode);
        errors++;
      end
    endcase
  endtask

  // a mode that cannot show what it is for fails
  task automatic need(string name, int value, int least);
    $display("  %-24s %0d", name, value);
    if (value < least) begin
      errors++;
      $display("ERROR %s is %0d, the mode needs at least %0d", name, value, least);
    end
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    apply_mode();
    env_reset();
    model_reset();
    gate_closed = 1'b0;
    if (order_rounds) order_round_start();

    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      cycle = n;
      rst_n = !(n < 4 || (n % reset_period) < 2);
      // the round's banks become ready together once each is queued and closed
      if (rst_n && order_rounds) begin
        round_cycle++;
        if (gate_closed && order_banks.size() == 0) begin
          bit all_ready = 1'b1;
          foreach (order_set[i]) begin
            if (queue[order_set[i]].count == 0 || open_state[order_set[i]]) all_ready = 1'b0;
          end
          if (all_ready || round_cycle > 60) gate_closed = 1'b0;
        end
      end
      drive_inputs();
      #1;
      if (rst_n) begin
        check_outputs();
        model_step();
        env_step();
      end else begin
        model_reset();
        env_reset();
        cov_resets++;
        if (order_rounds) order_round_start();
      end
    end

    $display("tb_lh_mit %s seed %0d, %0d cycles, %0d banks, coverage:", mode, seed, cycles, Banks);
    need("demand triggers", cov_push, 1);
    need("mitigation ACTs", cov_mit_acts, 1);
    need("retirements", cov_retire, 1);
    need("resets", cov_resets, 1);
    need("widenings", cov_widen, (mode == "order") ? 0 : 1);
    need("widenings lowering low", cov_widen_lowered, (mode == "widen" || mode == "edge") ? 1 : 0);
    need("skips cleared", cov_unskip, (mode == "widen") ? 1 : 0);
    need("radius 2 triggers", cov_radius2, (mode == "order") ? 0 : 1);
    need("full queues", cov_full, (mode == "full") ? 1 : 0);
    need("holds before an entry", cov_pending_hold, (mode == "full") ? 1 : 0);
    need("victim ACTs of row 0", cov_edge_low, (mode == "edge") ? 1 : 0);
    need("victim ACTs of the top row", cov_edge_high, (mode == "edge") ? 1 : 0);
    need("first offers after reset", cov_first_pick, (mode == "order") ? 20 : 0);
    need("passed over, not ready", cov_passed_over, 1);
    need("offers of a passed bank", cov_kept_place, (mode == "order") ? 20 : 1);
    need("re-joins past a queued bank", cov_rejoin, (mode == "order") ? 20 : 1);
    need("offers past a re-joined bank", cov_rejoin_passed, (mode == "order") ? 20 : 1);
    need("banks joining together", cov_join_together, (mode == "order") ? 0 : 1);
    need("offers not taken", cov_offer_declined, (mode == "order") ? 0 : 1);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
