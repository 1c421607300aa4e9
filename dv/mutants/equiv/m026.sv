`include "lh_defs.vh"

module m026_miter #(
    parameter BANKS = `LH_RANKS * `LH_BANKS
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      run,
    input wire [5:0]                cfg_wm_high,
    input wire [5:0]                cfg_wm_low,
    input wire [7:0]                cfg_rank_run,
    input wire [1:0]                cfg_page_policy,
    input wire                      rq_found,
    input wire [`LH_A_W-1:0]        rq_addr,
    input wire [1:0]                rq_port,
    input wire [`LH_ROB_SLOT_W-1:0] rq_slot,
    input wire                      rq_aged,
    input wire                      rq_eligible_any,
    input wire                      rq_aged_any,
    input wire                      wr_found,
    input wire [`LH_A_W-1:0]        wr_addr,
    input wire                      merge_found,
    input wire [`LH_A_W-1:0]        merge_addr,
    input wire [`LH_WQ_IDX_W-1:0]   merge_idx,
    input wire                      merge_aged,
    input wire                      merge_urgent,
    input wire [`LH_WQ_IDX_W:0]     wq_count,
    input wire                      wq_eligible_any,
    input wire                      wq_urgent_any,
    input wire                      wq_aged_any,
    input wire                      aged_miss_force,
    input wire                      aged_hit_any,
    input wire                      aged_cas_any,
    input wire                      run_live,
    input wire                      defer_any,
    input wire                      merge_hold,
    input wire                      merge_any,
    input wire [1:0]                rq_rank_waiting,
    input wire [1:0]                wq_rank_waiting,
    input wire [BANKS-1:0]          keep_open,
    input wire [BANKS-1:0]          predict_open,
    input wire [BANKS-1:0]          hold_rd,
    input wire [BANKS-1:0]          hold_wr
);

  wire [`LH_CMD_W-1:0] gold_cmd;
  wire [`LH_CMD_W-1:0] gate_cmd;
  wire [`LH_RT_W-1:0] gold_tag;
  wire [`LH_RT_W-1:0] gate_tag;
  wire [13:0] gold_flags;
  wire [13:0] gate_flags;

  lh_sched_col u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .cfg_wm_high(cfg_wm_high),
      .cfg_wm_low(cfg_wm_low),
      .cfg_rank_run(cfg_rank_run),
      .cfg_page_policy(cfg_page_policy),
      .rq_found(rq_found),
      .rq_addr(rq_addr),
      .rq_port(rq_port),
      .rq_slot(rq_slot),
      .rq_aged(rq_aged),
      .rq_eligible_any(rq_eligible_any),
      .rq_aged_any(rq_aged_any),
      .wr_found(wr_found),
      .wr_addr(wr_addr),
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
      .col_cmd(gold_cmd),
      .col_tag(gold_tag),
      .rq_take(gold_flags[0]),
      .wr_take(gold_flags[1]),
      .merge_take(gold_flags[2]),
      .run_start(gold_flags[11]),
      .run_hold(gold_flags[12]),
      .defer_expired(gold_flags[13]),
      .write_mode(gold_flags[3]),
      .rank_prefer(gold_flags[4]),
      .rank_hold(gold_flags[6:5]),
      .last_group(gold_flags[10:7])
  );

  lh_sched_col_mutant u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .cfg_wm_high(cfg_wm_high),
      .cfg_wm_low(cfg_wm_low),
      .cfg_rank_run(cfg_rank_run),
      .cfg_page_policy(cfg_page_policy),
      .rq_found(rq_found),
      .rq_addr(rq_addr),
      .rq_port(rq_port),
      .rq_slot(rq_slot),
      .rq_aged(rq_aged),
      .rq_eligible_any(rq_eligible_any),
      .rq_aged_any(rq_aged_any),
      .wr_found(wr_found),
      .wr_addr(wr_addr),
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
      .col_cmd(gate_cmd),
      .col_tag(gate_tag),
      .rq_take(gate_flags[0]),
      .wr_take(gate_flags[1]),
      .merge_take(gate_flags[2]),
      .run_start(gate_flags[11]),
      .run_hold(gate_flags[12]),
      .defer_expired(gate_flags[13]),
      .write_mode(gate_flags[3]),
      .rank_prefer(gate_flags[4]),
      .rank_hold(gate_flags[6:5]),
      .last_group(gate_flags[10:7])
  );

  // both copies start from reset
  reg reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // the queues take no entry until init done, which does not fall again
  always @(*) begin
    if (!run) assume (!rq_found && !merge_found && !wr_found && !aged_miss_force && !aged_hit_any && !aged_cas_any
        && !run_live && !defer_any);
    if (reset_seen) assert ({gold_cmd, gold_tag, gold_flags} == {gate_cmd, gate_tag, gate_flags});
  end

endmodule
