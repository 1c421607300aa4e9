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

  // mitigation ACTs of the run, for the log
  longint mit_acts;
  always_ff @(posedge clk) begin
    if (!rst_n) mit_acts <= 0;
    else if (row_act && cmd0_mit) mit_acts <= mit_acts + 1;
  end
  final $display("lh_mit_chk: %m issued %0d mitigation ACTs", mit_acts);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mit_idle |-> (queue_count == '0))
  else $error("lh_mit_chk: idle with a queued entry");

  // mitigation bound: time, victims served and refreshes at their bound since each trigger
  longint cycle;
  logic [RANKS-1:0] urgent_q;
  int busy_banks;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    urgent_q <= ref_urgent;
  end

  always_comb begin
    busy_banks = $countones(bank_busy);
  end

  wire row_ref = (row_op == `LH_OP_REFAB) || (row_op == `LH_OP_REFSB);

  function automatic longint mit_bound(longint victims, longint busy, longint refreshes);
    return 8 + longint'(cfg_t_wr) + longint'(cfg_t_rp) +
        victims * (longint'(cfg_t_rc) + longint'(cfg_t_ras) + longint'(cfg_t_rp) + 2 * busy +
                   longint'(cfg_t_faw)) + refreshes * (longint'(cfg_t_rfc1) + longint'(cfg_t_rp));
  endfunction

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
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) demand_act |-> !$past(bank_hold[b]))
    else $error("lh_mit_chk: demand ACT to held bank %0d", b);

    // the hold rule worked out again from the issue register
    a_stall_rule :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     demand_act |-> $past(count) == 3'd0 && $past(in_flight) + 3'd1 <= 3'(DEPTH))
    else $error("lh_mit_chk: demand ACT to bank %0d breaks the stall rule", b);

    a_cas_busy :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     col_cas && (col_bank == BANK_INDEX) |-> !$past(bank_busy[b]))
    else $error("lh_mit_chk: demand CAS to mitigating bank %0d", b);

    a_mit_entry :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) mit_act |-> $past(count) != 3'd0)
    else $error("lh_mit_chk: mitigation ACT to bank %0d without an entry", b);

    // victims ascend within an entry until it widens or retires
    logic armed;
    logic [`LH_ROW_W-1:0] last_row;
    logic [2:0] count_q;
    logic push_q;
    wire retired = {1'b0, count} < {1'b0, count_q} + 4'(push_q);
    always_ff @(posedge clk) begin
      count_q <= count;
      push_q <= trig_here && !trig_widen;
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
    longint busy_q[$];
    longint refresh_q[$];
    int row_q[$];
    logic [3:0] owed_q[$];
    logic [2:0] served_hist;
    wire bank_rank = (RANKS > 1) ? row_wide[BANK_IDX_W-1] : 1'b0;
    wire my_rank = (RANKS > 1) ? BANK_INDEX[BANK_IDX_W-1] : 1'b0;
    wire urgent_refresh = row_ref && (bank_rank == my_rank) && urgent_q[my_rank];

    // victims at offsets -2, -1, +1 and +2 from the aggressor, inside the radius and the bank
    function automatic logic [3:0] victims_of(int aggressor);
      longint limit = longint'(1) << cfg_row_bits;
      logic [3:0] owed = '0;
      owed[0] = (cfg_radius >= 2) && (aggressor >= 2);
      owed[1] = (aggressor >= 1);
      owed[2] = (longint'(aggressor) + 1 < limit);
      owed[3] = (cfg_radius >= 2) && (longint'(aggressor) + 2 < limit);
      return owed;
    endfunction

    function automatic int offset_of(int aggressor, int victim);
      case (victim - aggressor)
        -2: return 0;
        -1: return 1;
        1: return 2;
        2: return 3;
        default: return -1;
      endcase
    endfunction

    logic retire_late;
    logic retire_owed;
    logic head_late;

    always_comb begin
      retire_late = 1'b0;
      retire_owed = 1'b0;
      head_late = 1'b0;
      if (born_q.size() != 0) begin
        retire_late = retired &&
            (cycle - 1 - born_q[0] > mit_bound(victims_q[0], busy_q[0], refresh_q[0]));
        retire_owed = retired && (owed_q[0] != 4'd0);
        head_late = !retired &&
            (cycle - born_q[0] > mit_bound(victims_q[0] + 1, busy_q[0], refresh_q[0]));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        born_q.delete();
        victims_q.delete();
        busy_q.delete();
        refresh_q.delete();
        row_q.delete();
        owed_q.delete();
        served_hist <= '0;
      end else begin
        served_hist <= {served_hist[1:0], mit_act};
        if (retired && (born_q.size() != 0)) begin
          void'(born_q.pop_front());
          void'(victims_q.pop_front());
          void'(busy_q.pop_front());
          void'(refresh_q.pop_front());
          void'(row_q.pop_front());
          void'(owed_q.pop_front());
        end
        foreach (born_q[e]) begin
          if (mit_act) victims_q[e] = victims_q[e] + 1;
          if (busy_banks > busy_q[e]) busy_q[e] = busy_banks;
          if (urgent_refresh) refresh_q[e] = refresh_q[e] + 1;
        end
        if (mit_act && (row_q.size() != 0) && (offset_of(row_q[0], int'(row_row)) >= 0)) begin
          owed_q[0][offset_of(row_q[0], int'(row_row))] = 1'b0;
        end
        if (trig_here && !trig_widen) begin
          born_q.push_back(cycle - 3);
          victims_q.push_back(longint'(served_hist[0]) + longint'(served_hist[1]) + longint'(mit_act));
          busy_q.push_back(busy_banks);
          refresh_q.push_back(0);
          row_q.push_back(int'(trig_row));
          owed_q.push_back(victims_of(int'(trig_row)));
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
    longint last_event;
    longint gap_refreshes;
    logic gap_first;
    logic gap_late;

    always_ff @(posedge clk) begin
      if (!rst_n || mit_act || (count == 3'd0)) begin
        last_event <= cycle;
        gap_refreshes <= 0;
        gap_first <= !rst_n || (count == 3'd0);
      end else if (urgent_refresh) begin
        gap_refreshes <= gap_refreshes + 1;
      end
    end

    always_comb begin
      gap_late = (count != 3'd0) &&
          (cycle - last_event > mit_bound(1, busy_banks, gap_refreshes) -
           (gap_first ? 0 : 8 + longint'(cfg_t_wr) + longint'(cfg_t_rp)));
    end

    a_victim_gap :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) !gap_late)
    else $error("lh_mit_chk: bank %0d waits past one victim term for its next mitigation ACT", b);

    a_complete_in_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) !retire_late)
    else $error("lh_mit_chk: bank %0d entry retired after the mitigation bound", b);

    a_victims_served :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) !retire_owed)
    else $error("lh_mit_chk: bank %0d entry retired with a victim not activated", b);

    a_progress :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) !head_late)
    else $error("lh_mit_chk: bank %0d head entry overdue", b);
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
    .mit_idle(mit_idle)
);
