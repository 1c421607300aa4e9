`include "lh_defs.vh"
`include "lh_mit_contract.vh"

module lh_mit_env (
    input wire                  clk,
    input wire                  mit_valid_in,
    input wire                  mit_bank_in,
    input wire [           3:0] mit_row_in,
    input wire [           1:0] busy_in,
    input wire [           7:0] hold_in,
    input wire [           1:0] page_in,
    input wire [          15:0] idle_close_in,
    input wire                  write_mode,
    input wire [           1:0] rq_valid,
    input wire [           1:0] rq_hit,
    input wire [           1:0] rq_aged,
    input wire [           5:0] rq_bank,
    input wire [           1:0] wq_valid,
    input wire [           1:0] wq_hit,
    input wire [           1:0] wq_aged,
    input wire [           5:0] wq_bank,
    input wire [           1:0] wq_read,
    input wire                  rq_insert,
    input wire                  rq_insert_hit,
    input wire [           2:0] rq_insert_bank,
    input wire                  wq_insert,
    input wire                  wq_insert_hit,
    input wire [           2:0] wq_insert_bank,
    input wire [`LH_RQ_IDX_W:0] rq_act_hits,
    input wire [`LH_WQ_IDX_W:0] wq_act_hits,
    input wire                  col_take,
    input wire                  rq_act_found,
    input wire [           2:0] rq_act_bank,
    input wire [           3:0] rq_act_row,
    input wire [           1:0] rq_act_port,
    input wire                  wq_act_found,
    input wire                  wq_act_urgent,
    input wire [           2:0] wq_act_bank,
    input wire [           3:0] wq_act_row,
    input wire [           1:0] wq_act_port,
    input wire                  col_valid,
    input wire [           1:0] col_kind,
    input wire [           2:0] col_bank
);

  localparam BANKS = `LH_BANKS;
  localparam MIT_BANKS = 2;

  // bank timing of the proof, in controller cycles
  localparam [7:0] T_RCD = 8'd2;
  localparam [7:0] T_RP = 8'd2;
  localparam [7:0] T_RAS = 8'd3;
  localparam [7:0] T_RC = 8'd5;
  localparam [7:0] T_RRD_S = 8'd2;
  localparam [7:0] T_RRD_L = 8'd3;
  localparam [7:0] T_FAW = 8'd10;
  localparam [7:0] T_WR = 8'd4;
  localparam [7:0] T_RTP = 8'd2;
  localparam [7:0] T_OTHER = 8'd2;
  localparam [9:0] T_RFC = 10'd4;

  // contract bounds, shared with lh_mit_formal
  localparam CLOSE = `LH_MIT_CLOSE;
  localparam READY = `LH_MIT_READY;

  reg rst_n = 1'b0;
  reg past_valid = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
    past_valid <= rst_n;
  end

  // page policy and idle limit taken in reset and held
  reg [ 1:0] page_policy;
  reg [15:0] idle_close;

  always @(posedge clk) begin
    if (!rst_n) begin
      page_policy <= page_in;
      idle_close  <= idle_close_in;
    end
  end

  // issue registers
  reg  [      `LH_CMD_W-1:0] cmd0_reg;
  reg                        cmd0_mit_reg;
  reg  [      `LH_CMD_W-1:0] cmd1_reg;

  wire [      `LH_CMD_W-1:0] row_cmd;
  wire                       row_mit;
  wire [                1:0] row_port;
  wire                       pm_take;
  wire [          BANKS-1:0] closing_rd;
  wire [          BANKS-1:0] closing_wr;
  wire [                0:0] rank_closing;
  wire [          BANKS-1:0] act_allowed;
  wire [          BANKS-1:0] keep_open;
  wire [          BANKS-1:0] predict_open;
  wire [          BANKS-1:0] bank_work;

  wire [          BANKS-1:0] bank_open;
  wire [BANKS*`LH_ROW_W-1:0] bank_row;
  wire [          BANKS-1:0] act_ok;
  wire [          BANKS-1:0] pre_ok;
  wire [          BANKS-1:0] rd_ok;
  wire [          BANKS-1:0] wr_ok;
  wire [                0:0] preab_ok;
  wire [                0:0] refab_ok;
  wire [                3:0] refsb_ok;
  wire                       timers_running;

  // mitigation side, free but held to what lh_mit guarantees
  wire [          BANKS-1:0] bank_busy = {{(BANKS - MIT_BANKS) {1'b0}}, busy_in};
  wire [          BANKS-1:0] bank_hold = hold_in;
  wire                       mit_valid = mit_valid_in;
  reg  [      `LH_CMD_W-1:0] mit_cmd;

  always @* begin
    mit_cmd = {`LH_CMD_W{1'b0}};
    if (mit_valid) begin
      mit_cmd[`LH_C_OP+:4] = `LH_OP_ACT;
      mit_cmd[`LH_C_PHASE+:3] = `LH_ROW_PHASE;
      mit_cmd[`LH_C_BANK+:2] = {1'b0, mit_bank_in};
      mit_cmd[`LH_C_ROW+:4] = mit_row_in;
    end
  end

  reg [MIT_BANKS-1:0] busy_prev;
  reg [MIT_BANKS-1:0] open_prev;

  always @(posedge clk) begin
    busy_prev <= busy_in;
    open_prev <= bank_open[MIT_BANKS-1:0];
  end

  always @* begin
    assume (!mit_valid || (act_allowed[mit_bank_in] && bank_busy[mit_bank_in]));
    assume ((bank_busy & ~bank_hold) == {BANKS{1'b0}});
    if (!rst_n) assume (busy_in == 2'b00);
    if (rst_n) assume ((busy_prev & ~busy_in & open_prev) == 2'b00);
  end

  // queue picks name a bank open to demand ACTs, in rank 0
  wire [BANKS-1:0] demand_allowed = act_allowed & ~bank_hold;

  function [`LH_A_W-1:0] act_addr;
    input [2:0] bank;
    input [3:0] row;
    begin
      act_addr = {`LH_A_W{1'b0}};
      act_addr[`LH_A_BANK+:2] = bank[1:0];
      act_addr[`LH_A_BG] = bank[2];
      act_addr[`LH_A_ROW+:4] = row;
    end
  endfunction

  always @* begin
    assume (!rq_act_found || demand_allowed[rq_act_bank]);
    assume (!wq_act_found || demand_allowed[wq_act_bank]);
  end

  // column pick, registered like the scheduler's cmd1
  wire col_read = !col_kind[1];
  wire col_auto = col_kind[0];
  wire [BANKS-1:0] col_allowed = (col_read ? rd_ok & ~closing_rd : wr_ok & ~closing_wr) & ~bank_busy;
  reg [`LH_CMD_W-1:0] col_cmd;

  always @* begin
    col_cmd = {`LH_CMD_W{1'b0}};
    if (col_valid) begin
      col_cmd[`LH_C_OP+:4] = col_read ? (col_auto ? `LH_OP_RDA : `LH_OP_RD) : (col_auto ? `LH_OP_WRA : `LH_OP_WR);
      col_cmd[`LH_C_PHASE+:3] = `LH_COL_PHASE;
      col_cmd[`LH_C_BANK+:2] = col_bank[1:0];
      col_cmd[`LH_C_BG] = col_bank[2];
    end
  end

  always @* begin
    assume (!col_valid || col_allowed[col_bank]);
  end

  lh_sched_row u_row (
      .clk(clk),
      .rst_n(rst_n),
      .run(1'b1),
      .cfg_page_policy(page_policy),
      .cfg_page_idle_close(idle_close),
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
      .rq_free({`LH_RQ_DEPTH{1'b1}}),
      .wq_wdep({`LH_WQ_DEPTH{1'b0}}),
      .merge_line_free(1'b1),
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
      .rq_act_addr(act_addr(rq_act_bank, rq_act_row)),
      .rq_act_port(rq_act_port),
      .wq_act_found(wq_act_found),
      .wq_act_urgent(wq_act_urgent),
      .wq_act_addr(act_addr(wq_act_bank, wq_act_row)),
      .wq_act_port(wq_act_port),
      .mit_valid(mit_valid),
      .mit_cmd(mit_cmd),
      .mit_port(2'd0),
      .pm_valid(1'b0),
      .pm_cmd({`LH_CMD_W{1'b0}}),
      .rank_close(1'b0),
      .bank_busy(bank_busy),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .act_ok(act_ok),
      .pre_ok(pre_ok),
      .preab_ok(preab_ok),
      .refab_ok(refab_ok),
      .refsb_ok(refsb_ok),
      .ref_due(1'b0),
      .ref_urgent(1'b0),
      .ref_pull_ok(1'b0),
      .ref_sb(1'b0),
      .ref_sb_bank(2'd0),
      .cmd0(cmd0_reg),
      .cmd0_mit(cmd0_mit_reg),
      .cmd1(cmd1_reg),
      .row_cmd(row_cmd),
      .row_mit(row_mit),
      .row_port(row_port),
      .pm_take(pm_take),
      .closing_rd(closing_rd),
      .closing_wr(closing_wr),
      .hold_rd(),
      .hold_wr(),
      .rank_closing(rank_closing),
      .act_allowed(act_allowed),
      .keep_open(keep_open),
      .predict_open(predict_open),
      .bank_work(bank_work)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd0_reg <= {`LH_CMD_W{1'b0}};
      cmd0_mit_reg <= 1'b0;
      cmd1_reg <= {`LH_CMD_W{1'b0}};
    end else begin
      cmd0_reg <= row_cmd;
      cmd0_mit_reg <= row_mit;
      cmd1_reg <= col_cmd;
    end
  end

  lh_bank u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_t_rcd(T_RCD),
      .cfg_t_rp(T_RP),
      .cfg_t_ras(T_RAS),
      .cfg_t_rc(T_RC),
      .cfg_t_rrd_s(T_RRD_S),
      .cfg_t_rrd_l(T_RRD_L),
      .cfg_t_ccd_s(T_OTHER),
      .cfg_t_ccd_l(T_OTHER),
      .cfg_t_faw(T_FAW),
      .cfg_t_wtr_s(T_OTHER),
      .cfg_t_wtr_l(T_OTHER),
      .cfg_t_rtw(T_OTHER),
      .cfg_t_rtp(T_RTP),
      .cfg_t_wr(T_WR),
      .cfg_t_rank(T_OTHER),
      .cfg_t_rfc1(T_RFC),
      .cfg_t_rfcsb(T_RFC),
      .cmd0(cmd0_reg),
      .cmd1(cmd1_reg),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .act_ok(act_ok),
      .pre_ok(pre_ok),
      .rd_ok(rd_ok),
      .wr_ok(wr_ok),
      .preab_ok(preab_ok),
      .refab_ok(refab_ok),
      .refsb_ok(refsb_ok),
      .timers_running(timers_running)
  );

  // issue register decode
  wire [3:0] row_op = cmd0_reg[`LH_C_OP+:4];
  wire [3:0] col_op = cmd1_reg[`LH_C_OP+:4];
  wire [2:0] row_bank = {cmd0_reg[`LH_C_BG], cmd0_reg[`LH_C_BANK+:2]};
  wire [2:0] issue_col_bank = {cmd1_reg[`LH_C_BG], cmd1_reg[`LH_C_BANK+:2]};
  wire row_act = (row_op == `LH_OP_ACT);
  wire row_pre = (row_op == `LH_OP_PRE);
  wire col_ap = (col_op == `LH_OP_RDA) || (col_op == `LH_OP_WRA);

  reg mit_valid_prev;
  reg [`LH_CMD_W-1:0] mit_cmd_prev;
  reg [BANKS-1:0] demand_prev;
  reg [BANKS-1:0] close_prev;

  always @(posedge clk) begin
    mit_valid_prev <= mit_valid;
    mit_cmd_prev <= mit_cmd;
    demand_prev <= demand_allowed;
    close_prev <= bank_busy & bank_open;
  end

  // bank timers never hold more than their longest load, and ready follows the count
  localparam [9:0] ACT_LONGEST = 10'd6;
  localparam [7:0] PRE_LONGEST = 8'd4;

  genvar gb;
  genvar gf;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_timer
      a_act_count :
      assert property (@(posedge clk) !rst_n || (u_bank.g_bank[gb].u_act.count_reg <= ACT_LONGEST));
      a_act_ready :
      assert property (@(posedge clk) !rst_n ||
                       (u_bank.g_bank[gb].u_act.ready_reg == (u_bank.g_bank[gb].u_act.count_reg <= 10'd2)));
      a_pre_count :
      assert property (@(posedge clk) !rst_n || (u_bank.g_bank[gb].u_pre.count_reg <= PRE_LONGEST));
      a_pre_ready :
      assert property (@(posedge clk) !rst_n ||
                       (u_bank.g_bank[gb].u_pre.ready_reg == (u_bank.g_bank[gb].u_pre.count_reg <= 8'd2)));
    end

    for (gb = 0; gb < 2; gb = gb + 1) begin : g_group_timer
      a_rrd_l_count :
      assert property (@(posedge clk) !rst_n || (u_bank.g_group[gb].u_rrd_l.count_reg <= T_RRD_L));
      a_rrd_l_ready :
      assert property (@(posedge clk) !rst_n ||
                       (u_bank.g_group[gb].u_rrd_l.ready_reg == (u_bank.g_group[gb].u_rrd_l.count_reg <= 8'd2)));
    end

    for (gf = 0; gf < 4; gf = gf + 1) begin : g_faw_timer
      a_faw_count :
      assert property (@(posedge clk) !rst_n || (u_bank.g_rank[0].g_faw[gf].u_faw.count_reg <= T_FAW));
      a_faw_ready :
      assert property (@(posedge clk) !rst_n || (u_bank.g_rank[0].g_faw[gf].u_faw.ready_reg ==
                                                 (u_bank.g_rank[0].g_faw[gf].u_faw.count_reg <= 8'd2)));
    end
  endgenerate

  a_rrd_s_count :
  assert property (@(posedge clk) !rst_n || (u_bank.g_rank[0].u_rrd_s.count_reg <= T_RRD_S));
  a_rrd_s_ready :
  assert property (@(posedge clk) !rst_n ||
                   (u_bank.g_rank[0].u_rrd_s.ready_reg == (u_bank.g_rank[0].u_rrd_s.count_reg <= 8'd2)));

  // contract: what the row slot does with an offer
  a_mit_forward :
  assert property (@(posedge clk) !rst_n || !cmd0_mit_reg || (mit_valid_prev && (cmd0_reg == mit_cmd_prev)));

  a_mit_first :
  assert property (@(posedge clk) !rst_n || !mit_valid_prev || cmd0_mit_reg || (row_pre && close_prev[row_bank]));

  a_row_kind :
  assert property (@(posedge clk) !rst_n || (row_op == `LH_OP_NOP) || row_act || row_pre);

  a_demand_act :
  assert property (@(posedge clk) !rst_n || !row_act || cmd0_mit_reg || demand_prev[row_bank]);

  // contract: bank state seen by lh_mit
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      wire row_here = (row_bank == gb) && (row_act || row_pre);
      wire auto_here = col_ap && (issue_col_bank == gb);
      reg  open_prev_bank;
      reg  row_act_prev;
      reg  row_pre_prev;
      reg  row_here_prev;
      reg  auto_prev;
      reg  allowed_prev;

      always @(posedge clk) begin
        open_prev_bank <= bank_open[gb];
        row_act_prev <= row_act && (row_bank == gb);
        row_pre_prev <= row_pre && (row_bank == gb);
        row_here_prev <= row_here;
        auto_prev <= auto_here;
        allowed_prev <= act_allowed[gb];
      end

      a_pre_open :
      assert property (@(posedge clk) !past_valid || !(row_pre && (row_bank == gb)) ||
                       (open_prev_bank && !row_here_prev));

      // readiness is lost only to an ACT in the issue register or a row command to the bank
      a_allowed_kept :
      assert property (@(posedge clk) !past_valid || !allowed_prev || act_allowed[gb] || row_act || row_here);

      a_auto_open :
      assert property (@(posedge clk) !rst_n || !auto_here || (bank_open[gb] && !row_here));

      a_open_next :
      assert property (@(posedge clk) !past_valid ||
                       (bank_open[gb] == (row_act_prev || (open_prev_bank && !row_pre_prev && !auto_prev))));

      a_allowed_closed :
      assert property (@(posedge clk) !rst_n || !act_allowed[gb] || (!bank_open[gb] && !row_here));
    end

    // contract: how long a bank with mitigation work stays open, and a closed one not ready
    for (gb = 0; gb < MIT_BANKS; gb = gb + 1) begin : g_wait
      wire row_here = (row_bank == gb) && (row_act || row_pre);
      reg [4:0] open_wait_reg;
      reg [4:0] closed_wait_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          open_wait_reg   <= 5'd0;
          closed_wait_reg <= 5'd0;
        end else begin
          open_wait_reg <= (bank_open[gb] && bank_busy[gb] && !(row_pre && (row_bank == gb))) ?
              open_wait_reg + 5'd1 : 5'd0;
          closed_wait_reg <= (!bank_open[gb] && !row_here && !act_allowed[gb]) ? closed_wait_reg + 5'd1 : 5'd0;
        end
      end

      a_close_wait :
      assert property (@(posedge clk) !rst_n || (open_wait_reg < CLOSE));

      a_ready_wait :
      assert property (@(posedge clk) !rst_n || (closed_wait_reg < READY));

      // both bounds are reached, so neither is loose at this timing. Busy banks are precharged
      // lowest index first, so bank 0 stays open one cycle less than bank 1.
      c_close_longest :
      cover property (@(posedge clk) rst_n && (open_wait_reg == CLOSE - MIT_BANKS + gb));

      c_ready_longest :
      cover property (@(posedge clk) rst_n && (closed_wait_reg == READY - 1));

      c_auto_busy :
      cover property (@(posedge clk) rst_n && col_ap && (issue_col_bank == gb) && bank_busy[gb]);
    end
  endgenerate

  c_offer_passed_by_pre :
  cover property (@(posedge clk) past_valid && mit_valid_prev && !cmd0_mit_reg && row_pre);

  c_offer_taken :
  cover property (@(posedge clk) past_valid && cmd0_mit_reg && (cmd0_reg[`LH_C_BANK] == 1'b1));

endmodule
