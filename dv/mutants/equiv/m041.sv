`include "lh_defs.vh"

module m041_miter #(
    parameter RANKS = `LH_RANKS,
    parameter BANKS = `LH_RANKS * `LH_BANKS,
    parameter RQ_DEPTH = `LH_RQ_DEPTH,
    parameter WQ_DEPTH = `LH_WQ_DEPTH,
    parameter BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2
) (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire [1:0] cfg_page_policy,
    input wire [15:0] cfg_page_idle_close,
    input wire write_mode,
    input wire [RQ_DEPTH-1:0] rq_valid,
    input wire [RQ_DEPTH-1:0] rq_hit,
    input wire [RQ_DEPTH-1:0] rq_aged,
    input wire [RQ_DEPTH*BANK_IDX_W-1:0] rq_bank,
    input wire [WQ_DEPTH-1:0] wq_valid,
    input wire [WQ_DEPTH-1:0] wq_hit,
    input wire [WQ_DEPTH-1:0] wq_aged,
    input wire [WQ_DEPTH*BANK_IDX_W-1:0] wq_bank,
    input wire [WQ_DEPTH-1:0] wq_read,
    input wire [RQ_DEPTH-1:0] rq_free,
    input wire [WQ_DEPTH-1:0] wq_wdep,
    input wire merge_line_free,
    input wire rq_insert,
    input wire rq_insert_hit,
    input wire [BANK_IDX_W-1:0] rq_insert_bank,
    input wire wq_insert,
    input wire wq_insert_hit,
    input wire [BANK_IDX_W-1:0] wq_insert_bank,
    input wire [`LH_RQ_IDX_W:0] rq_act_hits,
    input wire [`LH_WQ_IDX_W:0] wq_act_hits,
    input wire col_take,
    input wire rq_act_found,
    input wire [`LH_A_W-1:0] rq_act_addr,
    input wire [1:0] rq_act_port,
    input wire wq_act_found,
    input wire wq_act_urgent,
    input wire [`LH_A_W-1:0] wq_act_addr,
    input wire [1:0] wq_act_port,
    input wire mit_valid,
    input wire [`LH_CMD_W-1:0] mit_cmd,
    input wire [1:0] mit_port,
    input wire pm_valid,
    input wire [`LH_CMD_W-1:0] pm_cmd,
    input wire [RANKS-1:0] rank_close,
    input wire [BANKS-1:0] bank_busy,
    input wire [BANKS-1:0] bank_open,
    input wire [BANKS*`LH_ROW_W-1:0] bank_row,
    input wire [BANKS-1:0] act_ok,
    input wire [BANKS-1:0] pre_ok,
    input wire [RANKS-1:0] preab_ok,
    input wire [RANKS-1:0] refab_ok,
    input wire [RANKS*4-1:0] refsb_ok,
    input wire [RANKS-1:0] ref_due,
    input wire [RANKS-1:0] ref_urgent,
    input wire [RANKS-1:0] ref_pull_ok,
    input wire [RANKS-1:0] ref_sb,
    input wire [RANKS*2-1:0] ref_sb_bank,
    input wire [`LH_CMD_W-1:0] cmd0,
    input wire cmd0_mit,
    input wire [`LH_CMD_W-1:0] cmd1
);

  wire [`LH_CMD_W-1:0] gold_row_cmd;
  wire [`LH_CMD_W-1:0] gate_row_cmd;
  wire gold_row_mit;
  wire gate_row_mit;
  wire [1:0] gold_row_port;
  wire [1:0] gate_row_port;
  wire gold_pm_take;
  wire gate_pm_take;
  wire [BANKS-1:0] gold_closing_rd;
  wire [BANKS-1:0] gate_closing_rd;
  wire [BANKS-1:0] gold_closing_wr;
  wire [BANKS-1:0] gate_closing_wr;
  wire [BANKS-1:0] gold_hold_rd;
  wire [BANKS-1:0] gate_hold_rd;
  wire [BANKS-1:0] gold_hold_wr;
  wire [BANKS-1:0] gate_hold_wr;
  wire [RANKS-1:0] gold_rank_closing;
  wire [RANKS-1:0] gate_rank_closing;
  wire [BANKS-1:0] gold_act_allowed;
  wire [BANKS-1:0] gate_act_allowed;
  wire [BANKS-1:0] gold_keep_open;
  wire [BANKS-1:0] gate_keep_open;
  wire [BANKS-1:0] gold_predict_open;
  wire [BANKS-1:0] gate_predict_open;
  wire [BANKS-1:0] gold_bank_work;
  wire [BANKS-1:0] gate_bank_work;

  lh_sched_row u_gold (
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
      .rq_insert_bank(rq_insert_bank),
      .wq_insert(wq_insert),
      .wq_insert_hit(wq_insert_hit),
      .wq_insert_bank(wq_insert_bank),
      .rq_act_hits(rq_act_hits),
      .wq_act_hits(wq_act_hits),
      .col_take(col_take),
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
      .act_ok(act_ok),
      .pre_ok(pre_ok),
      .preab_ok(preab_ok),
      .refab_ok(refab_ok),
      .refsb_ok(refsb_ok),
      .ref_due(ref_due),
      .ref_urgent(ref_urgent),
      .ref_pull_ok(ref_pull_ok),
      .ref_sb(ref_sb),
      .ref_sb_bank(ref_sb_bank),
      .cmd0(cmd0),
      .cmd0_mit(cmd0_mit),
      .cmd1(cmd1),
      .row_cmd(gold_row_cmd),
      .row_mit(gold_row_mit),
      .row_port(gold_row_port),
      .pm_take(gold_pm_take),
      .closing_rd(gold_closing_rd),
      .closing_wr(gold_closing_wr),
      .hold_rd(gold_hold_rd),
      .hold_wr(gold_hold_wr),
      .rank_closing(gold_rank_closing),
      .act_allowed(gold_act_allowed),
      .keep_open(gold_keep_open),
      .predict_open(gold_predict_open),
      .bank_work(gold_bank_work)
  );

  lh_sched_row_mutant u_gate (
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
      .rq_insert_bank(rq_insert_bank),
      .wq_insert(wq_insert),
      .wq_insert_hit(wq_insert_hit),
      .wq_insert_bank(wq_insert_bank),
      .rq_act_hits(rq_act_hits),
      .wq_act_hits(wq_act_hits),
      .col_take(col_take),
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
      .act_ok(act_ok),
      .pre_ok(pre_ok),
      .preab_ok(preab_ok),
      .refab_ok(refab_ok),
      .refsb_ok(refsb_ok),
      .ref_due(ref_due),
      .ref_urgent(ref_urgent),
      .ref_pull_ok(ref_pull_ok),
      .ref_sb(ref_sb),
      .ref_sb_bank(ref_sb_bank),
      .cmd0(cmd0),
      .cmd0_mit(cmd0_mit),
      .cmd1(cmd1),
      .row_cmd(gate_row_cmd),
      .row_mit(gate_row_mit),
      .row_port(gate_row_port),
      .pm_take(gate_pm_take),
      .closing_rd(gate_closing_rd),
      .closing_wr(gate_closing_wr),
      .hold_rd(gate_hold_rd),
      .hold_wr(gate_hold_wr),
      .rank_closing(gate_rank_closing),
      .act_allowed(gate_act_allowed),
      .keep_open(gate_keep_open),
      .predict_open(gate_predict_open),
      .bank_work(gate_bank_work)
  );

  // both copies start from reset
  reg reset_seen = 1'b0;
  reg after_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    after_reset <= !rst_n;
  end

  // lh_sched resets its issue register to a NOP, so no PRE follows a reset cycle
  always @(*) begin
    if (after_reset) assume (cmd0[`LH_C_OP+:4] != `LH_OP_PRE);
    if (reset_seen)
      assert ({gold_row_cmd, gold_row_mit, gold_row_port, gold_pm_take, gold_closing_rd, gold_closing_wr, gold_hold_rd, gold_hold_wr, gold_rank_closing, gold_act_allowed, gold_keep_open, gold_predict_open, gold_bank_work} == {gate_row_cmd, gate_row_mit, gate_row_port, gate_pm_take, gate_closing_rd, gate_closing_wr, gate_hold_rd, gate_hold_wr, gate_rank_closing, gate_act_allowed, gate_keep_open, gate_predict_open, gate_bank_work});
  end

endmodule
