`include "lh_defs.vh"

module lh_sched #(
    parameter RANKS = `LH_RANKS,
    parameter BANKS = `LH_RANKS * `LH_BANKS,
    parameter BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2
) (
    input  wire                                clk,
    input  wire                                queue_clk,
    input  wire                                rst_n,
    input  wire                                run,
    input  wire [5:0]                          cfg_wm_high,
    input  wire [5:0]                          cfg_wm_low,
    input  wire [15:0]                         cfg_age_cap,
    input  wire [15:0]                         cfg_ins_age_cap,
    input  wire [7:0]                          cfg_rank_run,
    input  wire [6:0]                          cfg_port_cap_rd,
    input  wire [5:0]                          cfg_port_cap_wr,
    input  wire [1:0]                          cfg_page_policy,
    input  wire [15:0]                         cfg_page_idle_close,
    input  wire [`LH_PORTS-1:0]                rd_voq_valid,
    input  wire [`LH_PORTS*`LH_RQ_W-1:0]       rd_voq_req,
    output wire [`LH_PORTS-1:0]                rd_voq_ready,
    input  wire [`LH_PORTS-1:0]                wr_voq_valid,
    input  wire [`LH_PORTS*`LH_WQ_W-1:0]       wr_voq_req,
    output wire [`LH_PORTS-1:0]                wr_voq_ready,
    input  wire [`LH_PORTS-1:0]                wr_data_valid,
    input  wire [`LH_PORTS*`LH_LINE_W-1:0]     wr_data,
    input  wire [`LH_PORTS*`LH_AXI_STRB_W-1:0] wr_strb,
    input  wire                                scrub_rd_valid,
    input  wire [`LH_A_W-1:0]                  scrub_rd_addr,
    output wire                                scrub_rd_ready,
    input  wire                                scrub_wr_valid,
    input  wire [`LH_A_W-1:0]                  scrub_wr_addr,
    input  wire [`LH_LINE_W-1:0]               scrub_wr_data,
    output wire                                scrub_wr_ready,
    input  wire [BANKS-1:0]                    bank_open,
    input  wire [BANKS*`LH_ROW_W-1:0]          bank_row,
    input  wire [BANKS-1:0]                    act_ok,
    input  wire [BANKS-1:0]                    pre_ok,
    input  wire [BANKS-1:0]                    rd_ok,
    input  wire [BANKS-1:0]                    wr_ok,
    input  wire [RANKS-1:0]                    preab_ok,
    input  wire [RANKS-1:0]                    refab_ok,
    input  wire [RANKS*4-1:0]                  refsb_ok,
    input  wire [RANKS-1:0]                    ref_due,
    input  wire [RANKS-1:0]                    ref_urgent,
    input  wire [RANKS-1:0]                    ref_pull_ok,
    input  wire [RANKS-1:0]                    ref_sb,
    input  wire [RANKS*2-1:0]                  ref_sb_bank,
    output wire [RANKS-1:0]                    ref_issue,
    input  wire                                rd_block,
    input  wire                                mit_valid,
    input  wire [`LH_CMD_W-1:0]                mit_cmd,
    input  wire [1:0]                          mit_port,
    input  wire [BANKS-1:0]                    bank_hold,
    input  wire [BANKS-1:0]                    bank_busy,
    input  wire                                pm_valid,
    input  wire [`LH_CMD_W-1:0]                pm_cmd,
    output wire                                pm_take,
    input  wire [RANKS-1:0]                    rank_block,
    input  wire [RANKS-1:0]                    rank_cas_block,
    input  wire [RANKS-1:0]                    rank_close,
    output wire [BANKS-1:0]                    act_allowed,
    output wire [BANKS-1:0]                    bank_work,
    output wire [`LH_CMD_W-1:0]                cmd0,
    output wire                                cmd0_mit,
    output wire [1:0]                          cmd0_port,
    output wire [`LH_CMD_W-1:0]                cmd1,
    output wire [`LH_RT_W-1:0]                 rd_tag,
    output wire                                wr_line_valid,
    output wire [`LH_LINE_W-1:0]               wr_line,
    input  wire                                merge_valid,
    input  wire [`LH_WQ_IDX_W-1:0]             merge_slot,
    input  wire [`LH_LINE_W-1:0]               merge_data,
    input  wire                                merge_err,
    output wire                                wdone_valid,
    output wire [1:0]                          wdone_port,
    output wire [`LH_WTAG_W-1:0]               wdone_tag,
    output wire                                wdone_err,
    output wire                                idle
);

  // issue register
  reg [`LH_CMD_W-1:0] cmd0_reg;
  reg cmd0_mit_reg;
  reg [1:0] cmd0_port_reg;
  reg [`LH_CMD_W-1:0] cmd1_reg;
  reg [`LH_RT_W-1:0] rd_tag_reg;
  reg col_take_reg;

  // insertion
  wire rd_insert;
  wire [1:0] rd_insert_port;
  wire [`LH_RQ_W-1:0] rd_insert_req;
  wire wr_insert;
  wire [1:0] wr_insert_port;
  wire [`LH_WQ_W-1:0] wr_insert_req;
  wire rq_full;
  wire rq_empty;
  wire wq_full;
  wire wq_empty;
  wire [`LH_PORTS*7-1:0] rq_port_count;
  wire [`LH_PORTS*6-1:0] wq_port_count;
  wire [`LH_WQ_IDX_W:0] wq_count;
  wire rd_wdep_valid;
  wire [`LH_WQ_IDX_W-1:0] rd_wdep_idx;
  wire port_rd_take;
  wire [1:0] port_rd_take_port;
  wire [BANK_IDX_W-1:0] port_rd_take_bank;
  wire hold_empty;
  wire [`LH_PORTS*`LH_A_W-1:0] rd_offer_addr;
  wire share_fill;
  wire [1:0] share_fill_port;
  wire [BANK_IDX_W-1:0] share_fill_bank;
  wire share_free;
  wire [1:0] share_free_port;
  wire [BANK_IDX_W-1:0] share_free_bank;

  lh_sched_ins u_ins (
      .clk(queue_clk),
      .rst_n(rst_n),
      .run(run),
      .scrub_rd_valid(scrub_rd_valid),
      .scrub_wr_valid(scrub_wr_valid),
      .cfg_ins_age_cap(cfg_ins_age_cap),
      .cfg_port_cap_rd(cfg_port_cap_rd),
      .cfg_port_cap_wr(cfg_port_cap_wr),
      .rd_voq_valid(rd_voq_valid),
      .rd_voq_req(rd_voq_req),
      .rd_voq_ready(rd_voq_ready),
      .wr_voq_valid(wr_voq_valid),
      .wr_voq_req(wr_voq_req),
      .wr_voq_ready(wr_voq_ready),
      .rd_port_count(rq_port_count),
      .wr_port_count(wq_port_count),
      .rq_full(rq_full),
      .rd_take(port_rd_take),
      .rd_take_port(port_rd_take_port),
      .rd_take_bank(port_rd_take_bank),
      .wq_full(wq_full),
      .rd_insert(rd_insert),
      .rd_insert_port(rd_insert_port),
      .rd_insert_req(rd_insert_req),
      .wr_insert(wr_insert),
      .wr_insert_port(wr_insert_port),
      .wr_insert_req(wr_insert_req),
      .rd_offer_addr(rd_offer_addr),
      .share_fill(share_fill),
      .share_fill_port(share_fill_port),
      .share_fill_bank(share_fill_bank),
      .share_free(share_free),
      .share_free_port(share_free_port),
      .share_free_bank(share_free_bank),
      .hold_empty(hold_empty)
  );

  // scrub insertion
  // a waiting scrub request holds the port insertions of its kind back, so that its ready
  // depends only on queue occupancy and not on the insertion arbiters
  wire scrub_rd_take = scrub_rd_valid & ~rq_full;
  wire rq_insert = rd_insert | scrub_rd_take;
  wire [`LH_RQ_W-1:0] scrub_rd_req = {scrub_rd_addr, {(`LH_RQ_ADDR) {1'b0}}};
  wire [`LH_RQ_W-1:0] rq_insert_req = rd_insert ? rd_insert_req : scrub_rd_req;

  // a write-back is dropped while a port write to its line is queued or in the issue register,
  // because that write issues first and its data is newer
  wire [3:0] issue_col_op = cmd1_reg[`LH_C_OP+:4];
  wire [5:0] issue_col_wide = {cmd1_reg[`LH_C_RANK], cmd1_reg[`LH_C_BG+:3], cmd1_reg[`LH_C_BANK+:2]};
  wire [BANK_IDX_W-1:0] issue_col_bank = issue_col_wide[BANK_IDX_W-1:0];
  wire issue_col_write = (issue_col_op == `LH_OP_WR) || (issue_col_op == `LH_OP_WRA);
  wire scrub_wr_issued = issue_col_write &&
      (issue_col_wide == {scrub_wr_addr[`LH_A_RANK], scrub_wr_addr[`LH_A_BG+:3],
                          scrub_wr_addr[`LH_A_BANK+:2]}) &&
      (cmd1_reg[`LH_C_COL+:`LH_COL_W] == scrub_wr_addr[`LH_A_COL+:`LH_COL_W]) &&
      (bank_row[issue_col_bank*`LH_ROW_W+:`LH_ROW_W] == scrub_wr_addr[`LH_A_ROW+:`LH_ROW_W]);
  wire scrub_wr_queued;
  wire scrub_wr_drop = scrub_wr_queued | scrub_wr_issued;
  wire scrub_wr_take = scrub_wr_valid & (scrub_wr_drop | ~wq_full);
  wire scrub_wr_insert = scrub_wr_take & ~scrub_wr_drop;
  wire wq_insert = wr_insert | scrub_wr_insert;
  wire [`LH_WQ_W-1:0] scrub_wr_req = {scrub_wr_addr, {(`LH_WQ_ADDR) {1'b0}}};
  wire [`LH_WQ_W-1:0] wq_insert_req = wr_insert ? wr_insert_req : scrub_wr_req;

  assign scrub_rd_ready = scrub_rd_take;
  assign scrub_wr_ready = scrub_wr_take;

  // row hit of every read offer
  // the hit of each port's offer and of the scrub read is looked up ahead of the insertion
  // arbiter, which then selects one, because the lookup behind the arbiter misses the cycle
  wire [3:0] issue_row_op = cmd0_reg[`LH_C_OP+:4];
  wire [5:0] issue_row_wide = {cmd0_reg[`LH_C_RANK], cmd0_reg[`LH_C_BG+:3], cmd0_reg[`LH_C_BANK+:2]};
  wire [BANK_IDX_W-1:0] issue_row_bank = issue_row_wide[BANK_IDX_W-1:0];
  wire issue_row_wide_unused = ^issue_row_wide;
  wire issue_act = (issue_row_op == `LH_OP_ACT);
  wire issue_close_rank = (issue_row_op == `LH_OP_PREAB);
  wire issue_close_bank = (issue_row_op == `LH_OP_PRE);
  wire issue_col_close = (issue_col_op == `LH_OP_RDA) || (issue_col_op == `LH_OP_WRA);
  wire [(`LH_PORTS+1)*`LH_A_W-1:0] offer_addr;
  reg [`LH_PORTS:0] offer_hit;
  reg [BANK_IDX_W-1:0] offer_bank;
  reg [`LH_ROW_W-1:0] offer_row;
  reg offer_open;
  integer h;

  assign offer_addr = {scrub_rd_addr, rd_offer_addr};

  always @(*) begin
    for (h = 0; h <= `LH_PORTS; h = h + 1) begin
      offer_bank = offer_addr[h*`LH_A_W+`LH_A_BANK+:BANK_IDX_W];
      offer_row = offer_addr[h*`LH_A_W+`LH_A_ROW+:`LH_ROW_W];
      offer_open = bank_open[offer_bank];
      offer_hit[h] = bank_row[offer_bank*`LH_ROW_W+:`LH_ROW_W] == offer_row;
      if (issue_act && issue_row_bank == offer_bank) begin
        offer_open = 1'b1;
        offer_hit[h] = cmd0_reg[`LH_C_ROW+:`LH_ROW_W] == offer_row;
      end
      if ((issue_close_bank && issue_row_bank == offer_bank) ||
          (issue_close_rank && cmd0_reg[`LH_C_RANK] == offer_addr[h*`LH_A_W+`LH_A_RANK]) ||
          (issue_col_close && issue_col_bank == offer_bank)) begin
        offer_open = 1'b0;
      end
      offer_hit[h] = offer_hit[h] & offer_open;
    end
  end

  wire [`LH_PORTS-1:0] port_offer_hit = offer_hit[`LH_PORTS-1:0];
  wire rq_insert_hit = rd_insert ? port_offer_hit[rd_insert_port] : offer_hit[`LH_PORTS];

  // column readiness with the closing bits
  wire [BANKS-1:0] closing_rd;
  wire [BANKS-1:0] closing_wr;
  wire [BANKS-1:0] hold_rd;
  wire [BANKS-1:0] hold_wr;
  wire [RANKS-1:0] rank_closing;
  wire [BANKS-1:0] demand_act_allowed = act_allowed & ~bank_hold;
  wire [BANKS-1:0] rank_closing_bank;
  wire [BANKS-1:0] rank_hold_bank;
  wire [BANKS-1:0] rank_block_bank;
  wire [BANKS-1:0] rank_cas_block_bank;
  wire [1:0] rank_hold;
  wire rank_hold_unused = ^rank_hold;
  wire [1:0] rq_rank_waiting;
  wire [1:0] wq_rank_waiting;
  wire [BANKS-1:0] rd_allowed;
  wire [BANKS-1:0] wr_allowed;
  wire [BANKS-1:0] wr_blocked;
  wire [BANKS-1:0] act_reserved;
  wire [BANKS-1:0] ref_urgent_bank;
  wire [BANKS-1:0] owed_bank;

  genvar r;
  generate
    for (r = 0; r < RANKS; r = r + 1) begin : g_rank
      assign rank_closing_bank[r*`LH_BANKS+:`LH_BANKS] = {`LH_BANKS{rank_closing[r]}};
      assign rank_hold_bank[r*`LH_BANKS+:`LH_BANKS] = {`LH_BANKS{rank_hold[r]}};
      assign rank_block_bank[r*`LH_BANKS+:`LH_BANKS] = {`LH_BANKS{rank_block[r]}};
      assign rank_cas_block_bank[r*`LH_BANKS+:`LH_BANKS] = {`LH_BANKS{rank_cas_block[r]}};
      assign ref_urgent_bank[r*`LH_BANKS+:`LH_BANKS] = {`LH_BANKS{ref_urgent[r]}};
      assign ref_issue[r] = ((cmd0_reg[`LH_C_OP+:4] == `LH_OP_REFAB) || (cmd0_reg[`LH_C_OP+:4] == `LH_OP_REFSB)) &&
          (cmd0_reg[`LH_C_RANK] == r);
    end
  endgenerate

  // mitigation keeps demand column commands off its banks
  assign rd_allowed = rd_ok & ~closing_rd & ~bank_busy & ~rank_closing_bank & ~rank_hold_bank &
      ~rank_cas_block_bank & {BANKS{~rd_block}};
  assign wr_allowed = wr_ok & ~closing_wr & ~bank_busy & ~rank_closing_bank & ~rank_hold_bank & ~rank_cas_block_bank;

  // what keeps a write from its row or its bank from a demand ACT, other than timing
  assign wr_blocked = closing_wr | bank_busy | rank_closing_bank | rank_cas_block_bank;
  assign act_reserved = bank_hold | bank_busy | rank_block_bank | ref_urgent_bank;

  // a rank in power-down, self-refresh or an exit delay takes no row command but its power command
  wire [BANKS-1:0] row_act_ok = act_ok & ~rank_block_bank;
  wire [BANKS-1:0] row_pre_ok = pre_ok & ~rank_block_bank;
  wire [RANKS-1:0] row_preab_ok = preab_ok & ~rank_block;
  wire [RANKS-1:0] row_refab_ok = refab_ok & ~rank_block;
  reg [RANKS*4-1:0] row_refsb_ok;
  integer k;

  always @(*) begin
    for (k = 0; k < RANKS; k = k + 1) begin
      row_refsb_ok[k*4+:4] = refsb_ok[k*4+:4] & {4{~rank_block[k]}};
    end
  end

  // queues
  wire rank_prefer;
  wire [3:0] last_group;
  wire write_mode;
  wire rq_take;
  wire wr_take;
  wire merge_take;
  wire [1:0] release_valid;
  wire [2*`LH_WQ_IDX_W-1:0] release_idx;

  wire rq_cas_found;
  wire [`LH_A_W-1:0] rq_cas_addr;
  wire [1:0] rq_cas_port;
  wire [`LH_ROB_SLOT_W-1:0] rq_cas_slot;
  wire rq_cas_aged;
  wire rq_cas_scrub;
  wire rq_act_found;
  wire [`LH_A_W-1:0] rq_act_addr;
  wire [1:0] rq_act_port;
  wire [`LH_RQ_DEPTH-1:0] rq_valid;
  wire [`LH_RQ_DEPTH-1:0] rq_hit;
  wire [`LH_RQ_DEPTH-1:0] rq_aged;
  wire [`LH_RQ_DEPTH*BANK_IDX_W-1:0] rq_bank;
  wire [`LH_RQ_DEPTH-1:0] rq_free;
  wire rq_eligible_any;
  wire rq_aged_any;
  wire [`LH_RQ_IDX_W:0] rq_act_hits;

  lh_sched_rq u_rq (
      .clk(queue_clk),
      .rst_n(rst_n),
      .cfg_age_cap(cfg_age_cap),
      .insert(rq_insert),
      .insert_port(rd_insert_port),
      .insert_scrub(scrub_rd_take),
      .insert_req(rq_insert_req),
      .insert_hit(rq_insert_hit),
      .insert_wdep_valid(rd_wdep_valid),
      .insert_wdep_idx(rd_wdep_idx),
      .share_fill(share_fill),
      .share_fill_port(share_fill_port),
      .share_fill_bank(share_fill_bank),
      .share_free(share_free),
      .share_free_port(share_free_port),
      .share_free_bank(share_free_bank),
      .full(rq_full),
      .empty(rq_empty),
      .port_count(rq_port_count),
      .cmd0(cmd0_reg),
      .cmd1(cmd1_reg),
      .cas_allowed(rd_allowed),
      .act_allowed(demand_act_allowed & ~owed_bank),
      .rank_prefer(rank_prefer),
      .last_group(last_group),
      .release_valid(release_valid),
      .release_idx(release_idx),
      .cas_take(rq_take),
      .cas_found(rq_cas_found),
      .cas_addr(rq_cas_addr),
      .cas_port(rq_cas_port),
      .cas_slot(rq_cas_slot),
      .cas_aged(rq_cas_aged),
      .cas_scrub(rq_cas_scrub),
      .act_found(rq_act_found),
      .act_addr(rq_act_addr),
      .act_port(rq_act_port),
      .entry_valid(rq_valid),
      .entry_hit(rq_hit),
      .entry_aged(rq_aged),
      .entry_bank(rq_bank),
      .entry_free(rq_free),
      .rank_waiting(rq_rank_waiting),
      .act_row_hits(rq_act_hits),
      .eligible_any(rq_eligible_any),
      .aged_any(rq_aged_any)
  );

  // banks with a queued read miss, which an aged write miss lets take the ACT first
  reg [BANKS-1:0] read_miss_reg;
  reg [BANKS-1:0] read_miss_next;
  integer e;

  always @(*) begin
    read_miss_next = {BANKS{1'b0}};
    for (e = 0; e < `LH_RQ_DEPTH; e = e + 1) begin
      read_miss_next = read_miss_next |
          ({{(BANKS - 1) {1'b0}}, rq_valid[e] & ~rq_hit[e]} << rq_bank[e*BANK_IDX_W+:BANK_IDX_W]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_miss_reg <= {BANKS{1'b0}};
    end else begin
      read_miss_reg <= read_miss_next;
    end
  end

  // port reads leaving the queue, for the insertion stage's bank counts
  assign port_rd_take = rq_take & ~rq_cas_scrub;
  assign port_rd_take_port = rq_cas_port;
  assign port_rd_take_bank = rq_cas_addr[`LH_A_BANK+:BANK_IDX_W];

  wire wr_cas_found;
  wire [`LH_A_W-1:0] wr_cas_addr;
  wire merge_found;
  wire [`LH_A_W-1:0] merge_addr;
  wire [`LH_WQ_IDX_W-1:0] merge_idx;
  wire merge_aged;
  wire merge_urgent;
  wire wq_act_found;
  wire wq_act_urgent;
  wire [`LH_A_W-1:0] wq_act_addr;
  wire [1:0] wq_act_port;
  wire [`LH_WQ_DEPTH-1:0] wq_valid;
  wire [`LH_WQ_DEPTH-1:0] wq_hit;
  wire [`LH_WQ_DEPTH-1:0] wq_aged;
  wire [`LH_WQ_DEPTH*BANK_IDX_W-1:0] wq_bank;
  wire [`LH_WQ_DEPTH-1:0] wq_read;
  wire [`LH_WQ_DEPTH-1:0] wq_wdep;
  wire merge_line_free;
  wire wq_eligible_any;
  wire wq_urgent_any;
  wire wq_aged_any;
  wire aged_miss_force;
  wire aged_hit_any;
  wire aged_cas_any;
  wire run_live;
  wire defer_any;
  wire defer_expired;
  wire run_start;
  wire run_hold;
  wire merge_hold;
  wire merge_any;
  wire wq_insert_hit;
  wire [`LH_WQ_IDX_W:0] wq_act_hits;

  lh_sched_wq u_wq (
      .clk(queue_clk),
      .rst_n(rst_n),
      .cfg_age_cap(cfg_age_cap),
      .insert(wq_insert),
      .insert_port(wr_insert_port),
      .insert_scrub(scrub_wr_insert),
      .insert_req(wq_insert_req),
      .scrub_addr(scrub_wr_addr),
      .scrub_match(scrub_wr_queued),
      .scrub_data(scrub_wr_data),
      .rd_insert(rq_insert),
      .rd_insert_addr(rq_insert_req[`LH_RQ_ADDR+:`LH_A_W]),
      .rd_wdep_valid(rd_wdep_valid),
      .rd_wdep_idx(rd_wdep_idx),
      .wr_data_valid(wr_data_valid),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .full(wq_full),
      .empty(wq_empty),
      .count(wq_count),
      .port_count(wq_port_count),
      .cmd0(cmd0_reg),
      .cmd0_mit(cmd0_mit_reg),
      .cmd1(cmd1_reg),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .wr_allowed(wr_allowed),
      .rd_allowed(rd_allowed),
      .act_allowed(demand_act_allowed),
      .act_reserved(act_reserved),
      .read_claim(hold_wr),
      .wr_blocked(wr_blocked),
      .read_wait(read_miss_reg),
      .defer_expired(defer_expired),
      .write_mode(write_mode),
      .rank_prefer(rank_prefer),
      .last_group(last_group),
      .wr_take(wr_take),
      .merge_take(merge_take),
      .run_start(run_start),
      .run_hold(run_hold),
      .wr_found(wr_cas_found),
      .wr_addr(wr_cas_addr),
      .merge_found(merge_found),
      .merge_addr(merge_addr),
      .merge_idx(merge_idx),
      .merge_aged(merge_aged),
      .merge_urgent(merge_urgent),
      .act_found(wq_act_found),
      .act_urgent(wq_act_urgent),
      .act_addr(wq_act_addr),
      .act_port(wq_act_port),
      .entry_valid(wq_valid),
      .entry_hit(wq_hit),
      .entry_aged(wq_aged),
      .entry_bank(wq_bank),
      .entry_read(wq_read),
      .entry_wdep(wq_wdep),
      .merge_line_free(merge_line_free),
      .rank_waiting(wq_rank_waiting),
      .insert_row_hit(wq_insert_hit),
      .act_row_hits(wq_act_hits),
      .eligible_any(wq_eligible_any),
      .urgent_any(wq_urgent_any),
      .aged_any(wq_aged_any),
      .aged_miss_force(aged_miss_force),
      .aged_hit_any(aged_hit_any),
      .aged_cas_any(aged_cas_any),
      .run_live(run_live),
      .defer_any(defer_any),
      .owed_bank(owed_bank),
      .merge_hold(merge_hold),
      .merge_any(merge_any),
      .release_valid(release_valid),
      .release_idx(release_idx),
      .merge_valid(merge_valid),
      .merge_slot(merge_slot),
      .merge_data(merge_data),
      .merge_err(merge_err),
      .wr_line_valid(wr_line_valid),
      .wr_line(wr_line),
      .wdone_valid(wdone_valid),
      .wdone_port(wdone_port),
      .wdone_tag(wdone_tag),
      .wdone_err(wdone_err)
  );

  // pickers
  wire [`LH_CMD_W-1:0] row_cmd;
  wire row_mit;
  wire [1:0] row_port;
  wire [`LH_CMD_W-1:0] col_cmd;
  wire [`LH_RT_W-1:0] col_tag;
  wire [BANKS-1:0] keep_open;
  wire [BANKS-1:0] predict_open;

  lh_sched_row u_row (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .cfg_page_policy(cfg_page_policy),
      .cfg_page_idle_close(cfg_page_idle_close),
      .write_mode(write_mode),
      .rq_valid(rq_valid),
      .rq_hit(rq_hit),
      .rq_aged(rq_aged),
      .rq_bank(rq_bank),
      .wq_valid(wq_valid),
      .wq_hit(wq_hit),
      .wq_aged(wq_aged),
      .wq_bank(wq_bank),
      .wq_read(wq_read),
      .rq_free(rq_free),
      .wq_wdep(wq_wdep),
      .merge_line_free(merge_line_free),
      .rq_insert(rq_insert),
      .rq_insert_hit(rq_insert_hit),
      .rq_insert_bank(rq_insert_req[`LH_RQ_ADDR+`LH_A_BANK+:BANK_IDX_W]),
      .wq_insert(wq_insert),
      .wq_insert_hit(wq_insert_hit),
      .wq_insert_bank(wq_insert_req[`LH_WQ_ADDR+`LH_A_BANK+:BANK_IDX_W]),
      .rq_act_hits(rq_act_hits),
      .wq_act_hits(wq_act_hits),
      .col_take(col_take_reg),
      .rq_act_found(rq_act_found),
      .rq_act_addr(rq_act_addr),
      .rq_act_port(rq_act_port),
      .wq_act_found(wq_act_found),
      .wq_act_urgent(wq_act_urgent),
      .wq_act_addr(wq_act_addr),
      .wq_act_port(wq_act_port),
      .mit_valid(mit_valid),
      .mit_cmd(mit_cmd),
      .mit_port(mit_port),
      .pm_valid(pm_valid),
      .pm_cmd(pm_cmd),
      .rank_close(rank_close),
      .bank_busy(bank_busy),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .act_ok(row_act_ok),
      .pre_ok(row_pre_ok),
      .preab_ok(row_preab_ok),
      .refab_ok(row_refab_ok),
      .refsb_ok(row_refsb_ok),
      .ref_due(ref_due),
      .ref_urgent(ref_urgent),
      .ref_pull_ok(ref_pull_ok),
      .ref_sb(ref_sb),
      .ref_sb_bank(ref_sb_bank),
      .cmd0(cmd0_reg),
      .cmd0_mit(cmd0_mit_reg),
      .cmd1(cmd1_reg),
      .row_cmd(row_cmd),
      .row_mit(row_mit),
      .row_port(row_port),
      .pm_take(pm_take),
      .closing_rd(closing_rd),
      .closing_wr(closing_wr),
      .hold_rd(hold_rd),
      .hold_wr(hold_wr),
      .rank_closing(rank_closing),
      .act_allowed(act_allowed),
      .keep_open(keep_open),
      .predict_open(predict_open),
      .bank_work(bank_work)
  );

  lh_sched_col u_col (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .cfg_wm_high(cfg_wm_high),
      .cfg_wm_low(cfg_wm_low),
      .cfg_rank_run(cfg_rank_run),
      .cfg_page_policy(cfg_page_policy),
      .rq_found(rq_cas_found),
      .rq_addr(rq_cas_addr),
      .rq_port(rq_cas_port),
      .rq_slot(rq_cas_slot),
      .rq_aged(rq_cas_aged),
      .rq_eligible_any(rq_eligible_any),
      .rq_aged_any(rq_aged_any),
      .wr_found(wr_cas_found),
      .wr_addr(wr_cas_addr),
      .merge_found(merge_found),
      .merge_addr(merge_addr),
      .merge_idx(merge_idx),
      .merge_aged(merge_aged),
      .merge_urgent(merge_urgent),
      .wq_count(wq_count),
      .wq_eligible_any(wq_eligible_any),
      .wq_urgent_any(wq_urgent_any),
      .wq_aged_any(wq_aged_any),
      .aged_miss_force(aged_miss_force),
      .aged_hit_any(aged_hit_any),
      .aged_cas_any(aged_cas_any),
      .run_live(run_live),
      .defer_any(defer_any),
      .merge_hold(merge_hold),
      .merge_any(merge_any),
      .rq_rank_waiting(rq_rank_waiting),
      .wq_rank_waiting(wq_rank_waiting),
      .keep_open(keep_open),
      .predict_open(predict_open),
      .hold_rd(hold_rd),
      .hold_wr(hold_wr),
      .col_cmd(col_cmd),
      .col_tag(col_tag),
      .rq_take(rq_take),
      .wr_take(wr_take),
      .merge_take(merge_take),
      .run_start(run_start),
      .run_hold(run_hold),
      .defer_expired(defer_expired),
      .write_mode(write_mode),
      .rank_prefer(rank_prefer),
      .rank_hold(rank_hold),
      .last_group(last_group)
  );

  // a scrub read has port and slot zero, so its tag is the demand tag with the scrub kind
  wire [`LH_RT_W-1:0] scrub_tag = {`LH_RT_KIND_SCRUB, {(`LH_RT_KIND) {1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd0_reg <= {`LH_CMD_W{1'b0}};
      cmd0_mit_reg <= 1'b0;
      cmd0_port_reg <= 2'd0;
      cmd1_reg <= {`LH_CMD_W{1'b0}};
      rd_tag_reg <= {`LH_RT_W{1'b0}};
      col_take_reg <= 1'b0;
    end else begin
      cmd0_reg <= row_cmd;
      cmd0_mit_reg <= row_mit;
      cmd0_port_reg <= row_port;
      cmd1_reg <= col_cmd;
      rd_tag_reg <= col_tag | ((rq_take && rq_cas_scrub) ? scrub_tag : {`LH_RT_W{1'b0}});
      col_take_reg <= rq_take | wr_take;
    end
  end

  assign cmd0 = cmd0_reg;
  assign cmd0_mit = cmd0_mit_reg;
  assign cmd0_port = cmd0_port_reg;
  assign cmd1 = cmd1_reg;
  assign rd_tag = rd_tag_reg;
  assign idle = rq_empty & wq_empty & hold_empty;

endmodule
