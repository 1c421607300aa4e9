`include "lh_defs.vh"

module lh_sched_wq #(
    parameter DEPTH = `LH_WQ_DEPTH,
    parameter IDX_W = `LH_WQ_IDX_W,
    parameter BANKS = `LH_RANKS * `LH_BANKS,
    parameter BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [15:0]                         cfg_age_cap,
    input  wire                                insert,
    input  wire [1:0]                          insert_port,
    input  wire                                insert_scrub,
    input  wire [`LH_WQ_W-1:0]                 insert_req,
    input  wire [`LH_A_W-1:0]                  scrub_addr,
    output wire                                scrub_match,
    input  wire [`LH_LINE_W-1:0]               scrub_data,
    input  wire                                rd_insert,
    input  wire [`LH_A_W-1:0]                  rd_insert_addr,
    output wire                                rd_wdep_valid,
    output wire [IDX_W-1:0]                    rd_wdep_idx,
    input  wire [`LH_PORTS-1:0]                wr_data_valid,
    input  wire [`LH_PORTS*`LH_LINE_W-1:0]     wr_data,
    input  wire [`LH_PORTS*`LH_AXI_STRB_W-1:0] wr_strb,
    output wire                                full,
    output wire                                empty,
    output wire [IDX_W:0]                      count,
    output wire [`LH_PORTS*6-1:0]              port_count,
    input  wire [`LH_CMD_W-1:0]                cmd0,
    input  wire                                cmd0_mit,
    input  wire [`LH_CMD_W-1:0]                cmd1,
    input  wire [BANKS-1:0]                    bank_open,
    input  wire [BANKS*`LH_ROW_W-1:0]          bank_row,
    input  wire [BANKS-1:0]                    wr_allowed,
    input  wire [BANKS-1:0]                    rd_allowed,
    input  wire [BANKS-1:0]                    act_allowed,
    input  wire [BANKS-1:0]                    act_reserved,
    input  wire [BANKS-1:0]                    read_claim,
    input  wire [BANKS-1:0]                    wr_blocked,
    input  wire [BANKS-1:0]                    read_wait,
    input  wire                                defer_expired,
    input  wire                                write_mode,
    input  wire                                rank_prefer,
    input  wire [3:0]                          last_group,
    input  wire                                wr_take,
    input  wire                                merge_take,
    input  wire                                run_start,
    input  wire                                run_hold,
    output wire                                wr_found,
    output reg  [`LH_A_W-1:0]                  wr_addr,
    output wire                                merge_found,
    output reg  [`LH_A_W-1:0]                  merge_addr,
    output reg  [IDX_W-1:0]                    merge_idx,
    output reg                                 merge_aged,
    output reg                                 merge_urgent,
    output wire                                act_found,
    output wire                                act_urgent,
    output reg  [`LH_A_W-1:0]                  act_addr,
    output reg  [1:0]                          act_port,
    output wire [DEPTH-1:0]                    entry_valid,
    output wire [DEPTH-1:0]                    entry_hit,
    output wire [DEPTH-1:0]                    entry_aged,
    output wire [DEPTH*BANK_IDX_W-1:0]         entry_bank,
    output wire [DEPTH-1:0]                    entry_read,
    output wire [DEPTH-1:0]                    entry_wdep,
    output wire                                merge_line_free,
    output wire [1:0]                          rank_waiting,
    output wire                                insert_row_hit,
    output reg  [IDX_W:0]                      act_row_hits,
    output wire                                eligible_any,
    output wire                                urgent_any,
    output wire                                aged_any,
    output wire                                aged_miss_force,
    output wire                                aged_hit_any,
    output wire                                aged_cas_any,
    output wire                                run_live,
    output wire                                defer_any,
    output wire [BANKS-1:0]                    owed_bank,
    output wire                                merge_hold,
    output wire                                merge_any,
    output wire [1:0]                          release_valid,
    output wire [2*IDX_W-1:0]                  release_idx,
    input  wire                                merge_valid,
    input  wire [IDX_W-1:0]                    merge_slot,
    input  wire [`LH_LINE_W-1:0]               merge_data,
    input  wire                                merge_err,
    output wire                                wr_line_valid,
    output wire [`LH_LINE_W-1:0]               wr_line,
    output wire                                wdone_valid,
    output wire [1:0]                          wdone_port,
    output wire [`LH_WTAG_W-1:0]               wdone_tag,
    output wire                                wdone_err
);

  localparam WR_LEVELS = 6;
  localparam MERGE_LEVELS = 4;
  localparam ACT_LEVELS = 4;
  localparam DATA_W = `LH_LINE_W + `LH_AXI_STRB_W;
  localparam LINES = `LH_MERGE_LINES;


  // entries
  reg [DEPTH-1:0]        valid_reg;
  reg [DEPTH-1:0]        hit_reg;
  reg [DEPTH-1:0]        aged_reg;
  reg [DEPTH-1:0]        wdep_reg;
  reg [DEPTH-1:0]        urgent_reg;
  reg [DEPTH-1:0]        partial_reg;
  reg [DEPTH-1:0]        merge_issued_reg;
  reg [DEPTH-1:0]        merge_done_reg;
  reg [DEPTH-1:0]        drop_reg;
  reg [DEPTH-1:0]        scrub_reg;
  reg [DEPTH-1:0]        yield_reg;
  reg [DEPTH-1:0]        snapshot_reg;
  reg [BANKS-1:0]        owed_reg;
  reg [DEPTH-1:0]        act_bank;
  reg [`LH_A_W-1:0]      addr_reg      [0:DEPTH-1];
  reg [1:0]              port_reg      [0:DEPTH-1];
  reg [`LH_WTAG_W-1:0]   tag_reg       [0:DEPTH-1];
  reg [1:0]              class_reg     [0:DEPTH-1];
  reg [IDX_W-1:0]        wdep_idx_reg  [0:DEPTH-1];
  reg [1:0]              line_reg      [0:DEPTH-1];
  reg [15:0]             age_reg       [0:DEPTH-1];
  reg [IDX_W:0]          count_reg;
  reg [`LH_PORTS*6-1:0]  port_count_reg;
  reg [LINES-1:0]        line_busy_reg;

  wire [DEPTH*DEPTH-1:0] older;

  // issue register decode
  wire [3:0] row_op = cmd0[`LH_C_OP+:4];
  wire [3:0] col_op = cmd1[`LH_C_OP+:4];
  wire [5:0] row_wide = {cmd0[`LH_C_RANK], cmd0[`LH_C_BG+:3], cmd0[`LH_C_BANK+:2]};
  wire [5:0] col_wide = {cmd1[`LH_C_RANK], cmd1[`LH_C_BG+:3], cmd1[`LH_C_BANK+:2]};
  wire [BANK_IDX_W-1:0] row_bank = row_wide[BANK_IDX_W-1:0];
  wire [BANK_IDX_W-1:0] col_bank = col_wide[BANK_IDX_W-1:0];
  wire [`LH_ROW_W-1:0] row_row = cmd0[`LH_C_ROW+:`LH_ROW_W];
  wire row_rank = cmd0[`LH_C_RANK];
  wire row_act = (row_op == `LH_OP_ACT);
  wire row_pre = (row_op == `LH_OP_PRE);
  wire row_preab = (row_op == `LH_OP_PREAB);
  wire col_ap = (col_op == `LH_OP_RDA) | (col_op == `LH_OP_WRA);
  wire cmd_fields_unused = ^{row_wide, col_wide, cmd0[`LH_C_COL+:`LH_COL_W], cmd0[`LH_C_PHASE+:3],
                             cmd1[`LH_C_ROW+:`LH_ROW_W], cmd1[`LH_C_COL+:`LH_COL_W], cmd1[`LH_C_PHASE+:3]};

  integer i;
  integer j;

  // free entry and free merge line
  reg [IDX_W-1:0] free_idx;
  reg [1:0] free_line;

  always @* begin
    free_idx = {IDX_W{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        free_idx = i[IDX_W-1:0];
      end
    end
    free_line = 2'd0;
    for (i = LINES - 1; i >= 0; i = i - 1) begin
      if (!line_busy_reg[i]) begin
        free_line = i[1:0];
      end
    end
  end

  // line matches of the new write and of the new read
  wire [`LH_A_W-1:0] insert_addr = insert_req[`LH_WQ_ADDR+:`LH_A_W];
  wire [BANK_IDX_W-1:0] insert_bank = insert_addr[`LH_A_BANK+:BANK_IDX_W];
  wire insert_rank = insert_addr[`LH_A_RANK];
  reg [DEPTH-1:0] wr_match;
  reg [DEPTH-1:0] rd_match;
  reg [DEPTH-1:0] scrub_line_match;
  reg [DEPTH-1:0] wr_youngest;
  reg [DEPTH-1:0] rd_youngest;
  reg [IDX_W-1:0] wdep_idx;
  reg [IDX_W-1:0] rd_dep_idx;
  reg insert_open;
  reg insert_hit;

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      wr_match[i] = valid_reg[i] & (addr_reg[i] == insert_addr);
      rd_match[i] = valid_reg[i] & (addr_reg[i] == rd_insert_addr);
      scrub_line_match[i] = valid_reg[i] & (addr_reg[i] == scrub_addr);
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      wr_youngest[i] = wr_match[i];
      rd_youngest[i] = rd_match[i];
      for (j = 0; j < DEPTH; j = j + 1) begin
        if (wr_match[j] & older[j*DEPTH+i]) begin
          wr_youngest[i] = 1'b0;
        end
        if (rd_match[j] & older[j*DEPTH+i]) begin
          rd_youngest[i] = 1'b0;
        end
      end
    end
    wdep_idx = {IDX_W{1'b0}};
    rd_dep_idx = {IDX_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (wr_youngest[i]) begin
        wdep_idx = wdep_idx | i[IDX_W-1:0];
      end
      if (rd_youngest[i]) begin
        rd_dep_idx = rd_dep_idx | i[IDX_W-1:0];
      end
    end

    insert_open = bank_open[insert_bank];
    insert_hit = bank_row[insert_bank*`LH_ROW_W+:`LH_ROW_W] == insert_addr[`LH_A_ROW+:`LH_ROW_W];
    if (row_act && row_bank == insert_bank) begin
      insert_open = 1'b1;
      insert_hit = row_row == insert_addr[`LH_A_ROW+:`LH_ROW_W];
    end
    if ((row_pre && row_bank == insert_bank) || (row_preab && row_rank == insert_rank) ||
        (col_ap && col_bank == insert_bank)) begin
      insert_open = 1'b0;
    end
    insert_hit = insert_hit & insert_open;
  end

  // The scrub write-back has its own line compares, although it is inserted only in a cycle
  // without a port write, so that scrub_wr_ready does not wait for the write arbiter.
  assign scrub_match = |scrub_line_match;

  // the write taken in the same cycle is ordered before the read
  wire rd_bypass = insert & (insert_addr == rd_insert_addr);
  assign rd_wdep_valid = rd_bypass | (|rd_match);
  assign rd_wdep_idx = rd_bypass ? free_idx : rd_dep_idx;

  // candidates
  reg [DEPTH-1:0] wr_candidate;
  reg [DEPTH-1:0] merge_candidate;
  reg [DEPTH-1:0] act_candidate;
  reg [DEPTH-1:0] prefer_rank;
  reg [DEPTH-1:0] class_high;
  reg [DEPTH-1:0] class_low;
  reg [DEPTH-1:0] other_group;
  reg [DEPTH*BANK_IDX_W-1:0] bank_flat;
  wire [DEPTH-1:0] live = valid_reg & ~drop_reg;
  wire [DEPTH-1:0] data_ready = ~partial_reg | merge_done_reg;

  // a partial write that is urgent, or the oldest write left, presses for its merge read,
  // because write mode cannot drain it and a stream of full-line writes would keep it waiting
  reg [DEPTH-1:0] first_write;
  wire [DEPTH-1:0] pressing = urgent_reg | (partial_reg & first_write);

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      first_write[i] = ~|(live & older[i*DEPTH+:DEPTH]);
    end
  end

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      bank_flat[i*BANK_IDX_W+:BANK_IDX_W] = addr_reg[i][`LH_A_BANK+:BANK_IDX_W];
      wr_candidate[i] = live[i] & hit_reg[i] & ~wdep_reg[i] & data_ready[i] &
          wr_allowed[addr_reg[i][`LH_A_BANK+:BANK_IDX_W]];
      merge_candidate[i] = live[i] & hit_reg[i] & ~wdep_reg[i] & partial_reg[i] & ~merge_issued_reg[i] &
          ~&line_busy_reg & rd_allowed[addr_reg[i][`LH_A_BANK+:BANK_IDX_W]];
      act_candidate[i] = live[i] & ~hit_reg[i] & act_allowed[addr_reg[i][`LH_A_BANK+:BANK_IDX_W]] &
          (write_mode ? ~(partial_reg[i] & ~merge_issued_reg[i]) :
                        (partial_reg[i] & ~merge_issued_reg[i] & ~&line_busy_reg &
                         ~owed_reg[addr_reg[i][`LH_A_BANK+:BANK_IDX_W]]));
      prefer_rank[i] = addr_reg[i][`LH_A_RANK] == rank_prefer;
      class_high[i] = class_reg[i][1];
      class_low[i] = class_reg[i][0];
      other_group[i] = {addr_reg[i][`LH_A_RANK], addr_reg[i][`LH_A_BG+:3]} != last_group;
    end
  end

  // aged writes and the forced write run
  // An aged write miss leaves its bank's ACT to a read miss of the bank, once per write ACT of
  // the bank and for at most STALL_LIMIT cycles of lh_sched_col. After that the bank is owed to
  // the writes: reads take no ACT there, and the miss holds write mode until a write ACT, except
  // while refresh, mitigation or power-down keep the bank.
  reg act_write_reg;
  reg [BANKS-1:0] owed_next;
  reg [DEPTH-1:0] miss_force;
  reg [DEPTH-1:0] defer;
  reg [DEPTH-1:0] yield_set;
  reg [DEPTH-1:0] run_hit;
  reg [BANK_IDX_W-1:0] entry_bank_idx;
  wire [DEPTH-1:0] free = live & ~wdep_reg & data_ready;
  wire [DEPTH-1:0] aged_miss = free & aged_reg & ~hit_reg;
  wire write_act = row_act & act_write_reg & ~cmd0_mit;
  wire read_act = row_act & ~act_write_reg & ~cmd0_mit;

  always @* begin
    owed_next = {BANKS{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      entry_bank_idx = addr_reg[i][`LH_A_BANK+:BANK_IDX_W];
      defer[i] = aged_miss[i] & act_allowed[entry_bank_idx] & read_wait[entry_bank_idx] & ~yield_reg[i] &
          ~defer_expired;
      miss_force[i] = aged_miss[i] & ((bank_open[entry_bank_idx] & ~read_claim[entry_bank_idx]) |
          (act_allowed[entry_bank_idx] & ~defer[i]) |
          (yield_reg[i] & ~bank_open[entry_bank_idx] & ~act_reserved[entry_bank_idx]));
      yield_set[i] = aged_miss[i] & ((act_allowed[entry_bank_idx] & ~write_mode & ~defer[i]) |
          (read_act & act_bank[i]));
      run_hit[i] = snapshot_reg[i] & live[i] & hit_reg[i] & ~wr_blocked[entry_bank_idx];
      owed_next = owed_next | ({{(BANKS - 1) {1'b0}}, yield_reg[i] & aged_miss[i]} << entry_bank_idx);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      act_write_reg <= 1'b0;
      owed_reg <= {BANKS{1'b0}};
    end else begin
      act_write_reg <= write_mode & act_found;
      owed_reg <= owed_next;
    end
  end

  wire [DEPTH-1:0] wr_winner;
  wire [DEPTH-1:0] merge_winner;
  wire [DEPTH-1:0] act_winner;

  lh_sched_pick #(
      .DEPTH (DEPTH),
      .LEVELS(WR_LEVELS)
  ) u_wr_pick (
      .candidate(wr_candidate),
      .prefer({other_group, class_low, class_high, urgent_reg, prefer_rank, aged_reg}),
      .older(older),
      .winner(wr_winner),
      .found(wr_found)
  );

  lh_sched_pick #(
      .DEPTH (DEPTH),
      .LEVELS(MERGE_LEVELS)
  ) u_merge_pick (
      .candidate(merge_candidate),
      .prefer({class_low, class_high, pressing, aged_reg}),
      .older(older),
      .winner(merge_winner),
      .found(merge_found)
  );

  lh_sched_pick #(
      .DEPTH (DEPTH),
      .LEVELS(ACT_LEVELS)
  ) u_act_pick (
      .candidate(act_candidate),
      .prefer({class_low, class_high, pressing, aged_reg}),
      .older(older),
      .winner(act_winner),
      .found(act_found)
  );

  // winner fields
  reg [IDX_W-1:0] wr_idx;
  reg wr_partial;
  reg [1:0] wr_line_sel;
  reg [1:0] wr_port;
  reg wr_scrub;
  reg [`LH_WTAG_W-1:0] wr_tag;

  always @* begin
    wr_idx = {IDX_W{1'b0}};
    wr_addr = {`LH_A_W{1'b0}};
    wr_partial = 1'b0;
    wr_line_sel = 2'd0;
    wr_port = 2'd0;
    wr_scrub = 1'b0;
    wr_tag = {`LH_WTAG_W{1'b0}};
    merge_idx = {IDX_W{1'b0}};
    merge_addr = {`LH_A_W{1'b0}};
    merge_aged = 1'b0;
    merge_urgent = 1'b0;
    act_addr = {`LH_A_W{1'b0}};
    act_port = 2'd0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (wr_winner[i]) begin
        wr_idx = wr_idx | i[IDX_W-1:0];
        wr_addr = wr_addr | addr_reg[i];
        wr_partial = wr_partial | partial_reg[i];
        wr_line_sel = wr_line_sel | line_reg[i];
        wr_port = wr_port | port_reg[i];
        wr_scrub = wr_scrub | scrub_reg[i];
        wr_tag = wr_tag | tag_reg[i];
      end
      if (merge_winner[i]) begin
        merge_idx = merge_idx | i[IDX_W-1:0];
        merge_addr = merge_addr | addr_reg[i];
        merge_aged = merge_aged | aged_reg[i];
        merge_urgent = merge_urgent | pressing[i];
      end
      if (act_winner[i]) begin
        act_addr = act_addr | addr_reg[i];
        act_port = act_port | port_reg[i];
      end
    end
  end

  lh_sched_age #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .insert(insert),
      .insert_idx(free_idx),
      .valid(valid_reg),
      .older(older)
  );

  // a dropped write leaves through the completion port when no partial write completes
  reg [IDX_W-1:0] drop_idx;
  wire wr_take_partial = wr_take & wr_partial;
  wire drop_take = (|drop_reg) & ~wr_take_partial;

  always @* begin
    drop_idx = {IDX_W{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (drop_reg[i]) begin
        drop_idx = i[IDX_W-1:0];
      end
    end
  end

  // urgency reaches older writes of the line through the dependency chain
  reg [DEPTH-1:0] urgent_chain;

  always @* begin
    urgent_chain = {DEPTH{1'b0}};
    for (j = 0; j < DEPTH; j = j + 1) begin
      urgent_chain = urgent_chain |
          ({{(DEPTH - 1) {1'b0}}, valid_reg[j] & urgent_reg[j] & wdep_reg[j]} << wdep_idx_reg[j]);
    end
  end

  // entries that the ACT in the issue register makes row hits
  reg [DEPTH-1:0] act_row;

  always @* begin
    act_row_hits = {(IDX_W + 1) {1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      act_bank[i] = row_act & (row_bank == addr_reg[i][`LH_A_BANK+:BANK_IDX_W]);
      act_row[i] = row_row == addr_reg[i][`LH_A_ROW+:`LH_ROW_W];
      act_row_hits = act_row_hits + {{IDX_W{1'b0}}, live[i] & act_bank[i] & act_row[i]};
    end
  end

  // entry update
  wire [DEPTH-1:0] insert_onehot = insert ? ({{(DEPTH - 1) {1'b0}}, 1'b1} << free_idx) : {DEPTH{1'b0}};
  wire [DEPTH-1:0] wr_take_onehot = wr_take ? wr_winner : {DEPTH{1'b0}};
  wire [DEPTH-1:0] merge_take_onehot = merge_take ? merge_winner : {DEPTH{1'b0}};
  wire [DEPTH-1:0] drop_onehot = drop_take ? ({{(DEPTH - 1) {1'b0}}, 1'b1} << drop_idx) : {DEPTH{1'b0}};
  wire [DEPTH-1:0] rd_urgent_onehot = (rd_insert && (|rd_match) && !rd_bypass) ?
      ({{(DEPTH - 1) {1'b0}}, 1'b1} << rd_dep_idx) : {DEPTH{1'b0}};
  reg release_take_reg;
  reg release_drop_reg;
  reg [IDX_W-1:0] release_take_idx_reg;
  reg [IDX_W-1:0] release_drop_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      hit_reg <= {DEPTH{1'b0}};
      aged_reg <= {DEPTH{1'b0}};
      wdep_reg <= {DEPTH{1'b0}};
      urgent_reg <= {DEPTH{1'b0}};
      partial_reg <= {DEPTH{1'b0}};
      merge_issued_reg <= {DEPTH{1'b0}};
      merge_done_reg <= {DEPTH{1'b0}};
      drop_reg <= {DEPTH{1'b0}};
      scrub_reg <= {DEPTH{1'b0}};
      yield_reg <= {DEPTH{1'b0}};
      snapshot_reg <= {DEPTH{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        addr_reg[i] <= {`LH_A_W{1'b0}};
        port_reg[i] <= 2'd0;
        tag_reg[i] <= {`LH_WTAG_W{1'b0}};
        class_reg[i] <= 2'd0;
        wdep_idx_reg[i] <= {IDX_W{1'b0}};
        line_reg[i] <= 2'd0;
        age_reg[i] <= 16'd0;
      end
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (insert_onehot[i]) begin
          valid_reg[i] <= 1'b1;
          hit_reg[i] <= insert_hit;
          aged_reg[i] <= 1'b0;
          wdep_reg[i] <= |wr_match;
          urgent_reg[i] <= rd_insert & rd_bypass;
          partial_reg[i] <= insert_req[`LH_WQ_PARTIAL];
          merge_issued_reg[i] <= 1'b0;
          merge_done_reg[i] <= 1'b0;
          drop_reg[i] <= 1'b0;
          scrub_reg[i] <= insert_scrub;
          yield_reg[i] <= 1'b0;
          snapshot_reg[i] <= 1'b0;
          addr_reg[i] <= insert_addr;
          port_reg[i] <= insert_port;
          tag_reg[i] <= insert_req[`LH_WQ_TAG+:`LH_WTAG_W];
          class_reg[i] <= insert_req[`LH_WQ_CLASS+:2];
          wdep_idx_reg[i] <= wdep_idx;
          age_reg[i] <= 16'd0;
        end else begin
          if (wr_take_onehot[i] || drop_onehot[i]) begin
            valid_reg[i] <= 1'b0;
            drop_reg[i] <= 1'b0;
          end

          if (act_bank[i]) begin
            hit_reg[i] <= act_row[i];
          end else if ((row_pre && row_bank == addr_reg[i][`LH_A_BANK+:BANK_IDX_W]) ||
                       (row_preab && row_rank == addr_reg[i][`LH_A_RANK]) ||
                       (col_ap && col_bank == addr_reg[i][`LH_A_BANK+:BANK_IDX_W])) begin
            hit_reg[i] <= 1'b0;
          end

          if ((release_take_reg && wdep_idx_reg[i] == release_take_idx_reg) ||
              (release_drop_reg && wdep_idx_reg[i] == release_drop_idx_reg)) begin
            wdep_reg[i] <= 1'b0;
          end

          if (write_act && act_bank[i]) begin
            yield_reg[i] <= 1'b0;
          end else if (yield_set[i]) begin
            yield_reg[i] <= 1'b1;
          end

          if (run_start) begin
            snapshot_reg[i] <= wr_candidate[i] & ~wr_take_onehot[i];
          end else begin
            snapshot_reg[i] <= snapshot_reg[i] & run_hold & ~wr_take_onehot[i];
          end

          if (rd_urgent_onehot[i] || urgent_chain[i]) begin
            urgent_reg[i] <= 1'b1;
          end

          if (merge_take_onehot[i]) begin
            merge_issued_reg[i] <= 1'b1;
            line_reg[i] <= free_line;
          end
          if (merge_valid && merge_slot == i[IDX_W-1:0] && valid_reg[i] && merge_issued_reg[i]) begin
            if (merge_err) begin
              drop_reg[i] <= 1'b1;
            end else begin
              merge_done_reg[i] <= 1'b1;
            end
          end

          if (valid_reg[i] && !aged_reg[i]) begin
            age_reg[i] <= age_reg[i] + 16'd1;
            aged_reg[i] <= (age_reg[i] + 16'd1 >= cfg_age_cap);
          end
        end
      end
    end
  end

  // merge lines
  reg [`LH_LINE_W-1:0] merge_buffer_reg[0:LINES-1];
  wire [1:0] merge_return_line = line_reg[merge_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      line_busy_reg <= {LINES{1'b0}};
    end else begin
      for (i = 0; i < LINES; i = i + 1) begin
        if (merge_take && free_line == i[1:0]) begin
          line_busy_reg[i] <= 1'b1;
        end else if ((wr_take_partial && wr_line_sel == i[1:0]) ||
                     (merge_valid && merge_err && merge_return_line == i[1:0])) begin
          line_busy_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (merge_valid && !merge_err) begin
      merge_buffer_reg[merge_return_line] <= merge_data;
    end
  end

  // counts, scrub write-backs belong to no port
  integer p;
  reg [`LH_PORTS*6-1:0] port_count_next;
  wire [1:0] drop_port = port_reg[drop_idx];

  always @* begin
    port_count_next = port_count_reg;
    for (p = 0; p < `LH_PORTS; p = p + 1) begin
      if (insert && !insert_scrub && insert_port == p[1:0]) begin
        port_count_next[p*6+:6] = port_count_next[p*6+:6] + 6'd1;
      end
      if (wr_take && !wr_scrub && wr_port == p[1:0]) begin
        port_count_next[p*6+:6] = port_count_next[p*6+:6] - 6'd1;
      end
      if (drop_take && drop_port == p[1:0]) begin
        port_count_next[p*6+:6] = port_count_next[p*6+:6] - 6'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {(IDX_W + 1) {1'b0}};
      port_count_reg <= {`LH_PORTS * 6{1'b0}};
      release_take_reg <= 1'b0;
      release_drop_reg <= 1'b0;
      release_take_idx_reg <= {IDX_W{1'b0}};
      release_drop_idx_reg <= {IDX_W{1'b0}};
    end else begin
      count_reg <= count_reg + {{IDX_W{1'b0}}, insert} - {{IDX_W{1'b0}}, wr_take} -
          {{IDX_W{1'b0}}, drop_take};
      port_count_reg <= port_count_next;
      release_take_reg <= wr_take;
      release_drop_reg <= drop_take;
      release_take_idx_reg <= wr_idx;
      release_drop_idx_reg <= drop_idx;
    end
  end

  // completion of partial writes
  reg wdone_valid_reg;
  reg [1:0] wdone_port_reg;
  reg [`LH_WTAG_W-1:0] wdone_tag_reg;
  reg wdone_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wdone_valid_reg <= 1'b0;
      wdone_port_reg <= 2'd0;
      wdone_tag_reg <= {`LH_WTAG_W{1'b0}};
      wdone_err_reg <= 1'b0;
    end else begin
      wdone_valid_reg <= wr_take_partial | drop_take;
      wdone_port_reg <= wr_take_partial ? wr_port : drop_port;
      wdone_tag_reg <= wr_take_partial ? wr_tag : tag_reg[drop_idx];
      wdone_err_reg <= ~wr_take_partial;
    end
  end

  // write data ram, filled the cycle after insertion
  reg fill_reg;
  reg fill_scrub_reg;
  reg [IDX_W-1:0] fill_idx_reg;
  reg [1:0] fill_port_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= 1'b0;
      fill_scrub_reg <= 1'b0;
      fill_idx_reg <= {IDX_W{1'b0}};
      fill_port_reg <= 2'd0;
    end else begin
      fill_reg <= insert;
      fill_scrub_reg <= insert_scrub;
      fill_idx_reg <= free_idx;
      fill_port_reg <= insert_port;
    end
  end

  wire fill_valid = fill_reg & (fill_scrub_reg | wr_data_valid[fill_port_reg]);
  wire [DATA_W-1:0] fill_data = fill_scrub_reg ? {{`LH_AXI_STRB_W{1'b1}}, scrub_data} :
      {wr_strb[fill_port_reg*`LH_AXI_STRB_W+:`LH_AXI_STRB_W],
       wr_data[fill_port_reg*`LH_LINE_W+:`LH_LINE_W]};

  // write data out: ram read in the issue cycle, merge, register
  reg issue_reg;
  reg [IDX_W-1:0] issue_idx_reg;
  reg issue_partial_reg;
  reg [1:0] issue_line_reg;
  reg read_reg;
  reg read_partial_reg;
  reg [`LH_LINE_W-1:0] read_merge_reg;
  reg line_valid_reg;
  reg [`LH_LINE_W-1:0] out_line_reg;
  wire [DATA_W-1:0] ram_data;

  lh_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DEPTH),
      .ADDR_W(IDX_W),
      .MASK_GRAN(DATA_W)
  ) u_data (
      .clk(clk),
      .wr_en(fill_valid),
      .wr_addr(fill_idx_reg),
      .wr_data(fill_data),
      .wr_mask(1'b1),
      .rd_en(issue_reg),
      .rd_addr(issue_idx_reg),
      .rd_data(ram_data)
  );

  reg [`LH_LINE_W-1:0] merged;

  always @* begin
    merged = ram_data[`LH_LINE_W-1:0];
    if (read_partial_reg) begin
      for (i = 0; i < `LH_AXI_STRB_W; i = i + 1) begin
        if (!ram_data[`LH_LINE_W+i]) begin
          merged[i*8+:8] = read_merge_reg[i*8+:8];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg <= 1'b0;
      issue_idx_reg <= {IDX_W{1'b0}};
      issue_partial_reg <= 1'b0;
      issue_line_reg <= 2'd0;
      read_reg <= 1'b0;
      read_partial_reg <= 1'b0;
      line_valid_reg <= 1'b0;
    end else begin
      issue_reg <= wr_take;
      issue_idx_reg <= wr_idx;
      issue_partial_reg <= wr_partial;
      issue_line_reg <= wr_line_sel;
      read_reg <= issue_reg;
      read_partial_reg <= issue_partial_reg;
      line_valid_reg <= read_reg;
    end
  end

  always @(posedge clk) begin
    if (issue_reg) begin
      read_merge_reg <= merge_buffer_reg[issue_line_reg];
    end
    if (read_reg) begin
      out_line_reg <= merged;
    end
  end

  assign full = &valid_reg;
  assign empty = ~|valid_reg & ~|line_busy_reg & ~issue_reg & ~read_reg & ~line_valid_reg;
  assign count = count_reg;
  assign port_count = port_count_reg;
  assign entry_valid = live;
  assign entry_hit = hit_reg;
  assign entry_aged = aged_reg;
  assign entry_bank = bank_flat;
  assign entry_read = partial_reg & ~merge_issued_reg;
  assign entry_wdep = wdep_reg;
  assign merge_line_free = ~&line_busy_reg;
  reg [1:0] rank_hits;

  always @* begin
    rank_hits = 2'b00;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (live[i] && hit_reg[i] && !wdep_reg[i] && (write_mode ? data_ready[i] : !merge_issued_reg[i] && partial_reg[i])) begin
        rank_hits[addr_reg[i][`LH_A_RANK]] = 1'b1;
      end
    end
  end

  assign rank_waiting = rank_hits;
  assign insert_row_hit = insert_hit;
  assign eligible_any = |(live & ~wdep_reg & data_ready);
  assign urgent_any = |(live & ~wdep_reg & data_ready & urgent_reg);
  assign aged_any = |(live & aged_reg & ~wdep_reg & data_ready);
  assign aged_miss_force = |miss_force;
  assign aged_hit_any = |(free & aged_reg & hit_reg);
  assign aged_cas_any = |(wr_candidate & aged_reg);
  assign run_live = |run_hit;
  assign defer_any = |defer;
  assign owed_bank = owed_reg;
  assign merge_any = |(live & partial_reg & ~merge_issued_reg & ~wdep_reg) & ~&line_busy_reg;
  assign merge_hold = |(live & partial_reg & pressing & ~wdep_reg &
      ((~merge_issued_reg & {DEPTH{~&line_busy_reg}}) | (merge_issued_reg & ~merge_done_reg)));
  assign act_urgent = |(act_candidate & pressing);
  assign release_valid = {release_drop_reg, release_take_reg};
  assign release_idx = {release_drop_idx_reg, release_take_idx_reg};
  assign wr_line_valid = line_valid_reg;
  assign wr_line = out_line_reg;
  assign wdone_valid = wdone_valid_reg;
  assign wdone_port = wdone_port_reg;
  assign wdone_tag = wdone_tag_reg;
  assign wdone_err = wdone_err_reg;

endmodule
