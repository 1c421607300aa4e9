`include "lh_defs.vh"

module lh_sched_rq #(
    parameter DEPTH = `LH_RQ_DEPTH,
    parameter IDX_W = `LH_RQ_IDX_W,
    parameter BANKS = `LH_RANKS * `LH_BANKS,
    parameter BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [15:0]                  cfg_age_cap,
    input  wire                         insert,
    input  wire [1:0]                   insert_port,
    input  wire                         insert_scrub,
    input  wire [`LH_RQ_W-1:0]          insert_req,
    input  wire                         insert_hit,
    input  wire                         insert_wdep_valid,
    input  wire [`LH_WQ_IDX_W-1:0]      insert_wdep_idx,
    input  wire                         share_fill,
    input  wire [1:0]                   share_fill_port,
    input  wire [BANK_IDX_W-1:0]        share_fill_bank,
    input  wire                         share_free,
    input  wire [1:0]                   share_free_port,
    input  wire [BANK_IDX_W-1:0]        share_free_bank,
    output wire                         full,
    output wire                         empty,
    output wire [`LH_PORTS*7-1:0]       port_count,
    input  wire [`LH_CMD_W-1:0]         cmd0,
    input  wire [`LH_CMD_W-1:0]         cmd1,
    input  wire [BANKS-1:0]             cas_allowed,
    input  wire [BANKS-1:0]             act_allowed,
    input  wire                         rank_prefer,
    input  wire [3:0]                   last_group,
    input  wire [1:0]                   release_valid,
    input  wire [2*`LH_WQ_IDX_W-1:0]    release_idx,
    input  wire                         cas_take,
    output wire                         cas_found,
    output reg  [`LH_A_W-1:0]           cas_addr,
    output reg  [1:0]                   cas_port,
    output reg  [`LH_ROB_SLOT_W-1:0]    cas_slot,
    output reg                          cas_aged,
    output reg                          cas_scrub,
    output wire                         act_found,
    output reg  [`LH_A_W-1:0]           act_addr,
    output reg  [1:0]                   act_port,
    output wire [DEPTH-1:0]             entry_valid,
    output wire [DEPTH-1:0]             entry_hit,
    output wire [DEPTH-1:0]             entry_aged,
    output wire [DEPTH*BANK_IDX_W-1:0]  entry_bank,
    output wire [DEPTH-1:0]             entry_free,
    output wire [1:0]                   rank_waiting,
    output reg  [IDX_W:0]               act_row_hits,
    output wire                         eligible_any,
    output wire                         aged_any
);

  localparam CAS_LEVELS = 5;
  localparam ACT_LEVELS = 4;


  // entries
  reg [DEPTH-1:0]             valid_reg;
  reg [DEPTH-1:0]             hit_reg;
  reg [DEPTH-1:0]             aged_reg;
  reg [DEPTH-1:0]             wdep_reg;
  reg [DEPTH-1:0]             rdep_reg;
  reg [DEPTH-1:0]             scrub_reg;
  reg [DEPTH-1:0]             capped_reg;
  reg [`LH_A_W-1:0]           addr_reg     [0:DEPTH-1];
  reg [1:0]                   port_reg     [0:DEPTH-1];
  reg [`LH_ROB_SLOT_W-1:0]    slot_reg     [0:DEPTH-1];
  reg [1:0]                   class_reg    [0:DEPTH-1];
  reg [`LH_WQ_IDX_W-1:0]      wdep_idx_reg [0:DEPTH-1];
  reg [IDX_W-1:0]             rdep_idx_reg [0:DEPTH-1];
  reg [15:0]                  age_reg      [0:DEPTH-1];
  reg [`LH_PORTS*7-1:0]       port_count_reg;
  reg                         release_reg;
  reg [IDX_W-1:0]             release_idx_reg;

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

  // free entry
  reg [IDX_W-1:0] free_idx;
  integer i;

  always @* begin
    free_idx = {IDX_W{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        free_idx = i[IDX_W-1:0];
      end
    end
  end

  // new entry: line matches, youngest older read of the line and its row hit
  wire [`LH_A_W-1:0] insert_addr = insert_req[`LH_RQ_ADDR+:`LH_A_W];
  wire [1:0] insert_class = insert_req[`LH_RQ_CLASS+:2];
  reg [DEPTH-1:0] line_match;
  wire [DEPTH-1:0] youngest_match;
  reg [IDX_W-1:0] rdep_idx;

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      line_match[i] = valid_reg[i] & (addr_reg[i] == insert_addr);
    end
    rdep_idx = {IDX_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (youngest_match[i]) begin
        rdep_idx = rdep_idx | i[IDX_W-1:0];
      end
    end
  end

  // youngest matching read: no other match is younger
  genvar g;
  genvar h;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_youngest
      wire [DEPTH-1:0] younger;
      for (h = 0; h < DEPTH; h = h + 1) begin : g_younger
        assign younger[h] = older[h*DEPTH+g];
      end
      assign youngest_match[g] = line_match[g] & ~|(line_match & younger);
    end
  endgenerate

  // candidates
  reg [DEPTH-1:0] cas_candidate;
  reg [DEPTH-1:0] act_candidate;
  reg [DEPTH-1:0] prefer_rank;
  reg [DEPTH-1:0] class_high;
  reg [DEPTH-1:0] class_low;
  reg [DEPTH-1:0] other_group;
  reg [DEPTH*BANK_IDX_W-1:0] bank_flat;

  always @* begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      bank_flat[i*BANK_IDX_W+:BANK_IDX_W] = addr_reg[i][`LH_A_BANK+:BANK_IDX_W];
      cas_candidate[i] = valid_reg[i] & hit_reg[i] & ~wdep_reg[i] & ~rdep_reg[i] &
          cas_allowed[addr_reg[i][`LH_A_BANK+:BANK_IDX_W]];
      act_candidate[i] = valid_reg[i] & ~hit_reg[i] & act_allowed[addr_reg[i][`LH_A_BANK+:BANK_IDX_W]];
      prefer_rank[i] = addr_reg[i][`LH_A_RANK] == rank_prefer;
      class_high[i] = class_reg[i][1];
      class_low[i] = class_reg[i][0];
      other_group[i] = {addr_reg[i][`LH_A_RANK], addr_reg[i][`LH_A_BG+:3]} != last_group;
    end
  end

  wire [DEPTH-1:0] cas_winner;
  wire [DEPTH-1:0] act_winner;

  lh_sched_pick #(
      .DEPTH (DEPTH),
      .LEVELS(CAS_LEVELS)
  ) u_cas_pick (
      .candidate(cas_candidate),
      .prefer({other_group, class_low, class_high, prefer_rank, aged_reg}),
      .older(older),
      .winner(cas_winner),
      .found(cas_found)
  );

  lh_sched_pick #(
      .DEPTH (DEPTH),
      .LEVELS(ACT_LEVELS)
  ) u_act_pick (
      .candidate(act_candidate),
      .prefer({~capped_reg, class_low, class_high, aged_reg}),
      .older(older),
      .winner(act_winner),
      .found(act_found)
  );

  // winner fields
  reg [IDX_W-1:0] cas_idx;

  always @* begin
    cas_idx = {IDX_W{1'b0}};
    cas_addr = {`LH_A_W{1'b0}};
    cas_port = 2'd0;
    cas_slot = {`LH_ROB_SLOT_W{1'b0}};
    cas_aged = 1'b0;
    cas_scrub = 1'b0;
    act_addr = {`LH_A_W{1'b0}};
    act_port = 2'd0;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (cas_winner[i]) begin
        cas_idx = cas_idx | i[IDX_W-1:0];
        cas_addr = cas_addr | addr_reg[i];
        cas_port = cas_port | port_reg[i];
        cas_slot = cas_slot | slot_reg[i];
        cas_aged = cas_aged | aged_reg[i];
        cas_scrub = cas_scrub | scrub_reg[i];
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

  // entries that the ACT in the issue register makes row hits
  reg [DEPTH-1:0] act_bank;
  reg [DEPTH-1:0] act_row;

  always @* begin
    act_row_hits = {(IDX_W + 1) {1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      act_bank[i] = row_act & (row_bank == addr_reg[i][`LH_A_BANK+:BANK_IDX_W]);
      act_row[i] = row_row == addr_reg[i][`LH_A_ROW+:`LH_ROW_W];
      act_row_hits = act_row_hits + {{IDX_W{1'b0}}, valid_reg[i] & act_bank[i] & act_row[i]};
    end
  end

  // entry update
  wire [DEPTH-1:0] take_onehot = cas_take ? cas_winner : {DEPTH{1'b0}};
  wire [DEPTH-1:0] insert_onehot = insert ? ({{(DEPTH - 1) {1'b0}}, 1'b1} << free_idx) : {DEPTH{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
      hit_reg <= {DEPTH{1'b0}};
      aged_reg <= {DEPTH{1'b0}};
      wdep_reg <= {DEPTH{1'b0}};
      rdep_reg <= {DEPTH{1'b0}};
      scrub_reg <= {DEPTH{1'b0}};
      capped_reg <= {DEPTH{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        addr_reg[i] <= {`LH_A_W{1'b0}};
        port_reg[i] <= 2'd0;
        slot_reg[i] <= {`LH_ROB_SLOT_W{1'b0}};
        class_reg[i] <= 2'd0;
        wdep_idx_reg[i] <= {`LH_WQ_IDX_W{1'b0}};
        rdep_idx_reg[i] <= {IDX_W{1'b0}};
        age_reg[i] <= 16'd0;
      end
    end else begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (insert_onehot[i]) begin
          valid_reg[i] <= 1'b1;
          hit_reg[i] <= insert_hit;
          aged_reg[i] <= 1'b0;
          wdep_reg[i] <= insert_wdep_valid;
          rdep_reg[i] <= |line_match;
          scrub_reg[i] <= insert_scrub;
          capped_reg[i] <= 1'b0;
          addr_reg[i] <= insert_addr;
          port_reg[i] <= insert_port;
          slot_reg[i] <= insert_req[`LH_RQ_SLOT+:`LH_ROB_SLOT_W];
          class_reg[i] <= insert_class;
          wdep_idx_reg[i] <= insert_wdep_idx;
          rdep_idx_reg[i] <= rdep_idx;
          age_reg[i] <= 16'd0;
        end else begin
          if (take_onehot[i]) begin
            valid_reg[i] <= 1'b0;
          end

          // row hit follows the issued row commands
          if (act_bank[i]) begin
            hit_reg[i] <= act_row[i];
          end else if ((row_pre && row_bank == addr_reg[i][`LH_A_BANK+:BANK_IDX_W]) ||
                       (row_preab && row_rank == addr_reg[i][`LH_A_RANK]) ||
                       (col_ap && col_bank == addr_reg[i][`LH_A_BANK+:BANK_IDX_W])) begin
            hit_reg[i] <= 1'b0;
          end

          // a port at its bank share yields ACTs of that bank to other ports' misses
          if (share_fill && !scrub_reg[i] && port_reg[i] == share_fill_port &&
              addr_reg[i][`LH_A_BANK+:BANK_IDX_W] == share_fill_bank) begin
            capped_reg[i] <= 1'b1;
          end
          if (share_free && !scrub_reg[i] && port_reg[i] == share_free_port &&
              addr_reg[i][`LH_A_BANK+:BANK_IDX_W] == share_free_bank) begin
            capped_reg[i] <= 1'b0;
          end

          // dependencies leave with their entries
          if ((release_valid[0] && wdep_idx_reg[i] == release_idx[0+:`LH_WQ_IDX_W]) ||
              (release_valid[1] && wdep_idx_reg[i] == release_idx[`LH_WQ_IDX_W+:`LH_WQ_IDX_W])) begin
            wdep_reg[i] <= 1'b0;
          end
          if (release_reg && rdep_idx_reg[i] == release_idx_reg) begin
            rdep_reg[i] <= 1'b0;
          end

          // an older read of the line takes the class of a younger one behind it
          if (insert && line_match[i] && insert_class > class_reg[i]) begin
            class_reg[i] <= insert_class;
          end

          if (valid_reg[i] && !aged_reg[i]) begin
            age_reg[i] <= age_reg[i] + 16'd1;
            aged_reg[i] <= (age_reg[i] + 16'd1 >= cfg_age_cap);
          end
        end
      end
    end
  end

  // read releases and port occupancy, scrub reads belong to no port
  integer p;
  reg [`LH_PORTS*7-1:0] port_count_next;

  always @* begin
    port_count_next = port_count_reg;
    for (p = 0; p < `LH_PORTS; p = p + 1) begin
      if (insert && !insert_scrub && insert_port == p[1:0]) begin
        port_count_next[p*7+:7] = port_count_next[p*7+:7] + 7'd1;
      end
      if (cas_take && !cas_scrub && cas_port == p[1:0]) begin
        port_count_next[p*7+:7] = port_count_next[p*7+:7] - 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      release_reg <= 1'b0;
      release_idx_reg <= {IDX_W{1'b0}};
      port_count_reg <= {`LH_PORTS * 7{1'b0}};
    end else begin
      release_reg <= cas_take;
      release_idx_reg <= cas_idx;
      port_count_reg <= port_count_next;
    end
  end

  assign full = &valid_reg;
  assign empty = ~|valid_reg;
  assign port_count = port_count_reg;
  assign entry_valid = valid_reg;
  assign entry_hit = hit_reg;
  assign entry_aged = aged_reg;
  assign entry_bank = bank_flat;
  assign entry_free = ~wdep_reg & ~rdep_reg;
  reg [1:0] rank_hits;

  always @* begin
    rank_hits = 2'b00;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (valid_reg[i] && hit_reg[i] && !wdep_reg[i] && !rdep_reg[i]) begin
        rank_hits[addr_reg[i][`LH_A_RANK]] = 1'b1;
      end
    end
  end

  assign rank_waiting = rank_hits;
  assign eligible_any = |(valid_reg & ~wdep_reg & ~rdep_reg);
  assign aged_any = |(valid_reg & aged_reg & ~wdep_reg & ~rdep_reg);

endmodule
