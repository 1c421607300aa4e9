`include "lh_defs.vh"

package lh_ddr5_pkg;

  // violation kinds
  typedef enum int {
    V_SLOT,
    V_FIELD,
    V_OPCODE,
    V_INIT,
    V_POWER,
    V_ACT_OPEN,
    V_CAS_CLOSED,
    V_REF_OPEN,
    V_TRCD,
    V_TRP,
    V_TRAS,
    V_TRC,
    V_TRRD_S,
    V_TRRD_L,
    V_TCCD_S,
    V_TCCD_L,
    V_TFAW,
    V_TWTR_S,
    V_TWTR_L,
    V_TRTW,
    V_TRTP,
    V_TWR,
    V_TRANK,
    V_TRFC1,
    V_TRFCSB,
    V_REF_POSTPONE,
    V_REF_PULLIN,
    V_REFSB_ORDER,
    V_REF_MODE,
    V_WDATA,
    V_TPD,
    V_TCPDED,
    V_TCSL,
    V_TXP,
    V_TXS,
    V_TXS_DLL,
    V_REF_OWED,
    V_REF_BANK,
    V_APPLY_UNSEEN,
    V_KINDS
  } violation_e;

  // timing table index, values in nCK
  typedef enum int {
    T_RCD,
    T_RP,
    T_RAS,
    T_RC,
    T_RRD_S,
    T_RRD_L,
    T_CCD_S,
    T_CCD_L,
    T_FAW,
    T_WTR_S,
    T_WTR_L,
    T_RTW,
    T_RTP,
    T_WR,
    T_RANK,
    T_RFC1,
    T_RFCSB,
    T_PD,
    T_XP,
    T_CPDED,
    T_CSL,
    T_XS,
    T_XS_DLL,
    T_KINDS
  } timing_e;

  typedef enum int {
    PHY_LATE,
    PHY_EARLY,
    PHY_DROP
  } phy_fault_e;

  // device faults applied to every matching read
  typedef enum int {
    FAULT_STUCK,
    FAULT_RANDOM,
    FAULT_BIT
  } device_fault_e;

  // contents returned for a line that was never written
  typedef enum int {
    UNWRITTEN_RANDOM,
    UNWRITTEN_RANDOM_CODED,
    UNWRITTEN_ZERO
  } unwritten_e;

  function automatic string violation_name(int kind);
    case (kind)
      V_SLOT: return "slot or phase";
      V_FIELD: return "command field";
      V_OPCODE: return "opcode";
      V_INIT: return "command before init done";
      V_POWER: return "power state";
      V_ACT_OPEN: return "ACT to open bank";
      V_CAS_CLOSED: return "CAS to closed bank";
      V_REF_OPEN: return "refresh, PDE or SRE with bank open";
      V_TRCD: return "tRCD";
      V_TRP: return "tRP";
      V_TRAS: return "tRAS";
      V_TRC: return "tRC";
      V_TRRD_S: return "tRRD_S";
      V_TRRD_L: return "tRRD_L";
      V_TCCD_S: return "tCCD_S";
      V_TCCD_L: return "tCCD_L";
      V_TFAW: return "tFAW";
      V_TWTR_S: return "WR to RD S";
      V_TWTR_L: return "WR to RD L";
      V_TRTW: return "RD to WR";
      V_TRTP: return "tRTP";
      V_TWR: return "WR to PRE";
      V_TRANK: return "rank switch";
      V_TRFC1: return "tRFC1";
      V_TRFCSB: return "tRFCsb";
      V_REF_POSTPONE: return "refresh postponed too far";
      V_REF_PULLIN: return "refresh pulled in too far";
      V_REFSB_ORDER: return "REFSB order";
      V_REF_MODE: return "refresh command for mode";
      V_WDATA: return "write data timing";
      V_TPD: return "tPD";
      V_TCPDED: return "tCPDED";
      V_TCSL: return "tCSL";
      V_TXP: return "tXP";
      V_TXS: return "tXS";
      V_TXS_DLL: return "tXS_DLL";
      V_REF_OWED: return "SRE with a refresh owed";
      V_REF_BANK: return "bank refresh postponed too far";
      V_APPLY_UNSEEN: return "timing apply with no STATUS read to place it";
      default: return "unknown";
    endcase
  endfunction

  // command word helpers
  function automatic logic [35:0] cmd_word(int op, int phase, int rank, int bg, int bank, int row,
                                           int col);
    logic [35:0] word;
    word = '0;
    word[3:0] = op[3:0];
    word[6:4] = phase[2:0];
    word[7] = rank[0];
    word[10:8] = bg[2:0];
    word[12:11] = bank[1:0];
    word[28:13] = row[15:0];
    word[35:29] = col[6:0];
    return word;
  endfunction

  function automatic logic [35:0] cmd_act(int rank, int bg, int bank, int row);
    return cmd_word(1, 0, rank, bg, bank, row, 0);
  endfunction

  function automatic logic [35:0] cmd_pre(int rank, int bg, int bank);
    return cmd_word(2, 0, rank, bg, bank, 0, 0);
  endfunction

  function automatic logic [35:0] cmd_preab(int rank);
    return cmd_word(3, 0, rank, 0, 0, 0, 0);
  endfunction

  function automatic logic [35:0] cmd_refab(int rank);
    return cmd_word(4, 0, rank, 0, 0, 0, 0);
  endfunction

  function automatic logic [35:0] cmd_refsb(int rank, int bank);
    return cmd_word(5, 0, rank, 0, bank, 0, 0);
  endfunction

  function automatic logic [35:0] cmd_power(int op, int rank);
    return cmd_word(op, 0, rank, 0, 0, 0, 0);
  endfunction

  function automatic logic [35:0] cmd_cas(int op, int rank, int bg, int bank, int col);
    return cmd_word(op, 4, rank, bg, bank, 0, col);
  endfunction

  // ecc encoder of the reference model
  import "DPI-C" function void lh_ecc_encode(input bit [511:0] line, output bit [639:0] burst);

  localparam int MAX_RANKS = 2;
  localparam int MAX_BGS = 8;
  localparam int BANKS = 4;
  localparam longint NEVER = -(longint'(1) << 40);
  localparam longint NEVER_AFTER = longint'(1) << 40;
  localparam int POWER_ACTIVE = 0;
  localparam int POWER_DOWN = 1;
  localparam int POWER_SELF_REFRESH = 2;

  typedef logic [`LH_BURST_W-1:0] burst_t;

  // one subchannel of DRAM: every rank, its timing checks and its stored bursts
  class lh_ddr5_device;
    string name;
    int ranks;
    int bgs;
    int init_cycles;
    int slack_cycles;
    int print_limit;

    // outputs for the next cycle and the inputs of this one
    bit init_done;
    bit out_valid;
    burst_t out_data;
    longint out_key;
    bit in_wdata_valid;
    burst_t in_wdata;



    typedef struct {
      longint due;
      longint key;
      longint seq;
    } write_slot_t;

    typedef struct {
      longint due;
      longint key;
      longint seq;
      bit drop;
      burst_t data;
      burst_t flip;
    } read_slot_t;

    typedef struct {
      int kind;
      int percent;
      int device;
      logic [3:0] value;
      int rank;
      int bg;
      int bank;
      int row_low;
      int row_high;
    } device_fault_t;

    typedef struct {
      int kind;
      bit by_key;
      longint index;
      longint key;
    } phy_fault_t;

    typedef struct {
      longint key;
      int codeword;
      int device;
      logic [7:0] mask;
    } one_shot_t;

    // one fault that reached a read return
    typedef struct {
      longint cycle;
      longint key;
      int kind;
      int device;
    } injection_t;

    // configuration, set from parameters and changeable by tasks
    int timing[T_KINDS];
    int read_latency;
    int write_latency;
    bit ref_fgr;
    bit ref_sb_en;
    int ref_postpone;
    int ref_pullin;
    int ref_interval_nck;
    int ref_interval2_nck;
    int rate;
    bit refresh_check;
    bit refresh_mode_check;
    bit refresh_trace;
    int unwritten_mode;

    // violations
    int violations;
    int violation_counts[V_KINDS];

    // clock and command sequence
    longint cycle;
    longint seq;
    longint read_index;
    bit reset_seen;
    // cycles of reset so far, and the cycles that the controller takes to act on rst_n
    int reset_count;
    int reset_latency;
    int init_count;

    // bank state
    bit open_bank[MAX_RANKS][MAX_BGS][BANKS];
    int open_row[MAX_RANKS][MAX_BGS][BANKS];
    longint act_at[MAX_RANKS][MAX_BGS][BANKS];
    longint pre_at[MAX_RANKS][MAX_BGS][BANKS];
    longint rd_at[MAX_RANKS][MAX_BGS][BANKS];
    longint wr_at[MAX_RANKS][MAX_BGS][BANKS];
    longint bg_act_at[MAX_RANKS][MAX_BGS];
    longint bg_rd_at[MAX_RANKS][MAX_BGS];
    longint bg_wr_at[MAX_RANKS][MAX_BGS];
    longint rank_rd_at[MAX_RANKS];
    longint rank_cas_at[MAX_RANKS];
    longint faw_at[MAX_RANKS][4];
    int faw_pointer[MAX_RANKS];
    longint refab_at[MAX_RANKS];
    longint refsb_any_at[MAX_RANKS];
    longint refsb_at[MAX_RANKS][BANKS];
    int power_state[MAX_RANKS];
    longint pde_at[MAX_RANKS];
    longint pdx_at[MAX_RANKS];
    longint sre_at[MAX_RANKS];
    longint srx_at[MAX_RANKS];

    // refresh accounting, balances of intervals ended less refreshes done
    bit ref_running[MAX_RANKS];
    longint ref_next_end[MAX_RANKS];
    longint ref_ends[MAX_RANKS][$];
    int ref_end_weight[MAX_RANKS][$];
    int ref_owed_exact[MAX_RANKS];
    int ref_owed_late[MAX_RANKS];
    int ref_bank_owed[MAX_RANKS][BANKS];
    int ref_sb_next[MAX_RANKS];
    // the mode of each rank, which lags the configured one while it completes a set
    bit ref_rank_fgr[MAX_RANKS];
    bit ref_rank_sb[MAX_RANKS];
    bit ref_kept_lowered[MAX_RANKS];
    // outside the bounds after an apply: lowest debt since then, and the credit it started with
    bit ref_outside[MAX_RANKS];
    int ref_lowest[MAX_RANKS];
    int ref_credit_start[MAX_RANKS];
    // weights of the interval that was in progress at an apply that changed FGR, -1 for none
    int ref_mixed_exact[MAX_RANKS];
    int ref_mixed_late[MAX_RANKS];
    int ref_count[MAX_RANKS];
    int ref_most_owed[MAX_RANKS];
    int ref_most_ahead[MAX_RANKS];

    // A timing apply seen at the APB port switches the refresh mode at the pins in cycle q + 3.
    // Until STATUS shows where q lies, the refresh commands wait here, so that the accounting
    // can take them on either side of the switch.
    typedef struct {
      bit fgr;
      bit sb_en;
      int postpone;
      int pullin;
      int interval_nck;
      int interval2_nck;
    } refresh_mode_t;

    typedef struct {
      longint cycle;
      int rank;
      bit same_bank;
      int bank;
    } refresh_command_t;

    bit apply_waiting;
    refresh_mode_t apply_mode;
    longint apply_access;
    longint apply_earliest;
    longint apply_latest;
    refresh_command_t apply_held[$];
    bit trial;
    int trial_violations;

    // copy of the accounting from before the earliest switch
    bit saved_running[MAX_RANKS];
    longint saved_next_end[MAX_RANKS];
    longint saved_ends[MAX_RANKS][$];
    int saved_end_weight[MAX_RANKS][$];
    int saved_owed_exact[MAX_RANKS];
    int saved_owed_late[MAX_RANKS];
    int saved_bank_owed[MAX_RANKS][BANKS];
    int saved_sb_next[MAX_RANKS];
    bit saved_rank_fgr[MAX_RANKS];
    bit saved_rank_sb[MAX_RANKS];
    bit saved_kept_lowered[MAX_RANKS];
    bit saved_outside[MAX_RANKS];
    int saved_lowest[MAX_RANKS];
    int saved_credit_start[MAX_RANKS];
    int saved_mixed_exact[MAX_RANKS];
    int saved_mixed_late[MAX_RANKS];
    int saved_count[MAX_RANKS];
    int saved_most_owed[MAX_RANKS];
    int saved_most_ahead[MAX_RANKS];
    refresh_mode_t saved_mode;

    // disturbance oracle: aggressor ACTs per victim since its last refresh
    typedef struct {
      int count;
      longint sweep;
    } victim_t;

    bit oracle_on;
    int oracle_radius;
    int oracle_bound;
    int oracle_window;
    int oracle_rows;
    int oracle_violations;
    int oracle_max;
    longint oracle_max_key;
    longint oracle_acts;
    longint sweep_count[MAX_RANKS][BANKS];
    victim_t victims[longint];

    // data
    burst_t memory[longint];
    write_slot_t write_queue[$];
    read_slot_t read_queue[$];
    device_fault_t device_faults[$];
    phy_fault_t phy_faults[$];
    one_shot_t one_shots[$];
    injection_t injections[$];
    longint read_commands[longint];
    longint write_commands[longint];



    // reporting
    function void flag(int kind, string text);
      if (trial) begin
        trial_violations++;
        return;
      end
      violations++;
      violation_counts[kind]++;
      if (violation_counts[kind] <= print_limit)
        $display("%s: violation %s at cycle %0d (nCK %0d): %s", name, violation_name(kind), cycle,
                 cycle * 8, text);
    endfunction

    function void need(int kind, int constraint_kind, longint first, longint now,
                                 string what);
      if (first > NEVER && now - first < timing[constraint_kind])
        flag(kind, $sformatf("%s %0d nCK apart, %0d needed", what, now - first,
                             timing[constraint_kind]));
    endfunction

    function longint location(int rank, int bg, int bank, int row, int col);
      return (longint'(rank) << 28) | (longint'(bg) << 25) | (longint'(bank) << 23) |
          (longint'(row & 16'hffff) << 7) | longint'(col & 7'h7f);
    endfunction

    function int shift_for_rate();
      return (rate == 0) ? 0 : ((rate == 1) ? 1 : 2);
    endfunction

    function longint refresh_interval(int r);
      return longint'(ref_rank_fgr[r] ? ref_interval2_nck : ref_interval_nck) >> shift_for_rate();
    endfunction

    function void clear_state();
      for (int r = 0; r < ranks; r++) begin
        for (int g = 0; g < bgs; g++) begin
          for (int b = 0; b < BANKS; b++) begin
            open_bank[r][g][b] = 1'b0;
            open_row[r][g][b] = 0;
            act_at[r][g][b] = NEVER;
            pre_at[r][g][b] = NEVER;
            rd_at[r][g][b] = NEVER;
            wr_at[r][g][b] = NEVER;
          end
          bg_act_at[r][g] = NEVER;
          bg_rd_at[r][g] = NEVER;
          bg_wr_at[r][g] = NEVER;
        end
        rank_rd_at[r] = NEVER;
        rank_cas_at[r] = NEVER;
        for (int i = 0; i < 4; i++) faw_at[r][i] = NEVER;
        faw_pointer[r] = 0;
        refab_at[r] = NEVER;
        refsb_any_at[r] = NEVER;
        for (int b = 0; b < BANKS; b++) refsb_at[r][b] = NEVER;
        power_state[r] = POWER_ACTIVE;
        pde_at[r] = NEVER;
        pdx_at[r] = NEVER;
        sre_at[r] = NEVER;
        srx_at[r] = NEVER;
        ref_running[r] = 1'b0;
        ref_ends[r].delete();
        ref_end_weight[r].delete();
        ref_count[r] = 0;
        ref_most_owed[r] = 0;
        ref_most_ahead[r] = 0;
      end
      apply_waiting = 1'b0;
      apply_held.delete();
      for (int r = 0; r < MAX_RANKS; r++) for (int b = 0; b < BANKS; b++) sweep_count[r][b] = 0;
      victims.delete();
      memory.delete();
      write_queue.delete();
      read_queue.delete();
      phy_faults.delete();
      read_commands.delete();
      write_commands.delete();
    endfunction

    function void refresh_start(int r, longint now);
      ref_running[r] = 1'b1;
      ref_rank_fgr[r] = ref_fgr;
      ref_rank_sb[r] = ref_sb_en;
      ref_next_end[r] = now + refresh_interval(r);
      ref_ends[r].delete();
      ref_end_weight[r].delete();
      ref_owed_exact[r] = 0;
      ref_owed_late[r] = 0;
      for (int b = 0; b < BANKS; b++) ref_bank_owed[r][b] = 0;
      ref_sb_next[r] = 0;
      ref_kept_lowered[r] = 1'b0;
      ref_outside[r] = 1'b0;
      ref_mixed_exact[r] = -1;
      ref_mixed_late[r] = -1;
    endfunction

    function int refresh_debt_limit(int r);
      if (ref_outside[r] && ref_lowest[r] + 1 > ref_postpone) return ref_lowest[r] + 1;
      return ref_postpone;
    endfunction

    function int refresh_credit_limit(int r);
      if (ref_outside[r] && ref_credit_start[r] > ref_pullin) return ref_credit_start[r];
      return ref_pullin;
    endfunction

    function int refresh_bank_worst(int r);
      int worst;
      worst = ref_bank_owed[r][0];
      for (int b = 1; b < BANKS; b++) if (ref_bank_owed[r][b] > worst) worst = ref_bank_owed[r][b];
      return worst;
    endfunction

    // a refresh has completed for the interval accounting
    function void refresh_counted(int r);
      ref_owed_exact[r]--;
      ref_owed_late[r]--;
      ref_count[r]++;
      if (!ref_running[r]) return;
      if (ref_outside[r] && ref_owed_late[r] < ref_lowest[r]) ref_lowest[r] = ref_owed_late[r];
      if (-ref_owed_exact[r] > ref_most_ahead[r]) ref_most_ahead[r] = -ref_owed_exact[r];
      if (refresh_check && -ref_owed_exact[r] > refresh_credit_limit(r))
        flag(V_REF_PULLIN, $sformatf("rank %0d: %0d refreshes ahead, limit %0d (PULLIN %0d)", r,
                                     -ref_owed_exact[r], refresh_credit_limit(r), ref_pullin));
    endfunction

    function void refresh_tick(longint now);
      for (int r = 0; r < ranks; r++) begin
        if (!ref_running[r]) continue;
        while (now >= ref_next_end[r]) begin
          int weight;
          weight = 1;
          if (ref_mixed_exact[r] >= 0) begin
            ref_owed_exact[r] += ref_mixed_exact[r];
            weight = ref_mixed_late[r];
            ref_mixed_exact[r] = -1;
            ref_mixed_late[r] = -1;
          end else begin
            ref_owed_exact[r]++;
          end
          ref_ends[r].push_back(ref_next_end[r]);
          ref_end_weight[r].push_back(weight);
          ref_next_end[r] += refresh_interval(r);
        end
        while (ref_ends[r].size() > 0 && now >= ref_ends[r][0] + slack_cycles * 8) begin
          int weight;
          int limit;
          longint ended;
          ended = ref_ends[r].pop_front();
          weight = ref_end_weight[r].pop_front();
          ref_owed_late[r] += weight;
          for (int b = 0; b < BANKS; b++) ref_bank_owed[r][b] += weight;
          if (ref_owed_late[r] > ref_most_owed[r]) ref_most_owed[r] = ref_owed_late[r];
          limit = refresh_debt_limit(r);
          if (refresh_check && ref_owed_late[r] > limit)
            flag(V_REF_POSTPONE, $sformatf("rank %0d: %0d refreshes owed at the interval end of nCK %0d, limit %0d (POSTPONE %0d)",
                                           r, ref_owed_late[r], ended, limit, ref_postpone));
          // a bank behind while its rank is not means that its REFSB were not counted right
          else if (refresh_check && refresh_bank_worst(r) > limit)
            flag(V_REF_BANK, $sformatf("rank %0d: a bank owes %0d refreshes, limit %0d (POSTPONE %0d)", r,
                                       refresh_bank_worst(r), limit, ref_postpone));
          if (ref_outside[r] && ref_owed_late[r] <= ref_postpone && refresh_bank_worst(r) <= ref_postpone &&
              -ref_owed_exact[r] <= ref_pullin)
            ref_outside[r] = 1'b0;
        end
      end
    endfunction

    // debt rounded up, credit rounded down
    function int refresh_convert(int balance, bit from_fgr, bit to_fgr);
      if (from_fgr == to_fgr) return balance;
      if (to_fgr) return 2 * balance;
      return (balance > 0) ? (balance + 1) / 2 : -((-balance) / 2);
    endfunction

    // A rank takes the configured mode, at the apply or at the end of the set it kept. Only lowered
    // bounds or a change of FGR can leave it outside, and a later apply does not move the allowance
    // of a rank that is still outside.
    function void refresh_rank_mode(int r, bit lowered);
      bit may_leave;
      may_leave = lowered || ref_rank_fgr[r] != ref_fgr;
      if (ref_rank_fgr[r] != ref_fgr) begin
        int pending;
        int after;
        // the intervals not yet late may also have ended after the conversion
        pending = ref_end_weight[r].size();
        after = refresh_convert(ref_owed_exact[r] - pending, ref_rank_fgr[r], ref_fgr) + pending * (ref_fgr ? 2 : 1);
        ref_owed_exact[r] = refresh_convert(ref_owed_exact[r], ref_rank_fgr[r], ref_fgr);
        if (after > ref_owed_exact[r]) ref_owed_exact[r] = after;
        ref_owed_late[r] = refresh_convert(ref_owed_late[r], ref_rank_fgr[r], ref_fgr);
        for (int b = 0; b < BANKS; b++)
          ref_bank_owed[r][b] = refresh_convert(ref_bank_owed[r][b], ref_rank_fgr[r], ref_fgr);
        if (ref_outside[r]) ref_lowest[r] = refresh_convert(ref_lowest[r], ref_rank_fgr[r], ref_fgr);

        // the interval in progress, and those not yet late, may count in either mode
        ref_mixed_exact[r] = ref_fgr ? 2 : 1;
        ref_mixed_late[r] = ref_fgr ? 1 : 0;
        foreach (ref_end_weight[r][i]) ref_end_weight[r][i] = ref_mixed_late[r];
      end
      ref_rank_fgr[r] = ref_fgr;
      ref_rank_sb[r] = ref_sb_en;
      refresh_leave_bounds(r, may_leave);
    endfunction

    function void refresh_leave_bounds(int r, bit may_leave);
      if (ref_outside[r] || !may_leave) return;
      if (ref_owed_late[r] <= ref_postpone && refresh_bank_worst(r) <= ref_postpone && -ref_owed_exact[r] <= ref_pullin)
        return;
      ref_outside[r] = 1'b1;
      ref_lowest[r] = ref_owed_late[r];
      if (refresh_bank_worst(r) > ref_lowest[r]) ref_lowest[r] = refresh_bank_worst(r);
      ref_credit_start[r] = -ref_owed_exact[r];
    endfunction

    // the switch of a timing apply at the pins, cycle q + 3
    function void refresh_switch(refresh_mode_t mode);
      bit lowered;
      lowered = mode.postpone < ref_postpone || mode.pullin < ref_pullin;
      ref_fgr = mode.fgr;
      ref_sb_en = mode.sb_en;
      ref_postpone = mode.postpone;
      ref_pullin = mode.pullin;
      ref_interval_nck = mode.interval_nck;
      ref_interval2_nck = mode.interval2_nck;
      for (int r = 0; r < ranks; r++) begin
        if (!ref_running[r]) continue;
        // A rank that leaves same-bank refresh with a set in progress keeps its mode for the set,
        // and its balance can leave the new bounds already now.
        if (ref_rank_fgr[r] && ref_rank_sb[r] && !(mode.fgr && mode.sb_en) && ref_sb_next[r] != 0) begin
          ref_kept_lowered[r] = ref_kept_lowered[r] || lowered;
          refresh_leave_bounds(r, lowered || !mode.fgr);
          continue;
        end
        refresh_rank_mode(r, lowered || ref_kept_lowered[r]);
        ref_kept_lowered[r] = 1'b0;
      end
    endfunction

    // a rank that kept same-bank mode for its set takes the configured one once the set is over
    function void refresh_set_ended(int r);
      if (!ref_running[r] || (ref_rank_fgr[r] == ref_fgr && ref_rank_sb[r] == ref_sb_en)) return;
      refresh_rank_mode(r, ref_kept_lowered[r]);
      ref_kept_lowered[r] = 1'b0;
    endfunction

    // REFAB or REFSB for the interval accounting and the set order
    function void refresh_account(int r, bit same_bank, int b);
      bit same_bank_mode;
      same_bank_mode = ref_rank_fgr[r] && ref_rank_sb[r];
      if (refresh_trace && !trial)
        $display("%s: cycle %0d rank %0d %s, balance %0d before, mode FGR %0d SB %0d", name, cycle, r,
                 same_bank ? $sformatf("REFSB %0d", b) : "REFAB", ref_owed_exact[r], ref_rank_fgr[r], ref_rank_sb[r]);
      if (!same_bank) begin
        if (refresh_mode_check && same_bank_mode)
          flag(V_REF_MODE, $sformatf("REFAB rank %0d in same-bank mode", r));
        if (refresh_mode_check && ref_sb_next[r] != 0)
          flag(V_REFSB_ORDER, $sformatf("REFAB rank %0d inside a REFSB set at index %0d", r, ref_sb_next[r]));
        for (int ob = 0; ob < BANKS; ob++) ref_bank_owed[r][ob]--;
        ref_sb_next[r] = 0;
        refresh_counted(r);
        refresh_set_ended(r);
        return;
      end
      ref_bank_owed[r][b]--;
      if (!same_bank_mode) begin
        if (refresh_mode_check) flag(V_REF_MODE, $sformatf("REFSB rank %0d outside same-bank mode", r));
        return;
      end
      if (b != ref_sb_next[r]) begin
        if (refresh_mode_check)
          flag(V_REFSB_ORDER, $sformatf("rank %0d bank %0d, expected %0d", r, b, ref_sb_next[r]));
        ref_sb_next[r] = (b + 1) % BANKS;
        return;
      end
      if (b == BANKS - 1) begin
        ref_sb_next[r] = 0;
        refresh_counted(r);
        refresh_set_ended(r);
      end else begin
        ref_sb_next[r] = b + 1;
      end
    endfunction

    function void refresh_command(int r, bit same_bank, int b);
      refresh_command_t held;
      if (!apply_waiting) begin
        refresh_account(r, same_bank, b);
        return;
      end
      held.cycle = cycle;
      held.rank = r;
      held.same_bank = same_bank;
      held.bank = b;
      apply_held.push_back(held);
    endfunction

    function void refresh_save();
      for (int r = 0; r < MAX_RANKS; r++) begin
        saved_running[r] = ref_running[r];
        saved_next_end[r] = ref_next_end[r];
        saved_ends[r] = ref_ends[r];
        saved_end_weight[r] = ref_end_weight[r];
        saved_owed_exact[r] = ref_owed_exact[r];
        saved_owed_late[r] = ref_owed_late[r];
        for (int b = 0; b < BANKS; b++) saved_bank_owed[r][b] = ref_bank_owed[r][b];
        saved_sb_next[r] = ref_sb_next[r];
        saved_rank_fgr[r] = ref_rank_fgr[r];
        saved_rank_sb[r] = ref_rank_sb[r];
        saved_kept_lowered[r] = ref_kept_lowered[r];
        saved_outside[r] = ref_outside[r];
        saved_lowest[r] = ref_lowest[r];
        saved_credit_start[r] = ref_credit_start[r];
        saved_mixed_exact[r] = ref_mixed_exact[r];
        saved_mixed_late[r] = ref_mixed_late[r];
        saved_count[r] = ref_count[r];
        saved_most_owed[r] = ref_most_owed[r];
        saved_most_ahead[r] = ref_most_ahead[r];
      end
      saved_mode = refresh_mode_now();
    endfunction

    function void refresh_restore();
      for (int r = 0; r < MAX_RANKS; r++) begin
        ref_running[r] = saved_running[r];
        ref_next_end[r] = saved_next_end[r];
        ref_ends[r] = saved_ends[r];
        ref_end_weight[r] = saved_end_weight[r];
        ref_owed_exact[r] = saved_owed_exact[r];
        ref_owed_late[r] = saved_owed_late[r];
        for (int b = 0; b < BANKS; b++) ref_bank_owed[r][b] = saved_bank_owed[r][b];
        ref_sb_next[r] = saved_sb_next[r];
        ref_rank_fgr[r] = saved_rank_fgr[r];
        ref_rank_sb[r] = saved_rank_sb[r];
        ref_kept_lowered[r] = saved_kept_lowered[r];
        ref_outside[r] = saved_outside[r];
        ref_lowest[r] = saved_lowest[r];
        ref_credit_start[r] = saved_credit_start[r];
        ref_mixed_exact[r] = saved_mixed_exact[r];
        ref_mixed_late[r] = saved_mixed_late[r];
        ref_count[r] = saved_count[r];
        ref_most_owed[r] = saved_most_owed[r];
        ref_most_ahead[r] = saved_most_ahead[r];
      end
      ref_fgr = saved_mode.fgr;
      ref_sb_en = saved_mode.sb_en;
      ref_postpone = saved_mode.postpone;
      ref_pullin = saved_mode.pullin;
      ref_interval_nck = saved_mode.interval_nck;
      ref_interval2_nck = saved_mode.interval2_nck;
    endfunction

    function refresh_mode_t refresh_mode_now();
      refresh_mode_t mode;
      mode.fgr = ref_fgr;
      mode.sb_en = ref_sb_en;
      mode.postpone = ref_postpone;
      mode.pullin = ref_pullin;
      mode.interval_nck = ref_interval_nck;
      mode.interval2_nck = ref_interval2_nck;
      return mode;
    endfunction

    // the held commands and interval ends up to the end of cycle last, with the switch in cycle at
    // (cycle follows the replay, so that a fault is reported at the cycle of its command)
    function void refresh_replay(longint at, longint last);
      bit switched;
      longint resumed;
      resumed = cycle;
      switched = 1'b0;
      foreach (apply_held[i]) begin
        if (!switched && apply_held[i].cycle >= at) begin
          cycle = at;
          refresh_tick(at * 8 - 1);
          refresh_switch(apply_mode);
          switched = 1'b1;
        end
        cycle = apply_held[i].cycle;
        refresh_tick(apply_held[i].cycle * 8 - 1);
        refresh_account(apply_held[i].rank, apply_held[i].same_bank, apply_held[i].bank);
      end
      if (!switched) begin
        cycle = at;
        refresh_tick(at * 8 - 1);
        refresh_switch(apply_mode);
      end
      cycle = last;
      refresh_tick(last * 8);
      cycle = resumed;
    endfunction

    // Takes the first switch cycle in the window that the evidence leaves under which the
    // accounting finds nothing, and reports the earliest when every one of them finds a fault.
    function void refresh_resolve(longint last);
      longint chosen;
      chosen = apply_earliest;
      refresh_save();
      trial = 1'b1;
      for (longint at = apply_earliest; at <= apply_latest; at++) begin
        trial_violations = 0;
        refresh_restore();
        refresh_replay(at, last);
        if (trial_violations == 0) begin
          chosen = at;
          break;
        end
      end
      trial = 1'b0;
      refresh_restore();
      refresh_replay(chosen, last);
      apply_waiting = 1'b0;
      apply_held.delete();
    endfunction

    // row slot commands
    function void bank_activate(int r, int g, int b, int row, longint now);
      if (open_bank[r][g][b]) begin
        flag(V_ACT_OPEN, $sformatf("rank %0d bg %0d bank %0d row %0d open", r, g, b,
                                   open_row[r][g][b]));
        return;
      end
      need(V_TRP, T_RP, pre_at[r][g][b], now, "PRE to ACT");
      need(V_TRC, T_RC, act_at[r][g][b], now, "ACT to ACT same bank");
      need(V_TRRD_L, T_RRD_L, bg_act_at[r][g], now, "ACT to ACT same group");
      for (int og = 0; og < bgs; og++)
        if (og != g) need(V_TRRD_S, T_RRD_S, bg_act_at[r][og], now, "ACT to ACT other group");
      need(V_TFAW, T_FAW, faw_at[r][faw_pointer[r]], now, "first to fifth ACT");
      need(V_TRFC1, T_RFC1, refab_at[r], now, "REFAB to ACT");
      need(V_TRFCSB, T_RFCSB, refsb_at[r][b], now, "REFSB to ACT of refreshed bank");
      open_bank[r][g][b] = 1'b1;
      open_row[r][g][b] = row;
      act_at[r][g][b] = now;
      rd_at[r][g][b] = NEVER;
      wr_at[r][g][b] = NEVER;
      bg_act_at[r][g] = now;
      faw_at[r][faw_pointer[r]] = now;
      faw_pointer[r] = (faw_pointer[r] + 1) % 4;
      if (oracle_on) oracle_activate(r, g, b, row);
    endfunction

    // refresh number of the sweep that last refreshed a row of a bank index, -1 for none
    // since init done; refresh k of each window refreshes the rows with row mod N = k
    function longint last_sweep(int r, int b, int row);
      longint applied;
      longint offset;
      applied = sweep_count[r][b];
      if (applied == 0) return -1;
      offset = ((applied - 1) - longint'(row % oracle_window)) % oracle_window;
      if (offset < 0) offset += oracle_window;
      return (applied - 1 - offset < 0) ? -1 : applied - 1 - offset;
    endfunction

    function void oracle_activate(int r, int g, int b, int row);
      oracle_acts++;
      victims.delete(location(r, g, b, row, 0));
      for (int d = 1; d <= oracle_radius; d++)
        for (int side = -1; side <= 1; side += 2) begin
          int victim;
          longint key;
          longint sweep;
          victim = row + side * d;
          if (victim < 0 || victim >= oracle_rows) continue;
          key = location(r, g, b, victim, 0);
          sweep = last_sweep(r, b, victim);
          if (!victims.exists(key) || victims[key].sweep != sweep) begin
            victims[key].count = 0;
            victims[key].sweep = sweep;
          end
          victims[key].count++;
          if (victims[key].count > oracle_max) begin
            oracle_max = victims[key].count;
            oracle_max_key = key;
          end
          if (victims[key].count == oracle_bound) begin
            oracle_violations++;
            if (oracle_violations <= print_limit)
              $display("%s: disturbance of rank %0d bg %0d bank %0d row %0d reaches %0d at cycle %0d",
                       name, r, g, b, victim, oracle_bound, cycle);
          end
        end
    endfunction

    function void bank_precharge(int r, int g, int b, longint now);
      if (!open_bank[r][g][b]) return;
      need(V_TRAS, T_RAS, act_at[r][g][b], now, "ACT to PRE");
      need(V_TRTP, T_RTP, rd_at[r][g][b], now, "RD to PRE");
      need(V_TWR, T_WR, wr_at[r][g][b], now, "WR to PRE");
      open_bank[r][g][b] = 1'b0;
      pre_at[r][g][b] = now;
    endfunction

    function void refresh_all(int r, longint now);
      bit any_open = 1'b0;
      for (int g = 0; g < bgs; g++)
        for (int b = 0; b < BANKS; b++) begin
          if (open_bank[r][g][b]) any_open = 1'b1;
          else need(V_TRP, T_RP, pre_at[r][g][b], now, "PRE to REFAB");
        end
      if (any_open) flag(V_REF_OPEN, $sformatf("REFAB rank %0d", r));
      need(V_TRFC1, T_RFC1, refab_at[r], now, "REFAB to REFAB");
      need(V_TRFCSB, T_RFCSB, refsb_any_at[r], now, "REFSB to REFAB");
      refab_at[r] = now;
      for (int ob = 0; ob < BANKS; ob++) sweep_count[r][ob]++;
      refresh_command(r, 1'b0, 0);
    endfunction

    function void refresh_same_bank(int r, int b, longint now);
      bit any_open = 1'b0;
      for (int g = 0; g < bgs; g++) begin
        if (open_bank[r][g][b]) any_open = 1'b1;
        else need(V_TRP, T_RP, pre_at[r][g][b], now, "PRE to REFSB");
      end
      if (any_open) flag(V_REF_OPEN, $sformatf("REFSB rank %0d bank %0d", r, b));
      need(V_TRFC1, T_RFC1, refab_at[r], now, "REFAB to REFSB");
      need(V_TRFCSB, T_RFCSB, refsb_any_at[r], now, "REFSB to REFSB");
      refsb_any_at[r] = now;
      refsb_at[r][b] = now;
      sweep_count[r][b]++;
      refresh_command(r, 1'b1, b);
    endfunction

    // precharge power-down and self-refresh entry need the rank ready for a REFAB
    function void power_entry(int op, int r, longint now);
      string what;
      what = (op == `LH_OP_PDE) ? "PDE" : "SRE";
      if (!all_closed(r)) flag(V_REF_OPEN, $sformatf("%s rank %0d", what, r));
      for (int og = 0; og < bgs; og++)
        for (int ob = 0; ob < BANKS; ob++) need(V_TRP, T_RP, pre_at[r][og][ob], now, {"PRE to ", what});
      need(V_TRFC1, T_RFC1, refab_at[r], now, {"REFAB to ", what});
      need(V_TRFCSB, T_RFCSB, refsb_any_at[r], now, {"REFSB to ", what});
    endfunction

    // the exit and every command after it, each rank on its own
    function void power_timing(int op, int r, bit column_op, longint now);
      case (op)
        `LH_OP_PDX: begin
          need(V_TPD, T_PD, pde_at[r], now, "PDE to PDX");
          need(V_TCPDED, T_CPDED, pde_at[r], now, "PDE to PDX");
        end
        `LH_OP_SRX: begin
          need(V_TCSL, T_CSL, sre_at[r], now, "SRE to SRX");
          need(V_TCPDED, T_CPDED, sre_at[r], now, "SRE to SRX");
        end
        default: begin
          need(V_TXP, T_XP, pdx_at[r], now, "PDX to command");
          need(V_TXS, T_XS, srx_at[r], now, column_op ? "SRX to column command" : "SRX to row command");
          if (column_op) need(V_TXS_DLL, T_XS_DLL, srx_at[r], now, "SRX to column command");
        end
      endcase
    endfunction

    function bit all_closed(int r);
      for (int g = 0; g < bgs; g++)
        for (int b = 0; b < BANKS; b++) if (open_bank[r][g][b]) return 1'b0;
      return 1'b1;
    endfunction

    function bit fields_zero(logic [`LH_CMD_W-1:0] word, bit use_bg, bit use_bank,
                                       bit use_row, bit use_col);
      if (!use_bg && word[`LH_C_BANK-1:`LH_C_BG] != 0) return 1'b0;
      if (!use_bank && word[`LH_C_ROW-1:`LH_C_BANK] != 0) return 1'b0;
      if (!use_row && word[`LH_C_COL-1:`LH_C_ROW] != 0) return 1'b0;
      if (!use_col && word[`LH_CMD_W-1:`LH_C_COL] != 0) return 1'b0;
      return 1'b1;
    endfunction

    // one command word of either slot
    function void command(logic [`LH_CMD_W-1:0] word, int slot);
      int op;
      int phase;
      int r;
      int g;
      int b;
      int row;
      int col;
      bit column_op;
      longint now;
      op = int'(word[`LH_C_PHASE-1:`LH_C_OP]);
      if (op == `LH_OP_NOP) return;
      phase = int'(word[`LH_C_RANK-1:`LH_C_PHASE]);
      r = int'(word[`LH_C_RANK]);
      g = int'(word[`LH_C_BANK-1:`LH_C_BG]);
      b = int'(word[`LH_C_ROW-1:`LH_C_BANK]);
      row = int'(word[`LH_C_COL-1:`LH_C_ROW]);
      col = int'(word[`LH_CMD_W-1:`LH_C_COL]);
      now = cycle * 8 + phase;
      seq++;

      if (!reset_seen) return;
      if (!init_done) begin
        flag(V_INIT, $sformatf("slot %0d word %h", slot, word));
        return;
      end
      if (op > `LH_OP_WRA) begin
        flag(V_OPCODE, $sformatf("slot %0d word %h", slot, word));
        return;
      end
      column_op = (op >= `LH_OP_RD);
      if (column_op != (slot == 1) ||
          phase != (column_op ? int'(`LH_COL_PHASE) : int'(`LH_ROW_PHASE)))
        flag(V_SLOT, $sformatf("opcode %0d in slot %0d at phase %0d", op, slot, phase));
      if (r >= ranks || g >= bgs) begin
        flag(V_FIELD, $sformatf("rank %0d bg %0d out of range", r, g));
        return;
      end

      // unused fields are zero
      case (op)
        `LH_OP_ACT: if (!fields_zero(word, 1, 1, 1, 0)) flag(V_FIELD, $sformatf("ACT word %h", word));
        `LH_OP_PRE: if (!fields_zero(word, 1, 1, 0, 0)) flag(V_FIELD, $sformatf("PRE word %h", word));
        `LH_OP_REFSB:
        if (!fields_zero(word, 0, 1, 0, 0)) flag(V_FIELD, $sformatf("REFSB word %h", word));
        `LH_OP_RD, `LH_OP_RDA, `LH_OP_WR, `LH_OP_WRA:
        if (!fields_zero(word, 1, 1, 0, 1)) flag(V_FIELD, $sformatf("CAS word %h", word));
        default:
        if (!fields_zero(word, 0, 0, 0, 0)) flag(V_FIELD, $sformatf("rank command word %h", word));
      endcase

      // power states take only their exit
      if (power_state[r] == POWER_SELF_REFRESH && op != `LH_OP_SRX) begin
        flag(V_POWER, $sformatf("opcode %0d to rank %0d in self-refresh", op, r));
        return;
      end
      if (power_state[r] == POWER_DOWN && op != `LH_OP_PDX) begin
        flag(V_POWER, $sformatf("opcode %0d to rank %0d in power-down", op, r));
        return;
      end

      power_timing(op, r, column_op, now);

      case (op)
        `LH_OP_ACT: bank_activate(r, g, b, row, now);
        `LH_OP_PRE: bank_precharge(r, g, b, now);
        `LH_OP_PREAB: begin
          for (int og = 0; og < bgs; og++) for (int ob = 0; ob < BANKS; ob++) bank_precharge(r, og, ob, now);
        end
        `LH_OP_REFAB: refresh_all(r, now);
        `LH_OP_REFSB: refresh_same_bank(r, b, now);
        `LH_OP_PDE: begin
          power_entry(op, r, now);
          power_state[r] = POWER_DOWN;
          pde_at[r] = now;
        end
        `LH_OP_PDX: begin
          if (power_state[r] != POWER_DOWN) flag(V_POWER, $sformatf("PDX rank %0d not in power-down", r));
          power_state[r] = POWER_ACTIVE;
          pdx_at[r] = now;
        end
        `LH_OP_SRE: begin
          power_entry(op, r, now);
          // an interval that ended more than the slack ago and has no refresh is owed
          if (refresh_check && ref_running[r] && ref_owed_late[r] > 0)
            flag(V_REF_OWED, $sformatf("rank %0d: %0d refreshes owed", r, ref_owed_late[r]));
          power_state[r] = POWER_SELF_REFRESH;
          ref_running[r] = 1'b0;
          sre_at[r] = now;
        end
        `LH_OP_SRX: begin
          if (power_state[r] != POWER_SELF_REFRESH)
            flag(V_POWER, $sformatf("SRX rank %0d not in self-refresh", r));
          power_state[r] = POWER_ACTIVE;
          srx_at[r] = now;
          refresh_start(r, now);
        end
        default: column_command(op, r, g, b, col, now);
      endcase
    endfunction

    function void column_command(int op, int r, int g, int b, int col, longint now);
      bit is_read;
      bit auto_pre;
      longint key;
      is_read = (op == `LH_OP_RD || op == `LH_OP_RDA);
      auto_pre = (op == `LH_OP_RDA || op == `LH_OP_WRA);

      // data bus and turnaround
      for (int orank = 0; orank < ranks; orank++)
        if (orank != r) need(V_TRANK, T_RANK, rank_cas_at[orank], now, "CAS to CAS other rank");
      if (is_read) begin
        need(V_TCCD_L, T_CCD_L, bg_rd_at[r][g], now, "RD to RD same group");
        need(V_TWTR_L, T_WTR_L, bg_wr_at[r][g], now, "WR to RD same group");
        for (int og = 0; og < bgs; og++)
          if (og != g) begin
            need(V_TCCD_S, T_CCD_S, bg_rd_at[r][og], now, "RD to RD other group");
            need(V_TWTR_S, T_WTR_S, bg_wr_at[r][og], now, "WR to RD other group");
          end
      end else begin
        need(V_TCCD_L, T_CCD_L, bg_wr_at[r][g], now, "WR to WR same group");
        for (int og = 0; og < bgs; og++)
          if (og != g) need(V_TCCD_S, T_CCD_S, bg_wr_at[r][og], now, "WR to WR other group");
        for (int orank = 0; orank < ranks; orank++)
          need(V_TRTW, T_RTW, rank_rd_at[orank], now, "RD to WR");
      end
      rank_cas_at[r] = now;
      if (is_read) begin
        bg_rd_at[r][g] = now;
        rank_rd_at[r] = now;
      end else begin
        bg_wr_at[r][g] = now;
      end

      // bank
      if (!open_bank[r][g][b]) begin
        flag(V_CAS_CLOSED, $sformatf("%s rank %0d bg %0d bank %0d col %0d", is_read ? "RD" : "WR", r,
                                     g, b, col));
        key = location(r, g, b, open_row[r][g][b], col);
      end else begin
        need(V_TRCD, T_RCD, act_at[r][g][b], now, "ACT to CAS");
        key = location(r, g, b, open_row[r][g][b], col);
        if (is_read) rd_at[r][g][b] = now;
        else wr_at[r][g][b] = now;
        if (auto_pre) begin
          longint point;
          point = now + timing[is_read ? T_RTP : T_WR];
          if (point < act_at[r][g][b] + timing[T_RAS]) point = act_at[r][g][b] + timing[T_RAS];
          open_bank[r][g][b] = 1'b0;
          pre_at[r][g][b] = point;
        end
      end

      if (is_read) begin
        read_commands[key] = read_commands.exists(key) ? read_commands[key] + 1 : 1;
        read_issue(key);
      end else begin
        write_slot_t slot;
        write_commands[key] = write_commands.exists(key) ? write_commands[key] + 1 : 1;
        slot.due = cycle + write_latency;
        slot.key = key;
        slot.seq = seq;
        write_queue.push_back(slot);
      end
    endfunction

    function burst_t fresh_contents();
      burst_t value;
      logic [`LH_LINE_W-1:0] line;
      for (int i = 0; i < `LH_BURST_W / 32; i++) value[i*32+:32] = $urandom;
      if (unwritten_mode == UNWRITTEN_ZERO) return '0;
      if (unwritten_mode == UNWRITTEN_RANDOM_CODED) begin
        bit [639:0] coded;
        line = value[`LH_LINE_W-1:0];
        lh_ecc_encode(line, coded);
        return coded;
      end
      return value;
    endfunction

    function void read_issue(longint key);
      read_slot_t slot;
      if (!memory.exists(key)) memory[key] = fresh_contents();
      slot.due = cycle + read_latency;
      slot.key = key;
      slot.seq = seq;
      slot.drop = 1'b0;
      slot.data = apply_device_faults(memory[key], key);
      slot.flip = take_one_shot(key);
      foreach (phy_faults[i]) begin
        if (phy_faults[i].by_key ? (phy_faults[i].key == key) : (phy_faults[i].index == read_index)) begin
          case (phy_faults[i].kind)
            PHY_LATE: slot.due++;
            PHY_EARLY: slot.due--;
            default: slot.drop = 1'b1;
          endcase
          $display("%s: PHY fault %0d on read %0d at cycle %0d", name, phy_faults[i].kind, read_index,
                   cycle);
          phy_faults.delete(i);
          break;
        end
      end
      read_index++;
      read_queue.push_back(slot);
    endfunction

    function longint key_of_write();
      return write_queue[0].key;
    endfunction

    // write data of the current cycle, also seen by reads issued after its WR
    function void write_data();
      while (write_queue.size() > 0 && write_queue[0].due < cycle) begin
        flag(V_WDATA, $sformatf("write data due at cycle %0d missing", write_queue[0].due));
        void'(write_queue.pop_front());
      end
      if (!in_wdata_valid) return;
      if (write_queue.size() == 0 || write_queue[0].due != cycle) begin
        flag(V_WDATA, "write data with no WR due");
        return;
      end
      memory[write_queue[0].key] = in_wdata;
      foreach (read_queue[i])
        if (read_queue[i].key == write_queue[0].key && read_queue[i].seq > write_queue[0].seq)
          read_queue[i].data = apply_device_faults(in_wdata, key_of_write());
      void'(write_queue.pop_front());
    endfunction

    function burst_t apply_device_faults(burst_t data, longint key);
      int r;
      int g;
      int b;
      int row;
      r = int'((key >> 28) & 1);
      g = int'((key >> 25) & 7);
      b = int'((key >> 23) & 3);
      row = int'((key >> 7) & 16'hffff);
      foreach (device_faults[i]) begin
        burst_t unfaulted;
        if (device_faults[i].rank >= 0 && device_faults[i].rank != r) continue;
        if (device_faults[i].bg >= 0 && device_faults[i].bg != g) continue;
        if (device_faults[i].bank >= 0 && device_faults[i].bank != b) continue;
        if (row < device_faults[i].row_low || row > device_faults[i].row_high) continue;
        if (device_faults[i].percent < 100 && $urandom % 100 >= device_faults[i].percent) continue;
        unfaulted = data;
        case (device_faults[i].kind)
          // draw the position into a variable first, because Verilator 5.052 evaluates the
          // $urandom calls of a compound assignment's index more than once and flips a bit of
          // another device
          FAULT_BIT: begin
            int position;
            position = int'($urandom % `LH_BEATS) * `LH_BEAT_W + device_faults[i].device * 4 + int'($urandom % 4);
            data[position] = ~data[position];
          end
          FAULT_RANDOM:
          for (int beat = 0; beat < `LH_BEATS; beat++)
            data[beat*`LH_BEAT_W+device_faults[i].device*4+:4] = 4'($urandom);
          default:
          for (int beat = 0; beat < `LH_BEATS; beat++)
            data[beat*`LH_BEAT_W+device_faults[i].device*4+:4] = device_faults[i].value;
        endcase
        if (data != unfaulted) note_injection(key, device_faults[i].kind, device_faults[i].device);
      end
      return data;
    endfunction

    function void note_injection(longint key, int kind, int device);
      injection_t record;
      record.cycle = cycle;
      record.key = key;
      record.kind = kind;
      record.device = device;
      injections.push_back(record);
      if (injections.size() > 4096) void'(injections.pop_front());
    endfunction

    // symbol flips of every one-shot error armed at this location, each used once
    function burst_t take_one_shot(longint key);
      burst_t flip;
      flip = '0;
      for (int i = 0; i < one_shots.size(); i++) begin
        if (one_shots[i].key != key) continue;
        flip[2*one_shots[i].codeword*`LH_BEAT_W+one_shots[i].device*4+:4] ^= one_shots[i].mask[3:0];
        flip[(2*one_shots[i].codeword+1)*`LH_BEAT_W+one_shots[i].device*4+:4] ^= one_shots[i].mask[7:4];
        note_injection(key, -1, one_shots[i].device);
        one_shots.delete(i--);
      end
      return flip;
    endfunction

    // read return for the next cycle
    function void drive_read(longint next_cycle);
      int found;
      found = -1;
      for (int i = 0; i < read_queue.size(); i++) begin
        if (read_queue[i].due == next_cycle) begin
          if (!read_queue[i].drop) found = i;
          else read_queue.delete(i--);
        end
      end
      out_key = -1;
      if (found >= 0) begin
        out_valid = 1'b1;
        out_data = read_queue[found].data ^ read_queue[found].flip;
        out_key = read_queue[found].key;
      end else begin
        burst_t junk;
        for (int i = 0; i < `LH_BURST_W / 32; i++) junk[i*32+:32] = $urandom;
        out_valid = 1'b0;
        out_data = junk;
      end
      for (int i = 0; i < read_queue.size(); i++) if (read_queue[i].due <= next_cycle) read_queue.delete(i--);
    endfunction

    // test hooks
    function void set_timing(int kind, int nck);
      timing[kind] = nck;
    endfunction

    function void set_latency(int rl, int wl);
      read_latency = rl;
      write_latency = wl;
    endfunction

    // takes effect at the next init done or self-refresh exit
    function void set_refresh(bit fgr, bit sb_en, int postpone, int pullin, int refi_nck,
                                        int refi2_nck);
      ref_fgr = fgr;
      ref_sb_en = sb_en;
      ref_postpone = postpone;
      ref_pullin = pullin;
      ref_interval_nck = refi_nck;
      ref_interval2_nck = refi2_nck;
      for (int r = 0; r < MAX_RANKS; r++) begin
        ref_rank_fgr[r] = fgr;
        ref_rank_sb[r] = sb_en;
        ref_outside[r] = 1'b0;
      end
    endfunction

    function void set_rate(int value);
      rate = value;
    endfunction

    // A timing apply whose access cycle on the APB port is access, with the new refresh values.
    // Before init done it takes effect at once, as nothing is counted yet.
    function void timing_apply(longint access, bit fgr, bit sb_en, int postpone, int pullin, int refi_nck,
                               int refi2_nck);
      bit any_running;
      apply_mode.fgr = fgr;
      apply_mode.sb_en = sb_en;
      apply_mode.postpone = postpone;
      apply_mode.pullin = pullin;
      apply_mode.interval_nck = refi_nck;
      apply_mode.interval2_nck = refi2_nck;
      any_running = 1'b0;
      for (int r = 0; r < ranks; r++) if (ref_running[r]) any_running = 1'b1;
      if (!any_running) begin
        refresh_switch(apply_mode);
        return;
      end

      // a second request while the first waits is the same apply
      if (apply_waiting) return;
      apply_waiting = 1'b1;
      apply_access = access;
      apply_earliest = access + 4;
      apply_latest = NEVER_AFTER;
      apply_held.delete();
    endfunction

    // TIMING_PENDING as a STATUS read saw it in its access cycle: set through cycle q + 1, clear
    // from q + 2
    function void timing_status(longint access, bit pending);
      if (!apply_waiting || access <= apply_access) return;
      if (pending) begin
        if (access + 2 > apply_earliest) apply_earliest = access + 2;
      end else if (access + 1 < apply_latest) begin
        apply_latest = access + 1;
      end
    endfunction

    // D(t) - R(t) of a rank against the exact interval ends
    function int refresh_balance(int r);
      return ref_owed_exact[r];
    endfunction

    function void set_refresh_check(bit on);
      refresh_check = on;
    endfunction

    // REFAB and REFSB against the mode and the set order, off where a test follows timing applies itself
    function void set_refresh_mode_check(bit on);
      refresh_mode_check = on;
    endfunction

    function void set_unwritten(int mode);
      unwritten_mode = mode;
    endfunction

    // radius and bound as programmed, window in refreshes (a set of four REFSB is one)
    function void set_oracle(bit on, int radius, int bound, int window, int rows);
      oracle_on = on;
      oracle_radius = radius;
      oracle_bound = bound;
      oracle_window = window;
      oracle_rows = rows;
    endfunction

    function void set_oracle_bound(int bound);
      oracle_bound = bound;
    endfunction

    function void clear_oracle();
      oracle_violations = 0;
      oracle_max = 0;
      oracle_max_key = 0;
      oracle_acts = 0;
    endfunction

    function int oracle_violation_total();
      return oracle_violations;
    endfunction

    function int oracle_max_count();
      return oracle_max;
    endfunction

    function void clear_violations();
      violations = 0;
      foreach (violation_counts[k]) violation_counts[k] = 0;
    endfunction

    function int violation_count(int kind);
      return violation_counts[kind];
    endfunction

    // an apply that no STATUS read placed is taken at every cycle up to now, and flagged
    function void refresh_finish();
      if (!apply_waiting) return;
      flag(V_APPLY_UNSEEN, $sformatf("apply written in cycle %0d", apply_access));
      apply_latest = cycle;
      refresh_resolve(cycle);
    endfunction

    function void report();
      for (int r = 0; r < ranks; r++)
        if (ref_count[r] != 0)
          $display("%s: rank %0d: %0d refreshes counted, most owed %0d, most ahead %0d, balance %0d", name, r,
                   ref_count[r], ref_most_owed[r], ref_most_ahead[r], ref_owed_exact[r]);
      if (oracle_on)
        $display("%s: oracle %0d ACTs, %0d victims at the bound %0d, highest count %0d at rank %0d bg %0d bank %0d row %0d",
                 name, oracle_acts, oracle_violations, oracle_bound, oracle_max, oracle_max_key >> 28,
                 (oracle_max_key >> 25) & 7, (oracle_max_key >> 23) & 3, (oracle_max_key >> 7) & 16'hffff);
      $display("%s: %0d violations", name, violations);
      for (int k = 0; k < V_KINDS; k++)
        if (violation_counts[k] != 0)
          $display("%s:   %s: %0d", name, violation_name(k), violation_counts[k]);
    endfunction

    function longint reads_issued();
      return read_index;
    endfunction

    function bit peek(int rank, int bg, int bank, int row, int col, output burst_t data);
      longint key;
      key = location(rank, bg, bank, row, col);
      data = '0;
      if (!memory.exists(key)) return 1'b0;
      data = memory[key];
      return 1'b1;
    endfunction

    function void poke(int rank, int bg, int bank, int row, int col, burst_t data);
      memory[location(rank, bg, bank, row, col)] = data;
    endfunction

    // stored bursts keep the flip, so every later read sees it until a write
    function void flip_bits(int rank, int bg, int bank, int row, int col, burst_t mask);
      longint key;
      key = location(rank, bg, bank, row, col);
      if (!memory.exists(key)) memory[key] = fresh_contents();
      memory[key] ^= mask;
    endfunction

    // rank, bg or bank of -1 match any
    function void fail_device(int device, bit random, logic [3:0] value, int rank, int bg,
                                        int bank, int row_low, int row_high);
      fault_device(random ? FAULT_RANDOM : FAULT_STUCK, 100, device, value, rank, bg, bank, row_low,
                   row_high);
    endfunction

    // percent is the share of matching reads that the fault touches
    function void fault_device(int kind, int percent, int device, logic [3:0] value, int rank, int bg,
                               int bank, int row_low, int row_high);
      device_fault_t fault;
      fault.kind = kind;
      fault.percent = percent;
      fault.device = device;
      fault.value = value;
      fault.rank = rank;
      fault.bg = bg;
      fault.bank = bank;
      fault.row_low = row_low;
      fault.row_high = row_high;
      device_faults.push_back(fault);
    endfunction

    function void clear_device_faults();
      device_faults.delete();
    endfunction

    // the next read of the location returns symbol (codeword, device) xor mask
    function void one_shot_error(int rank, int bg, int bank, int row, int col, int codeword, int device,
                                 logic [7:0] mask);
      one_shot_t error;
      error.key = location(rank, bg, bank, row, col);
      error.codeword = codeword;
      error.device = device;
      error.mask = mask;
      one_shots.push_back(error);
    endfunction

    function int one_shots_armed();
      return one_shots.size();
    endfunction

    function void clear_one_shots();
      one_shots.delete();
    endfunction

    function longint read_commands_at(int rank, int bg, int bank, int row, int col);
      longint key;
      key = location(rank, bg, bank, row, col);
      return read_commands.exists(key) ? read_commands[key] : 0;
    endfunction

    function longint write_commands_at(int rank, int bg, int bank, int row, int col);
      longint key;
      key = location(rank, bg, bank, row, col);
      return write_commands.exists(key) ? write_commands[key] : 0;
    endfunction

    // read index counts every RD and RDA since time zero
    function void phy_fault_at_read(int kind, longint index);
      phy_fault_t fault;
      fault.kind = kind;
      fault.by_key = 1'b0;
      fault.index = index;
      fault.key = 0;
      phy_faults.push_back(fault);
    endfunction

    function void phy_fault_at_line(int kind, int rank, int bg, int bank, int row, int col);
      phy_fault_t fault;
      fault.kind = kind;
      fault.by_key = 1'b1;
      fault.index = -1;
      fault.key = location(rank, bg, bank, row, col);
      phy_faults.push_back(fault);
    endfunction

    function new(string instance_name, int rank_count, int bg_count, int init_length, int rl, int wl,
                 int slack, int limit);
      name = instance_name;
      if (name.len() > 12 && name.substr(name.len() - 12, name.len() - 1) == ".unnamedblk1")
        name = name.substr(0, name.len() - 13);
      ranks = rank_count;
      bgs = bg_count;
      init_cycles = init_length;
      slack_cycles = slack;
      print_limit = limit;
      read_latency = rl;
      write_latency = wl;
      timing[T_RCD] = 41;
      timing[T_RP] = 41;
      timing[T_RAS] = 82;
      timing[T_RC] = 123;
      timing[T_RRD_S] = 8;
      timing[T_RRD_L] = 13;
      timing[T_CCD_S] = 8;
      timing[T_CCD_L] = 13;
      timing[T_FAW] = 32;
      timing[T_WTR_S] = 55;
      timing[T_WTR_L] = 74;
      timing[T_RTW] = 12;
      timing[T_RTP] = 20;
      timing[T_WR] = 125;
      timing[T_RANK] = 10;
      timing[T_RFC1] = 756;
      timing[T_RFCSB] = 333;
      timing[T_PD] = 20;
      timing[T_XP] = 20;
      timing[T_CPDED] = 13;
      timing[T_CSL] = 26;
      timing[T_XS] = 781;
      timing[T_XS_DLL] = 2048;
      ref_fgr = 1'b1;
      ref_sb_en = 1'b1;
      ref_postpone = 4;
      ref_pullin = 4;
      ref_interval_nck = 9984;
      ref_interval2_nck = 4992;
      rate = 0;
      refresh_check = 1'b1;
      refresh_mode_check = 1'b1;
      trial = 1'b0;
      trial_violations = 0;
      refresh_trace = 1'b0;
      unwritten_mode = UNWRITTEN_RANDOM;
      oracle_on = 1'b0;
      oracle_radius = 1;
      oracle_bound = 1 << 30;
      oracle_window = 8192;
      oracle_rows = 65536;
      clear_oracle();
      violations = 0;
      foreach (violation_counts[k]) violation_counts[k] = 0;
      cycle = -1;
      seq = 0;
      read_index = 0;
      reset_seen = 1'b0;
      reset_count = 0;
      reset_latency = 0;
      init_count = 0;
      init_done = 1'b0;
      out_valid = 1'b0;
      out_data = '0;
      out_key = -1;
      clear_state();
    endfunction

    // one rising edge with the inputs of the cycle that it ends
    function void clock(bit rst_n, logic [`LH_CMD_W-1:0] cmd0, logic [`LH_CMD_W-1:0] cmd1,
                        bit wdata_valid, burst_t wdata);
      cycle++;
      in_wdata_valid = wdata_valid;
      in_wdata = wdata;
      if (!rst_n) begin
        if (reset_count > reset_latency && (cmd0[`LH_C_PHASE-1:`LH_C_OP] != `LH_OP_NOP ||
                                            cmd1[`LH_C_PHASE-1:`LH_C_OP] != `LH_OP_NOP || wdata_valid))
          flag(V_INIT, "command or write data during reset");
        reset_seen = 1'b1;
        reset_count++;
        clear_state();
        init_count = 0;
        init_done = 1'b0;
        out_valid = 1'b0;
        return;
      end
      reset_count = 0;
      if (!reset_seen) return;
      if (!init_done && wdata_valid) flag(V_INIT, "write data before init done");
      if (init_done) write_data();
      if (apply_waiting && apply_latest != NEVER_AFTER) refresh_resolve(cycle - 1);
      command(cmd0, 0);
      command(cmd1, 1);
      if (init_done && !apply_waiting) refresh_tick(cycle * 8);
      drive_read(cycle + 1);
      if (!init_done) begin
        init_count++;
        if (init_count >= init_cycles) begin
          init_done = 1'b1;
          for (int r = 0; r < ranks; r++) refresh_start(r, (cycle + 1) * 8);
        end
      end
    endfunction
  endclass

endpackage
