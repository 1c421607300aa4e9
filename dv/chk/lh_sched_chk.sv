`include "lh_defs.vh"

module lh_sched_chk #(
    parameter int RANKS = `LH_RANKS,
    parameter int BANKS = RANKS * `LH_BANKS,
    parameter int RQ = `LH_RQ_DEPTH,
    parameter int WQ = `LH_WQ_DEPTH
) (
    input logic                       clk,
    input logic                       queue_clk,
    input logic                       rst_n,
    input logic [`LH_PORTS-1:0]       rd_voq_valid,
    input logic [`LH_PORTS-1:0]       rd_voq_ready,
    input logic [`LH_PORTS*`LH_RQ_W-1:0] rd_voq_req,
    input logic [`LH_PORTS-1:0]       rd_park,
    input logic [`LH_PORTS-1:0]       wr_voq_valid,
    input logic [`LH_PORTS-1:0]       wr_voq_ready,
    input logic [`LH_PORTS-1:0]       wr_data_valid,
    input logic [`LH_CMD_W-1:0]       cmd0,
    input logic [`LH_CMD_W-1:0]       cmd1,
    input logic [BANKS-1:0]           bank_open,
    input logic [BANKS*`LH_ROW_W-1:0] bank_row,
    input logic [BANKS-1:0]           closing_rd,
    input logic [BANKS-1:0]           closing_wr,
    input logic [RANKS-1:0]           rank_closing,
    input logic                       merge_valid,
    input logic [`LH_WQ_IDX_W-1:0]    merge_slot,
    // queue state
    input logic                       rd_insert,
    input logic [1:0]                 rd_insert_port,
    input logic [`LH_RQ_W-1:0]        rd_insert_req,
    input logic [`LH_RQ_IDX_W-1:0]    rq_free_idx,
    input logic                       wr_insert,
    input logic [`LH_WQ_IDX_W-1:0]    wq_free_idx,
    input logic [RQ-1:0]              rq_valid,
    input logic [RQ-1:0]              rq_wdep,
    input logic [`LH_WQ_IDX_W-1:0]    rq_wdep_idx [RQ],
    input logic [`LH_A_W-1:0]         rq_addr [RQ],
    input logic [1:0]                 rq_port [RQ],
    input logic [`LH_PORTS*7-1:0]     rq_port_count,
    input logic [WQ-1:0]              wq_valid,
    input logic [WQ-1:0]              wq_wdep,
    input logic [`LH_WQ_IDX_W-1:0]    wq_wdep_idx [WQ],
    input logic [`LH_A_W-1:0]         wq_addr [WQ],
    input logic [1:0]                 wq_port [WQ],
    input logic [WQ-1:0]              wq_partial,
    input logic [WQ-1:0]              wq_merge_issued,
    input logic [WQ-1:0]              wq_merge_done,
    input logic [`LH_WQ_IDX_W:0]      wq_count,
    input logic [`LH_PORTS*6-1:0]     wq_port_count,
    input logic [1:0]                 release_valid,
    input logic [2*`LH_WQ_IDX_W-1:0]  release_idx,
    input logic                       rq_take,
    input logic [`LH_RQ_IDX_W-1:0]    rq_take_idx,
    input logic                       wr_take,
    input logic [`LH_WQ_IDX_W-1:0]    wr_take_idx,
    input logic                       merge_take,
    input logic [`LH_WQ_IDX_W-1:0]    merge_take_idx,
    input logic [`LH_A_W-1:0]         col_addr,
    input logic [`LH_MERGE_LINES-1:0] line_busy,
    input logic [1:0]                 wq_line [WQ],
    input logic [WQ-1:0]              wq_drop,
    input logic                       rq_insert,
    input logic                       wq_insert,
    input logic [RQ-1:0]              rq_scrub,
    input logic [WQ-1:0]              wq_scrub,
    input logic                       scrub_rd_ready,
    input logic                       scrub_wr_ready,
    input logic                       scrub_wr_drop,
    // row claims
    input logic                       cmd0_mit,
    input logic                       write_mode,
    input logic                       wq_act_found,
    input logic [BANKS-1:0]           bank_busy,
    input logic [RANKS-1:0]           rank_close,
    input logic [RANKS-1:0]           ref_urgent,
    input logic [RANKS-1:0]           ref_sb,
    input logic [RANKS*2-1:0]         ref_sb_bank,
    input logic                       run,
    input logic [BANKS-1:0]           pre_ok,
    input logic [BANKS-1:0]           open_settled,
    input logic [BANKS-1:0]           closing_reg,
    input logic [BANKS-1:0]           aged_stop,
    input logic [BANKS-1:0]           hit_rd_view,
    input logic [BANKS-1:0]           hit_wr_view,
    input logic [BANKS-1:0]           aged_miss_view,
    input logic [BANKS-1:0]           claim,
    input logic [RQ-1:0]              rq_hit,
    input logic [RQ-1:0]              rq_aged,
    input logic [RQ-1:0]              rq_rdep,
    input logic [WQ-1:0]              wq_hit,
    input logic [WQ-1:0]              wq_aged,
    // forced write run
    input logic [7:0]                 cfg_rank_run,
    input logic [BANKS-1:0]           act_allowed,
    input logic                       run_start,
    input logic                       run_reg,
    input logic [WQ-1:0]              snapshot,
    input logic [BANKS-1:0]           owed_bank,
    input logic [BANKS-1:0]           read_wait,
    input logic                       defer_expired
);

  // issue-register decode
  wire [3:0] row_op = cmd0[`LH_C_OP+:4];
  wire [3:0] col_op = cmd1[`LH_C_OP+:4];
  wire col_cas = (col_op >= `LH_OP_RD) && (col_op <= `LH_OP_WRA);
  int row_bank;
  int col_bank;
  int row_rank;
  int col_rank;
  assign row_rank = (RANKS > 1) ? int'(cmd0[`LH_C_RANK]) : 0;
  assign col_rank = (RANKS > 1) ? int'(cmd1[`LH_C_RANK]) : 0;
  assign row_bank = int'(cmd0[`LH_C_RANK]) * `LH_BANKS + int'(cmd0[`LH_C_BG+:3]) * 4 + int'(cmd0[`LH_C_BANK+:2]);
  assign col_bank = int'(cmd1[`LH_C_RANK]) * `LH_BANKS + int'(cmd1[`LH_C_BG+:3]) * 4 + int'(cmd1[`LH_C_BANK+:2]);

  // Handshakes and insertions are checked on the queue clock. The scheduler clock is gated
  // while both queues are empty, so the first insertion after idle has no edge of its own.

  // handshakes
  logic [`LH_PORTS-1:0] wr_ready_q;
  always @(posedge queue_clk) wr_ready_q <= wr_voq_ready;
  assert property (@(posedge queue_clk) disable iff (!rst_n)
                   $onehot0(rd_voq_ready & ~rd_park) && $onehot0(wr_voq_ready))
  else $error("lh_sched_chk: more than one head taken per queue");
  assert property (@(posedge queue_clk) disable iff (!rst_n) (rd_park & ~rd_voq_ready) == 0)
  else $error("lh_sched_chk: head held without leaving its VOQ");

  // reads of one port and bank enter the queue in VOQ order, held or not
  localparam int BankKeyW = 6;
  typedef logic [BankKeyW+1:0] bank_key_t;
  logic [`LH_RQ_W-1:0] voq_order[bank_key_t][$];
  always @(posedge queue_clk) begin
    if (!rst_n) begin
      voq_order.delete();
    end else begin
      for (int p = 0; p < `LH_PORTS; p++)
        if (rd_voq_valid[p] && rd_voq_ready[p]) begin
          bank_key_t key;
          key = {2'(p), rd_voq_req[p*`LH_RQ_W+`LH_RQ_ADDR+`LH_A_BANK+:BankKeyW]};
          voq_order[key].push_back(rd_voq_req[p*`LH_RQ_W+:`LH_RQ_W]);
        end
      if (rd_insert) begin
        bank_key_t key;
        key = {rd_insert_port, rd_insert_req[`LH_RQ_ADDR+`LH_A_BANK+:BankKeyW]};
        if (!voq_order.exists(key) || voq_order[key].size() == 0)
          $error("lh_sched_chk: port %0d read inserted without leaving its VOQ", rd_insert_port);
        else if (voq_order[key][0] != rd_insert_req)
          $error("lh_sched_chk: port %0d read inserted ahead of an older read of its bank", rd_insert_port);
        else void'(voq_order[key].pop_front());
      end
    end
  end
  assert property (@(posedge queue_clk) disable iff (!rst_n) ((rd_voq_ready & ~rd_voq_valid) == 0) &&
                   ((wr_voq_ready & ~wr_voq_valid) == 0))
  else $error("lh_sched_chk: ready without valid");
  assert property (@(posedge queue_clk) disable iff (!rst_n) wr_insert |=> ((wr_data_valid & wr_ready_q) != 0))
  else $error("lh_sched_chk: write data missing the cycle after insertion");
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_valid |-> (wq_valid[merge_slot] && wq_partial[merge_slot] &&
                                    wq_merge_issued[merge_slot] && !wq_merge_done[merge_slot]))
  else $error("lh_sched_chk: merge return for slot %0d with no merge read outstanding", merge_slot);

  // closing bits as seen by the pick one cycle earlier
  logic [BANKS-1:0] closing_q;
  logic [BANKS-1:0] closing_rd_q;
  logic [BANKS-1:0] closing_wr_q;
  logic [RANKS-1:0] rank_closing_q;
  always @(posedge clk) begin
    closing_q <= closing_rd | closing_wr;
    closing_rd_q <= closing_rd;
    closing_wr_q <= closing_wr;
    rank_closing_q <= rank_closing;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (row_op == `LH_OP_PRE) |-> closing_q[row_bank])
  else $error("lh_sched_chk: PRE without a closing bit");
  assert property (@(posedge clk) disable iff (!rst_n)
                   (row_op == `LH_OP_PREAB) |-> rank_closing_q[row_rank])
  else $error("lh_sched_chk: PREAB without a rank closing bit");
  wire col_write = (col_op == `LH_OP_WR) || (col_op == `LH_OP_WRA);
  wire col_ap = (col_op == `LH_OP_RDA) || (col_op == `LH_OP_WRA);
  a_claim_cas :
  assert property (@(posedge clk) disable iff (!rst_n)
                   col_cas |-> !(col_write ? closing_wr_q[col_bank] : closing_rd_q[col_bank]) &&
                   !rank_closing_q[col_rank])
  else $error("lh_sched_chk: CAS to a bank closing for its kind");

  // no ACT to a target bank of a refresh at its bound
  logic [RANKS-1:0] ref_urgent_q;
  logic [RANKS-1:0] ref_sb_q;
  logic [RANKS*2-1:0] ref_sb_bank_q;
  always @(posedge clk) begin
    ref_urgent_q <= ref_urgent;
    ref_sb_q <= ref_sb;
    ref_sb_bank_q <= ref_sb_bank;
  end

  a_urgent_no_act :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (row_op == `LH_OP_ACT) && ref_urgent_q[row_rank] |->
                   ref_sb_q[row_rank] && int'(row_bank % 4) != int'(ref_sb_bank_q[row_rank*2+:2]))
  else $error("lh_sched_chk: ACT to bank %0d that the urgent refresh of rank %0d targets",
              row_bank, row_rank);

  // the closes of a same-bank refresh at its bound follow only the refresh commands at their
  // bound and the precharge-all for a refresh, and go ahead of mitigation and power commands
  logic [BANKS-1:0] sb_close_ready;
  logic [BANKS-1:0] sb_close_ready_q;
  logic run_q;
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      int r;
      r = b / `LH_BANKS;
      sb_close_ready[b] = ref_urgent[r] && ref_sb[r] && (b % 4) == int'(ref_sb_bank[r*2+:2]) &&
          closing_reg[b] && pre_ok[b];
    end
  end
  always @(posedge clk) begin
    sb_close_ready_q <= sb_close_ready;
    run_q <= run;
  end

  wire row_power = (row_op == `LH_OP_PDE) || (row_op == `LH_OP_PDX) || (row_op == `LH_OP_SRE) ||
      (row_op == `LH_OP_SRX);
  wire row_urgent_ref = ((row_op == `LH_OP_REFAB) || (row_op == `LH_OP_REFSB)) && ref_urgent_q[row_rank];

  a_sb_close_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (sb_close_ready_q != 0) && run_q |->
                   !cmd0_mit && !row_power &&
                   (row_urgent_ref || (row_op == `LH_OP_PREAB) ||
                    ((row_op == `LH_OP_PRE) && sb_close_ready_q[row_bank])))
  else $error("lh_sched_chk: row command %0d to bank %0d (mitigation %0b) ahead of the close of banks %h for an urgent REFSB",
              row_op, row_bank, cmd0_mit, sb_close_ready_q);

  // row claim model
  // The queue views of aged free entries are rebuilt here from the entry arrays, one cycle
  // late like the row picker's, and the claim follows the rule from the issue registers.
  localparam int BankIdxW = ((RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2;
  logic [BANKS-1:0] view_free_rd;
  logic [BANKS-1:0] view_free_merge;
  logic [BANKS-1:0] view_free_wr;
  logic [BANKS-1:0] view_free_rd_q;
  logic [BANKS-1:0] view_free_merge_q;
  logic [BANKS-1:0] view_free_wr_q;
  logic [BANKS-1:0] model_claim;
  logic [BANKS-1:0] model_write;
  logic [BANKS-1:0] model_live;
  logic [BANKS-1:0] model_aged_holder;
  logic [BANKS-1:0] forced;
  logic act_write_q;

  always_comb begin
    view_free_rd = '0;
    view_free_merge = '0;
    view_free_wr = '0;
    for (int i = 0; i < RQ; i++)
      if (rq_valid[i] && rq_hit[i] && rq_aged[i] && !rq_wdep[i] && !rq_rdep[i])
        view_free_rd[rq_addr[i][`LH_A_BANK+:BankIdxW]] = 1'b1;
    for (int i = 0; i < WQ; i++)
      if (wq_valid[i] && !wq_drop[i] && wq_hit[i] && wq_aged[i] && !wq_wdep[i]) begin
        if (wq_partial[i] && !wq_merge_issued[i]) view_free_merge[wq_addr[i][`LH_A_BANK+:BankIdxW]] = 1'b1;
        else view_free_wr[wq_addr[i][`LH_A_BANK+:BankIdxW]] = 1'b1;
      end
    for (int b = 0; b < BANKS; b++) begin
      int r;
      r = b / `LH_BANKS;
      model_live[b] = model_claim[b] && !(col_cas && col_bank == b && col_write == model_write[b]);
      model_aged_holder[b] = model_write[b] ? view_free_wr_q[b] :
          (view_free_rd_q[b] || (view_free_merge_q[b] && !(&line_busy)));
      forced[b] = bank_busy[b] || rank_close[r] ||
          (ref_sb[r] && (b % 4) == int'(ref_sb_bank[r*2+:2]));
    end
  end

  always @(posedge clk) begin
    view_free_rd_q <= view_free_rd;
    view_free_merge_q <= view_free_merge;
    view_free_wr_q <= view_free_wr;
    act_write_q <= write_mode && wq_act_found;
    if (!rst_n) begin
      model_claim <= '0;
      model_write <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        logic holder;
        logic ends;
        holder = model_write[b] ? hit_wr_view[b] : hit_rd_view[b];
        ends = !bank_open[b] || (row_op == `LH_OP_PRE && row_bank == b) ||
            (row_op == `LH_OP_PREAB && row_rank == b / `LH_BANKS) || (col_ap && col_bank == b) ||
            !model_live[b] ||
            (open_settled[b] && (!holder || (aged_miss_view[b] && !model_aged_holder[b])));
        if (row_op == `LH_OP_ACT && row_bank == b && !cmd0_mit) begin
          model_claim[b] <= 1'b1;
          model_write[b] <= act_write_q;
        end else if (ends) begin
          model_claim[b] <= 1'b0;
        end
      end
    end
  end

  a_claim_match :
  assert property (@(posedge clk) disable iff (!rst_n) claim == model_claim)
  else $error("lh_sched_chk: row claims %h, model %h", claim, model_claim);

  // a claimed row is closed only by refresh, mitigation or power entry
  logic [BANKS-1:0] model_claim_q;
  logic [BANKS-1:0] model_live_q;
  logic [BANKS-1:0] model_write_q;
  logic [BANKS-1:0] forced_q;
  logic [BANKS-1:0] closing_reg_q;
  logic [RANKS-1:0] rank_forced_q;
  logic [RANKS-1:0] rank_forced_qq;
  always @(posedge clk) begin
    model_claim_q <= model_claim;
    model_live_q <= model_live;
    model_write_q <= model_write;
    forced_q <= forced;
    closing_reg_q <= closing_reg;
    rank_forced_q <= ref_urgent | rank_close;
    rank_forced_qq <= rank_forced_q;
  end

  a_claim_close :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (closing_reg & ~closing_reg_q & model_claim_q & ~forced_q) == '0)
  else $error("lh_sched_chk: claimed banks %h closed without refresh, mitigation or power entry",
              closing_reg & ~closing_reg_q & model_claim_q & ~forced_q);

  a_claim_preab :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (row_op == `LH_OP_PREAB && ((model_claim_q >> (row_rank * `LH_BANKS)) & {`LH_BANKS{1'b1}}) != 0) |->
                   (rank_forced_q[row_rank] || rank_forced_qq[row_rank]))
  else $error("lh_sched_chk: PREAB of rank %0d with a claimed bank", row_rank);

  a_claim_ap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(col_ap && model_live_q[col_bank] && model_write_q[col_bank] != col_write))
  else $error("lh_sched_chk: auto-precharge of the other kind to claimed bank %0d", col_bank);

  // claim cover points
  logic [BANKS-1:0] aged_opener;
  always @(posedge clk) begin
    if (!rst_n) aged_opener <= '0;
    else
      for (int b = 0; b < BANKS; b++)
        if (row_op == `LH_OP_ACT && row_bank == b) aged_opener[b] <= 1'b0;
        else if (model_claim[b] && open_settled[b] && aged_miss_view[b] && model_aged_holder[b])
          aged_opener[b] <= 1'b1;
  end

  cp_claim_cap_stop :
  cover property (@(posedge clk) disable iff (!rst_n) |(model_live & aged_stop));
  cp_claim_aged_release :
  cover property (@(posedge clk) disable iff (!rst_n)
                  |(model_live & open_settled & bank_open & aged_miss_view & ~model_aged_holder &
                    ((model_write & hit_wr_view) | (~model_write & hit_rd_view))));
  cp_claim_merge_release :
  cover property (@(posedge clk) disable iff (!rst_n)
                  (&line_busy) && |(model_live & ~model_write & open_settled & bank_open & aged_miss_view &
                                    view_free_merge_q & ~view_free_rd_q));
  cp_claim_aged_opener_cas :
  cover property (@(posedge clk) disable iff (!rst_n)
                  col_cas && model_claim[col_bank] && aged_opener[col_bank] &&
                  col_write == model_write[col_bank] && aged_stop[col_bank]);

  // a CAS goes to an open bank holding its row
  logic [`LH_ROW_W-1:0] cas_row;
  always @(posedge clk) cas_row <= col_addr[`LH_A_ROW+:`LH_ROW_W];
  assert property (@(posedge clk) disable iff (!rst_n)
                   col_cas |-> bank_open[col_bank] && bank_row[col_bank*`LH_ROW_W+:`LH_ROW_W] == cas_row)
  else $error("lh_sched_chk: CAS to bank %0d without its row open", col_bank);

  // forced write run
  logic [WQ-1:0] snapshot_q;
  logic run_start_q;
  logic snapshot_hit_q;
  int run_writes;
  always @(posedge clk) begin
    snapshot_q <= snapshot;
    run_start_q <= run_start;
    snapshot_hit_q <= |(snapshot & wq_valid & ~wq_drop & wq_hit);
    if (!rst_n || run_start) run_writes <= 0;
    else if (run_reg && wr_take) run_writes <= run_writes + 1;
  end

  a_run_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) (snapshot & ~snapshot_q) != 0 |-> run_start_q)
  else $error("lh_sched_chk: writes %h joined the run snapshot after its start", snapshot & ~snapshot_q);

  a_run_cap :
  assert property (@(posedge clk) disable iff (!rst_n) run_writes <= int'(cfg_rank_run) + 1)
  else $error("lh_sched_chk: write run took %0d writes, RANK_RUN %0d", run_writes, cfg_rank_run);

  a_run_hits :
  assert property (@(posedge clk) disable iff (!rst_n) run_reg && !run_start_q |-> snapshot_hit_q)
  else $error("lh_sched_chk: write run held with no row hit left in its snapshot");

  // bank owed to an aged write miss once it has let a read take the ACT, rebuilt from the entries
  logic [WQ-1:0] model_yield;
  logic [BANKS-1:0] model_owed;
  logic [BANKS-1:0] model_owed_next;
  logic [WQ-1:0] aged_free_miss;
  logic [WQ-1:0] wq_ready_data;
  logic [WQ-1:0] model_defer;
  always_comb begin
    model_owed_next = '0;
    for (int i = 0; i < WQ; i++) begin
      int b;
      b = int'(wq_addr[i][`LH_A_BANK+:BankIdxW]);
      wq_ready_data[i] = !wq_partial[i] || wq_merge_done[i];
      aged_free_miss[i] = wq_valid[i] && !wq_drop[i] && !wq_wdep[i] && wq_ready_data[i] && wq_aged[i] && !wq_hit[i];
      model_defer[i] = aged_free_miss[i] && act_allowed[b] && read_wait[b] && !model_yield[i] && !defer_expired;
      if (model_yield[i] && aged_free_miss[i]) model_owed_next[wq_addr[i][`LH_A_BANK+:BankIdxW]] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      model_yield <= '0;
      model_owed <= '0;
    end else begin
      model_owed <= model_owed_next;
      for (int i = 0; i < WQ; i++)
        if (!wq_valid[i]) model_yield[i] <= 1'b0;
        else if (row_op == `LH_OP_ACT && act_write_q && !cmd0_mit && row_bank == int'(wq_addr[i][`LH_A_BANK+:BankIdxW]))
          model_yield[i] <= 1'b0;
        else if (aged_free_miss[i] &&
                 ((act_allowed[wq_addr[i][`LH_A_BANK+:BankIdxW]] && !write_mode && !model_defer[i]) ||
                  (row_op == `LH_OP_ACT && !act_write_q && !cmd0_mit &&
                   row_bank == int'(wq_addr[i][`LH_A_BANK+:BankIdxW]))))
          model_yield[i] <= 1'b1;
    end
  end

  logic [BANKS-1:0] model_owed_q;
  always @(posedge clk) model_owed_q <= model_owed;

  a_owed_match :
  assert property (@(posedge clk) disable iff (!rst_n) owed_bank == model_owed)
  else $error("lh_sched_chk: owed banks %h, model %h", owed_bank, model_owed);

  a_owed_act :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (row_op == `LH_OP_ACT && !cmd0_mit && !act_write_q) |-> !model_owed_q[row_bank])
  else $error("lh_sched_chk: read ACT to bank %0d owed to an aged write", row_bank);

  cp_run_long :
  cover property (@(posedge clk) disable iff (!rst_n) run_reg && run_writes >= 2);
  cp_owed_act :
  cover property (@(posedge clk) disable iff (!rst_n) |(model_owed & act_allowed));

  // insertion order of every entry, writes of a cycle ahead of its read
  longint queue_cycle;
  longint rq_stamp[RQ];
  longint wq_stamp[WQ];

  always @(posedge queue_clk) begin
    if (!rst_n) begin
      queue_cycle <= 0;
    end else begin
      queue_cycle <= queue_cycle + 1;
      if (rq_insert) rq_stamp[rq_free_idx] <= 2 * queue_cycle + 1;
      if (wq_insert) wq_stamp[wq_free_idx] <= 2 * queue_cycle;
    end
  end

  // ordering at the pick
  always @(posedge clk) begin
    if (rst_n) begin
      if (rq_take) begin
        for (int j = 0; j < WQ; j++)
          if (wq_valid[j] && wq_addr[j] == rq_addr[rq_take_idx] && wq_stamp[j] < rq_stamp[rq_take_idx])
            $error("lh_sched_chk: read %0d issued past older write %0d to its line", rq_take_idx, j);
        for (int j = 0; j < RQ; j++)
          if (rq_valid[j] && j != rq_take_idx && rq_addr[j] == rq_addr[rq_take_idx] &&
              rq_stamp[j] < rq_stamp[rq_take_idx])
            $error("lh_sched_chk: read %0d issued ahead of older read %0d to its line", rq_take_idx, j);
      end
      if (wr_take || merge_take) begin
        int w;
        w = wr_take ? int'(wr_take_idx) : int'(merge_take_idx);
        for (int j = 0; j < WQ; j++)
          if (wq_valid[j] && j != w && wq_addr[j] == wq_addr[w] && wq_stamp[j] < wq_stamp[w])
            $error("lh_sched_chk: write %0d issued ahead of older write %0d to its line", w, j);
      end
    end
  end

  // dependencies point at queued writes or at a release in flight
  function automatic bit released(logic [`LH_WQ_IDX_W-1:0] idx);
    return (release_valid[0] && release_idx[0+:`LH_WQ_IDX_W] == idx) ||
           (release_valid[1] && release_idx[`LH_WQ_IDX_W+:`LH_WQ_IDX_W] == idx);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < RQ; i++)
        if (rq_valid[i] && rq_wdep[i] && !wq_valid[rq_wdep_idx[i]] && !released(rq_wdep_idx[i]))
          $error("lh_sched_chk: read %0d waits on write %0d that has left", i, rq_wdep_idx[i]);
      for (int i = 0; i < WQ; i++)
        if (wq_valid[i] && wq_wdep[i] && !wq_valid[wq_wdep_idx[i]] && !released(wq_wdep_idx[i]))
          $error("lh_sched_chk: write %0d waits on write %0d that has left", i, wq_wdep_idx[i]);
    end
  end

  // occupancy accounting
  always @(posedge clk) begin
    if (rst_n) begin
      int rd_count[`LH_PORTS];
      int wr_count[`LH_PORTS];
      int wr_total;
      wr_total = 0;
      for (int p = 0; p < `LH_PORTS; p++) begin
        rd_count[p] = 0;
        wr_count[p] = 0;
      end
      for (int i = 0; i < RQ; i++) if (rq_valid[i] && !rq_scrub[i]) rd_count[rq_port[i]]++;
      for (int i = 0; i < WQ; i++)
        if (wq_valid[i]) begin
          if (!wq_scrub[i]) wr_count[wq_port[i]]++;
          wr_total++;
        end
      for (int p = 0; p < `LH_PORTS; p++) begin
        if (rd_count[p] != int'(rq_port_count[p*7+:7]))
          $error("lh_sched_chk: port %0d holds %0d reads, counted %0d", p, rd_count[p], rq_port_count[p*7+:7]);
        if (wr_count[p] != int'(wq_port_count[p*6+:6]))
          $error("lh_sched_chk: port %0d holds %0d writes, counted %0d", p, wr_count[p], wq_port_count[p*6+:6]);
      end
      if (wr_total != int'(wq_count))
        $error("lh_sched_chk: write queue holds %0d, counted %0d", wr_total, wq_count);
    end
  end

  // every busy merge line belongs to exactly one partial write with its merge read issued,
  // and a write waiting to be dropped has already given its line back
  always @(posedge clk) begin
    if (rst_n) begin
      for (int l = 0; l < `LH_MERGE_LINES; l++) begin
        int owners;
        owners = 0;
        for (int i = 0; i < WQ; i++)
          if (wq_valid[i] && wq_partial[i] && wq_merge_issued[i] && !wq_drop[i] && wq_line[i] == l) owners++;
        if (owners != (line_busy[l] ? 1 : 0))
          $error("lh_sched_chk: merge line %0d busy %0d with %0d owners", l, line_busy[l], owners);
      end
    end
  end

  // scrub insertion waits for a cycle without a port insertion of its kind
  assert property (@(posedge queue_clk) disable iff (!rst_n) !(scrub_rd_ready && rd_insert))
  else $error("lh_sched_chk: scrub read inserted beside a port read");
  assert property (@(posedge queue_clk) disable iff (!rst_n) !(scrub_wr_ready && wr_insert))
  else $error("lh_sched_chk: scrub write-back taken beside a port write");
  assert property (@(posedge queue_clk) disable iff (!rst_n) scrub_wr_ready |-> scrub_wr_drop || wq_insert)
  else $error("lh_sched_chk: scrub write-back taken without insertion or drop");

  wire inputs_unused = ^{rd_insert_port};

endmodule

bind lh_sched lh_sched_chk u_lh_sched_chk (
    .clk(clk),
    .queue_clk(queue_clk),
    .rst_n(rst_n),
    .rd_voq_valid(rd_voq_valid),
    .rd_voq_ready(rd_voq_ready),
    .rd_voq_req(rd_voq_req),
    .rd_park({u_ins.g_hold[3].park, u_ins.g_hold[2].park, u_ins.g_hold[1].park, u_ins.g_hold[0].park}),
    .wr_voq_valid(wr_voq_valid),
    .wr_voq_ready(wr_voq_ready),
    .wr_data_valid(wr_data_valid),
    .cmd0(cmd0),
    .cmd1(cmd1),
    .bank_open(bank_open),
    .bank_row(bank_row),
    .closing_rd(closing_rd),
    .closing_wr(closing_wr),
    .rank_closing(rank_closing),
    .merge_valid(merge_valid),
    .merge_slot(merge_slot),
    .rd_insert(rd_insert),
    .rd_insert_port(rd_insert_port),
    .rd_insert_req(rd_insert_req),
    .rq_free_idx(u_rq.free_idx),
    .wr_insert(wr_insert),
    .wq_free_idx(u_wq.free_idx),
    .rq_valid(u_rq.valid_reg),
    .rq_wdep(u_rq.wdep_reg),
    .rq_wdep_idx(u_rq.wdep_idx_reg),
    .rq_addr(u_rq.addr_reg),
    .rq_port(u_rq.port_reg),
    .rq_port_count(u_rq.port_count_reg),
    .wq_valid(u_wq.valid_reg),
    .wq_wdep(u_wq.wdep_reg),
    .wq_wdep_idx(u_wq.wdep_idx_reg),
    .wq_addr(u_wq.addr_reg),
    .wq_port(u_wq.port_reg),
    .wq_partial(u_wq.partial_reg),
    .wq_merge_issued(u_wq.merge_issued_reg),
    .wq_merge_done(u_wq.merge_done_reg),
    .wq_count(u_wq.count_reg),
    .wq_port_count(u_wq.port_count_reg),
    .release_valid(release_valid),
    .release_idx(release_idx),
    .rq_take(rq_take),
    .rq_take_idx(u_rq.cas_idx),
    .wr_take(wr_take),
    .wr_take_idx(u_wq.wr_idx),
    .merge_take(merge_take),
    .merge_take_idx(u_wq.merge_idx),
    .col_addr(u_col.addr),
    .line_busy(u_wq.line_busy_reg),
    .wq_line(u_wq.line_reg),
    .wq_drop(u_wq.drop_reg),
    .rq_insert(rq_insert),
    .wq_insert(wq_insert),
    .rq_scrub(u_rq.scrub_reg),
    .wq_scrub(u_wq.scrub_reg),
    .scrub_rd_ready(scrub_rd_ready),
    .scrub_wr_ready(scrub_wr_ready),
    .scrub_wr_drop(scrub_wr_drop),
    .cmd0_mit(cmd0_mit_reg),
    .write_mode(write_mode),
    .wq_act_found(wq_act_found),
    .bank_busy(bank_busy),
    .rank_close(rank_close),
    .ref_urgent(ref_urgent),
    .ref_sb(ref_sb),
    .ref_sb_bank(ref_sb_bank),
    .run(run),
    .pre_ok(row_pre_ok),
    .open_settled(u_row.open_settled_reg),
    .closing_reg(u_row.closing_reg),
    .aged_stop(u_row.aged_stop_reg),
    .hit_rd_view(u_row.hit_rd_reg),
    .hit_wr_view(u_row.hit_wr_reg),
    .aged_miss_view(u_row.aged_miss_rd_reg | u_row.aged_miss_wr_reg),
    .claim(u_row.claim_reg),
    .rq_hit(u_rq.hit_reg),
    .rq_aged(u_rq.aged_reg),
    .rq_rdep(u_rq.rdep_reg),
    .wq_hit(u_wq.hit_reg),
    .wq_aged(u_wq.aged_reg),
    .cfg_rank_run(cfg_rank_run),
    .act_allowed(demand_act_allowed),
    .run_start(run_start),
    .run_reg(u_col.run_reg),
    .snapshot(u_wq.snapshot_reg),
    .owed_bank(owed_bank),
    .read_wait(read_miss_reg),
    .defer_expired(defer_expired)
);
