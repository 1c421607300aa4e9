`include "lh_defs.vh"

module tb_lh_ddr5;
  import lh_ddr5_pkg::*;

  localparam int RL = 10;
  localparam int WL = 8;
  localparam int RANKS = 2;
  localparam int BGS = 8;
  localparam int INIT_CYCLES = 10;
  localparam longint WATCHDOG_CYCLES = 200000;

  // register values of the test configuration in cycles
  localparam int C_RCD = 5;
  localparam int C_RP = 6;
  localparam int C_RAS = 11;
  localparam int C_RRD_L = 2;
  localparam int C_CCD_L = 2;
  localparam int C_WTR_S = 7;
  localparam int C_WTR_L = 10;
  localparam int C_RTW = 2;
  localparam int C_RTP = 3;
  localparam int C_WR = 17;
  localparam int C_RANK = 2;
  localparam int C_RFC1 = 95;
  localparam int C_RFCSB = 42;
  localparam int C_PD = 3;
  localparam int C_XP = 3;
  localparam int C_CSL = 4;
  localparam int C_XS = 98;
  localparam int C_XS_DLL = 256;

  // constraint boundaries: name, violation and register value in cycles
  localparam int BOUNDARIES = 39;
  string boundary_names[BOUNDARIES] = '{
      "tRCD", "tRP", "tRP PREAB", "tRAS", "tRAS PREAB", "tRC", "tRRD_S", "tRRD_L", "tCCD_S",
      "tCCD_L RD", "tCCD_L WR", "tFAW", "WR to RD S", "WR to RD L", "RD to WR", "tRTP",
      "WR to PRE", "rank switch", "tRFC1 ACT", "tRFC1 REFAB", "tRFCsb ACT", "tRFCsb REFSB",
      "RDA to ACT", "WRA to ACT", "PRE to REFAB", "PRE to REFSB", "tPD", "tCPDED PDX", "tCSL",
      "tCPDED SRX", "tXP ACT", "tXP SRE", "tXS ACT", "tXS_DLL RD", "PRE to PDE", "tRFC1 PDE",
      "tRFCsb PDE", "PRE to SRE", "tRFC1 SRE"
  };
  int boundary_kinds[BOUNDARIES] = '{
      V_TRCD, V_TRP, V_TRP, V_TRAS, V_TRAS, V_TRC, V_TRRD_S, V_TRRD_L, V_TCCD_S, V_TCCD_L,
      V_TCCD_L, V_TFAW, V_TWTR_S, V_TWTR_L, V_TRTW, V_TRTP, V_TWR, V_TRANK, V_TRFC1, V_TRFC1,
      V_TRFCSB, V_TRFCSB, V_TRP, V_TRP, V_TRP, V_TRP, V_TPD, V_TCPDED, V_TCSL, V_TCPDED, V_TXP,
      V_TXP, V_TXS, V_TXS_DLL, V_TRP, V_TRFC1, V_TRFCSB, V_TRP, V_TRFC1
  };
  // WRA to ACT is 22 cycles in nCK, one less than T_WR + T_RP
  int boundary_gaps[BOUNDARIES] = '{
      C_RCD, C_RP, C_RP, C_RAS, C_RAS, 20, 2, C_RRD_L, 2, C_CCD_L, C_CCD_L, 5, C_WTR_S, C_WTR_L,
      C_RTW, C_RTP, C_WR, C_RANK, C_RFC1, C_RFC1, C_RFCSB, C_RFCSB, C_RTP + C_RP, 22, C_RP, C_RP,
      C_PD, 2, C_CSL, 2, C_XP, C_XP, C_XS, C_XS_DLL, C_RP, C_RFC1, C_RFCSB, C_RP, C_RFC1
  };

  typedef logic [`LH_BURST_W-1:0] burst_t;
  typedef logic [`LH_CMD_W-1:0] word_t;

  // hooks that a program entry runs in its cycle
  typedef enum int {
    DO_NONE,
    DO_FLIP,
    DO_FAIL_DEVICE,
    DO_CLEAR_FAULTS,
    DO_ONE_SHOT,
    DO_PHY_NEXT,
    DO_PHY_LINE,
    DO_SUPPRESS_WDATA,
    DO_SPURIOUS_WDATA,
    DO_LATE_WDATA,
    DO_RESET,
    DO_RELEASE,
    DO_CODED_FILL
  } action_e;

  typedef struct {
    int at;
    word_t row_word;
    word_t column_word;
    burst_t data;
    int action;
    int argument;
  } entry_t;

  // the line that the data tests use
  localparam int D_BG = 2;
  localparam int D_BANK = 1;
  localparam int D_ROW = 300;
  localparam int D_COL = 17;

  // one test: its program, its model settings and what it expects
  class test_program;
    string test_name;
    int expect_kind;
    int expect_count;
    int expect_returns;
    int tail;
    bit start_early;
    entry_t program_list[$];
    burst_t expected_reads[longint];
    longint coded_read_at;
    int timing_override[T_KINDS];
    bit refresh_set;
    bit ref_fgr;
    bit ref_sb_en;
    int ref_postpone;
    int ref_pullin;
    int ref_interval;
    int ref_interval2;
    int oracle_radius;
    int oracle_bound;
    int oracle_window;
    int expect_oracle;
    int expect_oracle_max;

    function new();
      foreach (timing_override[k]) timing_override[k] = -1;
      refresh_set = 1'b0;
      oracle_radius = 0;
    endfunction

    function void oracle(int radius, int bound, int window, int violations, int highest);
      oracle_radius = radius;
      oracle_bound = bound;
      oracle_window = window;
      expect_oracle = violations;
      expect_oracle_max = highest;
    endfunction

    // ACT and PRE of a row of bank 0 of group 0, rank 0
    function void act_pre(int at, int row);
      add(at, cmd_act(0, 0, 0, row), '0);
      add(at + C_RAS + 1, cmd_pre(0, 0, 0), '0);
    endfunction

    function void refresh(bit fgr, bit sb_en, int postpone, int pullin, int interval, int interval2);
      refresh_set = 1'b1;
      ref_fgr = fgr;
      ref_sb_en = sb_en;
      ref_postpone = postpone;
      ref_pullin = pullin;
      ref_interval = interval;
      ref_interval2 = interval2;
    endfunction

    function burst_t random_burst();
      burst_t value;
      for (int i = 0; i < `LH_BURST_W / 32; i++) value[i*32+:32] = $urandom;
      return value;
    endfunction

    function void add_entry(int at, word_t row_word, word_t column_word, burst_t data,
                                      int action, int argument);
      entry_t entry;
      entry.at = at;
      entry.row_word = row_word;
      entry.column_word = column_word;
      entry.data = data;
      entry.action = action;
      entry.argument = argument;
      program_list.push_back(entry);
    endfunction

    function void add(int at, word_t row_word, word_t column_word);
      add_entry(at, row_word, column_word, random_burst(), DO_NONE, 0);
    endfunction

    function void add_write(int at, word_t column_word, burst_t data);
      add_entry(at, '0, column_word, data, DO_NONE, 0);
    endfunction

    function void add_action(int at, int action, int argument, burst_t data);
      add_entry(at, '0, '0, data, action, argument);
    endfunction

    function void expect_violations(string name, int kind, int count);
      test_name = name;
      expect_kind = kind;
      expect_count = count;
    endfunction

    function void build_boundary(string name, int g);
      case (name)
        "tRCD": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(g, '0, cmd_cas(`LH_OP_RD, 0, 0, 0, 1));
        end
        "tRP": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(C_RAS, cmd_pre(0, 0, 0), '0);
          add(C_RAS + g, cmd_act(0, 0, 0, 6), '0);
        end
        "tRP PREAB": begin
          add(0, cmd_act(0, 3, 2, 5), '0);
          add(C_RAS, cmd_preab(0), '0);
          add(C_RAS + g, cmd_act(0, 3, 2, 6), '0);
        end
        "tRAS": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(g, cmd_pre(0, 0, 0), '0);
        end
        "tRAS PREAB": begin
          add(0, cmd_act(1, 7, 3, 5), '0);
          add(g, cmd_preab(1), '0);
        end
        "tRC": begin
          timing_override[T_RC] = 160;
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(C_RAS, cmd_pre(0, 0, 0), '0);
          add(g, cmd_act(0, 0, 0, 6), '0);
        end
        "tRRD_S": begin
          timing_override[T_RRD_S] = 16;
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(g, cmd_act(0, 1, 0, 5), '0);
        end
        "tRRD_L": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(g, cmd_act(0, 0, 1, 5), '0);
        end
        "tCCD_S": begin
          timing_override[T_CCD_S] = 16;
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(1, cmd_act(0, 1, 0, 5), '0);
          add(10, '0, cmd_cas(`LH_OP_RD, 0, 0, 0, 0));
          add(10 + g, '0, cmd_cas(`LH_OP_RD, 0, 1, 0, 0));
        end
        "tCCD_L RD": begin
          add(0, cmd_act(0, 2, 0, 5), '0);
          add(2, cmd_act(0, 2, 1, 5), '0);
          add(10, '0, cmd_cas(`LH_OP_RD, 0, 2, 0, 0));
          add(10 + g, '0, cmd_cas(`LH_OP_RD, 0, 2, 1, 0));
        end
        "tCCD_L WR": begin
          add(0, cmd_act(0, 2, 0, 5), '0);
          add(10, '0, cmd_cas(`LH_OP_WR, 0, 2, 0, 0));
          add(10 + g, '0, cmd_cas(`LH_OP_WR, 0, 2, 0, 1));
        end
        "tFAW": begin
          timing_override[T_FAW] = 40;
          for (int i = 0; i < 4; i++) add(i, cmd_act(0, i, 0, 5), '0);
          add(g, cmd_act(0, 4, 0, 5), '0);
        end
        "WR to RD S": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(1, cmd_act(0, 1, 0, 5), '0);
          add(10, '0, cmd_cas(`LH_OP_WR, 0, 0, 0, 0));
          add(10 + g, '0, cmd_cas(`LH_OP_RD, 0, 1, 0, 0));
        end
        "WR to RD L": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(2, cmd_act(0, 0, 1, 5), '0);
          add(10, '0, cmd_cas(`LH_OP_WR, 0, 0, 0, 0));
          add(10 + g, '0, cmd_cas(`LH_OP_RD, 0, 0, 1, 0));
        end
        "RD to WR": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(10, '0, cmd_cas(`LH_OP_RD, 0, 0, 0, 0));
          add(10 + g, '0, cmd_cas(`LH_OP_WR, 0, 0, 0, 0));
        end
        "tRTP": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(15, '0, cmd_cas(`LH_OP_RD, 0, 0, 0, 0));
          add(15 + g, cmd_pre(0, 0, 0), '0);
        end
        "WR to PRE": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(10, '0, cmd_cas(`LH_OP_WR, 0, 0, 0, 0));
          add(10 + g, cmd_pre(0, 0, 0), '0);
        end
        "rank switch": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(1, cmd_act(1, 0, 0, 5), '0);
          add(10, '0, cmd_cas(`LH_OP_RD, 0, 0, 0, 0));
          add(10 + g, '0, cmd_cas(`LH_OP_RD, 1, 0, 0, 0));
        end
        "tRFC1 ACT": begin
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          add(0, cmd_refab(0), '0);
          add(1, cmd_act(1, 0, 0, 5), '0);
          add(g, cmd_act(0, 0, 0, 5), '0);
        end
        "tRFC1 REFAB": begin
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          add(0, cmd_refab(0), '0);
          add(g, cmd_refab(0), '0);
        end
        "tRFCsb ACT": begin
          add(0, cmd_refsb(0, 0), '0);
          add(1, cmd_act(0, 3, 1, 5), '0);
          add(g, cmd_act(0, 3, 0, 5), '0);
        end
        "tRFCsb REFSB": begin
          add(0, cmd_refsb(0, 0), '0);
          add(g, cmd_refsb(0, 1), '0);
        end
        "RDA to ACT": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(C_RAS, '0, cmd_cas(`LH_OP_RDA, 0, 0, 0, 0));
          add(C_RAS + g, cmd_act(0, 0, 0, 6), '0);
        end
        "WRA to ACT": begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(C_RCD, '0, cmd_cas(`LH_OP_WRA, 0, 0, 0, 0));
          add(C_RCD + g, cmd_act(0, 0, 0, 6), '0);
        end
        "PRE to REFAB": begin
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(C_RAS, cmd_pre(0, 0, 0), '0);
          add(C_RAS + g, cmd_refab(0), '0);
        end
        "PRE to REFSB": begin
          add(0, cmd_act(0, 6, 0, 5), '0);
          add(C_RAS, cmd_pre(0, 6, 0), '0);
          add(C_RAS + g, cmd_refsb(0, 0), '0);
        end
        "tPD": begin
          add(0, cmd_power(`LH_OP_PDE, 0), '0);
          add(g, cmd_power(`LH_OP_PDX, 0), '0);
        end
        "tCPDED PDX": begin
          timing_override[T_PD] = 8;
          add(0, cmd_power(`LH_OP_PDE, 0), '0);
          add(g, cmd_power(`LH_OP_PDX, 0), '0);
        end
        "tCSL": begin
          add(0, cmd_power(`LH_OP_SRE, 0), '0);
          add(g, cmd_power(`LH_OP_SRX, 0), '0);
        end
        "tCPDED SRX": begin
          timing_override[T_CSL] = 8;
          add(0, cmd_power(`LH_OP_SRE, 1), '0);
          add(g, cmd_power(`LH_OP_SRX, 1), '0);
        end
        "tXP ACT": begin
          add(0, cmd_power(`LH_OP_PDE, 0), '0);
          add(C_PD, cmd_power(`LH_OP_PDX, 0), '0);
          add(C_PD + g, cmd_act(0, 4, 2, 5), '0);
        end
        "tXP SRE": begin
          add(0, cmd_power(`LH_OP_PDE, 1), '0);
          add(C_PD, cmd_power(`LH_OP_PDX, 1), '0);
          add(C_PD + g, cmd_power(`LH_OP_SRE, 1), '0);
        end
        "tXS ACT": begin
          add(0, cmd_power(`LH_OP_SRE, 0), '0);
          add(C_CSL, cmd_power(`LH_OP_SRX, 0), '0);
          add(C_CSL + g, cmd_act(0, 0, 0, 5), '0);
        end
        "tXS_DLL RD": begin
          add(0, cmd_power(`LH_OP_SRE, 0), '0);
          add(C_CSL, cmd_power(`LH_OP_SRX, 0), '0);
          add(C_CSL + C_XS, cmd_act(0, 1, 3, 5), '0);
          add(C_CSL + g, '0, cmd_cas(`LH_OP_RD, 0, 1, 3, 0));
        end
        "PRE to PDE": begin
          add(0, cmd_act(0, 5, 1, 5), '0);
          add(C_RAS, cmd_pre(0, 5, 1), '0);
          add(C_RAS + g, cmd_power(`LH_OP_PDE, 0), '0);
        end
        "tRFC1 PDE": begin
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          add(0, cmd_refab(1), '0);
          add(g, cmd_power(`LH_OP_PDE, 1), '0);
        end
        "tRFCsb PDE": begin
          add(0, cmd_refsb(0, 0), '0);
          add(g, cmd_power(`LH_OP_PDE, 0), '0);
        end
        "PRE to SRE": begin
          add(0, cmd_act(1, 2, 2, 5), '0);
          add(C_RAS, cmd_pre(1, 2, 2), '0);
          add(C_RAS + g, cmd_power(`LH_OP_SRE, 1), '0);
        end
        "tRFC1 SRE": begin
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          add(0, cmd_refab(0), '0);
          add(g, cmd_power(`LH_OP_SRE, 0), '0);
        end
        default: $fatal(1, "no program %s", name);
      endcase
    endfunction
    // one test per index, from a fresh init; returns 0 past the last test
    function bit build_test(int index);
      burst_t first;
      burst_t second;
      burst_t mask;
      burst_t stuck;
      int at;
      localparam int INTERVAL = 160;

      tail = 30;
      start_early = 1'b0;
      expect_returns = -1;
      coded_read_at = -1;
      expected_reads.delete();
      if (index < 2 * BOUNDARIES) begin
        int g;
        g = (index % 2 == 0) ? boundary_gaps[index/2] : boundary_gaps[index/2] - 1;
        build_boundary(boundary_names[index/2], g);
        if (index % 2 == 0) expect_violations($sformatf("%s gap %0d", boundary_names[index/2], g), -1, 0);
        else
          expect_violations($sformatf("%s gap %0d", boundary_names[index/2], g),
                            boundary_kinds[index/2], 1);
        return 1'b1;
      end

      case (index - 2 * BOUNDARIES)
        // bank state, slot and mode rules
        0: begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(20, cmd_act(0, 0, 0, 5), '0);
          expect_violations("ACT to open bank", V_ACT_OPEN, 1);
        end
        1: begin
          add(0, '0, cmd_cas(`LH_OP_RD, 0, 0, 0, 0));
          expect_violations("RD to closed bank", V_CAS_CLOSED, 1);
        end
        2: begin
          add(0, '0, cmd_cas(`LH_OP_WR, 1, 4, 2, 9));
          expect_violations("WR to closed bank", V_CAS_CLOSED, 1);
        end
        3: begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(C_RAS, '0, cmd_cas(`LH_OP_RDA, 0, 0, 0, 0));
          add(C_RAS + C_CCD_L, '0, cmd_cas(`LH_OP_RD, 0, 0, 0, 1));
          expect_violations("RD after RDA", V_CAS_CLOSED, 1);
        end
        4: begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(20, cmd_pre(0, 0, 0), cmd_cas(`LH_OP_RD, 0, 0, 0, 0));
          expect_violations("PRE and RD in one cycle", V_CAS_CLOSED, 1);
        end
        5: begin
          add(0, cmd_pre(0, 0, 0), '0);
          add(1, cmd_preab(1), '0);
          add(C_RP + 1, cmd_act(0, 0, 0, 5), '0);
          expect_violations("PRE to closed banks", -1, 0);
        end
        6: begin
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          add(0, cmd_act(0, 5, 3, 5), '0);
          add(20, cmd_refab(0), '0);
          expect_violations("REFAB with bank open", V_REF_OPEN, 1);
        end
        7: begin
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          add(0, cmd_act(1, 5, 3, 5), '0);
          add(1, cmd_refab(0), '0);
          expect_violations("REFAB with other rank open", -1, 0);
        end
        8: begin
          add(0, cmd_act(0, 5, 2, 5), '0);
          add(1, cmd_refsb(0, 0), '0);
          add(1 + C_RFCSB, cmd_refsb(0, 1), '0);
          add(1 + 2 * C_RFCSB, cmd_refsb(0, 2), '0);
          expect_violations("REFSB with bank open", V_REF_OPEN, 1);
        end
        9: begin
          add(0, cmd_refsb(0, 1), '0);
          expect_violations("REFSB out of order", V_REFSB_ORDER, 1);
        end
        10: begin
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          add(0, cmd_refsb(0, 0), '0);
          expect_violations("REFSB in normal mode", V_REF_MODE, 1);
        end
        11: begin
          refresh(1'b1, 1'b0, 4, 4, 9984, 4992);
          add(0, cmd_refsb(0, 0), '0);
          expect_violations("REFSB with same-bank refresh off", V_REF_MODE, 1);
        end
        12: begin
          add(0, cmd_refab(0), '0);
          expect_violations("REFAB in same-bank mode", V_REF_MODE, 1);
        end
        13: begin
          add(0, '0, cmd_act(0, 0, 0, 5));
          expect_violations("ACT in column slot", V_SLOT, 1);
        end
        14: begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(10, cmd_cas(`LH_OP_RD, 0, 0, 0, 0), '0);
          expect_violations("RD in row slot", V_SLOT, 1);
        end
        15: begin
          add(0, cmd_word(`LH_OP_ACT, 4, 0, 0, 0, 5, 0), '0);
          expect_violations("ACT at phase 4", V_SLOT, 1);
        end
        16: begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(10, '0, cmd_word(`LH_OP_RD, 0, 0, 0, 0, 0, 0));
          expect_violations("RD at phase 0", V_SLOT, 1);
        end
        17: begin
          add(0, cmd_word(`LH_OP_PRE, 0, 0, 1, 1, 77, 0), '0);
          expect_violations("PRE with a row", V_FIELD, 1);
        end
        18: begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(10, '0, cmd_word(`LH_OP_RD, 4, 0, 0, 0, 3, 0));
          expect_violations("RD with a row", V_FIELD, 1);
        end
        19: begin
          add(0, cmd_word(14, 0, 0, 0, 0, 0, 0), '0);
          expect_violations("opcode 14", V_OPCODE, 1);
        end
        20: begin
          add(0, cmd_power(`LH_OP_SRE, 0), '0);
          add(5, cmd_act(0, 0, 0, 5), '0);
          expect_violations("ACT in self-refresh", V_POWER, 1);
        end
        21: begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(1, cmd_power(`LH_OP_SRE, 1), '0);
          add(2, cmd_act(0, 1, 0, 5), '0);
          add(10, cmd_power(`LH_OP_SRX, 1), '0);
          add(10 + C_XS, cmd_act(1, 1, 0, 5), '0);
          expect_violations("self-refresh of the other rank", -1, 0);
        end
        22: begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(C_RAS, cmd_power(`LH_OP_SRE, 0), '0);
          expect_violations("SRE with bank open", V_REF_OPEN, 1);
        end
        23: begin
          add(0, cmd_power(`LH_OP_PDE, 0), '0);
          add(2, cmd_act(0, 0, 0, 5), '0);
          expect_violations("ACT in power-down", V_POWER, 1);
        end
        24: begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(C_RAS, cmd_pre(0, 0, 0), '0);
          add(C_RAS + C_RP, cmd_power(`LH_OP_PDE, 0), '0);
          add(C_RAS + C_RP + C_PD, cmd_power(`LH_OP_PDX, 0), '0);
          add(C_RAS + C_RP + C_PD + C_XP, cmd_act(0, 0, 0, 6), '0);
          add(C_RAS + C_RP + C_PD + C_XP + C_RCD, '0, cmd_cas(`LH_OP_RD, 0, 0, 0, 0));
          expect_violations("precharge power-down", -1, 0);
        end
        25: begin
          add(0, cmd_power(`LH_OP_PDX, 0), '0);
          expect_violations("PDX without PDE", V_POWER, 1);
        end

        // write data and init
        26: begin
          add_action(0, DO_SUPPRESS_WDATA, 1, '0);
          add(1, cmd_act(0, 0, 0, 5), '0);
          add(1 + C_RCD, '0, cmd_cas(`LH_OP_WR, 0, 0, 0, 0));
          expect_violations("write data missing", V_WDATA, 1);
        end
        27: begin
          add_action(0, DO_SPURIOUS_WDATA, 3, random_burst());
          expect_violations("write data without WR", V_WDATA, 1);
        end
        28: begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add_entry(C_RCD, '0, cmd_cas(`LH_OP_WR, 0, 0, 0, 0), random_burst(), DO_LATE_WDATA, 0);
          expect_violations("write data one cycle late", V_WDATA, 2);
        end
        29: begin
          start_early = 1'b1;
          add(2, cmd_act(0, 0, 0, 5), '0);
          expect_violations("ACT before init done", V_INIT, 1);
        end
        30: begin
          add_action(0, DO_RESET, 0, '0);
          add(3, cmd_act(0, 0, 0, 5), '0);
          add_action(4, DO_RELEASE, 0, '0);
          add(6 + INIT_CYCLES, cmd_act(0, 0, 0, 5), '0);
          expect_violations("ACT during reset", V_INIT, 1);
        end

        // refresh interval accounting with a short interval
        31: begin
          refresh(1'b0, 1'b0, 4, 4, INTERVAL * 8, 4992);
          for (int i = 0; i < 8; i++) begin
            add(100 + i * INTERVAL, cmd_refab(0), '0);
            add(101 + i * INTERVAL, cmd_refab(1), '0);
          end
          add(1300, '0, '0);
          expect_violations("REFAB every interval", -1, 0);
        end
        32: begin
          refresh(1'b0, 1'b0, 4, 4, INTERVAL * 8, 4992);
          add(5 * INTERVAL + 10, '0, '0);
          expect_violations("no refresh for five intervals", V_REF_POSTPONE, 2);
        end
        33: begin
          refresh(1'b0, 1'b0, 4, 4, INTERVAL * 8, 4992);
          at = 700;
          for (int i = 0; i < 8; i++) begin
            add(at, cmd_refab(0), '0);
            add(at + 1, cmd_refab(1), '0);
            at += C_RFC1;
          end
          expect_violations("four postponed then caught up", -1, 0);
        end
        34: begin
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          for (int i = 0; i < 4; i++) add(i * C_RFC1, cmd_refab(0), '0);
          expect_violations("four pulled in", -1, 0);
        end
        35: begin
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          for (int i = 0; i < 5; i++) add(i * C_RFC1, cmd_refab(0), '0);
          expect_violations("five pulled in", V_REF_PULLIN, 1);
        end
        36: begin
          // a set takes four tRFCsb, so this interval is longer
          refresh(1'b1, 1'b1, 4, 4, 9984, 200 * 8);
          for (int i = 0; i < 8; i++)
            for (int b = 0; b < 4; b++) begin
              add(20 + i * 200 + b * C_RFCSB, cmd_refsb(0, b), '0);
              add(21 + i * 200 + b * C_RFCSB, cmd_refsb(1, b), '0);
            end
          expect_violations("REFSB sets every interval", -1, 0);
        end
        37: begin
          // three of every set are issued, so no set completes
          refresh(1'b1, 1'b1, 4, 4, 9984, INTERVAL * 8);
          for (int b = 0; b < 3; b++) begin
            add(20 + b * C_RFCSB, cmd_refsb(0, b), '0);
            add(21 + b * C_RFCSB, cmd_refsb(1, b), '0);
          end
          add(5 * INTERVAL + 10, '0, '0);
          expect_violations("incomplete REFSB set", V_REF_POSTPONE, 2);
        end

        // a page of reads over every bank group at full rate, then writes on the other rank
        38: begin
          for (int g = 0; g < BGS; g++) add(g, cmd_act(0, g, g % 4, 100 + g), '0);
          for (int i = 0; i < 64; i++)
            add(10 + i, '0, cmd_cas(`LH_OP_RD, 0, i % BGS, (i % BGS) % 4, i / BGS));
          for (int g = 0; g < BGS; g++) add(80 + g, cmd_pre(0, g, g % 4), '0);
          for (int g = 0; g < BGS; g++) add(100 + g, cmd_act(1, g, 1, 7), '0);
          for (int i = 0; i < 32; i++) add(112 + i, '0, cmd_cas(`LH_OP_WR, 1, i % BGS, 1, i));
          for (int g = 0; g < BGS; g++) add(145 + C_WR + g, cmd_pre(1, g, 1), '0);
          expect_returns = 64;
          expect_violations("read and write streams", -1, 0);
        end

        // data round trip: the read between the writes sees the first
        39: begin
          first = random_burst();
          second = random_burst();
          add(0, cmd_act(0, D_BG, D_BANK, D_ROW), '0);
          add_write(C_RCD, cmd_cas(`LH_OP_WR, 0, D_BG, D_BANK, D_COL), first);
          at = C_RCD + C_WTR_L;
          add(at, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          expected_reads[at+RL] = first;
          add_write(at + C_RTW, cmd_cas(`LH_OP_WR, 0, D_BG, D_BANK, D_COL), second);
          at += C_RTW + C_WTR_L;
          add(at, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          expected_reads[at+RL] = second;

          // stored bit flips stay
          mask = '0;
          mask[3] = 1'b1;
          mask[600] = 1'b1;
          add_action(at + 1, DO_FLIP, 0, mask);
          at += C_CCD_L;
          add(at, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          expected_reads[at+RL] = second ^ mask;
          at += C_CCD_L;
          add(at, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          expected_reads[at+RL] = second ^ mask;

          // device 4 stuck at 0xA on this bank only
          add_action(at + 1, DO_FAIL_DEVICE, 4, '0);
          at += C_CCD_L;
          add(at, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          stuck = second ^ mask;
          for (int beat = 0; beat < `LH_BEATS; beat++) stuck[beat*40+16+:4] = 4'ha;
          expected_reads[at+RL] = stuck;
          add_action(at + 1, DO_CLEAR_FAULTS, 0, '0);
          at += C_CCD_L;
          add(at, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          expected_reads[at+RL] = second ^ mask;

          // one-shot error in codeword 2 of device 5, used by the next read only
          add_action(at + 1, DO_ONE_SHOT, 0, '0);
          at += C_CCD_L;
          add(at, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          stuck = second ^ mask;
          stuck[4*40+20+:4] ^= 4'hc;
          stuck[5*40+20+:4] ^= 4'h3;
          expected_reads[at+RL] = stuck;
          at += C_CCD_L;
          add(at, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          expected_reads[at+RL] = second ^ mask;
          expect_returns = 8;
          expect_violations("data round trip and stored faults", -1, 0);
        end
        40, 41, 42: begin
          // late, early and dropped returns of the second of three reads
          second = random_burst();
          add(0, cmd_act(0, D_BG, D_BANK, D_ROW), '0);
          add_write(C_RCD, cmd_cas(`LH_OP_WR, 0, D_BG, D_BANK, D_COL), second);
          at = C_RCD + C_WTR_L;
          add(at, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          expected_reads[at+RL] = second;
          add_action(at + 1, DO_PHY_NEXT, index - 2 * BOUNDARIES - 40, '0);
          at += 4;
          add(at, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          if (index - 2 * BOUNDARIES == 40) expected_reads[at+RL+1] = second;
          if (index - 2 * BOUNDARIES == 41) expected_reads[at+RL-1] = second;
          at += 4;
          add(at, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          expected_reads[at+RL] = second;
          expect_returns = (index - 2 * BOUNDARIES == 42) ? 2 : 3;
          expect_violations($sformatf("PHY fault %0d", index - 2 * BOUNDARIES - 40), -1, 0);
        end
        43: begin
          // a fault on one line leaves the others alone
          add(0, cmd_act(0, D_BG, D_BANK, D_ROW), '0);
          add_action(1, DO_PHY_LINE, PHY_DROP, '0);
          add(C_RCD, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL - 1));
          add(C_RCD + C_CCD_L, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          add(C_RCD + 2 * C_CCD_L, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          expect_returns = 2;
          coded_read_at = -1;
          expect_violations("PHY fault on one line", -1, 0);
        end
        44: begin
          // contents after reset are a fresh codeword when the coded fill is chosen
          add_action(0, DO_CODED_FILL, 0, '0);
          add(1, cmd_act(0, D_BG, D_BANK, D_ROW), '0);
          add(1 + C_RCD, '0, cmd_cas(`LH_OP_RD, 0, D_BG, D_BANK, D_COL));
          coded_read_at = 1 + C_RCD + RL;
          expect_returns = 1;
          expect_violations("unwritten line", -1, 0);
        end
        // disturbance oracle
        45: begin
          // double-sided on row 101 reaches the bound at the sixth ACT, then its own ACT
          // refreshes it
          for (int i = 0; i < 6; i++) act_pre(20 * i, (i % 2 == 0) ? 100 : 102);
          act_pre(120, 101);
          for (int i = 0; i < 4; i++) act_pre(140 + 20 * i, (i % 2 == 0) ? 100 : 102);
          oracle(1, 6, 8192, 1, 6);
          expect_violations("oracle double-sided", -1, 0);
        end
        46: begin
          // window of four refreshes: the second REFAB refreshes row 101 and not row 99
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          for (int i = 0; i < 3; i++) act_pre(20 * i, 100);
          add(60, cmd_refab(0), '0);
          act_pre(160, 100);
          add(180, cmd_refab(0), '0);
          for (int i = 0; i < 3; i++) act_pre(280 + 20 * i, 100);
          oracle(1, 6, 4, 1, 7);
          expect_violations("oracle window sweep", -1, 0);
        end
        47: begin
          // radius 2 reaches four victims together, and row 0 has no victim below it
          for (int i = 0; i < 3; i++) act_pre(20 * i, 100);
          for (int i = 0; i < 3; i++) act_pre(60 + 20 * i, 0);
          oracle(2, 3, 8192, 6, 3);
          expect_violations("oracle radius 2", -1, 0);
        end

        // power states
        48: begin
          add(0, cmd_act(0, 0, 0, 5), '0);
          add(20, cmd_power(`LH_OP_PDE, 0), '0);
          expect_violations("PDE with bank open", V_REF_OPEN, 1);
        end
        49: begin
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          add(0, cmd_power(`LH_OP_PDE, 0), '0);
          add(5, cmd_refab(0), '0);
          expect_violations("REFAB in power-down", V_POWER, 1);
        end
        50: begin
          add(0, cmd_power(`LH_OP_PDE, 1), '0);
          add(5, cmd_power(`LH_OP_SRE, 1), '0);
          expect_violations("SRE in power-down", V_POWER, 1);
        end
        51: begin
          add(0, cmd_power(`LH_OP_SRE, 0), '0);
          add(10, '0, cmd_cas(`LH_OP_RD, 0, 0, 0, 0));
          expect_violations("RD in self-refresh", V_POWER, 1);
        end
        52: begin
          add(0, cmd_power(`LH_OP_PDE, 0), '0);
          add(5, cmd_power(`LH_OP_SRX, 0), '0);
          expect_violations("SRX in power-down", V_POWER, 1);
        end
        53: begin
          refresh(1'b0, 1'b0, 4, 4, INTERVAL * 8, 4992);
          add(2 * INTERVAL + 30, cmd_power(`LH_OP_SRE, 0), '0);
          expect_violations("SRE with a refresh owed", V_REF_OWED, 1);
        end
        54: begin
          // no refresh for five intervals in self-refresh, then one per interval from the SRX
          refresh(1'b0, 1'b0, 4, 4, INTERVAL * 8, 4992);
          add(100, cmd_refab(0), '0);
          add(101, cmd_refab(1), '0);
          add(100 + C_RFC1, cmd_power(`LH_OP_SRE, 0), '0);
          add(101 + C_RFC1, cmd_power(`LH_OP_SRE, 1), '0);
          add(1200, cmd_power(`LH_OP_SRX, 0), '0);
          add(1201, cmd_power(`LH_OP_SRX, 1), '0);
          for (int i = 0; i < 4; i++) begin
            add(1200 + C_XS + 50 + i * INTERVAL, cmd_refab(0), '0);
            add(1201 + C_XS + 50 + i * INTERVAL, cmd_refab(1), '0);
          end
          expect_violations("refresh stopped in self-refresh", -1, 0);
        end
        55, 56: begin
          // four pulled in before self-refresh and four after it, and a fifth after it
          refresh(1'b0, 1'b0, 4, 4, 9984, 4992);
          for (int i = 0; i < 4; i++) add(i * C_RFC1, cmd_refab(0), '0);
          add(4 * C_RFC1, cmd_power(`LH_OP_SRE, 0), '0);
          add(4 * C_RFC1 + C_CSL, cmd_power(`LH_OP_SRX, 0), '0);
          for (int i = 0; i < (index - 2 * BOUNDARIES == 55 ? 4 : 5); i++)
            add(4 * C_RFC1 + C_CSL + C_XS + i * C_RFC1, cmd_refab(0), '0);
          if (index - 2 * BOUNDARIES == 55) expect_violations("pull-in counted from the SRX", -1, 0);
          else expect_violations("fifth pulled in after the SRX", V_REF_PULLIN, 1);
        end
        57: begin
          // the oracle keeps the count of row 101 across self-refresh
          for (int i = 0; i < 3; i++) act_pre(20 * i, (i % 2 == 0) ? 100 : 102);
          add(60, cmd_power(`LH_OP_SRE, 0), '0);
          add(60 + C_CSL, cmd_power(`LH_OP_SRX, 0), '0);
          for (int i = 0; i < 3; i++) act_pre(60 + C_CSL + C_XS + 20 * i, (i % 2 == 0) ? 102 : 100);
          oracle(1, 6, 8192, 1, 6);
          expect_violations("oracle across self-refresh", -1, 0);
        end
        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction
  endclass

  test_program current;
  logic clk;
  logic rst_n;
  word_t cmd0;
  word_t cmd1;
  logic wdata_valid;
  burst_t wdata;
  logic rdata_valid;
  burst_t rdata;
  logic init_done;

  longint cur;
  longint base;
  bit running;
  bit reset_request;
  bit suppress_write_data;
  int errors;
  int programs;

  burst_t write_schedule[longint];
  burst_t reads_seen[longint];

  lh_ddr5_model #(
      .RANKS(RANKS),
      .BGS(BGS),
      .INIT_CYCLES(INIT_CYCLES),
      .RL(RL),
      .WL(WL)
  ) dram (
      .clk(clk),
      .rst_n(rst_n),
      .cmd0(cmd0),
      .cmd1(cmd1),
      .wdata_valid(wdata_valid),
      .wdata(wdata),
      .rdata_valid(rdata_valid),
      .rdata(rdata),
      .init_done(init_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog at cycle %0d", cur);
    $fatal(1, "watchdog");
  end

  function automatic burst_t random_burst();
    burst_t value;
    for (int i = 0; i < `LH_BURST_W / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic bit is_write(word_t word);
    return word[3:0] == `LH_OP_WR || word[3:0] == `LH_OP_WRA;
  endfunction

  // bytes of the line from the burst layout
  function automatic logic [511:0] extract_line(burst_t burst);
    logic [511:0] line;
    for (int j = 0; j < 64; j++) begin
      line[j*8+:4] = burst[(2*(j/8))*40+(j%8)*4+:4];
      line[j*8+4+:4] = burst[(2*(j/8)+1)*40+(j%8)*4+:4];
    end
    return line;
  endfunction

  function automatic void run_action(int action, int argument, burst_t data);
    case (action)
      DO_FLIP: dram.flip_bits(0, D_BG, D_BANK, D_ROW, D_COL, data);
      DO_FAIL_DEVICE: dram.fail_device(argument, 1'b0, 4'ha, 0, D_BG, D_BANK, 0, 65535);
      DO_CLEAR_FAULTS: dram.clear_device_faults();
      DO_ONE_SHOT: dram.one_shot_error(0, D_BG, D_BANK, D_ROW, D_COL, 2, 5, 8'h3c);
      DO_PHY_NEXT: dram.phy_fault_at_read(argument, dram.reads_issued());
      DO_PHY_LINE: dram.phy_fault_at_line(argument, 0, D_BG, D_BANK, D_ROW, D_COL);
      DO_SUPPRESS_WDATA: suppress_write_data = argument[0];
      DO_SPURIOUS_WDATA: write_schedule[cur+argument] = data;
      DO_RESET: rst_n = 1'b0;
      DO_RELEASE: rst_n = 1'b1;
      DO_CODED_FILL: dram.set_unwritten(UNWRITTEN_RANDOM_CODED);
      default: ;
    endcase
  endfunction

  // stimulus: values are driven at the falling edge and sampled by the model at the rising edge
  always @(negedge clk) begin
    word_t row_word;
    word_t column_word;
    burst_t data;
    bit late;
    cur++;
    if (rdata_valid) reads_seen[cur] = rdata;
    row_word = '0;
    column_word = '0;
    data = '0;
    late = 1'b0;
    if (!running) rst_n = !reset_request;
    if (running) begin
      foreach (current.program_list[i]) begin
        if (current.program_list[i].at == cur - base) begin
          if (current.program_list[i].row_word != '0) row_word = current.program_list[i].row_word;
          if (current.program_list[i].column_word != '0) begin
            column_word = current.program_list[i].column_word;
            data = current.program_list[i].data;
          end
          if (current.program_list[i].action == DO_LATE_WDATA) late = 1'b1;
          run_action(current.program_list[i].action, current.program_list[i].argument, current.program_list[i].data);
        end
      end
    end
    cmd0 = row_word;
    cmd1 = column_word;
    wdata_valid = write_schedule.exists(cur) && !suppress_write_data;
    wdata = write_schedule.exists(cur) ? write_schedule[cur] : random_burst();
    if (is_write(column_word)) write_schedule[cur+WL+(late ? 1 : 0)] = data;
  end

  function automatic void defaults();
    dram.set_timing(T_RCD, 41);
    dram.set_timing(T_RP, 41);
    dram.set_timing(T_RAS, 82);
    dram.set_timing(T_RC, 123);
    dram.set_timing(T_RRD_S, 8);
    dram.set_timing(T_RRD_L, 13);
    dram.set_timing(T_CCD_S, 8);
    dram.set_timing(T_CCD_L, 13);
    dram.set_timing(T_FAW, 32);
    dram.set_timing(T_WTR_S, 55);
    dram.set_timing(T_WTR_L, 74);
    dram.set_timing(T_RTW, 12);
    dram.set_timing(T_RTP, 20);
    dram.set_timing(T_WR, 125);
    dram.set_timing(T_RANK, 10);
    dram.set_timing(T_RFC1, 756);
    dram.set_timing(T_RFCSB, 333);
    dram.set_timing(T_PD, 20);
    dram.set_timing(T_XP, 20);
    dram.set_timing(T_CPDED, 13);
    dram.set_timing(T_CSL, 26);
    dram.set_timing(T_XS, 781);
    dram.set_timing(T_XS_DLL, 2048);
    dram.set_refresh(1'b1, 1'b1, 4, 4, 9984, 4992);
    dram.set_unwritten(UNWRITTEN_RANDOM);
    dram.set_refresh_check(1'b1);
    dram.set_oracle(1'b0, 1, 1 << 30, 8192, 65536);
    dram.clear_oracle();
    dram.clear_device_faults();
    suppress_write_data = 1'b0;
  endfunction

  function automatic void check_test();
    bit good;
    bit [639:0] coded;
    if (current.expect_kind < 0) good = (dram.violation_total() == 0);
    else good = (dram.violation_total() == current.expect_count && dram.violation_count(current.expect_kind) == current.expect_count);
    if (!good) begin
      errors++;
      $display("ERROR %s: expected %0d of '%s', model counted %0d in all", current.test_name, current.expect_count,
               current.expect_kind < 0 ? "none" : violation_name(current.expect_kind), dram.violation_total());
      dram.report();
    end
    foreach (current.expected_reads[t]) begin
      if (!reads_seen.exists(base + t)) begin
        errors++;
        $display("ERROR %s: no return at cycle %0d", current.test_name, t);
      end else if (reads_seen[base+t] !== current.expected_reads[t]) begin
        errors++;
        $display("ERROR %s: data mismatch at cycle %0d", current.test_name, t);
      end
    end
    if (current.oracle_radius > 0 &&
        (dram.oracle_violation_total() != current.expect_oracle ||
         dram.oracle_max_count() != current.expect_oracle_max)) begin
      errors++;
      $display("ERROR %s: oracle counted %0d victims at the bound and a highest count of %0d, expected %0d and %0d",
               current.test_name, dram.oracle_violation_total(), dram.oracle_max_count(),
               current.expect_oracle, current.expect_oracle_max);
    end
    if (current.expect_returns >= 0 && reads_seen.size() != current.expect_returns) begin
      errors++;
      $display("ERROR %s: %0d returns, expected %0d", current.test_name, reads_seen.size(), current.expect_returns);
    end
    if (current.coded_read_at >= 0) begin
      if (!reads_seen.exists(base + current.coded_read_at)) begin
        errors++;
        $display("ERROR %s: no return", current.test_name);
      end else begin
        lh_ecc_encode(extract_line(reads_seen[base+current.coded_read_at]), coded);
        if (coded != reads_seen[base+current.coded_read_at]) begin
          errors++;
          $display("ERROR %s: return is not a codeword", current.test_name);
        end
      end
    end
  endfunction

  initial begin
    int last;
    errors = 0;
    programs = 0;
    cur = 0;
    base = 0;
    running = 1'b0;
    reset_request = 1'b1;
    rst_n = 1'b0;
    cmd0 = '0;
    cmd1 = '0;
    wdata_valid = 1'b0;
    wdata = '0;
    defaults();

    // everything below waits on rising edges, so the falling-edge driver owns every input
    for (int index = 0;; index++) begin
      current = new();
      if (!current.build_test(index)) break;
      foreach (current.timing_override[k])
        if (current.timing_override[k] >= 0) dram.set_timing(k, current.timing_override[k]);
      if (current.refresh_set)
        dram.set_refresh(current.ref_fgr, current.ref_sb_en, current.ref_postpone,
                         current.ref_pullin, current.ref_interval, current.ref_interval2);
      if (current.oracle_radius > 0)
        dram.set_oracle(1'b1, current.oracle_radius, current.oracle_bound, current.oracle_window, 65536);
      reset_request = 1'b1;
      repeat (3) @(posedge clk);
      #1;
      reset_request = 1'b0;
      @(posedge clk);
      #1;
      if (!current.start_early) begin
        while (!init_done) begin
          @(posedge clk);
          #1;
        end
      end
      dram.clear_violations();
      write_schedule.delete();
      reads_seen.delete();
      last = 0;
      foreach (current.program_list[i]) if (current.program_list[i].at > last) last = current.program_list[i].at;
      base = cur + 1;
      running = 1'b1;
      repeat (last + 1 + current.tail) @(posedge clk);
      #1;
      running = 1'b0;
      check_test();
      defaults();
      programs++;
    end

    $display("%0d programs, %0d errors", programs, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
