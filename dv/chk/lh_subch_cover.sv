`include "lh_defs.vh"

module lh_subch_cover #(
    parameter BANKS = `LH_RANKS * `LH_BANKS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [   `LH_CMD_W-1:0] cmd0,
    input logic [   `LH_CMD_W-1:0] cmd1,
    input logic [             7:0] cfg_t_ras,
    input logic [             7:0] cfg_t_rtp,
    input logic [             7:0] cfg_t_wr,
    input logic [             9:0] cfg_t_rfc1,
    input logic                    cfg_ref_fgr,
    input logic [       BANKS-1:0] bank_open,
    input logic [       BANKS-1:0] pre_ready,
    input logic [       BANKS-1:0] rd_ok,
    input logic [       BANKS-1:0] wr_ok,
    input logic [       BANKS-1:0] closing,
    input logic                    rq_full,
    input logic                    wq_full,
    input logic [  `LH_WQ_IDX_W:0] wq_count,
    input logic                    rd_insert,
    input logic [             1:0] rd_insert_port,
    input logic                    rd_wdep_valid,
    input logic [             1:0] dep_port,
    input logic [`LH_RQ_DEPTH-1:0] rq_valid,
    input logic [`LH_RQ_DEPTH-1:0] rq_wdep,
    input logic                    merge_valid,
    input logic                    merge_err,
    input logic [   `LH_RANKS-1:0] ref_issue,
    input logic [   `LH_RANKS-1:0] ref_due,
    input logic [   `LH_RANKS-1:0] ref_urgent,
    input logic [   `LH_RANKS-1:0] ref_sb,
    input logic [ `LH_RANKS*2-1:0] ref_sb_bank,
    input logic [       BANKS-1:0] closing_row,
    input logic [       BANKS-1:0] row_pre_ok,
    input logic [       BANKS-1:0] mit_busy,
    input logic                    write_mode,
    input logic                    write_next,
    input logic                    write_stalled,
    input logic                    read_held,
    input logic                    rq_aged_any,
    input logic                    wq_aged_any,
    input logic                    merge_hold,
    input logic                    wq_urgent_any,
    input logic                    reads_waiting,
    input logic                    wq_eligible_any,
    input logic [             6:0] wq_count_wide,
    input logic [             5:0] cfg_wm_high,
    input logic [             5:0] cfg_wm_low
);

  // queues
  cp_read_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) rq_full);
  cp_write_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) wq_full);

  // a demand read inserted behind a queued write to its line
  cp_read_write_line_one_port :
  cover property (@(posedge clk) disable iff (!rst_n) rd_insert && rd_wdep_valid && dep_port == rd_insert_port);
  cp_read_write_line_two_ports :
  cover property (@(posedge clk) disable iff (!rst_n) rd_insert && rd_wdep_valid && dep_port != rd_insert_port);

  // merge read return while a read waits on a write
  cp_merge_clean_read_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) merge_valid && !merge_err && |(rq_valid & rq_wdep));
  cp_merge_ue_read_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) merge_valid && merge_err && |(rq_valid & rq_wdep));

  // write mode causes, in the priority order of the column picker
  logic enter;
  logic leave;
  logic any_aged;
  logic no_reason;

  assign enter = !write_mode && write_next;
  assign leave = write_mode && !write_next;
  assign any_aged = rq_aged_any || wq_aged_any;
  assign no_reason = !write_stalled && !read_held && !any_aged && !merge_hold && !wq_urgent_any;

  cp_write_mode_enter_aged :
  cover property (@(posedge clk) disable iff (!rst_n)
                  enter && !write_stalled && !read_held && wq_aged_any);
  cp_write_mode_enter_urgent :
  cover property (@(posedge clk) disable iff (!rst_n)
                  enter && !write_stalled && !read_held && !any_aged && !merge_hold && wq_urgent_any);
  cp_write_mode_enter_no_read :
  cover property (@(posedge clk) disable iff (!rst_n) enter && no_reason && !reads_waiting);
  cp_write_mode_enter_high_watermark :
  cover property (@(posedge clk) disable iff (!rst_n)
                  enter && no_reason && reads_waiting && wq_count_wide >= {1'b0, cfg_wm_high});
  cp_write_mode_exit_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) leave && write_stalled);
  cp_write_mode_exit_read_aged :
  cover property (@(posedge clk) disable iff (!rst_n) leave && !write_stalled && rq_aged_any && !wq_aged_any);
  cp_write_mode_exit_low_watermark :
  cover property (@(posedge clk) disable iff (!rst_n)
                  leave && no_reason && reads_waiting && wq_eligible_any &&
                  wq_count_wide < {1'b0, cfg_wm_high} && wq_count_wide <= {1'b0, cfg_wm_low});

  // refresh by its balance at issue, normal and fine-granularity mode
  logic ref_normal;
  logic ref_pulled;
  logic ref_bound;

  assign ref_normal = |(ref_issue & ref_due & ~ref_urgent);
  assign ref_pulled = |(ref_issue & ~ref_due);
  assign ref_bound  = |(ref_issue & ref_urgent);

  cp_refresh_normal_1x :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_ref_fgr && ref_normal);
  cp_refresh_pulled_in_1x :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_ref_fgr && ref_pulled);
  cp_refresh_at_bound_1x :
  cover property (@(posedge clk) disable iff (!rst_n) !cfg_ref_fgr && ref_bound);
  cp_refresh_normal_fgr :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_ref_fgr && ref_normal);
  cp_refresh_pulled_in_fgr :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_ref_fgr && ref_pulled);
  cp_refresh_at_bound_fgr :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_ref_fgr && ref_bound);

  // a close for a same-bank refresh at its bound and the PRE of a bank with mitigation work, both
  // allowed in one cycle
  logic [BANKS-1:0] sb_close_ready;

  always_comb
    for (int b = 0; b < BANKS; b++) begin
      int r;
      r = b / `LH_BANKS;
      sb_close_ready[b] = ref_urgent[r] && ref_sb[r] && (b % 4) == int'(ref_sb_bank[r*2+:2]) && closing_row[b] &&
          row_pre_ok[b];
    end

  cp_sb_close_beside_mit :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (sb_close_ready != 0) && ((mit_busy & row_pre_ok & ~sb_close_ready) != 0));

  // a bank whose CAS timing is met but whose closing bit holds it
  cp_cas_blocked_closing :
  cover property (@(posedge clk) disable iff (!rst_n) |((rd_ok | wr_ok) & closing));

  // the precharge timer loads the longest of tRAS after ACT, tRTP after RD and tWR after WR,
  // so the command that loaded the longest remaining time names the blocking constraint
  localparam int BankLocal = `LH_BANKS;
  localparam int PerGroup = `LH_BANKS_PER_BG;
  localparam logic [1:0] CauseRas = 2'd0;
  localparam logic [1:0] CauseRtp = 2'd1;
  localparam logic [1:0] CauseWr = 2'd2;

  logic [3:0] row_op;
  logic [3:0] col_op;
  int row_bank;
  int col_bank;

  assign row_op = cmd0[`LH_C_OP+:4];
  assign col_op = cmd1[`LH_C_OP+:4];
  assign row_bank = int'(cmd0[`LH_C_RANK]) * BankLocal + int'(cmd0[`LH_C_BG+:3]) * PerGroup +
      int'(cmd0[`LH_C_BANK+:2]);
  assign col_bank = int'(cmd1[`LH_C_RANK]) * BankLocal + int'(cmd1[`LH_C_BG+:3]) * PerGroup +
      int'(cmd1[`LH_C_BANK+:2]);

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [7:0] left;
    logic [1:0] cause;
    logic [7:0] load;
    logic [1:0] load_cause;
    logic loaded;

    always_comb begin
      loaded = 1'b0;
      load = 8'd0;
      load_cause = CauseRas;
      if (row_op == `LH_OP_ACT && row_bank == b) begin
        loaded = 1'b1;
        load = cfg_t_ras;
        load_cause = CauseRas;
      end else if ((col_op == `LH_OP_RD || col_op == `LH_OP_RDA) && col_bank == b) begin
        loaded = 1'b1;
        load = cfg_t_rtp;
        load_cause = CauseRtp;
      end else if ((col_op == `LH_OP_WR || col_op == `LH_OP_WRA) && col_bank == b) begin
        loaded = 1'b1;
        load = cfg_t_wr;
        load_cause = CauseWr;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        left  <= 8'd0;
        cause <= CauseRas;
      end else if (loaded && load >= left) begin
        left  <= load;
        cause <= load_cause;
      end else if (left != 8'd0) begin
        left <= left - 8'd1;
      end
    end

    logic blocked;
    assign blocked = bank_open[b] && closing[b] && !pre_ready[b];

    cp_pre_blocked_tras :
    cover property (@(posedge clk) disable iff (!rst_n) blocked && cause == CauseRas);
    cp_pre_blocked_trtp :
    cover property (@(posedge clk) disable iff (!rst_n) blocked && cause == CauseRtp);
    cp_pre_blocked_twr :
    cover property (@(posedge clk) disable iff (!rst_n) blocked && cause == CauseWr);
  end

  // state in the cycle before a reset, which the first reset of the run does not count for
  logic       rst_n_last = 1'b0;
  logic       open_last;
  logic       writes_last;
  logic [9:0] refresh_left;

  always_ff @(posedge clk) begin
    rst_n_last  <= rst_n;
    open_last   <= |bank_open;
    writes_last <= wq_count != '0;
    if (!rst_n) begin
      refresh_left <= 10'd0;
    end else if (row_op == `LH_OP_REFAB || row_op == `LH_OP_REFSB) begin
      refresh_left <= cfg_t_rfc1;
    end else if (refresh_left != 10'd0) begin
      refresh_left <= refresh_left - 10'd1;
    end
  end

  cp_reset_during_refresh :
  cover property (@(posedge clk) rst_n_last && !rst_n && refresh_left != 10'd0);
  cp_reset_open_banks :
  cover property (@(posedge clk) rst_n_last && !rst_n && open_last);
  cp_reset_queued_writes :
  cover property (@(posedge clk) rst_n_last && !rst_n && writes_last);

endmodule

module lh_phy_cover #(
    parameter SLOTS = 64
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      error_now,
    input logic [         SLOTS-1:0] tag_valid_reg,
    input logic [SLOTS*`LH_RT_W-1:0] tag_reg
);

  logic merge_in_flight;

  always_comb begin
    merge_in_flight = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (tag_valid_reg[i] && tag_reg[i*`LH_RT_W+`LH_RT_KIND+:2] == `LH_RT_KIND_MERGE) begin
        merge_in_flight = 1'b1;
      end
    end
  end

  cp_phy_error_reads_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) error_now && |tag_valid_reg && !merge_in_flight);
  cp_phy_error_merge_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) error_now && merge_in_flight);

endmodule

bind lh_subch lh_subch_cover #(
    .BANKS(BANKS)
) u_lh_subch_cover (
    .clk(clk),
    .rst_n(rst_n),
    .cmd0(cmd0),
    .cmd1(cmd1),
    .cfg_t_ras(cfg_t_ras),
    .cfg_t_rtp(cfg_t_rtp),
    .cfg_t_wr(cfg_t_wr),
    .cfg_t_rfc1(cfg_t_rfc1),
    .cfg_ref_fgr(cfg_ref_fgr),
    .bank_open(bank_open),
    .pre_ready(u_bank.pre_ready),
    .rd_ok(u_sched.rd_ok),
    .wr_ok(u_sched.wr_ok),
    .closing(u_sched.closing_rd | u_sched.closing_wr),
    .rq_full(u_sched.rq_full),
    .wq_full(u_sched.wq_full),
    .wq_count(u_sched.u_wq.count),
    .rd_insert(u_sched.rd_insert),
    .rd_insert_port(u_sched.rd_insert_port),
    .rd_wdep_valid(u_sched.rd_wdep_valid),
    .dep_port(u_sched.u_wq.port_reg[u_sched.rd_wdep_idx]),
    .rq_valid(u_sched.u_rq.valid_reg),
    .rq_wdep(u_sched.u_rq.wdep_reg),
    .merge_valid(merge_valid),
    .merge_err(merge_err),
    .ref_issue(ref_issue),
    .ref_due(ref_due),
    .ref_urgent(ref_urgent),
    .ref_sb(ref_sb),
    .ref_sb_bank(ref_sb_bank),
    .closing_row(u_sched.u_row.closing_reg),
    .row_pre_ok(u_sched.row_pre_ok),
    .mit_busy(bank_busy),
    .write_mode(u_sched.u_col.write_mode_reg),
    .write_next(u_sched.u_col.write_next),
    .write_stalled(u_sched.u_col.write_stalled),
    .read_held(u_sched.u_col.read_held),
    .rq_aged_any(u_sched.u_col.rq_aged_any),
    .wq_aged_any(u_sched.u_col.wq_aged_any),
    .merge_hold(u_sched.u_col.merge_hold),
    .wq_urgent_any(u_sched.u_col.wq_urgent_any),
    .reads_waiting(u_sched.u_col.reads_waiting),
    .wq_eligible_any(u_sched.u_col.wq_eligible_any),
    .wq_count_wide(u_sched.u_col.wq_count_wide),
    .cfg_wm_high(u_sched.u_col.cfg_wm_high),
    .cfg_wm_low(u_sched.u_col.cfg_wm_low)
);

bind lh_phy lh_phy_cover #(
    .SLOTS(SLOTS)
) u_lh_phy_cover (
    .clk(clk),
    .rst_n(rst_n),
    .error_now(error_now),
    .tag_valid_reg(tag_valid_reg),
    .tag_reg(tag_reg)
);
