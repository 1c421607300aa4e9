`include "lh_defs.vh"

module lh_sched_chk #(
    parameter int RANKS = `LH_RANKS,
    parameter int BANKS = RANKS * `LH_BANKS,
    parameter int RQ = `LH_RQ_DEPTH,
    parameter int WQ = `LH_WQ_DEPTH
) (
    input logic                       clk,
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
    input logic [BANKS-1:0]           closing,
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
    input logic                       scrub_wr_drop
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

  // handshakes
  logic [`LH_PORTS-1:0] wr_ready_q;
  always @(posedge clk) wr_ready_q <= wr_voq_ready;
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_voq_ready & ~rd_park) && $onehot0(wr_voq_ready))
  else $error("lh_sched_chk: more than one head taken per queue");
  assert property (@(posedge clk) disable iff (!rst_n) (rd_park & ~rd_voq_ready) == 0)
  else $error("lh_sched_chk: head held without leaving its VOQ");

  // reads of one port and bank enter the queue in VOQ order, held or not
  localparam int BankKeyW = 6;
  typedef logic [BankKeyW+1:0] bank_key_t;
  logic [`LH_RQ_W-1:0] voq_order[bank_key_t][$];
  always @(posedge clk) begin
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
  assert property (@(posedge clk) disable iff (!rst_n) ((rd_voq_ready & ~rd_voq_valid) == 0) &&
                   ((wr_voq_ready & ~wr_voq_valid) == 0))
  else $error("lh_sched_chk: ready without valid");
  assert property (@(posedge clk) disable iff (!rst_n) wr_insert |=> ((wr_data_valid & wr_ready_q) != 0))
  else $error("lh_sched_chk: write data missing the cycle after insertion");
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_valid |-> (wq_valid[merge_slot] && wq_partial[merge_slot] &&
                                    wq_merge_issued[merge_slot] && !wq_merge_done[merge_slot]))
  else $error("lh_sched_chk: merge return for slot %0d with no merge read outstanding", merge_slot);

  // closing bits as seen by the pick one cycle earlier
  logic [BANKS-1:0] closing_q;
  logic [RANKS-1:0] rank_closing_q;
  always @(posedge clk) begin
    closing_q <= closing;
    rank_closing_q <= rank_closing;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (row_op == `LH_OP_PRE) |-> closing_q[row_bank])
  else $error("lh_sched_chk: PRE without a closing bit");
  assert property (@(posedge clk) disable iff (!rst_n)
                   (row_op == `LH_OP_PREAB) |-> rank_closing_q[row_rank])
  else $error("lh_sched_chk: PREAB without a rank closing bit");
  assert property (@(posedge clk) disable iff (!rst_n)
                   col_cas |-> !closing_q[col_bank] && !rank_closing_q[col_rank])
  else $error("lh_sched_chk: CAS to a closing bank");

  // a CAS goes to an open bank holding its row
  logic [`LH_ROW_W-1:0] cas_row;
  always @(posedge clk) cas_row <= col_addr[`LH_A_ROW+:`LH_ROW_W];
  assert property (@(posedge clk) disable iff (!rst_n)
                   col_cas |-> bank_open[col_bank] && bank_row[col_bank*`LH_ROW_W+:`LH_ROW_W] == cas_row)
  else $error("lh_sched_chk: CAS to bank %0d without its row open", col_bank);

  // insertion order of every entry, writes of a cycle ahead of its read
  longint cycle;
  longint rq_stamp[RQ];
  longint wq_stamp[WQ];

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (rq_insert) rq_stamp[rq_free_idx] <= 2 * cycle + 1;
      if (wq_insert) wq_stamp[wq_free_idx] <= 2 * cycle;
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
  assert property (@(posedge clk) disable iff (!rst_n) !(scrub_rd_ready && rd_insert))
  else $error("lh_sched_chk: scrub read inserted beside a port read");
  assert property (@(posedge clk) disable iff (!rst_n) !(scrub_wr_ready && wr_insert))
  else $error("lh_sched_chk: scrub write-back taken beside a port write");
  assert property (@(posedge clk) disable iff (!rst_n) scrub_wr_ready |-> scrub_wr_drop || wq_insert)
  else $error("lh_sched_chk: scrub write-back taken without insertion or drop");

  wire inputs_unused = ^{rd_insert_port};

endmodule

bind lh_sched lh_sched_chk u_lh_sched_chk (
    .clk(clk),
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
    .closing(closing),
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
    .scrub_wr_drop(scrub_wr_drop)
);
