`include "lh_defs.vh"

module m053_miter (
    input wire clk,
    input wire rst_n,
    input wire run,
    input wire [1:0] rate,
    input wire [15:0] cfg_t_refi,
    input wire [15:0] cfg_t_refi2,
    input wire cfg_ref_fgr,
    input wire cfg_ref_sb_en,
    input wire [3:0] cfg_ref_postpone,
    input wire [3:0] cfg_ref_pullin,
    input wire cfg_timing_epoch,
    input wire [15:0] cfg_rh_window,
    input wire [`LH_RANKS-1:0] ref_issue,
    input wire [`LH_RANKS-1:0] ref_stop
);

  wire [`LH_RANKS-1:0] gold_ref_due;
  wire [`LH_RANKS-1:0] gate_ref_due;
  wire [`LH_RANKS-1:0] gold_ref_urgent;
  wire [`LH_RANKS-1:0] gate_ref_urgent;
  wire [`LH_RANKS-1:0] gold_ref_pull_ok;
  wire [`LH_RANKS-1:0] gate_ref_pull_ok;
  wire [`LH_RANKS-1:0] gold_ref_sb;
  wire [`LH_RANKS-1:0] gate_ref_sb;
  wire [2*`LH_RANKS-1:0] gold_ref_sb_bank;
  wire [2*`LH_RANKS-1:0] gate_ref_sb_bank;
  wire [`LH_RANKS-1:0] gold_window_tick;
  wire [`LH_RANKS-1:0] gate_window_tick;

  lh_ref u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .rate(rate),
      .cfg_t_refi(cfg_t_refi),
      .cfg_t_refi2(cfg_t_refi2),
      .cfg_ref_fgr(cfg_ref_fgr),
      .cfg_ref_sb_en(cfg_ref_sb_en),
      .cfg_ref_postpone(cfg_ref_postpone),
      .cfg_ref_pullin(cfg_ref_pullin),
      .cfg_timing_epoch(cfg_timing_epoch),
      .cfg_rh_window(cfg_rh_window),
      .ref_issue(ref_issue),
      .ref_stop(ref_stop),
      .ref_due(gold_ref_due),
      .ref_urgent(gold_ref_urgent),
      .ref_pull_ok(gold_ref_pull_ok),
      .ref_sb(gold_ref_sb),
      .ref_sb_bank(gold_ref_sb_bank),
      .window_tick(gold_window_tick)
  );

  lh_ref_mutant u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .rate(rate),
      .cfg_t_refi(cfg_t_refi),
      .cfg_t_refi2(cfg_t_refi2),
      .cfg_ref_fgr(cfg_ref_fgr),
      .cfg_ref_sb_en(cfg_ref_sb_en),
      .cfg_ref_postpone(cfg_ref_postpone),
      .cfg_ref_pullin(cfg_ref_pullin),
      .cfg_timing_epoch(cfg_timing_epoch),
      .cfg_rh_window(cfg_rh_window),
      .ref_issue(ref_issue),
      .ref_stop(ref_stop),
      .ref_due(gate_ref_due),
      .ref_urgent(gate_ref_urgent),
      .ref_pull_ok(gate_ref_pull_ok),
      .ref_sb(gate_ref_sb),
      .ref_sb_bank(gate_ref_sb_bank),
      .window_tick(gate_window_tick)
  );

  // bounded check from a reset cycle at step 0, state compared at STEPS
  localparam STEPS = 2;

  reg [1:0] step = 2'd0;
  reg run_since_reset = 1'b1;
  reg reset_last = 1'b0;

  always @(posedge clk) begin
    if (step != STEPS) step <= step + 2'd1;
    if ((step != 2'd0) && !rst_n) run_since_reset <= 1'b0;
    reset_last <= !rst_n;
  end

  // run is the registered init done of lh_phy, which shares this reset, so it is low in the
  // first cycle after every reset
  always @(*) begin
    if (step == 2'd0) assume (!rst_n);
    if (reset_last) assume (!run);
    if (step != 2'd0)
      assert ({gold_ref_due, gold_ref_urgent, gold_ref_pull_ok, gold_ref_sb, gold_ref_sb_bank, gold_window_tick} ==
              {gate_ref_due, gate_ref_urgent, gate_ref_pull_ok, gate_ref_sb, gate_ref_sb_bank, gate_window_tick});
  end

  // every register of lh_ref
  wire [`LH_RANKS-1:0] same_rank;

  genvar gr;
  generate
    for (gr = 0; gr < `LH_RANKS; gr = gr + 1) begin : g_rank
      assign same_rank[gr] = (u_gold.g_rank[gr].fgr_chosen_reg == u_gate.g_rank[gr].fgr_chosen_reg) &&
          (u_gold.g_rank[gr].sb_chosen_reg == u_gate.g_rank[gr].sb_chosen_reg) &&
          (u_gold.g_rank[gr].set_open_reg == u_gate.g_rank[gr].set_open_reg) &&
          (u_gold.g_rank[gr].interval_reg == u_gate.g_rank[gr].interval_reg) &&
          (u_gold.g_rank[gr].timer_reg == u_gate.g_rank[gr].timer_reg) &&
          (u_gold.g_rank[gr].balance_reg == u_gate.g_rank[gr].balance_reg) &&
          (u_gold.g_rank[gr].sb_bank_reg == u_gate.g_rank[gr].sb_bank_reg) &&
          (u_gold.g_rank[gr].window_count_reg == u_gate.g_rank[gr].window_count_reg) &&
          (u_gold.g_rank[gr].window_tick_reg == u_gate.g_rank[gr].window_tick_reg);
    end
  endgenerate

  wire same_state = (u_gold.rate_history_reg == u_gate.rate_history_reg) && &same_rank;

  always @(*) begin
    if ((step == STEPS) && run_since_reset) assert (same_state);
  end

endmodule
