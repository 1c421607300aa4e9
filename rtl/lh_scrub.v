`include "lh_defs.vh"

module lh_scrub (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     run,
    input  wire                                     pause,
    input  wire                                     cfg_scrub_enable,
    input  wire [                             23:0] cfg_scrub_interval,
    input  wire [                              4:0] cfg_map_row_bits,
    input  wire                                     cfg_map_two_ranks,
    input  wire [                    `LH_CMD_W-1:0] cmd1,
    input  wire [`LH_RANKS*`LH_BANKS*`LH_ROW_W-1:0] bank_row,
    output wire                                     scrub_rd_valid,
    output wire [                      `LH_A_W-1:0] scrub_rd_addr,
    input  wire                                     scrub_rd_ready,
    output wire                                     scrub_wr_valid,
    output wire [                      `LH_A_W-1:0] scrub_wr_addr,
    output wire [                   `LH_LINE_W-1:0] scrub_wr_data,
    input  wire                                     scrub_wr_ready,
    input  wire                                     scrub_valid,
    input  wire [                   `LH_LINE_W-1:0] scrub_data,
    input  wire [                              1:0] scrub_outcome,
    output wire                                     pass_event,
    output wire                                     idle
);

  localparam RANK_BITS = (`LH_RANKS > 1) ? 1 : 0;
  localparam BANK_IDX_W = RANK_BITS + `LH_BG_BITS + `LH_BANK_W;
  localparam LOW_W = `LH_COL_W + `LH_BANK_W + `LH_BG_BITS;
  localparam INDEX_W = LOW_W + RANK_BITS + `LH_ROW_W;
  localparam INTERVAL_W = 24;
  localparam OP_W = 4;

  // line states
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ_REQ = 2'd1;
  localparam [1:0] ST_READ_WAIT = 2'd2;
  localparam [1:0] ST_WRITE_REQ = 2'd3;

  reg  [             1:0] state_reg;
  reg  [             1:0] state_next;
  reg  [     INDEX_W-1:0] index_reg;
  reg  [     INDEX_W-1:0] index_next;
  reg  [  INTERVAL_W-1:0] wait_reg;
  reg  [  INTERVAL_W-1:0] wait_next;
  reg                     enable_reg;
  reg  [             4:0] pass_row_bits_reg;
  reg                     pass_two_ranks_reg;
  reg                     dirty_reg;
  reg                     dirty_next;
  reg  [     `LH_A_W-1:0] line_addr_reg;
  reg  [  `LH_LINE_W-1:0] line_data_reg;
  reg                     line_last_reg;
  reg                     pass_event_reg;
  reg                     pass_event_next;

  wire                    active;
  wire                    restart;
  wire [  INTERVAL_W-1:0] interval;
  wire                    interval_done;
  wire                    request;
  wire                    line_done;
  wire                    last_line;
  wire [     INDEX_W-1:0] last_index;
  wire [     INDEX_W-1:0] index_plus;
  wire [     `LH_A_W-1:0] index_addr;
  wire [`LH_BGF_W-1:0]    index_bg;
  wire                    index_rank;
  wire [   `LH_ROW_W-1:0] index_row;
  wire [     `LH_ROW_W-1:0] row_low;
  wire [                3:0] top_row_bit;
  wire [       `LH_SB_W-1:0] sub_bank;
  wire                    write_back;

  wire [        OP_W-1:0] op;
  wire                    wr_issue;
  wire [  BANK_IDX_W-1:0] bank_index;
  wire [   `LH_ROW_W-1:0] issue_row;
  wire                    issue_hit;
  wire                    cmd_unused;

  assign active = run && cfg_scrub_enable && !pause;
  assign restart = (cfg_scrub_enable && !enable_reg) || (cfg_map_row_bits != pass_row_bits_reg) ||
      (cfg_map_two_ranks != pass_two_ranks_reg);

  // interval from the last request, 0 acts as 1
  assign interval = (cfg_scrub_interval == {INTERVAL_W{1'b0}}) ? {{(INTERVAL_W - 1) {1'b0}}, 1'b1} :
      cfg_scrub_interval;
  assign interval_done = (wait_reg >= interval);
  assign request = active && interval_done && (state_reg == ST_IDLE) && !restart;

  // line index to dram address: column, bank and bank group fixed, rank and row behind them
  assign index_bg = {{(`LH_BGF_W - `LH_BG_BITS) {1'b0}}, index_reg[`LH_COL_W+`LH_BANK_W+:`LH_BG_BITS]};
  assign row_low = index_reg[LOW_W+:`LH_ROW_W];

  generate
    if (RANK_BITS > 0) begin : g_rank_bit
      wire [`LH_ROW_W-1:0] row_high;

      assign row_high = index_reg[LOW_W+1+:`LH_ROW_W];
      assign index_rank = pass_two_ranks_reg && index_reg[LOW_W];
      assign index_row = pass_two_ranks_reg ? row_high : row_low;
    end else begin : g_no_rank_bit
      assign index_rank = 1'b0;
      assign index_row = row_low;
    end
  endgenerate

  assign index_addr[`LH_A_COL+:`LH_COL_W] = index_reg[0+:`LH_COL_W];
  assign index_addr[`LH_A_ROW+:`LH_ROW_W] = index_row;
  // row bits is 12 to 16 in a valid map, so four index bits wrap 16 to 0
  assign top_row_bit = pass_row_bits_reg[3:0] - 4'd1;
  assign sub_bank[1] = index_row[top_row_bit];
  assign sub_bank[0] = index_row[top_row_bit-4'd1];
  assign index_addr[`LH_A_SB+:`LH_SB_W] = sub_bank;
  assign index_addr[`LH_A_BANK+:`LH_BANK_W] = index_reg[`LH_COL_W+:`LH_BANK_W];
  assign index_addr[`LH_A_BG+:`LH_BGF_W] = index_bg;
  assign index_addr[`LH_A_RANK] = index_rank;

  // the pass ends at index 2^(low + rank + rows) - 1
  assign last_index = ~({INDEX_W{1'b1}} << (LOW_W + ((RANK_BITS > 0 && pass_two_ranks_reg) ? 1 : 0)
      + pass_row_bits_reg));
  assign last_line = (index_reg == last_index);
  assign index_plus = last_line ? {INDEX_W{1'b0}} : (index_reg + 1'b1);

  // port writes to the outstanding line, seen in the column slot of the issue register
  assign op = cmd1[`LH_C_OP+:OP_W];
  assign wr_issue = (op == `LH_OP_WR) || (op == `LH_OP_WRA);
  assign cmd_unused = ^{cmd1[`LH_C_PHASE+:3], cmd1[`LH_C_ROW+:`LH_ROW_W]};

  generate
    if (RANK_BITS > 0) begin : g_two_ranks
      assign bank_index = {cmd1[`LH_C_RANK], cmd1[`LH_C_BG+:`LH_BG_BITS], cmd1[`LH_C_BANK+:`LH_BANK_W]};
    end else begin : g_one_rank
      assign bank_index = {cmd1[`LH_C_BG+:`LH_BG_BITS], cmd1[`LH_C_BANK+:`LH_BANK_W]};
    end
  endgenerate

  assign issue_row = bank_row[bank_index*`LH_ROW_W+:`LH_ROW_W];
  assign issue_hit = wr_issue
      && (cmd1[`LH_C_RANK] == line_addr_reg[`LH_A_RANK])
      && (cmd1[`LH_C_BG+:`LH_BGF_W] == line_addr_reg[`LH_A_BG+:`LH_BGF_W])
      && (cmd1[`LH_C_BANK+:`LH_BANK_W] == line_addr_reg[`LH_A_BANK+:`LH_BANK_W])
      && (cmd1[`LH_C_COL+:`LH_COL_W] == line_addr_reg[`LH_A_COL+:`LH_COL_W])
      && (issue_row == line_addr_reg[`LH_A_ROW+:`LH_ROW_W]);

  // a clean or uncorrectable line ends at its return, a corrected one at its write-back
  assign write_back = (scrub_outcome == `LH_EV_TYPE_CE) || (scrub_outcome == `LH_EV_TYPE_EC);

  always @(*) begin
    state_next = state_reg;
    dirty_next = dirty_reg || ((state_reg != ST_IDLE) && issue_hit);
    case (state_reg)
      ST_IDLE: begin
        if (request) begin
          state_next = ST_READ_REQ;
          dirty_next = 1'b0;
        end
      end
      ST_READ_REQ: begin
        if (scrub_rd_ready) begin
          state_next = ST_READ_WAIT;
        end
      end
      ST_READ_WAIT: begin
        if (scrub_valid) begin
          state_next = (write_back && !dirty_next) ? ST_WRITE_REQ : ST_IDLE;
        end
      end
      default: begin
        // a port write seen while the write-back waits withdraws it
        if (scrub_wr_ready || dirty_reg) begin
          state_next = ST_IDLE;
        end
      end
    endcase
  end

  assign line_done = (state_reg != ST_IDLE) && (state_next == ST_IDLE);

  // interval count from each request, which counts as its first cycle, held while inactive
  always @(*) begin
    wait_next = wait_reg;
    if (request) begin
      wait_next = {{(INTERVAL_W - 1) {1'b0}}, 1'b1};
    end else if (active && !interval_done) begin
      wait_next = wait_reg + 1'b1;
    end
  end

  // the index names the next line to request, back to line 0 on a restart
  always @(*) begin
    index_next = index_reg;
    if (restart) begin
      index_next = {INDEX_W{1'b0}};
    end else if (request) begin
      index_next = index_plus;
    end
    pass_event_next = line_done && line_last_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      index_reg <= {INDEX_W{1'b0}};
      wait_reg <= {INTERVAL_W{1'b0}};
      enable_reg <= 1'b0;
      pass_row_bits_reg <= cfg_map_row_bits;
      pass_two_ranks_reg <= cfg_map_two_ranks;
      dirty_reg <= 1'b0;
      pass_event_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      index_reg <= index_next;
      wait_reg <= wait_next;
      enable_reg <= cfg_scrub_enable;
      pass_row_bits_reg <= cfg_map_row_bits;
      pass_two_ranks_reg <= cfg_map_two_ranks;
      dirty_reg <= dirty_next;
      pass_event_reg <= pass_event_next;
    end
  end

  // a restart during the last line of a pass leaves that pass incomplete
  always @(posedge clk) begin
    if (!rst_n) begin
      line_last_reg <= 1'b0;
    end else if (request) begin
      line_last_reg <= last_line;
    end else if (restart) begin
      line_last_reg <= 1'b0;
    end
  end

  // line address and corrected data of the outstanding line
  always @(posedge clk) begin
    if (request) begin
      line_addr_reg <= index_addr;
    end
  end

  always @(posedge clk) begin
    if ((state_reg == ST_READ_WAIT) && scrub_valid) begin
      line_data_reg <= scrub_data;
    end
  end

  assign scrub_rd_valid = (state_reg == ST_READ_REQ);
  assign scrub_rd_addr = line_addr_reg;
  assign scrub_wr_valid = (state_reg == ST_WRITE_REQ) && !dirty_reg;
  assign scrub_wr_addr = line_addr_reg;
  assign scrub_wr_data = line_data_reg;
  assign pass_event = pass_event_reg;
  assign idle = (state_reg == ST_IDLE);

endmodule
