`include "lh_defs.vh"

module lh_pm_chk #(
    parameter int RANKS = `LH_RANKS
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 run,
    input logic [          7:0] cfg_t_pd,
    input logic [          7:0] cfg_t_xp,
    input logic [          7:0] cfg_t_cpded,
    input logic [          7:0] cfg_t_csl,
    input logic [          9:0] cfg_t_xs,
    input logic [         11:0] cfg_t_xs_dll,
    input logic [    RANKS-1:0] rank_ready,
    input logic [    RANKS-1:0] wake,
    input logic [    RANKS-1:0] rank_cmd,
    input logic [`LH_CMD_W-1:0] cmd0,
    input logic [`LH_CMD_W-1:0] cmd1,
    input logic                 pm_take,
    input logic                 pm_valid,
    input logic [`LH_CMD_W-1:0] pm_cmd,
    input logic [          3:0] group_busy,
    input logic [          3:0] group_input,
    input logic [          3:0] gate_enable,
    input logic [    RANKS-1:0] rank_block,
    input logic [    RANKS-1:0] rank_cas_block,
    input logic [    RANKS-1:0] ref_stop,
    input logic                 scrub_pause,
    input logic                 tracker_lost,
    input logic [  2*RANKS-1:0] rank_state,
    input logic                 ev_pd_entry,
    input logic                 ev_sr_entry
);

  localparam logic [1:0] Active = 2'd0;
  localparam logic [1:0] PowerDown = 2'd1;
  localparam logic [1:0] SelfRefresh = 2'd2;

  logic reset_done;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b0;
    else reset_done <= 1'b1;
  end

  wire [3:0] take_op = pm_cmd[`LH_C_OP+:4];
  wire take_rank = pm_cmd[`LH_C_RANK];
  wire taken = pm_take && pm_valid;

  function automatic int unsigned longer(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // the request is a bare power command in the row slot
  a_cmd_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pm_valid |-> (take_op == `LH_OP_PDE || take_op == `LH_OP_PDX ||
                                 take_op == `LH_OP_SRE || take_op == `LH_OP_SRX) &&
                                pm_cmd[`LH_C_PHASE+:3] == `LH_ROW_PHASE &&
                                pm_cmd[`LH_CMD_W-1:`LH_C_BG] == '0 && int'(take_rank) < RANKS)
  else $error("lh_pm_chk: malformed power command %h", pm_cmd);

  // gate rule, checked in reset as well
  a_gate_rule :
  assert property (@(posedge clk)
                   gate_enable == (group_busy | group_input | {1'b0, tracker_lost, pm_valid, 1'b0} |
                                   {4{!rst_n}}))
  else $error("lh_pm_chk: gate enable %b breaks the rule", gate_enable);

  a_tracker_lost :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                   tracker_lost == $past(taken && take_op == `LH_OP_SRX))
  else $error("lh_pm_chk: tracker_lost without an SRX");

  a_events :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                   ev_pd_entry == $past(taken && take_op == `LH_OP_PDE) &&
                   ev_sr_entry == $past(taken && take_op == `LH_OP_SRE))
  else $error("lh_pm_chk: entry event without its command");

  // per-rank terms at module level, because Verilator 5.052 gives $past of a wire declared in a
  // generate block the value of the first instance
  logic [RANKS-1:0] awake;
  logic [RANKS-1:0] mine;
  logic [RANKS-1:0][1:0] state;
  always_comb
    for (int r = 0; r < RANKS; r++) begin
      state[r] = rank_state[2*r+:2];
      awake[r] = state[r] == Active;
      mine[r]  = taken && int'(take_rank) == r;
    end

  a_scrub_pause :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_pause == (awake == '0))
  else $error("lh_pm_chk: scrub pause does not follow the rank states");

  for (genvar gr = 0; gr < RANKS; gr++) begin : g_rank
    int unsigned hold_left;
    int unsigned cas_left;

    // own count of the timers, loaded at the take
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold_left <= 0;
        cas_left  <= 0;
      end else begin
        if (hold_left != 0) hold_left <= hold_left - 1;
        if (cas_left != 0) cas_left <= cas_left - 1;
        if (mine[gr]) begin
          case (take_op)
            `LH_OP_PDE: hold_left <= longer(longer(cfg_t_pd, cfg_t_cpded), 1) - 1;
            `LH_OP_PDX: hold_left <= longer(cfg_t_xp, 1) - 1;
            `LH_OP_SRE: hold_left <= longer(longer(cfg_t_csl, cfg_t_cpded), 1) - 1;
            default: begin
              hold_left <= longer(cfg_t_xs, 1) - 1;
              cas_left  <= longer(longer(cfg_t_xs, cfg_t_xs_dll), 1) - 1;
            end
          endcase
        end
      end
    end

    a_state_legal :
    assert property (@(posedge clk) disable iff (!rst_n) state[gr] != 2'd3)
    else $error("lh_pm_chk: rank %0d in state 3", gr);

    // every transition has its command, and every command its transition
    a_to_pd :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     state[gr] == PowerDown && $past(state[gr]) != PowerDown |->
                     $past(mine[gr] && take_op == `LH_OP_PDE && state[gr] == Active))
    else $error("lh_pm_chk: rank %0d entered power-down without PDE", gr);

    a_from_pd :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     $past(state[gr]) == PowerDown && state[gr] != PowerDown |->
                     $past(mine[gr] && take_op == `LH_OP_PDX) && state[gr] == Active)
    else $error("lh_pm_chk: rank %0d left power-down without PDX", gr);

    a_to_sr :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     state[gr] == SelfRefresh && $past(state[gr]) != SelfRefresh |->
                     $past(mine[gr] && take_op == `LH_OP_SRE && state[gr] == Active))
    else $error("lh_pm_chk: rank %0d entered self-refresh without SRE", gr);

    a_from_sr :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     $past(state[gr]) == SelfRefresh && state[gr] != SelfRefresh |->
                     $past(mine[gr] && take_op == `LH_OP_SRX) && state[gr] == Active)
    else $error("lh_pm_chk: rank %0d left self-refresh without SRX", gr);

    a_take_moves :
    assert property (@(posedge clk) disable iff (!rst_n)
                     mine[gr] |=> state[gr] == (($past(take_op) == `LH_OP_PDE) ? PowerDown :
                                            ($past(take_op) == `LH_OP_SRE) ? SelfRefresh : Active))
    else $error("lh_pm_chk: rank %0d did not follow its power command", gr);

    // entries and exits from the right state only
    a_take_state :
    assert property (@(posedge clk) disable iff (!rst_n)
                     mine[gr] |-> ((take_op == `LH_OP_PDE || take_op == `LH_OP_SRE) && state[gr] == Active) ||
                              (take_op == `LH_OP_PDX && state[gr] == PowerDown) ||
                              (take_op == `LH_OP_SRX && state[gr] == SelfRefresh))
    else $error("lh_pm_chk: rank %0d power command from the wrong state", gr);

    // an entry needs a ready, quiet rank
    a_entry_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
                     mine[gr] && (take_op == `LH_OP_PDE || take_op == `LH_OP_SRE) |->
                     run && rank_ready[gr] && !wake[gr] && !rank_cmd[gr])
    else $error("lh_pm_chk: rank %0d entered while busy or not ready", gr);

    // no power command while a timer of the rank runs
    a_timer_respected :
    assert property (@(posedge clk) disable iff (!rst_n) mine[gr] |-> hold_left == 0)
    else $error("lh_pm_chk: rank %0d power command with %0d hold cycles left", gr, hold_left);

    // other commands held off while a timer runs or the rank sleeps
    a_block :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_block[gr] == (state[gr] != Active || hold_left != 0))
    else $error("lh_pm_chk: rank %0d block %b, state %0d, %0d hold cycles left", gr,
                rank_block[gr], state[gr], hold_left);

    a_cas_block :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     rank_cas_block[gr] == (rank_block[gr] || cas_left != 0))
    else $error("lh_pm_chk: rank %0d column block %b with %0d cycles left", gr,
                rank_cas_block[gr], cas_left);

    a_ref_stop :
    assert property (@(posedge clk) disable iff (!rst_n) ref_stop[gr] == (state[gr] == SelfRefresh))
    else $error("lh_pm_chk: rank %0d refresh stop does not follow self-refresh", gr);

    // nothing else to a sleeping rank
    a_issue_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
                     state[gr] != Active && !$past(mine[gr]) |-> !rank_cmd[gr])
    else $error("lh_pm_chk: command %h %h to rank %0d while asleep", cmd0, cmd1, gr);
  end

endmodule

bind lh_pm lh_pm_chk #(
    .RANKS(RANKS)
) u_lh_pm_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .cfg_t_pd(cfg_t_pd),
    .cfg_t_xp(cfg_t_xp),
    .cfg_t_cpded(cfg_t_cpded),
    .cfg_t_csl(cfg_t_csl),
    .cfg_t_xs(cfg_t_xs),
    .cfg_t_xs_dll(cfg_t_xs_dll),
    .rank_ready(rank_ready),
    .wake(wake),
    .rank_cmd(rank_cmd),
    .cmd0(cmd0),
    .cmd1(cmd1),
    .pm_take(pm_take),
    .pm_valid(pm_valid),
    .pm_cmd(pm_cmd),
    .group_busy(group_busy),
    .group_input(group_input),
    .gate_enable(gate_enable),
    .rank_block(rank_block),
    .rank_cas_block(rank_cas_block),
    .ref_stop(ref_stop),
    .scrub_pause(scrub_pause),
    .tracker_lost(tracker_lost),
    .rank_state(rank_state),
    .ev_pd_entry(ev_pd_entry),
    .ev_sr_entry(ev_sr_entry)
);
