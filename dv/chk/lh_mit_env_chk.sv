`include "lh_defs.vh"

module lh_mit_env_chk #(
    parameter int RANKS = `LH_RANKS,
    parameter int BANKS = RANKS * `LH_BANKS,
    parameter int BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          7:0] cfg_t_rp,
    input logic [          7:0] cfg_t_ras,
    input logic [          7:0] cfg_t_rc,
    input logic [          7:0] cfg_t_rrd_l,
    input logic [          7:0] cfg_t_faw,
    input logic [          7:0] cfg_t_wr,
    input logic [          7:0] cfg_t_rtp,
    input logic [          9:0] cfg_t_rfc1,
    input logic [          9:0] cfg_t_rfcsb,
    input logic [    RANKS-1:0] ref_urgent,
    input logic [    RANKS-1:0] ref_sb,
    input logic [  RANKS*2-1:0] ref_sb_bank,
    input logic [`LH_CMD_W-1:0] cmd0,
    input logic                 cmd0_mit,
    input logic [`LH_CMD_W-1:0] cmd1,
    input logic                 mit_valid,
    input logic [`LH_CMD_W-1:0] mit_cmd,
    input logic [    BANKS-1:0] bank_busy,
    input logic [    BANKS-1:0] bank_hold,
    input logic [    BANKS-1:0] bank_open,
    input logic [    BANKS-1:0] act_ok,
    input logic [    BANKS-1:0] act_allowed
);

  // issue register decode
  wire [3:0] row_op = cmd0[`LH_C_OP+:4];
  wire [3:0] col_op = cmd1[`LH_C_OP+:4];
  wire [5:0] row_wide = {cmd0[`LH_C_RANK], cmd0[`LH_C_BG+:3], cmd0[`LH_C_BANK+:2]};
  wire [5:0] col_wide = {cmd1[`LH_C_RANK], cmd1[`LH_C_BG+:3], cmd1[`LH_C_BANK+:2]};
  wire [BANK_IDX_W-1:0] row_bank = row_wide[BANK_IDX_W-1:0];
  wire [BANK_IDX_W-1:0] col_bank = col_wide[BANK_IDX_W-1:0];
  wire row_rank = cmd0[`LH_C_RANK];
  wire row_act = (row_op == `LH_OP_ACT);
  wire row_pre = (row_op == `LH_OP_PRE);
  wire row_preab = (row_op == `LH_OP_PREAB);
  wire row_refab = (row_op == `LH_OP_REFAB);
  wire row_refsb = (row_op == `LH_OP_REFSB);
  wire row_rank_wide = row_preab || row_refab || row_refsb;
  wire col_ap = (col_op == `LH_OP_RDA) || (col_op == `LH_OP_WRA);
  wire cmd_fields_unused = ^{cmd0[`LH_C_ROW+:`LH_ROW_W], cmd0[`LH_C_COL+:`LH_COL_W], cmd0[`LH_C_PHASE+:3],
                             cmd1[`LH_C_ROW+:`LH_ROW_W], cmd1[`LH_C_COL+:`LH_COL_W], cmd1[`LH_C_PHASE+:3]};

  logic reset_done;
  logic mit_valid_q;
  logic [`LH_CMD_W-1:0] mit_cmd_q;
  logic [BANKS-1:0] demand_q;
  logic [BANKS-1:0] close_q;
  logic [RANKS-1:0] sb_urgent_q;
  logic [RANKS*2-1:0] sb_bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_done <= 1'b0;
    else reset_done <= 1'b1;
    mit_valid_q <= mit_valid;
    mit_cmd_q <= mit_cmd;
    demand_q <= act_allowed & ~bank_hold;
    close_q <= bank_busy & bank_open;
    sb_urgent_q <= ref_urgent & ref_sb;
    sb_bank_q <= ref_sb_bank;
  end

  // a PRE that closes a bank for a REFSB at its bound also goes ahead of the offer
  int sb_rank;
  assign sb_rank = (RANKS > 1) ? int'(row_rank) : 0;
  wire row_sb_close = row_pre && sb_urgent_q[sb_rank] && (cmd0[`LH_C_BANK+:2] == sb_bank_q[sb_rank*2+:2]);

  // the offer in the row slot, after a refresh at its bound, a PREAB, the PREs of a REFSB at its
  // bound and the PREs of busy banks
  a_mit_forward :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) cmd0_mit |-> mit_valid_q && cmd0 == mit_cmd_q)
  else $error("lh_mit_env_chk: mitigation ACT in the issue register that was not offered");

  a_mit_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                   mit_valid_q |-> cmd0_mit || (row_pre && close_q[row_bank]) || row_sb_close || row_rank_wide)
  else $error("lh_mit_env_chk: offer passed over by row command %0d to bank %0d", row_op, row_bank);

  // what the contract proof assumes of lh_mit
  wire [5:0] offer_wide = {mit_cmd[`LH_C_RANK], mit_cmd[`LH_C_BG+:3], mit_cmd[`LH_C_BANK+:2]};
  wire [BANK_IDX_W-1:0] offer_bank = offer_wide[BANK_IDX_W-1:0];
  wire [`LH_CMD_W-1:0] offer_rest = mit_cmd & ~((`LH_CMD_W'(1) << `LH_C_COL) - 1);

  a_offer_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                   mit_valid |-> (mit_cmd[`LH_C_OP+:4] == `LH_OP_ACT) && (mit_cmd[`LH_C_PHASE+:3] == `LH_ROW_PHASE) &&
                   (offer_rest == '0) && act_allowed[offer_bank] && bank_busy[offer_bank])
  else $error("lh_mit_env_chk: offer to bank %0d that is not ready or has no work", offer_bank);

  a_demand_act :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) row_act && !cmd0_mit |-> demand_q[row_bank])
  else $error("lh_mit_env_chk: demand ACT to bank %0d that was held or not allowed", row_bank);

  // the time limits take the bank timing from the live registers
  longint close_longest;
  longint reuse_longest;
  int busy_banks;

  always_comb begin
    close_longest = longint'(cfg_t_wr);
    if (longint'(cfg_t_rtp) > close_longest) close_longest = longint'(cfg_t_rtp);
    if (longint'(cfg_t_ras) - 1 > close_longest) close_longest = longint'(cfg_t_ras) - 1;
    reuse_longest = longint'(cfg_t_rc);
    if (longint'(cfg_t_ras) + longint'(cfg_t_rp) > reuse_longest)
      reuse_longest = longint'(cfg_t_ras) + longint'(cfg_t_rp);
    if (longint'(cfg_t_wr) + longint'(cfg_t_rp) > reuse_longest)
      reuse_longest = longint'(cfg_t_wr) + longint'(cfg_t_rp);
    if (longint'(cfg_t_rtp) + longint'(cfg_t_rp) > reuse_longest)
      reuse_longest = longint'(cfg_t_rtp) + longint'(cfg_t_rp);
    busy_banks = $countones(bank_busy);
  end

  longint close_worst;
  longint ready_worst;

  initial begin
    close_worst = 0;
    ready_worst = 0;
  end

  final begin
    $display("lh_mit_env_chk: %m longest open wait of a busy bank %0d cycles, longest closed wait %0d cycles",
             close_worst, ready_worst);
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    localparam logic [BANK_IDX_W-1:0] BANK_INDEX = b;
    localparam int RANK = b / `LH_BANKS;
    wire  rank_here = (RANKS < 2) || (row_rank == 1'(RANK));
    wire  row_here = (row_act || row_pre) && (row_bank == BANK_INDEX);
    wire  auto_here = col_ap && (col_bank == BANK_INDEX);
    wire  wide_here = row_rank_wide && rank_here;

    // explicit history flops, because $past of a net declared in this loop returns a stale value
    logic open_q;
    logic act_q;
    logic pre_q;
    logic row_here_q;
    logic auto_q;
    logic preab_q;
    logic act_ok_q;

    always_ff @(posedge clk) begin
      open_q <= bank_open[b];
      act_q <= row_act && (row_bank == BANK_INDEX);
      pre_q <= row_pre && (row_bank == BANK_INDEX);
      row_here_q <= row_here;
      auto_q <= auto_here;
      preab_q <= row_preab && rank_here;
      act_ok_q <= act_ok[b];
    end

    // bank state as lh_mit sees it
    a_pre_open :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     row_pre && (row_bank == BANK_INDEX) |-> open_q && !row_here_q)
    else $error("lh_mit_env_chk: PRE to bank %0d that was closed or had a row command", b);

    a_auto_open :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) auto_here |-> bank_open[b] && !row_here)
    else $error("lh_mit_env_chk: auto-precharge to bank %0d that is closed or has a row command", b);

    a_open_next :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     bank_open[b] == (act_q || (open_q && !pre_q && !auto_q && !preab_q)))
    else $error("lh_mit_env_chk: bank %0d opened or closed without a command", b);

    a_allowed_closed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) act_allowed[b] |-> !bank_open[b] && !row_here)
    else $error("lh_mit_env_chk: bank %0d allowed an ACT while open or with a row command", b);

    // lh_bank's own readiness is lost only to an ACT, a row command to the bank or a rank command
    logic busy_q;

    always_ff @(posedge clk) begin
      busy_q <= bank_busy[b];
    end

    a_busy_closed :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done) busy_q && !bank_busy[b] |-> !open_q)
    else $error("lh_mit_env_chk: bank %0d lost its mitigation work while open", b);

    a_allowed_kept :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     act_ok_q && !act_ok[b] |-> row_act || row_here || wide_here)
    else $error("lh_mit_env_chk: bank %0d lost its ACT timing without a command", b);

    // busy banks: open and closed waits, restarted by a refresh at its bound or a rank command, and
    // not counted while a refresh of the bank runs
    longint refresh_left;
    longint open_wait;
    longint closed_wait;
    int wait_busy;
    wire refresh_here = (row_refab && rank_here) ||
        (row_refsb && rank_here && (cmd0[`LH_C_BANK+:2] == BANK_INDEX[1:0]));
    wire restart = wide_here || ref_urgent[RANK];

    always @(posedge clk) begin
      if (!rst_n) begin
        refresh_left <= 0;
        open_wait <= 0;
        closed_wait <= 0;
        wait_busy <= 0;
      end else begin
        if (refresh_here) refresh_left <= row_refab ? longint'(cfg_t_rfc1) : longint'(cfg_t_rfcsb);
        else if (refresh_left != 0) refresh_left <= refresh_left - 1;

        if (bank_busy[b] && bank_open[b] && !(row_pre && (row_bank == BANK_INDEX)) && !restart) begin
          open_wait <= open_wait + 1;
          if (busy_banks > wait_busy) wait_busy <= busy_banks;
        end else begin
          open_wait <= 0;
          wait_busy <= busy_banks;
        end

        if (bank_busy[b] && !bank_open[b] && !row_here && !act_allowed[b] && !restart) begin
          if (refresh_left == 0) closed_wait <= closed_wait + 1;
        end else begin
          closed_wait <= 0;
        end

        if (open_wait > close_worst) close_worst = open_wait;
        if (closed_wait > ready_worst) ready_worst = closed_wait;
      end
    end

    // an exhausted head retires within the close limit of the bank's last mitigation ACT
    longint since_mit;
    int since_busy;
    wire exhausted_head = u_mit.g_bank[b].has_head && u_mit.g_bank[b].exhausted;

    always @(posedge clk) begin
      if (!rst_n || (row_act && cmd0_mit && (row_bank == BANK_INDEX)) || restart) begin
        since_mit  <= 0;
        since_busy <= busy_banks;
      end else begin
        since_mit <= since_mit + 1;
        if (busy_banks > since_busy) since_busy <= busy_banks;
      end
    end

    a_retire_gap :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     exhausted_head |-> since_mit <= close_longest + longint'(since_busy))
    else $error("lh_mit_env_chk: bank %0d exhausted head waits %0d cycles after its last mitigation ACT", b, since_mit);

    a_close_wait :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     open_wait <= close_longest + longint'(wait_busy) - 1)
    else $error("lh_mit_env_chk: busy bank %0d open for %0d cycles", b, open_wait);

    a_ready_wait :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                     closed_wait <= reuse_longest + longint'(cfg_t_rrd_l) + longint'(cfg_t_faw) + 2)
    else $error("lh_mit_env_chk: busy bank %0d closed and not allowed for %0d cycles", b, closed_wait);
  end

endmodule

bind lh_subch lh_mit_env_chk u_lh_mit_env_chk (
    .clk(sched_clk),
    .rst_n(rst_n),
    .cfg_t_rp(cfg_t_rp),
    .cfg_t_ras(cfg_t_ras),
    .cfg_t_rc(cfg_t_rc),
    .cfg_t_rrd_l(cfg_t_rrd_l),
    .cfg_t_faw(cfg_t_faw),
    .cfg_t_wr(cfg_t_wr),
    .cfg_t_rtp(cfg_t_rtp),
    .cfg_t_rfc1(cfg_t_rfc1),
    .cfg_t_rfcsb(cfg_t_rfcsb),
    .ref_urgent(ref_urgent),
    .ref_sb(ref_sb),
    .ref_sb_bank(ref_sb_bank),
    .cmd0(cmd0),
    .cmd0_mit(cmd0_mit),
    .cmd1(cmd1),
    .mit_valid(u_mit.mit_valid),
    .mit_cmd(u_mit.mit_cmd),
    .bank_busy(bank_busy),
    .bank_hold(bank_hold),
    .bank_open(bank_open),
    .act_ok(act_ok),
    .act_allowed(act_allowed)
);
