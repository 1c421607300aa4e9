`include "lh_defs.vh"

module lh_sched_col #(
    parameter BANKS = `LH_RANKS * `LH_BANKS,
    parameter BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      run,
    input  wire [5:0]                cfg_wm_high,
    input  wire [5:0]                cfg_wm_low,
    input  wire [7:0]                cfg_rank_run,
    input  wire [1:0]                cfg_page_policy,
    input  wire                      rq_found,
    input  wire [`LH_A_W-1:0]        rq_addr,
    input  wire [1:0]                rq_port,
    input  wire [`LH_ROB_SLOT_W-1:0] rq_slot,
    input  wire                      rq_aged,
    input  wire                      rq_eligible_any,
    input  wire                      rq_aged_any,
    input  wire                      wr_found,
    input  wire [`LH_A_W-1:0]        wr_addr,
    input  wire                      merge_found,
    input  wire [`LH_A_W-1:0]        merge_addr,
    input  wire [`LH_WQ_IDX_W-1:0]   merge_idx,
    input  wire                      merge_aged,
    input  wire                      merge_urgent,
    input  wire [`LH_WQ_IDX_W:0]     wq_count,
    input  wire                      wq_eligible_any,
    input  wire                      wq_urgent_any,
    input  wire                      wq_aged_any,
    input  wire                      aged_miss_force,
    input  wire                      aged_hit_any,
    input  wire                      aged_cas_any,
    input  wire                      run_live,
    input  wire                      defer_any,
    input  wire                      merge_hold,
    input  wire                      merge_any,
    input  wire [1:0]                rq_rank_waiting,
    input  wire [1:0]                wq_rank_waiting,
    input  wire [BANKS-1:0]          keep_open,
    input  wire [BANKS-1:0]          predict_open,
    input  wire [BANKS-1:0]          hold_rd,
    input  wire [BANKS-1:0]          hold_wr,
    output reg  [`LH_CMD_W-1:0]      col_cmd,
    output reg  [`LH_RT_W-1:0]       col_tag,
    output wire                      rq_take,
    output wire                      wr_take,
    output wire                      merge_take,
    output wire                      run_start,
    output wire                      run_hold,
    output wire                      defer_expired,
    output wire                      write_mode,
    output wire                      rank_prefer,
    output wire [1:0]                rank_hold,
    output wire [3:0]                last_group
);

  localparam [1:0] POLICY_OPEN = 2'd1;
  localparam [1:0] POLICY_CLOSED = 2'd2;

  reg write_mode_reg;
  reg [7:0] mode_run_reg;
  reg rank_reg;
  reg [7:0] rank_run_reg;
  reg [3:0] last_group_reg;
  reg [4:0] stall_reg;
  reg [4:0] read_hold_reg;
  reg forced_reg;
  reg run_reg;
  reg [7:0] run_count_reg;
  reg [4:0] hit_wait_reg;
  reg [4:0] defer_wait_reg;

  localparam [4:0] STALL_LIMIT = 5'd16;

  // mode choice, most pressing reason first
  wire reads_waiting = rq_eligible_any | merge_any;
  wire [6:0] wq_count_wide = {{(6 - `LH_WQ_IDX_W) {1'b0}}, wq_count};
  wire mode_run_done = (mode_run_reg >= cfg_rank_run);
  reg write_next;
  reg aged_turn;
  reg idle_turn;
  reg watermark_turn;

  // An aged write holds write mode only while it can use it: to close its bank or take its ACT,
  // and as a run over the writes that can issue when it can. A write hit that never becomes
  // ready in read mode (reads keeping T_RTW open) forces write mode after STALL_LIMIT cycles.
  wire hit_wait_done = (hit_wait_reg >= STALL_LIMIT) & aged_hit_any;
  wire run_active = run_reg & run_live & (run_count_reg < cfg_rank_run);
  wire aged_force = aged_miss_force | aged_cas_any | hit_wait_done | run_active;

  // an aged write miss leaves its bank's ACT to waiting reads for STALL_LIMIT cycles at most
  assign defer_expired = (defer_wait_reg >= STALL_LIMIT);

  // a write mode whose writes cannot issue gives the bus back to ready reads for a while,
  // also when the writes are past the age cap, since staying would not let them issue sooner
  wire write_stalled = write_mode_reg & (stall_reg >= STALL_LIMIT);
  wire read_held = ~write_mode_reg & (read_hold_reg != 5'd0);

  always @* begin
    write_next = write_mode_reg;
    aged_turn = 1'b0;
    idle_turn = 1'b0;
    watermark_turn = 1'b0;
    if (write_stalled || read_held) begin
      write_next = 1'b0;
    end else if (rq_aged_any && wq_aged_any) begin
      aged_turn = 1'b1;
      if (mode_run_done) begin
        write_next = ~write_mode_reg;
      end
    end else if (rq_aged_any) begin
      write_next = 1'b0;
    end else if (aged_force) begin
      write_next = 1'b1;
      aged_turn = 1'b1;
    end else if (merge_hold) begin
      write_next = 1'b0;
    end else if (wq_urgent_any) begin
      write_next = 1'b1;
    end else if (!reads_waiting) begin
      write_next = wq_eligible_any | write_mode_reg;
      idle_turn = 1'b1;
    end else if (!wq_eligible_any) begin
      write_next = 1'b0;
    end else if (wq_count_wide >= {1'b0, cfg_wm_high}) begin
      write_next = 1'b1;
      watermark_turn = 1'b1;
    end else if (wq_count_wide <= {1'b0, cfg_wm_low}) begin
      write_next = 1'b0;
    end else begin
      // write mode taken for an aged write, or while no read waited, is not kept between the
      // watermarks
      write_next = write_mode_reg & ~forced_reg;
    end
  end

  wire forced_next = write_next & (((aged_turn | idle_turn) & ~write_mode_reg) | (forced_reg & ~watermark_turn));

  // forced write run
  assign run_start = write_next & aged_cas_any & ~run_active;
  assign run_hold = write_next & (run_start | run_active);

  // column choice in the current mode
  wire pick_merge = ~write_mode_reg & merge_found & ~(rq_found & rq_aged) &
      (merge_urgent | merge_aged | ~rq_found);
  // a read may also take a write-mode cycle while no write has its row open, because the
  // writes then wait for row commands and the bus would idle
  wire write_hits = |wq_rank_waiting;
  wire pick_read = rq_found & ~pick_merge & (~write_mode_reg | ~write_hits);
  wire pick_write = write_mode_reg & wr_found;
  wire pick_any = run & (pick_merge | pick_read | pick_write);

  // a run also counts the cycles in which its mode has nothing ready, so that two aged
  // modes alternate even when one of them is waiting for activates
  wire mode_found = write_mode_reg ? wr_found : (rq_found | merge_found);

  reg [`LH_A_W-1:0] addr;
  reg [BANK_IDX_W-1:0] bank;
  reg auto_close;

  // a row claimed for the other kind is never auto-precharged
  wire [BANKS-1:0] hold_vec = pick_write ? hold_wr : hold_rd;
  wire [BANKS-1:0] keep_vec = keep_open | hold_vec;

  always @* begin
    addr = pick_write ? wr_addr : (pick_merge ? merge_addr : rq_addr);
    bank = addr[`LH_A_BANK+:BANK_IDX_W];

    // merge reads leave the row open for their own write
    case (cfg_page_policy)
      POLICY_OPEN: auto_close = 1'b0;
      POLICY_CLOSED: auto_close = ~pick_merge & ~hold_vec[bank];
      default: auto_close = ~pick_merge & ~keep_vec[bank] & ~predict_open[bank];
    endcase

    col_cmd = {`LH_CMD_W{1'b0}};
    col_tag = {`LH_RT_W{1'b0}};
    if (pick_any) begin
      if (pick_write) begin
        col_cmd[`LH_C_OP+:4] = auto_close ? `LH_OP_WRA : `LH_OP_WR;
      end else begin
        col_cmd[`LH_C_OP+:4] = auto_close ? `LH_OP_RDA : `LH_OP_RD;
      end
      col_cmd[`LH_C_PHASE+:3] = `LH_COL_PHASE;
      col_cmd[`LH_C_RANK] = addr[`LH_A_RANK];
      col_cmd[`LH_C_BG+:3] = addr[`LH_A_BG+:3];
      col_cmd[`LH_C_BANK+:2] = addr[`LH_A_BANK+:2];
      col_cmd[`LH_C_COL+:`LH_COL_W] = addr[`LH_A_COL+:`LH_COL_W];
      if (pick_merge) begin
        col_tag[`LH_RT_KIND+:2] = `LH_RT_KIND_MERGE;
        col_tag[`LH_RT_SLOT+:`LH_WQ_IDX_W] = merge_idx;
      end else if (pick_read) begin
        col_tag[`LH_RT_KIND+:2] = `LH_RT_KIND_DEMAND;
        col_tag[`LH_RT_PORT+:2] = rq_port;
        col_tag[`LH_RT_SLOT+:`LH_ROB_SLOT_W] = rq_slot;
      end
    end
  end

  wire addr_fields_unused = ^{addr[`LH_A_ROW+:`LH_ROW_W], addr[`LH_A_SB+:2]};

  // mode, rank run and last bank group
  wire [3:0] pick_group = {addr[`LH_A_RANK], addr[`LH_A_BG+:3]};

  always @(posedge clk) begin
    if (!rst_n) begin
      write_mode_reg <= 1'b0;
      mode_run_reg <= 8'd0;
      rank_reg <= 1'b0;
      rank_run_reg <= 8'd0;
      last_group_reg <= 4'd0;
      stall_reg <= 5'd0;
      read_hold_reg <= 5'd0;
      forced_reg <= 1'b0;
      run_reg <= 1'b0;
      run_count_reg <= 8'd0;
      hit_wait_reg <= 5'd0;
      defer_wait_reg <= 5'd0;
    end else begin
      write_mode_reg <= write_next;
      forced_reg <= forced_next;
      run_reg <= run_hold;
      if (run_start) begin
        run_count_reg <= 8'd0;
      end else if (run_reg && wr_take && run_count_reg != 8'hFF) begin
        run_count_reg <= run_count_reg + 8'd1;
      end
      if (aged_hit_any && !aged_cas_any) begin
        hit_wait_reg <= hit_wait_done ? hit_wait_reg : hit_wait_reg + 5'd1;
      end else begin
        hit_wait_reg <= 5'd0;
      end
      if (defer_any && !defer_expired) begin
        defer_wait_reg <= defer_wait_reg + 5'd1;
      end else begin
        defer_wait_reg <= 5'd0;
      end
      if (write_next != write_mode_reg) begin
        mode_run_reg <= 8'd0;
      end else if ((pick_any || !mode_found) && mode_run_reg != 8'hFF) begin
        mode_run_reg <= mode_run_reg + 8'd1;
      end
      if (write_mode_reg && !wr_found && !pick_read && (rq_found || merge_found) && write_next) begin
        stall_reg <= (stall_reg != 5'h1F) ? stall_reg + 5'd1 : stall_reg;
      end else begin
        stall_reg <= 5'd0;
      end
      if (write_stalled && !write_next) begin
        read_hold_reg <= STALL_LIMIT;
      end else if (read_hold_reg != 5'd0) begin
        read_hold_reg <= read_hold_reg - 5'd1;
      end
      if (pick_any) begin
        last_group_reg <= pick_group;
        if (addr[`LH_A_RANK] != rank_reg) begin
          rank_reg <= addr[`LH_A_RANK];
          rank_run_reg <= 8'd1;
        end else if (rank_run_reg != 8'hFF) begin
          rank_run_reg <= rank_run_reg + 8'd1;
        end
      end
    end
  end

  assign rq_take = run & pick_read;
  assign wr_take = run & pick_write;
  assign merge_take = run & pick_merge;
  assign write_mode = write_mode_reg;
  assign rank_prefer = (rank_run_reg >= cfg_rank_run) ? ~rank_reg : rank_reg;

  // a rank switch needs a gap of T_RANK after the last command of the current rank, so the
  // current rank is held off while the preferred rank has hits waiting
  wire [1:0] rank_waiting = write_mode_reg ? wq_rank_waiting : (rq_rank_waiting | wq_rank_waiting);
  wire switch_wanted = (rank_prefer != rank_reg) & rank_waiting[rank_prefer];
  assign rank_hold = {switch_wanted & rank_reg, switch_wanted & ~rank_reg};
  assign last_group = last_group_reg;

endmodule
