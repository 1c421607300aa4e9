`include "lh_defs.vh"

module lh_mit_chk #(
    parameter int RANKS = `LH_RANKS,
    parameter int BANKS = RANKS * `LH_BANKS,
    parameter int BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2,
    parameter int DEPTH = `LH_MIT_DEPTH
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           4:0] cfg_row_bits,
    input logic [           1:0] cfg_radius,
    input logic [           7:0] cfg_t_rp,
    input logic [           7:0] cfg_t_ras,
    input logic [           7:0] cfg_t_rc,
    input logic [           7:0] cfg_t_faw,
    input logic [           7:0] cfg_t_wr,
    input logic [           9:0] cfg_t_rfc1,
    input logic [     RANKS-1:0] ref_urgent,
    input logic [     RANKS-1:0] ref_sb,
    input logic [   RANKS*2-1:0] ref_sb_bank,
    input logic [           7:0] cfg_t_rrd_s,
    input logic [           7:0] cfg_t_rrd_l,
    input logic [           9:0] cfg_t_rfcsb,
    input logic [ `LH_CMD_W-1:0] cmd0,
    input logic                  cmd0_mit,
    input logic [ `LH_CMD_W-1:0] cmd1,
    input logic [     BANKS-1:0] bank_hold,
    input logic [     BANKS-1:0] bank_busy,
    input logic                  trig_valid,
    input logic [BANK_IDX_W-1:0] trig_bank,
    input logic [ `LH_ROW_W-1:0] trig_row,
    input logic                  trig_widen,
    input logic [   BANKS*3-1:0] queue_count,
    input logic [BANKS*`LH_ROW_W-1:0] head_row,
    input logic [     BANKS-1:0] act_allowed,
    input logic [     BANKS-1:0] bank_open,
    input logic [     BANKS-1:0] head_ready,
    input logic                  mit_valid,
    input logic [ `LH_CMD_W-1:0] mit_cmd,
    input logic [BANKS*BANKS-1:0] ahead,
    input logic                  mit_idle
);

  // issue-register decode
  wire [3:0] row_op = cmd0[`LH_C_OP+:4];
  wire [3:0] col_op = cmd1[`LH_C_OP+:4];
  wire row_act = (row_op == `LH_OP_ACT);
  wire col_cas = (col_op >= `LH_OP_RD) && (col_op <= `LH_OP_WRA);
  wire [5:0] row_wide = {cmd0[`LH_C_RANK], cmd0[`LH_C_BG+:3], cmd0[`LH_C_BANK+:2]};
  wire [5:0] col_wide = {cmd1[`LH_C_RANK], cmd1[`LH_C_BG+:3], cmd1[`LH_C_BANK+:2]};
  wire [BANK_IDX_W-1:0] row_bank = row_wide[BANK_IDX_W-1:0];
  wire [BANK_IDX_W-1:0] col_bank = col_wide[BANK_IDX_W-1:0];
  wire [`LH_ROW_W-1:0] row_row = cmd0[`LH_C_ROW+:`LH_ROW_W];
  wire cmd_fields_unused = ^{cmd0[`LH_C_COL+:`LH_COL_W], cmd0[`LH_C_PHASE+:3], cmd1[`LH_C_ROW+:`LH_ROW_W],
                             cmd1[`LH_C_COL+:`LH_COL_W], cmd1[`LH_C_PHASE+:3]};

  // the ACT three cycles back raised this cycle's trigger
  logic [2:0] act_hist;
  logic [2:0] mit_hist;
  logic [BANK_IDX_W-1:0] bank_hist[3];
  logic [`LH_ROW_W-1:0] row_hist[3];
  logic reset_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_hist <= '0;
      mit_hist <= '0;
      reset_done <= 1'b0;
    end else begin
      act_hist <= {act_hist[1:0], row_act};
      mit_hist <= {mit_hist[1:0], row_act && cmd0_mit};
      reset_done <= 1'b1;
    end
    bank_hist[0] <= row_bank;
    bank_hist[1] <= bank_hist[0];
    bank_hist[2] <= bank_hist[1];
    row_hist[0] <= row_row;
    row_hist[1] <= row_hist[0];
    row_hist[2] <= row_hist[1];
  end

  a_trig_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                   trig_valid |-> act_hist[2] && (trig_bank == bank_hist[2]) && (trig_row == row_hist[2]) &&
                   (trig_widen == mit_hist[2]))
  else $error("lh_mit_chk: trigger does not match the ACT three cycles earlier");

  // mitigation ACTs of the run and the longest entry, for the log
  longint mit_acts;
  longint now;
  longint worst_time;
  longint worst_bound;
  int busy_banks;
  int busy_most;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mit_acts <= 0;
      now <= 0;
      busy_most <= 0;
    end else begin
      if (row_act && cmd0_mit) mit_acts <= mit_acts + 1;
      if (busy_banks > busy_most) busy_most <= busy_banks;
      now <= now + 1;
    end
  end
  assign busy_banks = $countones(bank_busy);

  // row slot history, printed when a bank overruns its victim term
  localparam int HISTORY = 192;
  logic [3:0] hist_op[HISTORY];
  logic [BANK_IDX_W-1:0] hist_bank[HISTORY];
  logic hist_mit[HISTORY];
  logic [BANKS-1:0] hist_allowed[HISTORY];
  logic [BANKS-1:0] hist_ready[HISTORY];
  logic [BANKS-1:0] hist_busy[HISTORY];
  logic [BANKS-1:0] hist_open[HISTORY];
  logic [RANKS-1:0] hist_urgent[HISTORY];
  logic hist_offer[HISTORY];
  int hist_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_head <= 0;
    end else begin
      hist_op[hist_head] <= row_op;
      hist_bank[hist_head] <= row_bank;
      hist_mit[hist_head] <= cmd0_mit;
      hist_allowed[hist_head] <= act_allowed;
      hist_ready[hist_head] <= head_ready;
      hist_busy[hist_head] <= bank_busy;
      hist_open[hist_head] <= bank_open;
      hist_urgent[hist_head] <= ref_urgent;
      hist_offer[hist_head] <= mit_valid;
      hist_head <= (hist_head + 1) % HISTORY;
    end
  end

  function automatic void dump_history(int bank, longint from);
    for (int i = 0; i < HISTORY; i++) begin
      int k = (hist_head + i) % HISTORY;
      longint at = now - HISTORY + i;
      if (at < from - 4) continue;
      $display("  %0d op %0d bank %0d%s | bank %0d allowed %0b ready %0b open %0b | busy %0d allowed %0d ready %0d open-busy %0d urgent %b offer %0b",
               at, hist_op[k], hist_bank[k], hist_mit[k] ? " mit" : "", bank, hist_allowed[k][bank],
               hist_ready[k][bank], hist_open[k][bank], $countones(hist_busy[k]),
               $countones(hist_allowed[k] & hist_busy[k]), $countones(hist_allowed[k] & hist_ready[k]),
               $countones(hist_open[k] & hist_busy[k]), hist_urgent[k], hist_offer[k]);
    end
  endfunction
  longint worst_gap;
  longint worst_gap_busy;
  initial begin
    worst_time = 0;
    worst_bound = 0;
    worst_gap = 0;
    worst_gap_busy = 0;
  end
  final begin
    $display("lh_mit_chk: %m issued %0d mitigation ACTs, at most %0d banks with mitigation work, longest entry %0d cycles from trigger ACT to last PRE (B_MIT %0d)",
             mit_acts, busy_most, worst_time, worst_bound);
    $display("lh_mit_chk: %m longest wait between mitigation ACTs of one entry %0d cycles, with N_MIT %0d (victim term %0d)",
             worst_gap, worst_gap_busy, victim_term(worst_gap_busy));
  end

  // refresh commands and the cost that each adds to the mitigation bound
  wire row_refab = (row_op == `LH_OP_REFAB);
  wire row_refsb = (row_op == `LH_OP_REFSB);
  wire row_pre = (row_op == `LH_OP_PRE);
  wire row_preab = (row_op == `LH_OP_PREAB);
  wire row_rank = cmd0[`LH_C_RANK];
  longint refab_cost;
  longint refsb_cost;
  longint close_cost;
  assign close_cost = longint'(cfg_t_rp) + longint'(cfg_t_ras) + longint'(cfg_t_wr) + 8;
  assign refab_cost = 2 * (longint'(cfg_t_rfc1) + close_cost) + longint'(cfg_t_faw);
  assign refsb_cost = 2 * (4 * longint'(cfg_t_rfcsb) + close_cost) + longint'(cfg_t_faw);
  longint preab_cost;
  assign preab_cost = 2 * close_cost + longint'(cfg_t_faw);
  longint other_cost;
  assign other_cost = 3 + longint'(cfg_t_rrd_s) + longint'(cfg_t_rrd_l) + longint'(cfg_t_faw);

  // a PRE in cmd0 that closes a bank for a REFSB at its bound, judged by the refresh state of its pick
  logic [RANKS-1:0] ref_urgent_q;
  logic [RANKS-1:0] ref_sb_q;
  logic [RANKS*2-1:0] ref_sb_bank_q;
  always_ff @(posedge clk) begin
    ref_urgent_q <= ref_urgent;
    ref_sb_q <= ref_sb;
    ref_sb_bank_q <= ref_sb_bank;
  end
  int pre_rank;
  assign pre_rank = (RANKS > 1) ? int'(row_rank) : 0;
  wire sb_close = row_pre && ref_urgent_q[pre_rank] && ref_sb_q[pre_rank] &&
      (cmd0[`LH_C_BANK+:2] == ref_sb_bank_q[pre_rank*2+:2]);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mit_idle |-> (queue_count == '0))
  else $error("lh_mit_chk: idle with a queued entry");

  // mitigation bound: time, victims served and refreshes of the rank since each trigger
  longint cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  wire row_ref = (row_op == `LH_OP_REFAB) || (row_op == `LH_OP_REFSB);

  // one victim term of B_MIT for a given N_MIT
  function automatic longint victim_term(longint busy);
    longint acts = busy * longint'(cfg_t_rrd_l);
    longint hold = ((acts + 3) / 4) * longint'(cfg_t_faw) + acts * (longint'(cfg_t_rrd_s) + longint'(cfg_t_rrd_l));
    return longint'(cfg_t_rc) + longint'(cfg_t_ras) + longint'(cfg_t_rp) + 2 + 4 * busy + 2 * hold;
  endfunction

  function automatic longint mit_bound(longint victims, longint busy, longint refresh_cost);
    return 8 + longint'(cfg_t_wr) + longint'(cfg_t_ras) + longint'(cfg_t_rp) + victims * victim_term(busy) +
        refresh_cost;
  endfunction

  // request order, kept as the cycle and index of each bank's last join
  localparam int OWED_W = 64;
  longint join_key[BANKS];
  logic [BANKS-1:0] join_now;
  logic [BANKS*BANKS-1:0] ahead_expected;
  logic [BANKS-1:0] offer_ready;
  logic [BANK_IDX_W-1:0] first_ready;
  longint first_key;
  logic first_found;
  wire [5:0] offer_wide = {mit_cmd[`LH_C_RANK], mit_cmd[`LH_C_BG+:3], mit_cmd[`LH_C_BANK+:2]};
  wire [BANK_IDX_W-1:0] offer_bank = offer_wide[BANK_IDX_W-1:0];

  always_comb begin
    for (int i = 0; i < BANKS; i++) begin
      join_now[i] = (row_act && cmd0_mit && (row_bank == BANK_IDX_W'(i))) ||
          (trig_valid && !trig_widen && (trig_bank == BANK_IDX_W'(i)) && (queue_count[i*3+:3] == 3'd0));
      for (int j = 0; j < BANKS; j++) ahead_expected[i*BANKS+j] = (i != j) && (join_key[j] < join_key[i]);
    end
    offer_ready = head_ready & act_allowed;
    first_ready = '0;
    first_key = 0;
    first_found = 1'b0;
    for (int i = 0; i < BANKS; i++) begin
      if (offer_ready[i] && (!first_found || (join_key[i] < first_key))) begin
        first_ready = BANK_IDX_W'(i);
        first_key = join_key[i];
        first_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < BANKS; i++) begin
      if (!rst_n) join_key[i] <= longint'(i);
      else if (join_now[i]) join_key[i] <= (now + 1) * longint'(BANKS) + longint'(i);
    end
  end

  a_order_state :
  assert property (@(posedge clk) disable iff (!rst_n) ahead == ahead_expected)
  else $error("lh_mit_chk: request order of the queues differs from the order of joins");

  a_offer_first :
  assert property (@(posedge clk) disable iff (!rst_n) (|offer_ready) |-> mit_valid && offer_bank == first_ready)
  else $error("lh_mit_chk: offer of bank %0d, first ready bank in request order %0d", offer_bank, first_ready);

  // per bank: room, stall rule, busy masking and victim order
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam logic [BANK_IDX_W-1:0] BANK_INDEX = b;
    wire [2:0] count = queue_count[b*3+:3];
    wire demand_act = row_act && !cmd0_mit && (row_bank == BANK_INDEX);
    wire mit_act = row_act && cmd0_mit && (row_bank == BANK_INDEX);
    wire trig_here = trig_valid && (trig_bank == BANK_INDEX);

    // demand ACTs to the bank in the issue register over the last four cycles
    logic [3:0] demand_hist;
    logic [2:0] in_flight;
    always_ff @(posedge clk) begin
      if (!rst_n) demand_hist <= '0;
      else demand_hist <= {demand_hist[2:0], demand_act};
    end
    assign in_flight = 3'(demand_hist[0]) + 3'(demand_hist[1]) + 3'(demand_hist[2]) + 3'(demand_hist[3]);

    // explicit history flops, because $past of a net declared in this loop returns a stale value
    logic [2:0] count_q;
    logic [2:0] in_flight_q;
    logic hold_q;
    logic busy_q;
    logic push_q;
    always_ff @(posedge clk) begin
      count_q <= count;
      in_flight_q <= in_flight;
      hold_q <= bank_hold[b];
      busy_q <= bank_busy[b];
      push_q <= trig_here && !trig_widen;
    end

    a_depth :
    assert property (@(posedge clk) disable iff (!rst_n) count <= 3'(DEPTH))
    else $error("lh_mit_chk: bank %0d queue holds %0d entries", b, count);

    a_room :
    assert property (@(posedge clk) disable iff (!rst_n) trig_here && !trig_widen |-> count < 3'(DEPTH))
    else $error("lh_mit_chk: trigger of bank %0d meets a full queue", b);

    a_widen_head :
    assert property (@(posedge clk) disable iff (!rst_n) trig_here && trig_widen |-> count != 3'd0)
    else $error("lh_mit_chk: widening trigger of bank %0d without a head entry", b);

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) demand_act |-> !hold_q)
    else $error("lh_mit_chk: demand ACT to held bank %0d", b);

    // the hold rule worked out again from the issue register
    a_stall_rule :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     demand_act |-> count_q == 3'd0 && in_flight_q + 3'd1 <= 3'(DEPTH))
    else $error("lh_mit_chk: demand ACT to bank %0d breaks the stall rule", b);

    a_cas_busy :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     col_cas && (col_bank == BANK_INDEX) |-> !busy_q)
    else $error("lh_mit_chk: demand CAS to mitigating bank %0d", b);

    a_mit_entry :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) mit_act |-> count_q != 3'd0)
    else $error("lh_mit_chk: mitigation ACT to bank %0d without an entry", b);

    // victims ascend within an entry until it widens or retires
    logic armed;
    logic [`LH_ROW_W-1:0] last_row;
    wire retired = {1'b0, count} < {1'b0, count_q} + 4'(push_q);
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        armed <= 1'b0;
        last_row <= '0;
      end else begin
        if (mit_act) begin
          if (armed && row_row <= last_row)
            $error("lh_mit_chk: bank %0d victim %0d after %0d", b, row_row, last_row);
          if (32'(row_row) >= (32'd1 << cfg_row_bits))
            $error("lh_mit_chk: bank %0d victim %0d outside the bank", b, row_row);
          last_row <= row_row;
          armed <= 1'b1;
        end
        if ((trig_here && trig_widen) || retired) armed <= 1'b0;
      end
    end

    // one record per queued entry, in queue order
    longint born_q[$];
    longint victims_q[$];
    longint busy_rec_q[$];
    longint refresh_q[$];
    logic [2:0] served_hist;
    wire bank_rank = (RANKS > 1) ? row_wide[BANK_IDX_W-1] : 1'b0;
    wire my_rank = (RANKS > 1) ? BANK_INDEX[BANK_IDX_W-1] : 1'b0;
    wire own_refab = row_refab && (bank_rank == my_rank);
    wire own_refsb = row_refsb && (bank_rank == my_rank) && (cmd0[`LH_C_BANK+:2] == BANK_INDEX[1:0]);
    wire own_preab = row_preab && (bank_rank == my_rank) && ref_urgent[my_rank];
    wire other_refresh = (row_ref || row_preab) && !own_refab && !own_refsb && !own_preab;
    longint refresh_cost;
    assign refresh_cost = own_refab ? refab_cost : own_refsb ? refsb_cost : own_preab ? preab_cost :
        other_refresh ? other_cost : sb_close ? 1 : 0;

    logic retire_late;
    logic head_late;

    always_comb begin
      retire_late = 1'b0;
      head_late = 1'b0;
      if (born_q.size() != 0) begin
        retire_late = retired &&
            (cycle - 1 - born_q[0] > mit_bound(victims_q[0], busy_rec_q[0], refresh_q[0]));
        head_late = !retired &&
            (cycle - born_q[0] > mit_bound(victims_q[0] + 1, busy_rec_q[0], refresh_q[0]));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        born_q.delete();
        victims_q.delete();
        busy_rec_q.delete();
        refresh_q.delete();
        served_hist <= '0;
      end else begin
        served_hist <= {served_hist[1:0], mit_act};
        if (retired && (born_q.size() != 0)) begin
          void'(born_q.pop_front());
          void'(victims_q.pop_front());
          void'(busy_rec_q.pop_front());
          void'(refresh_q.pop_front());
        end
        foreach (born_q[e]) begin
          if (mit_act) victims_q[e] = victims_q[e] + 1;
          if (busy_banks > busy_rec_q[e]) busy_rec_q[e] = busy_banks;
          refresh_q[e] = refresh_q[e] + refresh_cost;
        end
        if (trig_here && !trig_widen) begin
          born_q.push_back(cycle - 3);
          victims_q.push_back(longint'(served_hist[0]) + longint'(served_hist[1]) + longint'(mit_act));
          busy_rec_q.push_back(busy_banks);
          refresh_q.push_back(0);
        end
      end
    end

    // a queued bank is held, and a mitigation ACT activates the head's low end
    a_hold_queued :
    assert property (@(posedge clk) disable iff (!rst_n) count != 3'd0 |-> bank_hold[b])
    else $error("lh_mit_chk: bank %0d has a queued entry and is not held", b);

    a_serve_low :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     mit_act |-> row_row == head_row[b*`LH_ROW_W+:`LH_ROW_W])
    else $error("lh_mit_chk: bank %0d mitigation ACT of row %0d, head low end %0d", b, row_row,
                head_row[b*`LH_ROW_W+:`LH_ROW_W]);

    // one victim term between mitigation ACTs while the queue holds an entry, and the
    // closing term as well before the first one
    // N_MIT is the largest number of busy banks since the gap began, as in the bound
    longint last_event;
    longint gap_refresh_cost;
    int gap_busy;
    int gap_busy_now;
    logic gap_first;
    logic gap_late;

    always_ff @(posedge clk) begin
      if (!rst_n || mit_act || (count == 3'd0)) begin
        last_event <= cycle;
        gap_refresh_cost <= 0;
        gap_busy <= busy_banks;
        gap_first <= !rst_n || (count == 3'd0);
      end else begin
        gap_refresh_cost <= gap_refresh_cost + refresh_cost;
        gap_busy <= gap_busy_now;
      end
    end

    always @(posedge clk) begin
      if (rst_n && reset_done && mit_act && !gap_first && (cycle - last_event > worst_gap)) begin
        worst_gap = cycle - last_event;
        worst_gap_busy = gap_busy_now;
      end
    end

    always_comb begin
      gap_busy_now = (busy_banks > gap_busy) ? busy_banks : gap_busy;
      gap_late = (count != 3'd0) &&
          (cycle - last_event > mit_bound(1, gap_busy_now, gap_refresh_cost) -
           (gap_first ? 0 : 8 + longint'(cfg_t_wr) + longint'(cfg_t_rp)));
    end

    a_victim_gap :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) !gap_late)
    else begin
      $display("lh_mit_chk: bank %0d gap from %0d (first %0b), refresh cost %0d, %0d busy banks at most", b,
               now - (cycle - last_event), gap_first, gap_refresh_cost, gap_busy_now);
      dump_history(b, now - (cycle - last_event));
      $error("lh_mit_chk: bank %0d waits past one victim term for its next mitigation ACT", b);
    end

    a_complete_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) !retire_late)
    else $error("lh_mit_chk: bank %0d entry retired after the mitigation bound", b);

    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) !head_late)
    else $error("lh_mit_chk: bank %0d head entry overdue", b);

    // rows each entry still owes, as a mask around its trigger row
    // a waiting entry keeps only its row, and its victims are formed with the radius active
    // when it becomes the head, as the queue does
    wire rtl_retire = u_mit.g_bank[b].retire;
    wire [`LH_ROW_W:0] rtl_low = u_mit.g_bank[b].low_reg;
    wire [`LH_ROW_W-1:0] rtl_high = u_mit.g_bank[b].high_reg;
    wire rtl_skip = u_mit.g_bank[b].skip_reg;
    wire [2:0] count_after = count - 3'(rtl_retire);
    wire push_here = trig_here && !trig_widen;
    wire widen_here = trig_here && trig_widen;
    int shadow_row[DEPTH];
    int owed_base;
    logic [OWED_W-1:0] owed_mask;
    logic owed_outside;
    logic waiting_wrong;

    function automatic logic [OWED_W-1:0] victim_mask(int row, int base);
      logic [OWED_W-1:0] mask = '0;
      longint limit = longint'(1) << cfg_row_bits;
      for (int d = -2; d <= 2; d++) begin
        int victim = row + d;
        if ((d != 0) && (d <= int'(cfg_radius)) && (-d <= int'(cfg_radius)) && (victim >= 0) &&
            (longint'(victim) < limit)) begin
          if ((victim - base < 0) || (victim - base >= OWED_W))
            $error("lh_mit_chk: bank %0d victim %0d beyond the owed mask at %0d", b, victim, base);
          else mask[victim-base] = 1'b1;
        end
      end
      return mask;
    endfunction

    always_comb begin
      owed_outside = 1'b0;
      for (int r = 0; r < OWED_W; r++) begin
        if ((count != 3'd0) && owed_mask[r] &&
            ((owed_base + r < int'(rtl_low)) || (owed_base + r > int'(rtl_high)) ||
             (rtl_skip && (owed_base + r == int'(u_mit.g_bank[b].aggressor_reg[0])))))
          owed_outside = 1'b1;
      end
      waiting_wrong = 1'b0;
      for (int q = 1; q < DEPTH; q++) begin
        if ((q < int'(count)) && (int'(u_mit.g_bank[b].aggressor_reg[q]) != shadow_row[q])) waiting_wrong = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed_mask <= '0;
        owed_base <= 0;
        for (int q = 0; q < DEPTH; q++) shadow_row[q] <= 0;
      end else begin
        automatic logic [OWED_W-1:0] mask = owed_mask;
        if (widen_here) mask = mask | victim_mask(int'(trig_row), owed_base);
        if (mit_act && (int'(row_row) >= owed_base) && (int'(row_row) < owed_base + OWED_W))
          mask[int'(row_row)-owed_base] = 1'b0;
        owed_mask <= mask;
        if (rtl_retire) begin
          for (int q = 0; q < DEPTH - 1; q++) shadow_row[q] <= shadow_row[q+1];
          if (count > 3'd1) begin
            owed_base <= shadow_row[1] - OWED_W / 2;
            owed_mask <= victim_mask(shadow_row[1], shadow_row[1] - OWED_W / 2);
          end
        end
        if (push_here) begin
          shadow_row[count_after] <= int'(trig_row);
          if (count_after == 3'd0) begin
            owed_base <= int'(trig_row) - OWED_W / 2;
            owed_mask <= victim_mask(int'(trig_row), int'(trig_row) - OWED_W / 2);
          end
        end
      end
    end

    a_victims_served :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) rtl_retire |-> owed_mask == '0)
    else $error("lh_mit_chk: bank %0d entry retired with a victim not activated", b);

    a_owed_in_range :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) !owed_outside)
    else $error("lh_mit_chk: bank %0d owes a row outside its head range", b);

    a_waiting_owed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) !waiting_wrong)
    else $error("lh_mit_chk: bank %0d waiting entry lost its trigger row", b);

    a_serve_head :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     mit_act |-> count != 3'd0 && {1'b0, row_row} == rtl_low)
    else $error("lh_mit_chk: bank %0d mitigation ACT of row %0d without a head or off its low end", b, row_row);

    // mitigation bound, per queued entry from its trigger ACT to the last PRE before it retires
    wire rank_here = (RANKS < 2) || (row_rank == BANK_INDEX[BANK_IDX_W-1]);
    wire closed_here = (row_pre && (row_bank == BANK_INDEX)) || (row_preab && rank_here);
    longint refresh_total;
    longint victim_total;
    longint last_close;
    // one place more than the queue, because a retirement shows here a cycle late
    longint entry_act[DEPTH+1];
    longint entry_victims[DEPTH+1];
    longint entry_refresh[DEPTH+1];
    int entry_busy[DEPTH+1];
    int entries;
    always @(posedge clk) begin
      if (!rst_n) begin
        refresh_total <= 0;
        victim_total <= 0;
        last_close <= 0;
        entries <= 0;
      end else begin
        automatic int held = entries;
        refresh_total <= refresh_total + refresh_cost;
        if (mit_act) victim_total <= victim_total + 1;
        if (closed_here) last_close <= now;
        for (int e = 0; e <= DEPTH; e++) if (busy_banks > entry_busy[e]) entry_busy[e] <= busy_banks;
        if (retired && held > 0) begin
          longint victims;
          longint elapsed;
          longint bound;
          victims = victim_total - entry_victims[0];
          elapsed = last_close - entry_act[0];
          bound = mit_bound(victims, longint'(entry_busy[0]), refresh_total - entry_refresh[0]);
          if (elapsed > bound)
            $error("lh_mit_chk: bank %0d entry of %0d victims ends %0d cycles after its trigger ACT, B_MIT %0d", b,
                   victims, elapsed, bound);
          if (elapsed > worst_time) begin
            worst_time = elapsed;
            worst_bound = bound;
          end
          for (int e = 0; e < DEPTH; e++) begin
            entry_act[e] <= entry_act[e+1];
            entry_victims[e] <= entry_victims[e+1];
            entry_refresh[e] <= entry_refresh[e+1];
            entry_busy[e] <= (busy_banks > entry_busy[e+1]) ? busy_banks : entry_busy[e+1];
          end
          held = held - 1;
        end
        if (trig_here && !trig_widen && held <= DEPTH) begin
          entry_act[held] <= now - 3;
          entry_victims[held] <= victim_total;
          entry_refresh[held] <= refresh_total;
          entry_busy[held] <= busy_banks;
          held = held + 1;
        end
        entries <= held;
      end
    end
  end

endmodule

bind lh_subch lh_mit_chk u_lh_mit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_row_bits(cfg_map_row_bits),
    .cfg_radius(cfg_rh_radius),
    .cfg_t_rp(cfg_t_rp),
    .cfg_t_ras(cfg_t_ras),
    .cfg_t_rc(cfg_t_rc),
    .cfg_t_faw(cfg_t_faw),
    .cfg_t_wr(cfg_t_wr),
    .cfg_t_rfc1(cfg_t_rfc1),
    .ref_urgent(ref_urgent),
    .ref_sb(ref_sb),
    .ref_sb_bank(ref_sb_bank),
    .cfg_t_rrd_s(cfg_t_rrd_s),
    .cfg_t_rrd_l(cfg_t_rrd_l),
    .cfg_t_rfcsb(cfg_t_rfcsb),
    .cmd0(cmd0),
    .cmd0_mit(cmd0_mit),
    .cmd1(cmd1),
    .bank_hold(bank_hold),
    .bank_busy(bank_busy),
    .trig_valid(trig_valid),
    .trig_bank(trig_bank),
    .trig_row(trig_row),
    .trig_widen(trig_widen),
    .queue_count(u_mit.queue_count),
    .head_row(u_mit.head_row),
    .act_allowed(u_mit.act_allowed),
    .bank_open(u_mit.bank_open),
    .head_ready(u_mit.head_ready),
    .mit_valid(u_mit.mit_valid),
    .mit_cmd(u_mit.mit_cmd),
    .ahead(u_mit.ahead),
    .mit_idle(mit_idle)
);
