`include "lh_defs.vh"

module lh_pm #(
    parameter RANKS = `LH_RANKS
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 run,
    input  wire                 cfg_pd_en,
    input  wire                 cfg_sr_en,
    input  wire [         15:0] cfg_pd_idle,
    input  wire [         23:0] cfg_sr_idle,
    input  wire [          7:0] cfg_t_pd,
    input  wire [          7:0] cfg_t_xp,
    input  wire [          7:0] cfg_t_cpded,
    input  wire [          7:0] cfg_t_csl,
    input  wire [          9:0] cfg_t_xs,
    input  wire [         11:0] cfg_t_xs_dll,
    input  wire [    RANKS-1:0] rank_work,
    input  wire [    RANKS-1:0] mit_work,
    input  wire [    RANKS-1:0] ref_due,
    input  wire [    RANKS-1:0] rank_ready,
    input  wire [`LH_CMD_W-1:0] cmd0,
    input  wire [`LH_CMD_W-1:0] cmd1,
    input  wire                 pm_take,
    input  wire [          3:0] group_busy,
    input  wire [          3:0] group_input,
    output reg                  pm_valid,
    output reg  [`LH_CMD_W-1:0] pm_cmd,
    output wire [    RANKS-1:0] rank_block,
    output wire [    RANKS-1:0] rank_cas_block,
    output wire [    RANKS-1:0] rank_close,
    output wire [    RANKS-1:0] ref_stop,
    output wire                 scrub_pause,
    output wire                 tracker_lost,
    output wire [          3:0] gate_enable,
    output wire [  2*RANKS-1:0] rank_state,
    output wire                 ev_pd_entry,
    output wire                 ev_sr_entry
);

  localparam [1:0] STATE_ACTIVE = 2'd0;
  localparam [1:0] STATE_PD = 2'd1;
  localparam [1:0] STATE_SR = 2'd2;

  // gate groups in enable order: queue, scheduler, tracker, ecc
  localparam GROUP_SCHED = 1;
  localparam GROUP_TRACKER = 2;

  localparam TIMER_W = 12;
  localparam IDLE_W = 16;
  localparam SR_IDLE_W = 24;
  localparam [IDLE_W-1:0] IDLE_MAX = {IDLE_W{1'b1}};
  localparam [SR_IDLE_W-1:0] SR_IDLE_MAX = {SR_IDLE_W{1'b1}};

  integer r;

  // timer loads, a programmed 0 acting as 1
  function [TIMER_W-1:0] load_value;
    input [TIMER_W-1:0] first;
    input [TIMER_W-1:0] second;
    reg [TIMER_W-1:0] larger;
    begin
      larger = (first > second) ? first : second;
      load_value = (larger == {TIMER_W{1'b0}}) ? {TIMER_W{1'b0}} : larger - 1'b1;
    end
  endfunction

  wire [TIMER_W-1:0] load_pde = load_value({4'd0, cfg_t_pd}, {4'd0, cfg_t_cpded});
  wire [TIMER_W-1:0] load_pdx = load_value({4'd0, cfg_t_xp}, {TIMER_W{1'b0}});
  wire [TIMER_W-1:0] load_sre = load_value({4'd0, cfg_t_csl}, {4'd0, cfg_t_cpded});
  wire [TIMER_W-1:0] load_srx = load_value({2'd0, cfg_t_xs}, {TIMER_W{1'b0}});
  wire [TIMER_W-1:0] load_srx_cas = load_value(cfg_t_xs_dll, {TIMER_W{1'b0}});

  reg [1:0] state_reg[0:RANKS-1];
  reg [1:0] state_next[0:RANKS-1];
  reg [TIMER_W-1:0] hold_reg[0:RANKS-1];
  reg [TIMER_W-1:0] hold_next[0:RANKS-1];
  reg [TIMER_W-1:0] cas_hold_reg[0:RANKS-1];
  reg [TIMER_W-1:0] cas_hold_next[0:RANKS-1];
  reg [IDLE_W-1:0] idle_reg[0:RANKS-1];
  reg [IDLE_W-1:0] idle_next[0:RANKS-1];
  reg [RANKS-1:0] pd_reached_reg;
  reg [RANKS-1:0] pd_reached_next;
  reg [SR_IDLE_W-1:0] sr_idle_reg;
  reg [SR_IDLE_W-1:0] sr_idle_next;
  reg sr_reached_reg;
  reg sr_reached_next;
  reg [RANKS-1:0] block_reg;
  reg [RANKS-1:0] block_next;
  reg [RANKS-1:0] cas_block_reg;
  reg [RANKS-1:0] cas_block_next;
  reg lost_reg;
  reg pd_entry_reg;
  reg sr_entry_reg;

  // issue register by rank
  wire [3:0] row_op = cmd0[`LH_C_OP+:4];
  wire [3:0] col_op = cmd1[`LH_C_OP+:4];
  wire cmd_fields_unused = ^{cmd0[`LH_C_PHASE+:3], cmd0[`LH_C_BG+:3], cmd0[`LH_C_BANK+:2],
                             cmd0[`LH_C_ROW+:`LH_ROW_W], cmd0[`LH_C_COL+:`LH_COL_W],
                             cmd1[`LH_C_PHASE+:3], cmd1[`LH_C_BG+:3], cmd1[`LH_C_BANK+:2],
                             cmd1[`LH_C_ROW+:`LH_ROW_W], cmd1[`LH_C_COL+:`LH_COL_W]};
  reg [RANKS-1:0] rank_cmd;

  // wake and goals
  wire [RANKS-1:0] wake = rank_work | mit_work | ref_due;
  wire work_any = |(rank_work | mit_work);
  wire sr_goal = run & cfg_sr_en & ~work_any & sr_reached_reg;
  reg [RANKS-1:0] pd_goal;
  reg [RANKS-1:0] enter_ok;
  reg [RANKS-1:0] want_sre;
  reg [RANKS-1:0] want_pde;
  reg [RANKS-1:0] want_pdx;
  reg [RANKS-1:0] want_srx;

  always @(*) begin
    for (r = 0; r < RANKS; r = r + 1) begin
      rank_cmd[r] = ((row_op != `LH_OP_NOP) && (cmd0[`LH_C_RANK] == r[0])) ||
          ((col_op != `LH_OP_NOP) && (cmd1[`LH_C_RANK] == r[0]));
      pd_goal[r] = run & cfg_pd_en & pd_reached_reg[r];
      enter_ok[r] = run && (state_reg[r] == STATE_ACTIVE) && (hold_reg[r] == {TIMER_W{1'b0}}) &&
          rank_ready[r] && !wake[r] && !rank_cmd[r];
      want_sre[r] = enter_ok[r] & sr_goal;
      want_pde[r] = enter_ok[r] & pd_goal[r] & ~sr_goal;
      want_pdx[r] = (state_reg[r] == STATE_PD) && (hold_reg[r] == {TIMER_W{1'b0}}) &&
          (wake[r] || sr_goal || !cfg_pd_en);
      want_srx[r] = (state_reg[r] == STATE_SR) && (hold_reg[r] == {TIMER_W{1'b0}}) && !sr_goal;
    end
  end

  // one request, exits first, then the lowest rank
  reg [3:0] pick_op;
  reg pick_rank;

  always @(*) begin
    pm_valid  = 1'b0;
    pick_op   = `LH_OP_NOP;
    pick_rank = 1'b0;
    for (r = RANKS - 1; r >= 0; r = r - 1) begin
      if (want_sre[r] || want_pde[r]) begin
        pm_valid  = 1'b1;
        pick_op   = want_sre[r] ? `LH_OP_SRE : `LH_OP_PDE;
        pick_rank = r[0];
      end
    end
    for (r = RANKS - 1; r >= 0; r = r - 1) begin
      if (want_pdx[r] || want_srx[r]) begin
        pm_valid  = 1'b1;
        pick_op   = want_srx[r] ? `LH_OP_SRX : `LH_OP_PDX;
        pick_rank = r[0];
      end
    end

    pm_cmd = {`LH_CMD_W{1'b0}};
    pm_cmd[`LH_C_OP+:4] = pick_op;
    pm_cmd[`LH_C_PHASE+:3] = `LH_ROW_PHASE;
    pm_cmd[`LH_C_RANK] = pick_rank & (RANKS > 1);
  end

  wire taken = pm_take & pm_valid;

  // next state, timers and idle counts
  always @(*) begin
    sr_idle_next = sr_idle_reg;
    if (!run || work_any) begin
      sr_idle_next = {SR_IDLE_W{1'b0}};
    end else if (sr_idle_reg != SR_IDLE_MAX) begin
      sr_idle_next = sr_idle_reg + 1'b1;
    end
    sr_reached_next = (sr_idle_next >= cfg_sr_idle);

    for (r = 0; r < RANKS; r = r + 1) begin
      state_next[r] = state_reg[r];
      hold_next[r] = (hold_reg[r] == {TIMER_W{1'b0}}) ? hold_reg[r] : hold_reg[r] - 1'b1;
      cas_hold_next[r] = (cas_hold_reg[r] == {TIMER_W{1'b0}}) ? cas_hold_reg[r] :
          cas_hold_reg[r] - 1'b1;
      if (taken && (pick_rank == r[0])) begin
        case (pick_op)
          `LH_OP_PDE: begin
            state_next[r] = STATE_PD;
            hold_next[r]  = load_pde;
          end
          `LH_OP_PDX: begin
            state_next[r] = STATE_ACTIVE;
            hold_next[r]  = load_pdx;
          end
          `LH_OP_SRE: begin
            state_next[r] = STATE_SR;
            hold_next[r]  = load_sre;
          end
          default: begin
            state_next[r] = STATE_ACTIVE;
            hold_next[r] = load_srx;
            cas_hold_next[r] = load_srx_cas;
          end
        endcase
      end

      idle_next[r] = idle_reg[r];
      if (!run || wake[r]) begin
        idle_next[r] = {IDLE_W{1'b0}};
      end else if (idle_reg[r] != IDLE_MAX) begin
        idle_next[r] = idle_reg[r] + 1'b1;
      end
      pd_reached_next[r] = (idle_next[r] >= cfg_pd_idle);

      block_next[r] = (state_next[r] != STATE_ACTIVE) || (hold_next[r] != {TIMER_W{1'b0}});
      cas_block_next[r] = block_next[r] || (cas_hold_next[r] != {TIMER_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sr_idle_reg <= {SR_IDLE_W{1'b0}};
      sr_reached_reg <= 1'b0;
      pd_reached_reg <= {RANKS{1'b0}};
      block_reg <= {RANKS{1'b0}};
      cas_block_reg <= {RANKS{1'b0}};
      lost_reg <= 1'b0;
      pd_entry_reg <= 1'b0;
      sr_entry_reg <= 1'b0;
      for (r = 0; r < RANKS; r = r + 1) begin
        state_reg[r] <= STATE_ACTIVE;
        hold_reg[r] <= {TIMER_W{1'b0}};
        cas_hold_reg[r] <= {TIMER_W{1'b0}};
        idle_reg[r] <= {IDLE_W{1'b0}};
      end
    end else begin
      sr_idle_reg <= sr_idle_next;
      sr_reached_reg <= sr_reached_next;
      pd_reached_reg <= pd_reached_next;
      block_reg <= block_next;
      cas_block_reg <= cas_block_next;
      lost_reg <= taken && (pick_op == `LH_OP_SRX);
      pd_entry_reg <= taken && (pick_op == `LH_OP_PDE);
      sr_entry_reg <= taken && (pick_op == `LH_OP_SRE);
      for (r = 0; r < RANKS; r = r + 1) begin
        state_reg[r] <= state_next[r];
        hold_reg[r] <= hold_next[r];
        cas_hold_reg[r] <= cas_hold_next[r];
        idle_reg[r] <= idle_next[r];
      end
    end
  end

  // registered outputs
  reg [  RANKS-1:0] awake;
  reg [  RANKS-1:0] in_sr;
  reg [2*RANKS-1:0] state_flat;

  always @(*) begin
    for (r = 0; r < RANKS; r = r + 1) begin
      awake[r] = (state_reg[r] == STATE_ACTIVE);
      in_sr[r] = (state_reg[r] == STATE_SR);
      state_flat[2*r+:2] = state_reg[r];
    end
  end

  assign rank_block = block_reg;
  assign rank_cas_block = cas_block_reg;
  assign rank_close = awake & ~wake & (pd_goal | {RANKS{sr_goal}});
  assign ref_stop = in_sr;
  assign scrub_pause = ~|awake;
  assign tracker_lost = lost_reg;
  assign rank_state = state_flat;
  assign ev_pd_entry = pd_entry_reg;
  assign ev_sr_entry = sr_entry_reg;

  // clock-gate enables, reset opens every group
  reg [3:0] own_input;

  always @(*) begin
    own_input = 4'd0;
    own_input[GROUP_SCHED] = pm_valid;
    own_input[GROUP_TRACKER] = lost_reg;
  end

  assign gate_enable = group_busy | group_input | own_input | {4{~rst_n}};

endmodule
