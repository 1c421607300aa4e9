`include "lh_defs.vh"

module tb_lh_pm;

  localparam int Subch = `LH_SUBCH;
  localparam int Ranks = `LH_RANKS;
  localparam int CycleLimit = 400000;
  localparam int MaxReports = 12;

  // power states and command codes of the interface specification
  localparam int Active = 0;
  localparam int PowerDown = 1;
  localparam int SelfRefresh = 2;
  localparam int OpNop = 0;
  localparam int OpAct = 1;
  localparam int OpPre = 2;
  localparam int OpRefab = 4;
  localparam int OpPde = 6;
  localparam int OpPdx = 7;
  localparam int OpSre = 8;
  localparam int OpSrx = 9;
  localparam int OpRd = 10;

  // power group offsets
  localparam int RegCtrl = 'h280;
  localparam int RegPdIdle = 'h284;
  localparam int RegSrIdle = 'h288;
  localparam int RegStatus = 'h28C;
  localparam int RegTPd = 'h290;
  localparam int RegTXp = 'h294;
  localparam int RegTCpded = 'h298;
  localparam int RegTCsl = 'h29C;
  localparam int RegTXs = 'h2A0;
  localparam int RegTXsDll = 'h2A4;
  localparam int RegCountFirst = 'h2C0;
  localparam int Counters = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // register port of lh_csr_pm
  logic [`LH_APB_ADDR_W-1:0] reg_addr;
  logic reg_write;
  logic [31:0] reg_wdata;
  logic reg_hit;
  logic reg_read_only;
  logic reg_lockable;
  logic [31:0] reg_rdata;

  logic cfg_pd_en;
  logic cfg_sr_en;
  logic [15:0] cfg_pd_idle;
  logic [23:0] cfg_sr_idle;
  logic [7:0] cfg_t_pd;
  logic [7:0] cfg_t_xp;
  logic [7:0] cfg_t_cpded;
  logic [7:0] cfg_t_csl;
  logic [9:0] cfg_t_xs;
  logic [11:0] cfg_t_xs_dll;

  // per-subchannel ports of lh_pm
  logic [Subch-1:0] run;
  logic [Ranks-1:0] rank_work[Subch];
  logic [Ranks-1:0] mit_work[Subch];
  logic [Ranks-1:0] ref_due[Subch];
  logic [Ranks-1:0] rank_ready[Subch];
  logic [`LH_CMD_W-1:0] cmd0[Subch];
  logic [`LH_CMD_W-1:0] cmd1[Subch];
  logic [Subch-1:0] pm_take;
  logic [3:0] group_busy[Subch];
  logic [3:0] group_input[Subch];
  logic [Subch-1:0] pm_valid;
  logic [`LH_CMD_W-1:0] pm_cmd[Subch];
  logic [Ranks-1:0] rank_block[Subch];
  logic [Ranks-1:0] rank_cas_block[Subch];
  logic [Ranks-1:0] rank_close[Subch];
  logic [Ranks-1:0] ref_stop[Subch];
  logic [Subch-1:0] scrub_pause;
  logic [Subch-1:0] tracker_lost;
  logic [3:0] gate_enable[Subch];
  logic [2*Ranks-1:0] rank_state[Subch];
  logic [Subch-1:0] ev_pd_entry;
  logic [Subch-1:0] ev_sr_entry;

  logic [2*Subch*Ranks-1:0] pm_state_flat;
  logic [4*Subch-1:0] gate_flat;

  lh_csr_pm u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .reg_addr(reg_addr),
      .reg_write(reg_write),
      .reg_wdata(reg_wdata),
      .reg_hit(reg_hit),
      .reg_read_only(reg_read_only),
      .reg_lockable(reg_lockable),
      .reg_rdata(reg_rdata),
      .pm_state(pm_state_flat),
      .ev_pd_entry(ev_pd_entry),
      .ev_sr_entry(ev_sr_entry),
      .gate_enable(gate_flat),
      .cfg_pd_en(cfg_pd_en),
      .cfg_sr_en(cfg_sr_en),
      .cfg_pd_idle(cfg_pd_idle),
      .cfg_sr_idle(cfg_sr_idle),
      .cfg_t_pd(cfg_t_pd),
      .cfg_t_xp(cfg_t_xp),
      .cfg_t_cpded(cfg_t_cpded),
      .cfg_t_csl(cfg_t_csl),
      .cfg_t_xs(cfg_t_xs),
      .cfg_t_xs_dll(cfg_t_xs_dll)
  );

  for (genvar gs = 0; gs < Subch; gs++) begin : g_sub
    lh_pm u_pm (
        .clk(clk),
        .rst_n(rst_n),
        .run(run[gs]),
        .cfg_pd_en(cfg_pd_en),
        .cfg_sr_en(cfg_sr_en),
        .cfg_pd_idle(cfg_pd_idle),
        .cfg_sr_idle(cfg_sr_idle),
        .cfg_t_pd(cfg_t_pd),
        .cfg_t_xp(cfg_t_xp),
        .cfg_t_cpded(cfg_t_cpded),
        .cfg_t_csl(cfg_t_csl),
        .cfg_t_xs(cfg_t_xs),
        .cfg_t_xs_dll(cfg_t_xs_dll),
        .rank_work(rank_work[gs]),
        .mit_work(mit_work[gs]),
        .ref_due(ref_due[gs]),
        .rank_ready(rank_ready[gs]),
        .cmd0(cmd0[gs]),
        .cmd1(cmd1[gs]),
        .pm_take(pm_take[gs]),
        .group_busy(group_busy[gs]),
        .group_input(group_input[gs]),
        .pm_valid(pm_valid[gs]),
        .pm_cmd(pm_cmd[gs]),
        .rank_block(rank_block[gs]),
        .rank_cas_block(rank_cas_block[gs]),
        .rank_close(rank_close[gs]),
        .ref_stop(ref_stop[gs]),
        .scrub_pause(scrub_pause[gs]),
        .tracker_lost(tracker_lost[gs]),
        .gate_enable(gate_enable[gs]),
        .rank_state(rank_state[gs]),
        .ev_pd_entry(ev_pd_entry[gs]),
        .ev_sr_entry(ev_sr_entry[gs])
    );
    assign pm_state_flat[2*Ranks*gs+:2*Ranks] = rank_state[gs];
    assign gate_flat[4*gs+:4] = gate_enable[gs];
  end

  always #5 clk = ~clk;

  longint unsigned rng_state = 64'h3c6e_f372_fe94_f82b;
  int errors = 0;
  int cycles = 0;
  string mode = "random";
  bit trace = 1'b0;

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

  function automatic int rand_below(int limit);
    return int'(rand64() % longint'(limit));
  endfunction

  function automatic bit chance(int one_in);
    return rand_below(one_in) == 0;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= MaxReports) $display("ERROR cycle %0d: %s", cycles, what);
  endfunction

  function automatic int larger(int a, int b);
    return a > b ? a : b;
  endfunction

  // reference model of the power manager, from the unit description

  // registers as software sees them
  int m_pd_en;
  int m_sr_en;
  int m_pd_idle;
  int m_sr_idle;
  int m_t_pd;
  int m_t_xp;
  int m_t_cpded;
  int m_t_csl;
  int m_t_xs;
  int m_t_xs_dll;
  longint m_count[Counters];

  // per rank and subchannel
  int m_state[Subch][Ranks];
  int m_hold[Subch][Ranks];
  int m_cas_hold[Subch][Ranks];
  int m_idle[Subch][Ranks];
  bit m_pd_reached[Subch][Ranks];
  int m_sub_idle[Subch];
  bit m_sr_reached[Subch];
  bit m_lost[Subch];
  bit m_pd_event[Subch];
  bit m_sr_event[Subch];

  // what the model asks for in the current cycle
  bit e_valid[Subch];
  int e_op[Subch];
  int e_rank[Subch];
  bit e_wake[Subch][Ranks];
  bit e_close[Subch][Ranks];
  bit e_sr_goal[Subch];

  function automatic void model_reset_registers();
    m_pd_en = 0;
    m_sr_en = 0;
    m_pd_idle = 256;
    m_sr_idle = 16384;
    m_t_pd = 3;
    m_t_xp = 3;
    m_t_cpded = 2;
    m_t_csl = 4;
    m_t_xs = 98;
    m_t_xs_dll = 256;
    foreach (m_count[i]) m_count[i] = 0;
  endfunction

  function automatic void model_reset_state();
    for (int s = 0; s < Subch; s++) begin
      for (int r = 0; r < Ranks; r++) begin
        m_state[s][r] = Active;
        m_hold[s][r] = 0;
        m_cas_hold[s][r] = 0;
        m_idle[s][r] = 0;
        m_pd_reached[s][r] = 0;
      end
      m_sub_idle[s] = 0;
      m_sr_reached[s] = 0;
      m_lost[s] = 0;
      m_pd_event[s] = 0;
      m_sr_event[s] = 0;
    end
  endfunction

  function automatic bit cmd_for_rank(logic [`LH_CMD_W-1:0] word, int r);
    return word[3:0] != 4'd0 && int'(word[`LH_C_RANK]) == r;
  endfunction

  function automatic bit all_asleep(int s);
    for (int r = 0; r < Ranks; r++) if (m_state[s][r] == Active) return 0;
    return 1;
  endfunction

  function automatic int block_of(int s, int r);
    return m_state[s][r] != Active || m_hold[s][r] != 0;
  endfunction

  function automatic int cas_block_of(int s, int r);
    return block_of(s, r) || m_cas_hold[s][r] != 0;
  endfunction

  // combinational part for the inputs of this cycle
  function automatic void model_eval();
    for (int s = 0; s < Subch; s++) begin
      bit work_any = 0;
      bit enter_ok;
      bit pd_goal;
      for (int r = 0; r < Ranks; r++) begin
        e_wake[s][r] = rank_work[s][r] || mit_work[s][r] || ref_due[s][r];
        work_any |= rank_work[s][r] || mit_work[s][r];
      end
      e_sr_goal[s] = run[s] && m_sr_en != 0 && !work_any && m_sr_reached[s];
      e_valid[s] = 0;
      e_op[s] = OpNop;
      e_rank[s] = 0;
      // entries by the lowest rank, then exits override them
      for (int r = Ranks - 1; r >= 0; r--) begin
        pd_goal = run[s] && m_pd_en != 0 && m_pd_reached[s][r];
        enter_ok = run[s] && m_state[s][r] == Active && m_hold[s][r] == 0 && rank_ready[s][r] &&
            !e_wake[s][r] && !cmd_for_rank(cmd0[s], r) && !cmd_for_rank(cmd1[s], r);
        e_close[s][r] = m_state[s][r] == Active && !e_wake[s][r] && (pd_goal || e_sr_goal[s]);
        if (enter_ok && e_sr_goal[s]) begin
          e_valid[s] = 1;
          e_op[s] = OpSre;
          e_rank[s] = r;
        end else if (enter_ok && pd_goal) begin
          e_valid[s] = 1;
          e_op[s] = OpPde;
          e_rank[s] = r;
        end
      end
      for (int r = Ranks - 1; r >= 0; r--) begin
        if (m_state[s][r] == PowerDown && m_hold[s][r] == 0 &&
            (e_wake[s][r] || e_sr_goal[s] || m_pd_en == 0)) begin
          e_valid[s] = 1;
          e_op[s] = OpPdx;
          e_rank[s] = r;
        end
        if (m_state[s][r] == SelfRefresh && m_hold[s][r] == 0 && !e_sr_goal[s]) begin
          e_valid[s] = 1;
          e_op[s] = OpSrx;
          e_rank[s] = r;
        end
      end
    end
  endfunction

  function automatic int load(int value);
    return value == 0 ? 0 : value - 1;
  endfunction

  // clock edge: counters see this cycle, then state moves
  function automatic void model_step(bit write, int addr, int data);
    int add[Counters];
    foreach (add[i]) add[i] = 0;
    for (int s = 0; s < Subch; s++) begin
      add[0] += m_pd_event[s];
      add[1] += m_sr_event[s];
      for (int r = 0; r < Ranks; r++) begin
        add[2] += m_state[s][r] == PowerDown;
        add[3] += m_state[s][r] == SelfRefresh;
      end
      for (int g = 0; g < 4; g++) add[4+g] += !expected_enable(s, g);
    end
    for (int i = 0; i < Counters; i++) begin
      if (write && addr == RegCountFirst + 4 * i) m_count[i] = add[i];
      else m_count[i] = m_count[i] + add[i] > 64'hFFFF_FFFF ? 64'hFFFF_FFFF : m_count[i] + add[i];
    end

    for (int s = 0; s < Subch; s++) begin
      bit work_any = 0;
      bit taken = e_valid[s] && pm_take[s];
      for (int r = 0; r < Ranks; r++) work_any |= rank_work[s][r] || mit_work[s][r];
      m_sub_idle[s] = (!run[s] || work_any) ? 0 : (m_sub_idle[s] == 24'hFF_FFFF ? m_sub_idle[s] :
                                                   m_sub_idle[s] + 1);
      m_sr_reached[s] = m_sub_idle[s] >= m_sr_idle;
      for (int r = 0; r < Ranks; r++) begin
        if (m_hold[s][r] != 0) m_hold[s][r]--;
        if (m_cas_hold[s][r] != 0) m_cas_hold[s][r]--;
        if (taken && e_rank[s] == r) begin
          case (e_op[s])
            OpPde: begin
              m_state[s][r] = PowerDown;
              m_hold[s][r]  = load(larger(m_t_pd, m_t_cpded));
            end
            OpPdx: begin
              m_state[s][r] = Active;
              m_hold[s][r]  = load(m_t_xp);
            end
            OpSre: begin
              m_state[s][r] = SelfRefresh;
              m_hold[s][r]  = load(larger(m_t_csl, m_t_cpded));
            end
            default: begin
              m_state[s][r] = Active;
              m_hold[s][r] = load(m_t_xs);
              m_cas_hold[s][r] = load(m_t_xs_dll);
            end
          endcase
        end
        m_idle[s][r] = (!run[s] || e_wake[s][r]) ? 0 : (m_idle[s][r] == 'hFFFF ? m_idle[s][r] :
                                                        m_idle[s][r] + 1);
        m_pd_reached[s][r] = m_idle[s][r] >= m_pd_idle;
      end
      m_lost[s] = taken && e_op[s] == OpSrx;
      m_pd_event[s] = taken && e_op[s] == OpPde;
      m_sr_event[s] = taken && e_op[s] == OpSre;
    end

    // register writes take effect after the edge
    if (write) begin
      case (addr)
        RegCtrl: begin
          m_pd_en = data & 1;
          m_sr_en = (data >> 1) & 1;
        end
        RegPdIdle: m_pd_idle = data & 'hFFFF;
        RegSrIdle: m_sr_idle = data & 'hFF_FFFF;
        RegTPd: m_t_pd = data & 'hFF;
        RegTXp: m_t_xp = data & 'hFF;
        RegTCpded: m_t_cpded = data & 'hFF;
        RegTCsl: m_t_csl = data & 'hFF;
        RegTXs: m_t_xs = data & 'h3FF;
        RegTXsDll: m_t_xs_dll = data & 'hFFF;
        default: ;
      endcase
    end
  endfunction

  function automatic bit expected_enable(int s, int g);
    bit own = (g == 1 && e_valid[s]) || (g == 2 && m_lost[s]);
    return group_busy[s][g] || group_input[s][g] || own || !rst_n;
  endfunction

  function automatic logic [31:0] expected_read(int addr, output bit hit, output bit read_only,
                                                output bit lockable);
    logic [31:0] value = '0;
    hit = 1;
    read_only = 0;
    lockable = 0;
    case (addr)
      RegCtrl:   value = 32'(m_pd_en | (m_sr_en << 1));
      RegPdIdle: value = 32'(m_pd_idle);
      RegSrIdle: value = 32'(m_sr_idle);
      RegStatus: begin
        read_only = 1;
        for (int s = 0; s < Subch; s++)
        for (int r = 0; r < Ranks; r++) value[4*s+2*r+:2] = 2'(m_state[s][r]);
      end
      RegTPd: begin
        value = 32'(m_t_pd);
        lockable = 1;
      end
      RegTXp: begin
        value = 32'(m_t_xp);
        lockable = 1;
      end
      RegTCpded: begin
        value = 32'(m_t_cpded);
        lockable = 1;
      end
      RegTCsl: begin
        value = 32'(m_t_csl);
        lockable = 1;
      end
      RegTXs: begin
        value = 32'(m_t_xs);
        lockable = 1;
      end
      RegTXsDll: begin
        value = 32'(m_t_xs_dll);
        lockable = 1;
      end
      default: begin
        if (addr >= RegCountFirst && addr < RegCountFirst + 4 * Counters)
          value = 32'(m_count[(addr-RegCountFirst)/4]);
        else hit = 0;
      end
    endcase
    return value;
  endfunction

  // timing scoreboard from the interface table, in cycles of cmd0 and cmd1

  longint last_pde[Subch][Ranks];
  longint last_sre[Subch][Ranks];
  longint last_pdx[Subch][Ranks];
  longint last_srx[Subch][Ranks];
  int need_pdx[Subch][Ranks];
  int need_srx[Subch][Ranks];
  int need_after_pdx[Subch][Ranks];
  int need_row_after_srx[Subch][Ranks];
  int need_col_after_srx[Subch][Ranks];

  function automatic void timing_reset();
    for (int s = 0; s < Subch; s++)
    for (int r = 0; r < Ranks; r++) begin
      last_pde[s][r] = -100000;
      last_sre[s][r] = -100000;
      last_pdx[s][r] = -100000;
      last_srx[s][r] = -100000;
    end
  endfunction

  function automatic void timing_check(int s, logic [`LH_CMD_W-1:0] word, bit column);
    int r = int'(word[`LH_C_RANK]);
    int op = int'(word[3:0]);
    longint now = cycles;
    if (op == OpNop) return;
    if (now - last_pdx[s][r] < need_after_pdx[s][r])
      fail($sformatf(
           "sub %0d rank %0d op %0d %0d cycles after PDX, T_XP needs %0d",
           s,
           r,
           op,
           now - last_pdx[s][r],
           need_after_pdx[s][r]
           ));
    if (!column && now - last_srx[s][r] < need_row_after_srx[s][r])
      fail($sformatf(
           "sub %0d rank %0d op %0d %0d cycles after SRX, T_XS needs %0d",
           s,
           r,
           op,
           now - last_srx[s][r],
           need_row_after_srx[s][r]
           ));
    if (column && now - last_srx[s][r] < need_col_after_srx[s][r])
      fail($sformatf(
           "sub %0d rank %0d column op %0d %0d cycles after SRX, %0d needed",
           s,
           r,
           op,
           now - last_srx[s][r],
           need_col_after_srx[s][r]
           ));
    case (op)
      OpPde:   last_pde[s][r] = now;
      OpSre:   last_sre[s][r] = now;
      OpPdx: begin
        if (now - last_pde[s][r] < need_pdx[s][r])
          fail($sformatf(
               "sub %0d rank %0d PDX %0d cycles after PDE, %0d needed",
               s,
               r,
               now - last_pde[s][r],
               need_pdx[s][r]
               ));
        last_pdx[s][r] = now;
      end
      OpSrx: begin
        if (now - last_sre[s][r] < need_srx[s][r])
          fail($sformatf(
               "sub %0d rank %0d SRX %0d cycles after SRE, %0d needed",
               s,
               r,
               now - last_sre[s][r],
               need_srx[s][r]
               ));
        last_srx[s][r] = now;
      end
      default: ;
    endcase
  endfunction

  // stimulus

  // activity per rank: work and mitigation bursts with idle gaps, refresh per interval
  int work_left[Subch][Ranks];
  int gap_left[Subch][Ranks];
  int mit_left[Subch][Ranks];
  int refresh_timer[Subch][Ranks];
  int refresh_interval = 600;
  int gap_low = 0;
  int gap_high = 60;
  int mit_one_in = 400;
  int slot_busy_one_in = 5;
  int ready_delay[Subch][Ranks];
  bit quiet = 0;

  // the row and column commands that the picker would issue next cycle
  logic [`LH_CMD_W-1:0] next_cmd0[Subch];
  logic [`LH_CMD_W-1:0] next_cmd1[Subch];

  // what the tests reached
  int seen_pde = 0;
  int seen_sre = 0;
  int seen_pdx = 0;
  int seen_srx = 0;
  int seen_lost = 0;
  int exit_demand = 0;
  int exit_refresh = 0;
  int exit_mit = 0;
  int exit_disabled = 0;
  int exit_for_sr = 0;
  int sre_from_pd = 0;
  int sre_from_active = 0;
  int resets_in[3];
  int first_cycle_access = 0;
  int seen_saturated = 0;
  bit was_pd[Subch][Ranks];

  // register bus, driven for the next cycle
  bit pending_write = 0;
  int pending_addr = 0;
  int pending_data = 0;
  bit pending_read = 0;
  bit bus_write = 0;
  int bus_addr = 0;
  int bus_data = 0;
  bit bus_read = 0;
  bit live = 0;
  bit load_pending = 0;
  logic [31:0] load_value;
  bit want_rst_n = 0;
  bit want_run = 0;

  function automatic void stimulus_reset();
    for (int s = 0; s < Subch; s++)
    for (int r = 0; r < Ranks; r++) begin
      work_left[s][r] = 0;
      gap_left[s][r] = rand_below(20);
      mit_left[s][r] = 0;
      refresh_timer[s][r] = refresh_interval;
      ready_delay[s][r] = 0;
      next_cmd0[s] = '0;
      next_cmd1[s] = '0;
    end
  endfunction

  function automatic logic [`LH_CMD_W-1:0] word(int op, int rank);
    logic [`LH_CMD_W-1:0] w = '0;
    w[3:0] = 4'(op);
    w[`LH_C_PHASE+:3] = op >= OpRd ? 3'd4 : 3'd0;
    w[`LH_C_RANK] = 1'(rank);
    w[`LH_C_BG+:3] = op == OpAct || op == OpRd || op == OpPre ? 3'(rand64()) : 3'd0;
    return w;
  endfunction

  // inputs of the coming cycle, from the model's state
  task automatic drive_inputs();
    for (int s = 0; s < Subch; s++) begin
      for (int r = 0; r < Ranks; r++) begin
        // demand work in bursts, paused while quiet
        if (work_left[s][r] > 0) work_left[s][r]--;
        else if (gap_left[s][r] > 0) gap_left[s][r]--;
        else if (!quiet) begin
          work_left[s][r] = 1 + rand_below(30);
          gap_left[s][r]  = gap_low + rand_below(gap_high - gap_low + 1);
        end
        if (mit_left[s][r] > 0) mit_left[s][r]--;
        else if (!quiet && mit_one_in > 0 && chance(mit_one_in)) mit_left[s][r] = 1 + rand_below(6);
        rank_work[s][r] = work_left[s][r] > 0;
        mit_work[s][r]  = mit_left[s][r] > 0;

        // refresh stops in self-refresh and restarts its interval at the exit
        if (m_state[s][r] == SelfRefresh) refresh_timer[s][r] = refresh_interval;
        else if (refresh_timer[s][r] > 0 && run[s]) refresh_timer[s][r]--;
        ref_due[s][r] = run[s] && refresh_timer[s][r] == 0;

        if (ready_delay[s][r] > 0) ready_delay[s][r]--;
        rank_ready[s][r] = ready_delay[s][r] == 0 && !chance(16);
      end
      cmd0[s] = next_cmd0[s];
      cmd1[s] = next_cmd1[s];
      pm_take[s] = !chance(slot_busy_one_in);
      group_busy[s] = 4'(rand64()) & 4'(rand64()) & 4'(rand64());
      group_input[s] = 4'(rand64()) & 4'(rand64()) & 4'(rand64());
    end
    reg_write = bus_write;
    reg_addr  = `LH_APB_ADDR_W'(bus_addr);
    reg_wdata = bus_data;
  endtask

  // the commands of the next cycle: the power command if taken, else a legal one
  task automatic choose_commands();
    for (int s = 0; s < Subch; s++) begin
      int r = rand_below(Ranks);
      next_cmd0[s] = '0;
      next_cmd1[s] = '0;
      if (e_valid[s] && pm_take[s]) begin
        next_cmd0[s] = word(e_op[s], e_rank[s]);
      end else if (run[s] && !block_of(
              s, r
          ) && !(e_valid[s] && e_rank[s] == r) && e_wake[s][r] && chance(
              3
          )) begin
        // a refresh clears the owed refresh, anything else is demand or mitigation
        if (ref_due[s][r] && chance(2)) begin
          next_cmd0[s] = word(OpRefab, r);
          refresh_timer[s][r] = refresh_interval;
        end else begin
          next_cmd0[s] = word(chance(2) ? OpAct : OpPre, r);
        end
      end
      r = rand_below(Ranks);
      if (run[s] && !cas_block_of(s, r) && rank_work[s][r] && chance(3))
        next_cmd1[s] = word(OpRd + rand_below(4), r);
      for (int k = 0; k < Ranks; k++)
      if (cmd_for_rank(
              next_cmd0[s], k
          ) && int'(next_cmd0[s][3:0]) != OpPde && int'(next_cmd0[s][3:0]) != OpSre)
        ready_delay[s][k] = 1 + rand_below(8);
    end
  endtask

  // compare every output of the cycle
  task automatic compare();
    bit hit;
    bit read_only;
    bit lockable;
    logic [31:0] value;
    for (int s = 0; s < Subch; s++) begin
      logic [`LH_CMD_W-1:0] expect_cmd = e_valid[s] ? word(e_op[s], e_rank[s]) : '0;
      if (pm_valid[s] !== e_valid[s] || (e_valid[s] && pm_cmd[s] !== expect_cmd))
        fail($sformatf(
             "sub %0d request %b %h, expected %b %h",
             s,
             pm_valid[s],
             pm_cmd[s],
             e_valid[s],
             expect_cmd
             ));
      for (int r = 0; r < Ranks; r++) begin
        if (rank_block[s][r] !== 1'(block_of(
                s, r
            )) || rank_cas_block[s][r] !== 1'(cas_block_of(
                s, r
            )))
          fail($sformatf(
               "sub %0d rank %0d block %b column block %b, expected %0d %0d",
               s,
               r,
               rank_block[s][r],
               rank_cas_block[s][r],
               block_of(
                   s, r
               ),
               cas_block_of(
                   s, r
               )
               ));
        if (rank_close[s][r] !== e_close[s][r])
          fail($sformatf(
               "sub %0d rank %0d close %b, expected %b", s, r, rank_close[s][r], e_close[s][r]));
        if (ref_stop[s][r] !== (m_state[s][r] == SelfRefresh))
          fail($sformatf("sub %0d rank %0d ref_stop %b", s, r, ref_stop[s][r]));
        if (rank_state[s][2*r+:2] !== 2'(m_state[s][r]))
          fail(
              $sformatf(
              "sub %0d rank %0d state %0d, expected %0d", s, r, rank_state[s][2*r+:2], m_state[s][r]
              ));
      end
      if (scrub_pause[s] !== all_asleep(s))
        fail($sformatf("sub %0d scrub_pause %b", s, scrub_pause[s]));
      if (tracker_lost[s] !== m_lost[s])
        fail($sformatf("sub %0d tracker_lost %b, expected %b", s, tracker_lost[s], m_lost[s]));
      if (ev_pd_entry[s] !== m_pd_event[s] || ev_sr_entry[s] !== m_sr_event[s])
        fail($sformatf("sub %0d entry events %b %b", s, ev_pd_entry[s], ev_sr_entry[s]));
      for (int g = 0; g < 4; g++)
      if (gate_enable[s][g] !== expected_enable(s, g))
        fail($sformatf(
             "sub %0d gate %0d enable %b, expected %b (busy %b input %b)",
             s,
             g,
             gate_enable[s][g],
             expected_enable(
                 s, g
             ),
             group_busy[s],
             group_input[s]
             ));
    end
    if (bus_read || bus_write) begin
      value = expected_read(bus_addr, hit, read_only, lockable);
      if (reg_hit !== hit || reg_read_only !== read_only || reg_lockable !== lockable ||
          (!bus_write && hit && reg_rdata !== value))
        fail($sformatf(
             "register %h read %h hit %b ro %b lock %b, expected %h %b %b %b",
             bus_addr,
             reg_rdata,
             reg_hit,
             reg_read_only,
             reg_lockable,
             value,
             hit,
             read_only,
             lockable
             ));
    end
  endtask

  // what the tests reached
  task automatic note_events();
    for (int s = 0; s < Subch; s++) begin
      if (!(e_valid[s] && pm_take[s])) continue;
      case (e_op[s])
        OpPde: begin
          seen_pde++;
          need_pdx[s][e_rank[s]] = larger(larger(m_t_pd, m_t_cpded), 1);
        end
        OpPdx: begin
          seen_pdx++;
          if (rank_work[s][e_rank[s]]) exit_demand++;
          else if (mit_work[s][e_rank[s]]) exit_mit++;
          else if (ref_due[s][e_rank[s]]) exit_refresh++;
          else if (e_sr_goal[s]) exit_for_sr++;
          else exit_disabled++;
          was_pd[s][e_rank[s]] = e_sr_goal[s];
          need_after_pdx[s][e_rank[s]] = larger(m_t_xp, 1);
        end
        OpSre: begin
          seen_sre++;
          if (was_pd[s][e_rank[s]]) sre_from_pd++;
          else sre_from_active++;
          was_pd[s][e_rank[s]]   = 0;
          need_srx[s][e_rank[s]] = larger(larger(m_t_csl, m_t_cpded), 1);
        end
        OpSrx: begin
          seen_srx++;
          need_row_after_srx[s][e_rank[s]] = larger(m_t_xs, 1);
          need_col_after_srx[s][e_rank[s]] = larger(larger(m_t_xs, m_t_xs_dll), 1);
        end
        default: ;
      endcase
    end
  endtask

  // counters loaded by hierarchical reference, because saturation takes 2^30 cycles or more
  task automatic load_counters(logic [31:0] value);
    u_csr.g_counter[0].count_reg = value;
    u_csr.g_counter[1].count_reg = value;
    u_csr.g_counter[2].count_reg = value;
    u_csr.g_counter[3].count_reg = value;
    u_csr.g_counter[4].count_reg = value;
    u_csr.g_counter[5].count_reg = value;
    u_csr.g_counter[6].count_reg = value;
    u_csr.g_counter[7].count_reg = value;
    foreach (m_count[i]) m_count[i] = value;
  endtask

  // one cycle: drive, evaluate, compare, step
  // one process runs every cycle, so the testbench code is compiled once: the model steps over
  // the cycle that ended, then the next cycle is driven, evaluated and compared
  always @(negedge clk) begin
    if (live) model_step(bus_write, bus_addr, bus_data);
    if (load_pending) load_counters(load_value);
    load_pending = 0;
    bus_write = pending_write;
    bus_read = pending_read;
    bus_addr = pending_addr;
    bus_data = pending_data;
    pending_write = 0;
    pending_read = 0;
    rst_n = want_rst_n;
    run = {Subch{want_run}};
    live = rst_n;
    drive_inputs();
    #1;
    model_eval();
    if (rst_n) compare();
    else
      for (int s = 0; s < Subch; s++)
      if (gate_enable[s] !== 4'hF) fail($sformatf("sub %0d gate %b in reset", s, gate_enable[s]));
    if (rst_n) begin
      for (int s = 0; s < Subch; s++) begin
        timing_check(s, cmd0[s], 1'b0);
        timing_check(s, cmd1[s], 1'b1);
        seen_lost += tracker_lost[s];
      end
      note_events();
      choose_commands();
    end
    if (trace)
      $display(
          "%0d: run %b work %b mit %b ref %b ready %b cmd0 %h take %b | exp %b %0d/%0d | dut %b %h st %h",
          cycles,
          run,
          rank_work[0],
          mit_work[0],
          ref_due[0],
          rank_ready[0],
          cmd0[0],
          pm_take[0],
          e_valid[0],
          e_op[0],
          e_rank[0],
          pm_valid[0],
          pm_cmd[0],
          rank_state[0]
      );
  end

  // the modes change the stimulus between a rising edge and the next falling edge
  task automatic cycles_of(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic write_reg(int addr, int data);
    pending_write = 1;
    pending_addr  = addr;
    pending_data  = data;
    @(posedge clk);
  endtask

  task automatic read_reg(int addr);
    pending_read = 1;
    pending_addr = addr;
    @(posedge clk);
  endtask

  task automatic read_all();
    int list[10] = '{
        RegCtrl,
        RegPdIdle,
        RegSrIdle,
        RegStatus,
        RegTPd,
        RegTXp,
        RegTCpded,
        RegTCsl,
        RegTXs,
        RegTXsDll
    };
    foreach (list[i]) read_reg(list[i]);
    for (int i = 0; i < Counters; i++) read_reg(RegCountFirst + 4 * i);
  endtask

  task automatic reset_dut(int length, int run_delay);
    for (int s = 0; s < Subch; s++)
      for (int r = 0; r < Ranks; r++) if (want_rst_n) resets_in[m_state[s][r]]++;
    want_rst_n = 0;
    want_run   = 0;
    cycles_of(length);
    want_rst_n = 1;
    model_reset_registers();
    model_reset_state();
    timing_reset();
    stimulus_reset();
    cycles_of(run_delay);
    want_run = 1;
  endtask

  task automatic set_timing(int t_pd, int t_xp, int t_cpded, int t_csl, int t_xs, int t_xs_dll);
    write_reg(RegTPd, t_pd);
    write_reg(RegTXp, t_xp);
    write_reg(RegTCpded, t_cpded);
    write_reg(RegTCsl, t_csl);
    write_reg(RegTXs, t_xs);
    write_reg(RegTXsDll, t_xs_dll);
  endtask

  task automatic random_timing();
    set_timing(rand_below(10), rand_below(10), rand_below(6), rand_below(10), rand_below(40),
               rand_below(chance(4) ? 4 : 80));
  endtask

  // modes

  // directed: idle after a burst, entry after exactly the idle time, then each wake source
  task automatic mode_entry();
    write_reg(RegPdIdle, 20);
    write_reg(RegCtrl, 1);
    mit_one_in = 0;
    for (int round = 0; round < 60; round++) begin
      quiet = 1;
      for (int s = 0; s < Subch; s++)
      for (int r = 0; r < Ranks; r++) begin
        work_left[s][r] = 0;
        mit_left[s][r] = 0;
        refresh_timer[s][r] = 2000;
      end
      cycles_of(40);
      for (int sub = 0; sub < Subch; sub++)
      for (int r = 0; r < Ranks; r++)
      if (m_state[sub][r] != PowerDown)
        fail($sformatf(
             "round %0d: sub %0d rank %0d not in power-down after the idle time", round, sub, r));
      // one wake source per round
      case (round % 3)
        0: work_left[0][round%Ranks] = 3;
        1: mit_left[0][round%Ranks] = 3;
        default: refresh_timer[0][round%Ranks] = 0;
      endcase
      cycles_of(30);
      if (round % 7 == 6) begin
        write_reg(RegCtrl, 0);
        cycles_of(10);
        write_reg(RegCtrl, 1);
      end
    end
  endtask

  // self-refresh entry from active and from power-down, exit and the lost pulse
  task automatic mode_self_refresh();
    write_reg(RegSrIdle, 120);
    write_reg(RegPdIdle, 10);
    set_timing(3, 3, 2, 4, 30, 60);
    for (int round = 0; round < 40; round++) begin
      write_reg(RegCtrl, round % 4 == 3 ? 2 : 3);
      quiet = 1;
      cycles_of(200 + rand_below(100));
      quiet = 0;
      if (round % 5 == 4) begin
        write_reg(RegCtrl, 1);
        cycles_of(20);
      end
      cycles_of(100 + rand_below(200));
    end
  endtask

  // timers at small and zero values with commands waiting on them
  task automatic mode_timing();
    write_reg(RegSrIdle, 80);
    write_reg(RegPdIdle, 2);
    gap_low  = 0;
    gap_high = 30;
    for (int round = 0; round < 60; round++) begin
      random_timing();
      write_reg(RegCtrl, 1 + rand_below(3));
      quiet = round % 2 == 1;
      cycles_of(200 + rand_below(300));
    end
  endtask

  // reset in each state, then an access in the first cycle after reset
  task automatic mode_reset();
    write_reg(RegSrIdle, 100);
    write_reg(RegPdIdle, 8);
    for (int round = 0; round < 60; round++) begin
      write_reg(RegSrIdle, 60 + rand_below(100));
      write_reg(RegPdIdle, 4 + rand_below(10));
      write_reg(RegCtrl, 3);
      quiet = round % 2 == 0;
      cycles_of(rand_below(round % 3 == 0 ? 40 : 300));
      reset_dut(1 + rand_below(20), 0);
      for (int s = 0; s < Subch; s++) work_left[s][0] = 2 + rand_below(3);
      first_cycle_access++;
      quiet = 0;
      write_reg(RegCtrl, 3);
      cycles_of(10);
    end
  endtask

  // counters loaded just below all ones, then counted into saturation and read
  task automatic mode_saturate();
    write_reg(RegSrIdle, 60);
    write_reg(RegPdIdle, 4);
    for (int round = 0; round < 20; round++) begin
      write_reg(RegCtrl, 1 + rand_below(3));
      load_value = 32'hFFFF_FFFF - 32'(rand_below(round % 2 == 0 ? 3 : 300));
      load_pending = 1;
      quiet = round % 3 != 2;
      cycles_of(200 + rand_below(200));
      for (int i = 0; i < Counters; i++) begin
        if (m_count[i] == 64'hFFFF_FFFF) seen_saturated++;
        read_reg(RegCountFirst + 4 * i);
      end
      quiet = 0;
      cycles_of(50);
    end
  endtask

  // random stimulus with register writes and reads
  task automatic mode_random();
    for (int round = 0; round < 150; round++) begin
      case (rand_below(
          6
      ))
        0: write_reg(RegCtrl, rand_below(4));
        1: write_reg(RegPdIdle, rand_below(40));
        2: write_reg(RegSrIdle, rand_below(400));
        3: random_timing();
        4: write_reg(RegCountFirst + 4 * rand_below(Counters), int'(rand64()));
        default: read_reg(RegStatus);
      endcase
      quiet = chance(3);
      gap_high = chance(2) ? 20 : 200;
      mit_one_in = chance(2) ? 0 : 200;
      cycles_of(rand_below(400));
      read_reg(RegCountFirst + 4 * rand_below(Counters));
      if (chance(25)) reset_dut(1 + rand_below(20), rand_below(3));
    end
  endtask

  initial begin
    int stim_seed;
    if ($value$plusargs("seed=%d", stim_seed))
      rng_state ^= 64'(stim_seed) * 64'h9e37_79b9_7f4a_7c15;
    void'($value$plusargs("mode=%s", mode));
    trace = $test$plusargs("trace");
    foreach (resets_in[i]) resets_in[i] = 0;
    reg_write = 0;
    reg_addr  = '0;
    reg_wdata = '0;
    model_reset_registers();
    model_reset_state();
    timing_reset();
    stimulus_reset();
    reset_dut(16, 2);
    read_all();

    case (mode)
      "entry": mode_entry();
      "self_refresh": mode_self_refresh();
      "timing": mode_timing();
      "reset": mode_reset();
      "saturate": mode_saturate();
      "random": mode_random();
      default: $fatal(1, "unknown mode %s", mode);
    endcase
    quiet = 0;
    cycles_of(20);
    read_all();

    $display("PM %s: %0d PDE, %0d PDX, %0d SRE, %0d SRX, %0d lost pulses", mode, seen_pde,
             seen_pdx, seen_sre, seen_srx, seen_lost);
    $display(
        "PM %s: exits by demand %0d, refresh %0d, mitigation %0d, for self-refresh %0d, disabled %0d",
        mode, exit_demand, exit_refresh, exit_mit, exit_for_sr, exit_disabled);
    $display("PM %s: SRE from active %0d, from power-down %0d", mode, sre_from_active, sre_from_pd);
    $display(
        "PM %s: resets in active %0d, power-down %0d, self-refresh %0d, accesses in the first cycle after reset %0d",
        mode, resets_in[0], resets_in[1], resets_in[2], first_cycle_access);
    $display("PM %s: counters read at all ones %0d", mode, seen_saturated);

    // every mode must reach what it is for
    if (seen_pde == 0 || seen_pdx == 0) fail("no power-down entry and exit reached");
    if (mode == "entry" && (exit_demand == 0 || exit_mit == 0 || exit_refresh == 0))
      fail("a wake source was not reached");
    if ((mode == "self_refresh" || mode == "random" || mode == "timing") &&
        (seen_sre == 0 || seen_srx == 0 || seen_lost == 0 || sre_from_pd == 0 ||
         sre_from_active == 0))
      fail("a self-refresh case was not reached");
    if (mode == "reset" && (resets_in[0] == 0 || resets_in[1] == 0 || resets_in[2] == 0))
      fail("reset was not reached in every state");
    if (mode == "saturate" && seen_saturated == 0) fail("no counter reached all ones");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
