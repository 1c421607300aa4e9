`include "lh_defs.vh"

module lh_sched_col_formal (
    input wire                           clk,
    input wire [                    5:0] wm_high_in,
    input wire [                    5:0] wm_low_in,
    input wire [                    7:0] rank_run_in,
    input wire [                    1:0] page_in,
    input wire                           rq_found_in,
    input wire [            `LH_A_W-1:0] rq_addr_in,
    input wire [                    1:0] rq_port_in,
    input wire [     `LH_ROB_SLOT_W-1:0] rq_slot_in,
    input wire                           rq_aged_in,
    input wire                           rq_eligible_any_in,
    input wire                           rq_aged_any_in,
    input wire                           wr_found_in,
    input wire [            `LH_A_W-1:0] wr_addr_in,
    input wire                           merge_found_in,
    input wire [            `LH_A_W-1:0] merge_addr_in,
    input wire [       `LH_WQ_IDX_W-1:0] merge_idx_in,
    input wire                           merge_aged_in,
    input wire                           merge_urgent_in,
    input wire [         `LH_WQ_IDX_W:0] wq_count_in,
    input wire                           wq_eligible_any_in,
    input wire                           wq_urgent_any_in,
    input wire                           wq_aged_any_in,
    input wire                           aged_miss_force_in,
    input wire                           aged_hit_any_in,
    input wire                           aged_cas_any_in,
    input wire                           run_live_in,
    input wire                           defer_any_in,
    input wire                           merge_hold_in,
    input wire                           merge_any_in,
    input wire [                    1:0] rq_rank_waiting_in,
    input wire [                    1:0] wq_rank_waiting_in,
    input wire [`LH_RANKS*`LH_BANKS-1:0] keep_open_in,
    input wire [`LH_RANKS*`LH_BANKS-1:0] predict_open_in,
    input wire [`LH_RANKS*`LH_BANKS-1:0] hold_rd_in,
    input wire [`LH_RANKS*`LH_BANKS-1:0] hold_wr_in
);

  localparam BANKS = `LH_RANKS * `LH_BANKS;

  // largest RANK_RUN of the proof
  localparam [7:0] RUN_MAX = 8'd4;

  reg rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // configuration taken in reset and held
  reg [5:0] wm_high;
  reg [5:0] wm_low;
  reg [7:0] rank_run;
  reg [1:0] page_policy;

  always @(posedge clk) begin
    if (!rst_n) begin
      wm_high <= wm_high_in;
      wm_low <= wm_low_in;
      rank_run <= rank_run_in;
      page_policy <= page_in;
    end
  end

  // the read pick is aged only when an aged read is eligible, and a pick implies an eligible entry
  always @* begin
    assume (rank_run >= 8'd1 && rank_run <= RUN_MAX);
    if (rq_found_in) assume (rq_eligible_any_in);
    if (rq_found_in && rq_aged_in) assume (rq_aged_any_in);
    if (rq_aged_any_in) assume (rq_eligible_any_in);
    if (wq_aged_any_in || wq_urgent_any_in) assume (wq_eligible_any_in);
    if (merge_found_in) assume (merge_any_in);
    if (aged_miss_force_in || aged_hit_any_in) assume (wq_aged_any_in);
    if (aged_cas_any_in) assume (aged_hit_any_in && wr_found_in);
  end

  wire [`LH_CMD_W-1:0] col_cmd;
  wire [`LH_RT_W-1:0] col_tag;
  wire rq_take;
  wire wr_take;
  wire merge_take;
  wire run_start;
  wire run_hold;
  wire defer_expired;
  wire write_mode;
  wire rank_prefer;
  wire [1:0] rank_hold;
  wire [3:0] last_group;

  lh_sched_col u_col (
      .clk(clk),
      .rst_n(rst_n),
      .run(rst_n),
      .cfg_wm_high(wm_high),
      .cfg_wm_low(wm_low),
      .cfg_rank_run(rank_run),
      .cfg_page_policy(page_policy),
      .rq_found(rq_found_in),
      .rq_addr(rq_addr_in),
      .rq_port(rq_port_in),
      .rq_slot(rq_slot_in),
      .rq_aged(rq_aged_in),
      .rq_eligible_any(rq_eligible_any_in),
      .rq_aged_any(rq_aged_any_in),
      .wr_found(wr_found_in),
      .wr_addr(wr_addr_in),
      .merge_found(merge_found_in),
      .merge_addr(merge_addr_in),
      .merge_idx(merge_idx_in),
      .merge_aged(merge_aged_in),
      .merge_urgent(merge_urgent_in),
      .wq_count(wq_count_in),
      .wq_eligible_any(wq_eligible_any_in),
      .wq_urgent_any(wq_urgent_any_in),
      .wq_aged_any(wq_aged_any_in),
      .aged_miss_force(aged_miss_force_in),
      .aged_hit_any(aged_hit_any_in),
      .aged_cas_any(aged_cas_any_in),
      .run_live(run_live_in),
      .defer_any(defer_any_in),
      .merge_hold(merge_hold_in),
      .merge_any(merge_any_in),
      .rq_rank_waiting(rq_rank_waiting_in),
      .wq_rank_waiting(wq_rank_waiting_in),
      .keep_open(keep_open_in),
      .predict_open(predict_open_in),
      .hold_rd(hold_rd_in),
      .hold_wr(hold_wr_in),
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

  // consecutive cycles in which an aged read is ready and no read is taken
  wire aged_ready = rq_found_in && rq_aged_in;
  reg [7:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n || !aged_ready || rq_take) begin
      held_reg <= 8'd0;
    end else if (held_reg != 8'hFF) begin
      held_reg <= held_reg + 8'd1;
    end
  end

  // an aged read that stays ready is taken within RANK_RUN + 1 cycles
  always @* begin
    if (rst_n) begin
      assert (held_reg <= rank_run + 8'd1);
      if (held_reg != 8'd0 && write_mode) assert (u_col.mode_run_reg >= held_reg && u_col.mode_run_reg <= rank_run);
    end
  end

`ifdef COVER
  always @* begin
    if (rst_n) cover (held_reg == rank_run + 8'd1 && rank_run == RUN_MAX);
  end
`endif

endmodule
