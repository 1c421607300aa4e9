`include "lh_defs.vh"

module lh_sched_row #(
    parameter RANKS = `LH_RANKS,
    parameter BANKS = `LH_RANKS * `LH_BANKS,
    parameter RQ_DEPTH = `LH_RQ_DEPTH,
    parameter WQ_DEPTH = `LH_WQ_DEPTH,
    parameter BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           run,
    input  wire [1:0]                     cfg_page_policy,
    input  wire [15:0]                    cfg_page_idle_close,
    input  wire                           write_mode,
    input  wire [RQ_DEPTH-1:0]            rq_valid,
    input  wire [RQ_DEPTH-1:0]            rq_hit,
    input  wire [RQ_DEPTH-1:0]            rq_aged,
    input  wire [RQ_DEPTH*BANK_IDX_W-1:0] rq_bank,
    input  wire [WQ_DEPTH-1:0]            wq_valid,
    input  wire [WQ_DEPTH-1:0]            wq_hit,
    input  wire [WQ_DEPTH-1:0]            wq_aged,
    input  wire [WQ_DEPTH*BANK_IDX_W-1:0] wq_bank,
    input  wire [WQ_DEPTH-1:0]            wq_read,
    input  wire [RQ_DEPTH-1:0]            rq_free,
    input  wire [WQ_DEPTH-1:0]            wq_wdep,
    input  wire                           merge_line_free,
    input  wire                           rq_insert,
    input  wire                           rq_insert_hit,
    input  wire [BANK_IDX_W-1:0]          rq_insert_bank,
    input  wire                           wq_insert,
    input  wire                           wq_insert_hit,
    input  wire [BANK_IDX_W-1:0]          wq_insert_bank,
    input  wire [`LH_RQ_IDX_W:0]          rq_act_hits,
    input  wire [`LH_WQ_IDX_W:0]          wq_act_hits,
    input  wire                           col_take,
    input  wire                           rq_act_found,
    input  wire [`LH_A_W-1:0]             rq_act_addr,
    input  wire [1:0]                     rq_act_port,
    input  wire                           wq_act_found,
    input  wire                           wq_act_urgent,
    input  wire [`LH_A_W-1:0]             wq_act_addr,
    input  wire [1:0]                     wq_act_port,
    input  wire                           mit_valid,
    input  wire [`LH_CMD_W-1:0]           mit_cmd,
    input  wire [1:0]                     mit_port,
    input  wire                           pm_valid,
    input  wire [`LH_CMD_W-1:0]           pm_cmd,
    input  wire [RANKS-1:0]               rank_close,
    input  wire [BANKS-1:0]               bank_busy,
    input  wire [BANKS-1:0]               bank_open,
    input  wire [BANKS*`LH_ROW_W-1:0]     bank_row,
    input  wire [BANKS-1:0]               act_ok,
    input  wire [BANKS-1:0]               pre_ok,
    input  wire [RANKS-1:0]               preab_ok,
    input  wire [RANKS-1:0]               refab_ok,
    input  wire [RANKS*4-1:0]             refsb_ok,
    input  wire [RANKS-1:0]               ref_due,
    input  wire [RANKS-1:0]               ref_urgent,
    input  wire [RANKS-1:0]               ref_pull_ok,
    input  wire [RANKS-1:0]               ref_sb,
    input  wire [RANKS*2-1:0]             ref_sb_bank,
    input  wire [`LH_CMD_W-1:0]           cmd0,
    input  wire                           cmd0_mit,
    input  wire [`LH_CMD_W-1:0]           cmd1,
    output reg  [`LH_CMD_W-1:0]           row_cmd,
    output reg                            row_mit,
    output reg  [1:0]                     row_port,
    output reg                            pm_take,
    output wire [BANKS-1:0]               closing_rd,
    output wire [BANKS-1:0]               closing_wr,
    output wire [BANKS-1:0]               hold_rd,
    output wire [BANKS-1:0]               hold_wr,
    output wire [RANKS-1:0]               rank_closing,
    output wire [BANKS-1:0]               act_allowed,
    output wire [BANKS-1:0]               keep_open,
    output wire [BANKS-1:0]               predict_open,
    output wire [BANKS-1:0]               bank_work
);

  localparam ENTRIES = RQ_DEPTH + WQ_DEPTH;
  localparam [1:0] POLICY_OPEN = 2'd1;
  localparam COUNT_W = `LH_RQ_IDX_W + 2;
  localparam AGED_CAS_W = 5;

  localparam [AGED_CAS_W-1:0] AGED_ROW_CAS = `LH_AGED_ROW_CAS;

  // issue register decode
  wire [3:0] row_op = cmd0[`LH_C_OP+:4];
  wire [3:0] col_op = cmd1[`LH_C_OP+:4];
  wire [5:0] row_wide = {cmd0[`LH_C_RANK], cmd0[`LH_C_BG+:3], cmd0[`LH_C_BANK+:2]};
  wire [5:0] col_wide = {cmd1[`LH_C_RANK], cmd1[`LH_C_BG+:3], cmd1[`LH_C_BANK+:2]};
  wire [BANK_IDX_W-1:0] row_bank = row_wide[BANK_IDX_W-1:0];
  wire [BANK_IDX_W-1:0] col_bank = col_wide[BANK_IDX_W-1:0];
  wire [`LH_ROW_W-1:0] row_row = cmd0[`LH_C_ROW+:`LH_ROW_W];
  wire row_rank = cmd0[`LH_C_RANK];
  wire row_act = (row_op == `LH_OP_ACT);
  wire row_pre = (row_op == `LH_OP_PRE);
  wire row_preab = (row_op == `LH_OP_PREAB);
  wire col_cas = (col_op == `LH_OP_RD) | (col_op == `LH_OP_RDA) | (col_op == `LH_OP_WR) | (col_op == `LH_OP_WRA);
  wire col_ap = (col_op == `LH_OP_RDA) | (col_op == `LH_OP_WRA);
  wire col_write = (col_op == `LH_OP_WR) | (col_op == `LH_OP_WRA);
  wire cmd_fields_unused = ^{row_wide, col_wide, cmd0[`LH_C_COL+:`LH_COL_W], cmd0[`LH_C_PHASE+:3],
                             cmd1[`LH_C_ROW+:`LH_ROW_W], cmd1[`LH_C_COL+:`LH_COL_W], cmd1[`LH_C_PHASE+:3]};

  integer b;
  integer r;

  // bank of every entry, decoded once
  reg [BANKS-1:0] rd_map[0:RQ_DEPTH-1];
  reg [BANKS-1:0] wr_map[0:WQ_DEPTH-1];
  integer e;

  always @* begin
    for (e = 0; e < RQ_DEPTH; e = e + 1) begin
      rd_map[e] = {{(BANKS - 1) {1'b0}}, rq_valid[e]} << rq_bank[e*BANK_IDX_W+:BANK_IDX_W];
    end
    for (e = 0; e < WQ_DEPTH; e = e + 1) begin
      wr_map[e] = {{(BANKS - 1) {1'b0}}, wq_valid[e]} << wq_bank[e*BANK_IDX_W+:BANK_IDX_W];
    end
  end

  // entry classes, partial writes waiting for their merge read count as reads
  wire [ENTRIES-1:0] class_hit_rd = {wq_hit & wq_read, rq_hit};
  wire [ENTRIES-1:0] class_miss_rd = {~wq_hit & wq_read, ~rq_hit};
  wire [ENTRIES-1:0] class_aged_miss_rd = {~wq_hit & wq_aged & wq_read, ~rq_hit & rq_aged};
  wire [ENTRIES-1:0] class_aged_hit = {wq_hit & wq_aged, rq_hit & rq_aged};
  wire [WQ_DEPTH-1:0] class_hit_wr = wq_hit & ~wq_read;
  wire [WQ_DEPTH-1:0] class_miss_wr = ~wq_hit & ~wq_read;
  wire [WQ_DEPTH-1:0] class_aged_miss_wr = ~wq_hit & wq_aged & ~wq_read;
  wire [RQ_DEPTH-1:0] class_aged_free_rq = rq_hit & rq_aged & rq_free;
  wire [WQ_DEPTH-1:0] class_aged_free_merge = wq_hit & wq_aged & wq_read & ~wq_wdep;
  wire [WQ_DEPTH-1:0] class_aged_free_wr = wq_hit & wq_aged & ~wq_read & ~wq_wdep;

  // per-bank view of both queues, registered
  reg [BANKS-1:0] hit_rd_reg;
  reg [BANKS-1:0] hit_wr_reg;
  reg [BANKS-1:0] miss_rd_reg;
  reg [BANKS-1:0] miss_wr_reg;
  reg [BANKS-1:0] aged_miss_rd_reg;
  reg [BANKS-1:0] aged_miss_wr_reg;
  reg [BANKS-1:0] aged_hit_reg;
  reg [BANKS-1:0] aged_free_rq_reg;
  reg [BANKS-1:0] aged_free_merge_reg;
  reg [BANKS-1:0] aged_free_wr_reg;

  reg [BANKS-1:0] hit_rd;
  reg [BANKS-1:0] hit_wr;
  reg [BANKS-1:0] miss_rd;
  reg [BANKS-1:0] miss_wr;
  reg [BANKS-1:0] aged_miss_rd;
  reg [BANKS-1:0] aged_miss_wr;
  reg [BANKS-1:0] aged_hit;
  reg [BANKS-1:0] aged_free_rq;
  reg [BANKS-1:0] aged_free_merge;
  reg [BANKS-1:0] aged_free_wr;

  always @* begin
    hit_rd = {BANKS{1'b0}};
    hit_wr = {BANKS{1'b0}};
    miss_rd = {BANKS{1'b0}};
    miss_wr = {BANKS{1'b0}};
    aged_miss_rd = {BANKS{1'b0}};
    aged_miss_wr = {BANKS{1'b0}};
    aged_hit = {BANKS{1'b0}};
    aged_free_rq = {BANKS{1'b0}};
    aged_free_merge = {BANKS{1'b0}};
    aged_free_wr = {BANKS{1'b0}};
    for (e = 0; e < RQ_DEPTH; e = e + 1) begin
      hit_rd = hit_rd | (rd_map[e] & {BANKS{class_hit_rd[e]}});
      miss_rd = miss_rd | (rd_map[e] & {BANKS{class_miss_rd[e]}});
      aged_miss_rd = aged_miss_rd | (rd_map[e] & {BANKS{class_aged_miss_rd[e]}});
      aged_hit = aged_hit | (rd_map[e] & {BANKS{class_aged_hit[e]}});
      aged_free_rq = aged_free_rq | (rd_map[e] & {BANKS{class_aged_free_rq[e]}});
    end
    for (e = 0; e < WQ_DEPTH; e = e + 1) begin
      hit_rd = hit_rd | (wr_map[e] & {BANKS{class_hit_rd[RQ_DEPTH+e]}});
      miss_rd = miss_rd | (wr_map[e] & {BANKS{class_miss_rd[RQ_DEPTH+e]}});
      aged_miss_rd = aged_miss_rd | (wr_map[e] & {BANKS{class_aged_miss_rd[RQ_DEPTH+e]}});
      aged_hit = aged_hit | (wr_map[e] & {BANKS{class_aged_hit[RQ_DEPTH+e]}});
      hit_wr = hit_wr | (wr_map[e] & {BANKS{class_hit_wr[e]}});
      miss_wr = miss_wr | (wr_map[e] & {BANKS{class_miss_wr[e]}});
      aged_miss_wr = aged_miss_wr | (wr_map[e] & {BANKS{class_aged_miss_wr[e]}});
      aged_free_merge = aged_free_merge | (wr_map[e] & {BANKS{class_aged_free_merge[e]}});
      aged_free_wr = aged_free_wr | (wr_map[e] & {BANKS{class_aged_free_wr[e]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_rd_reg <= {BANKS{1'b0}};
      hit_wr_reg <= {BANKS{1'b0}};
      miss_rd_reg <= {BANKS{1'b0}};
      miss_wr_reg <= {BANKS{1'b0}};
      aged_miss_rd_reg <= {BANKS{1'b0}};
      aged_miss_wr_reg <= {BANKS{1'b0}};
      aged_hit_reg <= {BANKS{1'b0}};
      aged_free_rq_reg <= {BANKS{1'b0}};
      aged_free_merge_reg <= {BANKS{1'b0}};
      aged_free_wr_reg <= {BANKS{1'b0}};
    end else begin
      hit_rd_reg <= hit_rd;
      hit_wr_reg <= hit_wr;
      miss_rd_reg <= miss_rd;
      miss_wr_reg <= miss_wr;
      aged_miss_rd_reg <= aged_miss_rd;
      aged_miss_wr_reg <= aged_miss_wr;
      aged_hit_reg <= aged_hit;
      aged_free_rq_reg <= aged_free_rq;
      aged_free_merge_reg <= aged_free_merge;
      aged_free_wr_reg <= aged_free_wr;
    end
  end

  // every queued entry is a hit or a miss of one of the two kinds
  wire [BANKS-1:0] work_reg = hit_rd_reg | hit_wr_reg | miss_rd_reg | miss_wr_reg;
  wire [BANKS-1:0] aged_miss_reg = aged_miss_rd_reg | aged_miss_wr_reg;

  // refresh targets
  reg [BANKS-1:0] ref_block;
  reg [BANKS-1:0] ref_close;
  reg [RANKS-1:0] rank_work;
  reg [RANKS-1:0] rank_open;
  reg [RANKS-1:0] ref_ready;
  reg [RANKS-1:0] rank_close_next;
  reg [3:0] single_ok;

  always @* begin
    for (r = 0; r < RANKS; r = r + 1) begin
      rank_work[r] = |work_reg[r*`LH_BANKS+:`LH_BANKS];
      rank_open[r] = |bank_open[r*`LH_BANKS+:`LH_BANKS];
      single_ok = refsb_ok[r*4+:4];
      ref_ready[r] = ref_sb[r] ? single_ok[ref_sb_bank[r*2+:2]] : refab_ok[r];
      rank_close_next[r] = rank_open[r] & ~ref_sb[r] & (ref_urgent[r] | (ref_due[r] & ~rank_work[r])) &
          ~(row_preab & row_rank == r[0]);
    end
    for (b = 0; b < BANKS; b = b + 1) begin
      r = b / `LH_BANKS;
      ref_block[b] = ref_urgent[r] & (~ref_sb[r] | (b[1:0] == ref_sb_bank[r*2+:2]));
      ref_close[b] = ref_sb[r] & (b[1:0] == ref_sb_bank[r*2+:2]) &
          (ref_urgent[r] | (ref_due[r] & ~work_reg[b]));
    end
  end

  // idle timers and page predictor
  reg [15:0] idle_reg[0:BANKS-1];
  reg [BANKS-1:0] idle_expired_reg;
  reg [1:0] predictor_reg[0:BANKS-1];
  reg [BANKS-1:0] auto_closed_reg;
  reg [BANKS-1:0] conflict_close_reg;
  reg [BANKS-1:0] closing_reg;
  reg [RANKS-1:0] rank_closing_reg;
  reg [BANKS-1:0] want_close;
  reg [BANKS-1:0] open_settled_reg;
  reg [BANKS-1:0] conflict_close;
  reg [BANKS-1:0] idle_close;
  reg [BANKS-1:0] clear_close;
  reg [BANKS-1:0] row_to_bank;
  reg [BANKS-1:0] col_to_bank;
  reg [BANKS-1:0] aged_stop_reg;
  reg [BANKS-1:0] claim_reg;

  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      r = b / `LH_BANKS;
      row_to_bank[b] = (row_bank == b[BANK_IDX_W-1:0]);
      col_to_bank[b] = (col_bank == b[BANK_IDX_W-1:0]);
      // only entries that can issue in the current mode ask for a close, and not while the row
      // still has hits of either mode. An aged miss waits only for aged hits of either mode, so
      // that two aged rows of one bank cannot close each other across a mode change.
      // Aged hits alone would hold the row without limit. Once the open row has taken AGED_ROW_CAS
      // column commands while an aged miss of either queue waits, the bank takes no more, and it
      // is closed in the mode of a waiting aged miss, so that the ACT goes to that mode.
      conflict_close[b] = ~hit_rd_reg[b] & ~hit_wr_reg[b] & (write_mode ? miss_wr_reg[b] : miss_rd_reg[b]) |
          (~aged_hit_reg[b] | aged_stop_reg[b]) & (write_mode ? aged_miss_wr_reg[b] : aged_miss_rd_reg[b]);

      // the idle timer also runs while the other mode holds the bus, so it leaves a row alone
      // while hits to it are queued, unless a miss of the current mode waits behind hits of the
      // other mode
      idle_close[b] = idle_expired_reg[b] & (cfg_page_policy != POLICY_OPEN) &
          ~(write_mode ? hit_wr_reg[b] : hit_rd_reg[b]) &
          (~(write_mode ? hit_rd_reg[b] : hit_wr_reg[b]) | (write_mode ? miss_wr_reg[b] : miss_rd_reg[b]));
      want_close[b] = bank_open[b] & open_settled_reg[b] &
          ((~claim_reg[b] & (conflict_close[b] | idle_close[b])) | ref_close[b] | bank_busy[b] | rank_close[r]);
      clear_close[b] = ~bank_open[b] | (row_pre & row_to_bank[b]) | (row_preab & row_rank == r[0]) |
          (col_ap & col_to_bank[b]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_expired_reg <= {BANKS{1'b0}};
      auto_closed_reg <= {BANKS{1'b0}};
      conflict_close_reg <= {BANKS{1'b0}};
      closing_reg <= {BANKS{1'b0}};
      rank_closing_reg <= {RANKS{1'b0}};
      open_settled_reg <= {BANKS{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin
        idle_reg[b] <= 16'd0;
        predictor_reg[b] <= 2'd1;
      end
    end else begin
      closing_reg <= (closing_reg | want_close) & ~clear_close;
      conflict_close_reg <= ((conflict_close_reg & closing_reg) | (want_close & conflict_close)) & ~clear_close;
      rank_closing_reg <= rank_close_next;

      // the per-bank view of the queues trails a new activate by one cycle
      open_settled_reg <= bank_open;
      for (b = 0; b < BANKS; b = b + 1) begin
        if ((row_act && row_to_bank[b]) || (col_cas && col_to_bank[b]) || !bank_open[b]) begin
          idle_reg[b] <= 16'd0;
          idle_expired_reg[b] <= 1'b0;
        end else if (!idle_expired_reg[b]) begin
          idle_reg[b] <= idle_reg[b] + 16'd1;
          idle_expired_reg[b] <= (idle_reg[b] + 16'd1 >= cfg_page_idle_close);
        end

        // an activate of the row that auto-precharge closed says the page should have stayed open
        if (row_act && row_to_bank[b]) begin
          auto_closed_reg[b] <= 1'b0;
          if (auto_closed_reg[b] && bank_row[b*`LH_ROW_W+:`LH_ROW_W] == row_row &&
              predictor_reg[b] != 2'd3) begin
            predictor_reg[b] <= predictor_reg[b] + 2'd1;
          end
        end else if (col_ap && col_to_bank[b]) begin
          auto_closed_reg[b] <= 1'b1;
        end
        if (row_pre && row_to_bank[b] && conflict_close_reg[b] && predictor_reg[b] != 2'd0) begin
          predictor_reg[b] <= predictor_reg[b] - 2'd1;
        end
      end
    end
  end

  // queued hits per bank, counted from the issue register. An ACT loads the hits that its row
  // gives, a close clears the count, and between them inserts add and CAS commands that remove
  // an entry subtract. The count includes the entry of the CAS in cmd1 until the next cycle.
  // A write dropped after an uncorrectable merge read is not subtracted, which keeps the bank's
  // count high until its next close.
  // Insertions are added a cycle late from registered hit bits, and every reader adds the bits,
  // to keep the insertion path short. The bits are dropped at an ACT, whose hits already count
  // the entry inserted the cycle before. An insertion in the cycle of a close is never a hit,
  // because its row-hit test sees the close in the issue register.
  reg [COUNT_W-1:0] hit_count_reg[0:BANKS-1];
  reg [COUNT_W-1:0] hit_count_next[0:BANKS-1];
  reg [BANKS-1:0] rd_insert_hit_reg;
  reg [BANKS-1:0] wr_insert_hit_reg;
  reg [BANKS-1:0] rd_insert_hit;
  reg [BANKS-1:0] wr_insert_hit;
  reg [BANKS-1:0] hit_two;
  reg [BANKS-1:0] hit_three;
  reg [BANKS-1:0] count_clear;
  reg [COUNT_W-1:0] act_hits;
  reg [COUNT_W-1:0] insert_hits;
  reg [1:0] pending;

  always @* begin
    act_hits = {{(COUNT_W - `LH_RQ_IDX_W - 1) {1'b0}}, rq_act_hits} +
        {{(COUNT_W - `LH_WQ_IDX_W - 1) {1'b0}}, wq_act_hits};
    for (b = 0; b < BANKS; b = b + 1) begin
      r = b / `LH_BANKS;
      rd_insert_hit[b] = rq_insert & rq_insert_hit & (rq_insert_bank == b[BANK_IDX_W-1:0]);
      wr_insert_hit[b] = wq_insert & wq_insert_hit & (wq_insert_bank == b[BANK_IDX_W-1:0]);

      // count with the insertions of the previous cycle
      pending = {1'b0, rd_insert_hit_reg[b]} + {1'b0, wr_insert_hit_reg[b]};
      hit_two[b] = (hit_count_reg[b] >= 2) || (hit_count_reg[b] >= 1 && pending != 2'd0) || (pending == 2'd2);
      hit_three[b] = (hit_count_reg[b] >= 3) || (hit_count_reg[b] >= 2 && pending != 2'd0) ||
          (hit_count_reg[b] >= 1 && pending == 2'd2);

      count_clear[b] = (row_pre & row_to_bank[b]) | (row_preab & row_rank == r[0]) | (col_ap & col_to_bank[b]);
      insert_hits = {{(COUNT_W - 2) {1'b0}}, pending};
      if (count_clear[b]) begin
        hit_count_next[b] = {COUNT_W{1'b0}};
      end else if (row_act && row_to_bank[b]) begin
        hit_count_next[b] = act_hits;
      end else begin
        hit_count_next[b] = hit_count_reg[b] + insert_hits - {{(COUNT_W - 1) {1'b0}}, col_take & col_to_bank[b]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_insert_hit_reg <= {BANKS{1'b0}};
      wr_insert_hit_reg <= {BANKS{1'b0}};
    end else begin
      rd_insert_hit_reg <= rd_insert_hit;
      wr_insert_hit_reg <= wr_insert_hit;
    end
    for (b = 0; b < BANKS; b = b + 1) begin
      if (!rst_n) begin
        hit_count_reg[b] <= {COUNT_W{1'b0}};
      end else begin
        hit_count_reg[b] <= hit_count_next[b];
      end
    end
  end

  // column commands to a row that an aged miss waits behind
  reg [AGED_CAS_W-1:0] aged_cas_reg[0:BANKS-1];

  always @(posedge clk) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      if (!rst_n || !bank_open[b] || count_clear[b] || !aged_miss_reg[b]) begin
        aged_cas_reg[b] <= {AGED_CAS_W{1'b0}};
        aged_stop_reg[b] <= 1'b0;
      end else if (col_cas && col_to_bank[b] && !aged_stop_reg[b]) begin
        aged_cas_reg[b] <= aged_cas_reg[b] + {{(AGED_CAS_W - 1) {1'b0}}, 1'b1};
        aged_stop_reg[b] <= (aged_cas_reg[b] == AGED_ROW_CAS - 5'd1);
      end
    end
  end

  // row claims of demand activates
  // A claim holds its row open for the entry that the ACT was picked for. The queue views trail
  // the ACT, so every release that reads them waits for open_settled_reg, and a set wins over
  // the clear of the ACT cycle, in which bank_open is still low.
  reg act_write_reg;
  reg [BANKS-1:0] claim_write_reg;
  reg [BANKS-1:0] claim_next;
  reg [BANKS-1:0] claim_set;
  reg [BANKS-1:0] claim_cas;
  reg [BANKS-1:0] claim_holder;
  reg [BANKS-1:0] claim_aged_holder;
  wire [BANKS-1:0] aged_free_rd_reg = aged_free_rq_reg | (aged_free_merge_reg & {BANKS{merge_line_free}});

  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      claim_set[b] = row_act & row_to_bank[b] & ~cmd0_mit;
      claim_cas[b] = col_cas & col_to_bank[b] & (col_write == claim_write_reg[b]);
      claim_holder[b] = claim_write_reg[b] ? hit_wr_reg[b] : hit_rd_reg[b];
      claim_aged_holder[b] = claim_write_reg[b] ? aged_free_wr_reg[b] : aged_free_rd_reg[b];
      claim_next[b] = claim_set[b] |
          (claim_reg[b] & ~clear_close[b] & ~claim_cas[b] &
           ~(open_settled_reg[b] & (~claim_holder[b] | (aged_miss_reg[b] & ~claim_aged_holder[b]))));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      act_write_reg <= 1'b0;
      claim_reg <= {BANKS{1'b0}};
      claim_write_reg <= {BANKS{1'b0}};
    end else begin
      act_write_reg <= write_mode & wq_act_found;
      claim_reg <= claim_next;
      for (b = 0; b < BANKS; b = b + 1) begin
        if (claim_set[b]) begin
          claim_write_reg[b] <= act_write_reg;
        end
      end
    end
  end

  wire [BANKS-1:0] claim_live = claim_reg & ~claim_cas;
  wire [BANKS-1:0] claim_rd = claim_live & ~claim_write_reg;
  wire [BANKS-1:0] claim_wr = claim_live & claim_write_reg;

  // row command choice
  // a bank with mitigation work is precharged without a closing bit, because bank_busy already
  // masks its CAS readiness, and ahead of mitigation ACTs, which bounds how long it waits
  wire [BANKS-1:0] write_work = hit_wr_reg | miss_wr_reg;
  wire [BANKS-1:0] mit_close = bank_busy & bank_open;
  wire [BANKS-1:0] mit_pre_candidate = bank_busy & pre_ok;
  wire [BANKS-1:0] pre_candidate = closing_reg & pre_ok;
  reg [BANK_IDX_W-1:0] pre_bank;
  reg [BANK_IDX_W-1:0] mit_pre_bank;
  reg [RANKS*`LH_BGS-1:0] sb_pre_group;
  reg [RANKS-1:0] urgent_pre_found;
  reg [RANKS*`LH_BG_BITS-1:0] urgent_pre_bg;
  reg [`LH_A_W-1:0] act_addr;
  reg [1:0] act_port;
  reg act_take;
  reg [3:0] group_pre;
  integer group;

  // closes for a same-bank refresh at its bound, at most one bank per group of each rank
  // ref_urgent enters only at the last AND, because its path through the ACT picks to cmd0 is
  // the longest of the unit
  always @* begin
    for (r = 0; r < RANKS; r = r + 1) begin
      urgent_pre_bg[r*`LH_BG_BITS+:`LH_BG_BITS] = {`LH_BG_BITS{1'b0}};
      for (group = `LH_BGS - 1; group >= 0; group = group - 1) begin
        group_pre = pre_candidate[r*`LH_BANKS+group*4+:4];
        sb_pre_group[r*`LH_BGS+group] = group_pre[ref_sb_bank[r*2+:2]];
        if (sb_pre_group[r*`LH_BGS+group]) begin
          urgent_pre_bg[r*`LH_BG_BITS+:`LH_BG_BITS] = group[`LH_BG_BITS-1:0];
        end
      end
      urgent_pre_found[r] = ref_urgent[r] & ref_sb[r] & (|sb_pre_group[r*`LH_BGS+:`LH_BGS]);
    end
  end

  always @* begin
    pre_bank = {BANK_IDX_W{1'b0}};
    mit_pre_bank = {BANK_IDX_W{1'b0}};
    for (b = BANKS - 1; b >= 0; b = b - 1) begin
      if (pre_candidate[b]) begin
        pre_bank = b[BANK_IDX_W-1:0];
      end
      if (mit_pre_candidate[b]) begin
        mit_pre_bank = b[BANK_IDX_W-1:0];
      end
    end

    // the write queue offers only entries of the current mode (writes, or merge reads in read mode),
    // and in read mode it goes first with a pressing merge read. A read activate in write mode goes
    // only to a bank without write work, because a write miss would close it again before its
    // column command.
    if (write_mode ? wq_act_found : (!rq_act_found || wq_act_urgent)) begin
      act_take = wq_act_found;
      act_addr = wq_act_addr;
      act_port = wq_act_port;
    end else begin
      act_take = rq_act_found & (~write_mode | ~write_work[rq_act_addr[`LH_A_BANK+:BANK_IDX_W]]);
      act_addr = rq_act_addr;
      act_port = rq_act_port;
    end
  end

  wire act_fields_unused = ^{act_addr[`LH_A_COL+:`LH_COL_W], act_addr[`LH_A_SB+:2]};

  function [`LH_CMD_W-1:0] refresh_word;
    input rank;
    input single;
    input [1:0] index;
    begin
      refresh_word = {`LH_CMD_W{1'b0}};
      refresh_word[`LH_C_OP+:4] = single ? `LH_OP_REFSB : `LH_OP_REFAB;
      refresh_word[`LH_C_PHASE+:3] = `LH_ROW_PHASE;
      refresh_word[`LH_C_RANK] = rank;
      refresh_word[`LH_C_BANK+:2] = single ? index : 2'd0;
    end
  endfunction

  reg chosen;

  always @* begin
    row_cmd = {`LH_CMD_W{1'b0}};
    row_mit = 1'b0;
    row_port = 2'd0;
    pm_take = 1'b0;
    chosen = 1'b0;

    // refresh at its bound
    for (r = 0; r < RANKS; r = r + 1) begin
      if (!chosen && ref_urgent[r] && ref_ready[r]) begin
        row_cmd = refresh_word(r[0], ref_sb[r], ref_sb_bank[r*2+:2]);
        chosen = 1'b1;
      end
    end
    for (r = 0; r < RANKS; r = r + 1) begin
      if (!chosen && rank_closing_reg[r] && preab_ok[r]) begin
        row_cmd[`LH_C_OP+:4] = `LH_OP_PREAB;
        row_cmd[`LH_C_RANK] = r[0];
        chosen = 1'b1;
      end
    end
    for (r = 0; r < RANKS; r = r + 1) begin
      if (!chosen && urgent_pre_found[r]) begin
        row_cmd[`LH_C_OP+:4] = `LH_OP_PRE;
        row_cmd[`LH_C_BANK+:2] = ref_sb_bank[r*2+:2];
        row_cmd[`LH_C_BG+:`LH_BG_BITS] = urgent_pre_bg[r*`LH_BG_BITS+:`LH_BG_BITS];
        row_cmd[`LH_C_RANK] = r[0];
        chosen = 1'b1;
      end
    end

    // mitigation precharges, then activates
    if (!chosen && |mit_pre_candidate) begin
      row_cmd[`LH_C_OP+:4] = `LH_OP_PRE;
      row_cmd[`LH_C_BANK+:2] = mit_pre_bank[1:0];
      row_cmd[`LH_C_BG+:`LH_BG_BITS] = mit_pre_bank[2+:`LH_BG_BITS];
      row_cmd[`LH_C_RANK] = mit_pre_bank[BANK_IDX_W-1] & (RANKS > 1);
      chosen = 1'b1;
    end
    if (!chosen && mit_valid) begin
      row_cmd = mit_cmd;
      row_mit = 1'b1;
      row_port = mit_port;
      chosen = 1'b1;
    end

    // power-down and self-refresh entry and exit
    if (!chosen && pm_valid) begin
      row_cmd = pm_cmd;
      pm_take = 1'b1;
      chosen = 1'b1;
    end

    // closing banks
    if (!chosen && |pre_candidate) begin
      row_cmd[`LH_C_OP+:4] = `LH_OP_PRE;
      row_cmd[`LH_C_BANK+:2] = pre_bank[1:0];
      row_cmd[`LH_C_BG+:`LH_BG_BITS] = pre_bank[2+:`LH_BG_BITS];
      row_cmd[`LH_C_RANK] = pre_bank[BANK_IDX_W-1] & (RANKS > 1);
      chosen = 1'b1;
    end

    // owed refresh whose banks are ready
    for (r = 0; r < RANKS; r = r + 1) begin
      if (!chosen && ref_due[r] && ref_ready[r]) begin
        row_cmd = refresh_word(r[0], ref_sb[r], ref_sb_bank[r*2+:2]);
        chosen = 1'b1;
      end
    end

    // demand activate
    if (!chosen && act_take) begin
      row_cmd[`LH_C_OP+:4] = `LH_OP_ACT;
      row_cmd[`LH_C_RANK] = act_addr[`LH_A_RANK];
      row_cmd[`LH_C_BG+:3] = act_addr[`LH_A_BG+:3];
      row_cmd[`LH_C_BANK+:2] = act_addr[`LH_A_BANK+:2];
      row_cmd[`LH_C_ROW+:`LH_ROW_W] = act_addr[`LH_A_ROW+:`LH_ROW_W];
      row_port = act_port;
      chosen = 1'b1;
    end

    // pull-in when the rank has nothing queued
    for (r = 0; r < RANKS; r = r + 1) begin
      if (!chosen && ref_pull_ok[r] && !ref_due[r] && !rank_work[r] && ref_ready[r]) begin
        row_cmd = refresh_word(r[0], ref_sb[r], ref_sb_bank[r*2+:2]);
        chosen = 1'b1;
      end
    end

    if (!run) begin
      row_cmd = {`LH_CMD_W{1'b0}};
      row_mit = 1'b0;
      row_port = 2'd0;
      pm_take = 1'b0;
    end
  end

  genvar g;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      assign predict_open[g] = predictor_reg[g][1];
    end
  endgenerate

  assign closing_rd = closing_reg | mit_close | (aged_stop_reg & ~claim_rd);
  assign closing_wr = closing_reg | mit_close | (aged_stop_reg & ~claim_wr);
  assign hold_rd = claim_wr;
  assign hold_wr = claim_rd;
  assign rank_closing = rank_closing_reg;
  assign act_allowed = act_ok & ~ref_block & {BANKS{run}};
  assign bank_work = work_reg;
  assign keep_open = (hit_two & ~(col_to_bank & {BANKS{col_take}})) | hit_three;

endmodule
