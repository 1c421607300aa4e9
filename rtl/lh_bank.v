`include "lh_defs.vh"

module lh_bank #(
    parameter RANKS = `LH_RANKS,
    parameter BGS = `LH_BGS,
    parameter BANKS = RANKS * `LH_BANKS,
    parameter GROUPS = RANKS * `LH_BGS
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [7:0]                 cfg_t_rcd,
    input  wire [7:0]                 cfg_t_rp,
    input  wire [7:0]                 cfg_t_ras,
    input  wire [7:0]                 cfg_t_rc,
    input  wire [7:0]                 cfg_t_rrd_s,
    input  wire [7:0]                 cfg_t_rrd_l,
    input  wire [7:0]                 cfg_t_ccd_s,
    input  wire [7:0]                 cfg_t_ccd_l,
    input  wire [7:0]                 cfg_t_faw,
    input  wire [7:0]                 cfg_t_wtr_s,
    input  wire [7:0]                 cfg_t_wtr_l,
    input  wire [7:0]                 cfg_t_rtw,
    input  wire [7:0]                 cfg_t_rtp,
    input  wire [7:0]                 cfg_t_wr,
    input  wire [7:0]                 cfg_t_rank,
    input  wire [9:0]                 cfg_t_rfc1,
    input  wire [9:0]                 cfg_t_rfcsb,
    input  wire [`LH_CMD_W-1:0]       cmd0,
    input  wire [`LH_CMD_W-1:0]       cmd1,
    output wire [BANKS-1:0]           bank_open,
    output wire [BANKS*`LH_ROW_W-1:0] bank_row,
    output wire [BANKS-1:0]           act_ok,
    output wire [BANKS-1:0]           pre_ok,
    output wire [BANKS-1:0]           rd_ok,
    output wire [BANKS-1:0]           wr_ok,
    output wire [RANKS-1:0]           preab_ok,
    output wire [RANKS-1:0]           refab_ok,
    output wire [RANKS*4-1:0]         refsb_ok,
    output wire                       timers_running
);

  localparam TIMER_W = 8;
  localparam LONG_TIMER_W = 10;
  localparam FAW_SLOTS = 4;
  localparam RANK_TIMERS = 6;
  localparam GROUP_TIMERS = 4;
  localparam BANK_TIMERS = 3;

  // issue register decode
  wire [3:0] row_op;
  wire       row_rank;
  wire [2:0] row_bg;
  wire [1:0] row_bank;
  wire [3:0] col_op;
  wire       col_rank;
  wire [2:0] col_bg;
  wire [1:0] col_bank;

  assign row_op = cmd0[`LH_C_OP+:4];
  assign row_rank = cmd0[`LH_C_RANK];
  assign row_bg = cmd0[`LH_C_BG+:3];
  assign row_bank = cmd0[`LH_C_BANK+:2];
  assign col_op = cmd1[`LH_C_OP+:4];
  assign col_rank = cmd1[`LH_C_RANK];
  assign col_bg = cmd1[`LH_C_BG+:3];
  assign col_bank = cmd1[`LH_C_BANK+:2];

  wire cmd_fields_unused = ^{cmd0[`LH_C_COL+:`LH_COL_W], cmd0[`LH_C_PHASE+:3], cmd1[`LH_C_ROW+:`LH_ROW_W],
                             cmd1[`LH_C_COL+:`LH_COL_W], cmd1[`LH_C_PHASE+:3]};

  wire row_act = (row_op == `LH_OP_ACT);
  wire row_pre = (row_op == `LH_OP_PRE);
  wire row_preab = (row_op == `LH_OP_PREAB);
  wire row_refab = (row_op == `LH_OP_REFAB);
  wire row_refsb = (row_op == `LH_OP_REFSB);
  wire row_any = (row_op != `LH_OP_NOP);
  wire row_bank_cmd = row_act | row_pre;
  wire [3:0] row_index_onehot = 4'b0001 << row_bank;
  wire row_rank_wide = row_preab | row_refab | row_refsb;
  wire col_rd = (col_op == `LH_OP_RD) | (col_op == `LH_OP_RDA);
  wire col_wr = (col_op == `LH_OP_WR) | (col_op == `LH_OP_WRA);
  wire col_ap = (col_op == `LH_OP_RDA) | (col_op == `LH_OP_WRA);
  wire col_any = col_rd | col_wr;

  // constraints of two cycles or more also block the cycle of the issue register
  wire rrd_s_long = |cfg_t_rrd_s[7:1];
  wire rrd_l_long = |cfg_t_rrd_l[7:1];
  wire ccd_s_long = |cfg_t_ccd_s[7:1];
  wire ccd_l_long = |cfg_t_ccd_l[7:1];
  wire wtr_s_long = |cfg_t_wtr_s[7:1];
  wire wtr_l_long = |cfg_t_wtr_l[7:1];
  wire rtw_long = |cfg_t_rtw[7:1];
  wire rank_long = |cfg_t_rank[7:1];

  // bank reuse values. An auto-precharge also waits for tRAS in the device, so the next
  // activate of a bank is held to tRAS + tRP after its activate as well as to tRC.
  wire [LONG_TIMER_W-1:0] ras_rp = {2'b00, cfg_t_ras} + {2'b00, cfg_t_rp};
  wire [LONG_TIMER_W-1:0] rc_value = {2'b00, cfg_t_rc};
  wire [LONG_TIMER_W-1:0] act_to_act = (ras_rp > rc_value) ? ras_rp : rc_value;
  wire [LONG_TIMER_W-1:0] rda_to_act = {2'b00, cfg_t_rtp} + {2'b00, cfg_t_rp};
  wire [LONG_TIMER_W-1:0] wra_to_act = {2'b00, cfg_t_wr} + {2'b00, cfg_t_rp};

  // activate timer loads of the issue register, shared by the banks
  reg [LONG_TIMER_W-1:0] row_act_value;
  wire [LONG_TIMER_W-1:0] col_act_value = (col_op == `LH_OP_RDA) ? rda_to_act : wra_to_act;

  always @* begin
    row_act_value = {2'b00, cfg_t_rp};
    if (row_act) begin
      row_act_value = act_to_act;
    end else if (row_refab) begin
      row_act_value = cfg_t_rfc1;
    end else if (row_refsb) begin
      row_act_value = cfg_t_rfcsb;
    end
  end

  // per-rank and per-group timer readiness
  wire [RANKS-1:0] rrd_s_ready;
  wire [RANKS-1:0] ccd_s_rd_ready;
  wire [RANKS-1:0] ccd_s_wr_ready;
  wire [RANKS-1:0] wtr_s_ready;
  wire [RANKS-1:0] rfc_ready_next;
  wire [RANKS-1:0] rank_cas_ready;
  wire [RANKS-1:0] faw_ok;
  wire [GROUPS-1:0] rrd_l_ready;
  wire [GROUPS-1:0] ccd_l_rd_ready;
  wire [GROUPS-1:0] ccd_l_wr_ready;
  wire [GROUPS-1:0] wtr_l_ready;
  wire rtw_ready;

  // timers still counting, by rank, bank group and bank
  wire rtw_running;
  wire [RANKS-1:0] rank_running;
  wire [GROUPS-1:0] group_running;
  wire [BANKS-1:0] bank_running;

  // per-bank state
  wire [BANKS-1:0] open_next;
  wire [BANKS-1:0] act_ready;
  wire [BANKS-1:0] act_ready_next;
  wire [BANKS-1:0] cas_ready;
  wire [BANKS-1:0] pre_ready;
  wire [BANKS-1:0] pre_ready_next;
  reg  [BANKS-1:0] open_reg;
  reg  [BANKS*`LH_ROW_W-1:0] row_reg;

  wire rtw_next_unused;

  lh_bank_timer #(
      .WIDTH(TIMER_W),
      .KEEP_LONGER(0)
  ) u_rtw (
      .clk(clk),
      .rst_n(rst_n),
      .load(col_rd),
      .load_value(cfg_t_rtw),
      .ready(rtw_ready),
      .ready_next(rtw_next_unused),
      .running(rtw_running)
  );

  genvar r;
  genvar g;
  genvar b;
  genvar f;
  generate
    for (r = 0; r < RANKS; r = r + 1) begin : g_rank
      localparam [0:0] R_RANK = r;
      wire row_hit = (row_rank == R_RANK);
      wire col_hit = (col_rank == R_RANK);
      reg [1:0] faw_pointer_reg;
      wire [FAW_SLOTS-1:0] faw_ready;
      wire [1:0] faw_pointer_after = faw_pointer_reg + 2'd1;
      wire rrd_s_next_unused;
      wire ccd_s_rd_next_unused;
      wire ccd_s_wr_next_unused;
      wire wtr_s_next_unused;
      wire rfc_ready_unused;
      wire rank_cas_next_unused;
      wire [RANK_TIMERS-1:0] running;
      wire [FAW_SLOTS-1:0] faw_running;

      lh_bank_timer #(
          .WIDTH(TIMER_W),
          .KEEP_LONGER(0)
      ) u_rrd_s (
          .clk(clk),
          .rst_n(rst_n),
          .load(row_act & row_hit),
          .load_value(cfg_t_rrd_s),
          .ready(rrd_s_ready[r]),
          .ready_next(rrd_s_next_unused),
          .running(running[0])
      );

      lh_bank_timer #(
          .WIDTH(TIMER_W),
          .KEEP_LONGER(0)
      ) u_ccd_s_rd (
          .clk(clk),
          .rst_n(rst_n),
          .load(col_rd & col_hit),
          .load_value(cfg_t_ccd_s),
          .ready(ccd_s_rd_ready[r]),
          .ready_next(ccd_s_rd_next_unused),
          .running(running[1])
      );

      lh_bank_timer #(
          .WIDTH(TIMER_W),
          .KEEP_LONGER(0)
      ) u_ccd_s_wr (
          .clk(clk),
          .rst_n(rst_n),
          .load(col_wr & col_hit),
          .load_value(cfg_t_ccd_s),
          .ready(ccd_s_wr_ready[r]),
          .ready_next(ccd_s_wr_next_unused),
          .running(running[2])
      );

      lh_bank_timer #(
          .WIDTH(TIMER_W),
          .KEEP_LONGER(0)
      ) u_wtr_s (
          .clk(clk),
          .rst_n(rst_n),
          .load(col_wr & col_hit),
          .load_value(cfg_t_wtr_s),
          .ready(wtr_s_ready[r]),
          .ready_next(wtr_s_next_unused),
          .running(running[3])
      );

      lh_bank_timer #(
          .WIDTH(LONG_TIMER_W),
          .KEEP_LONGER(1)
      ) u_rfc (
          .clk(clk),
          .rst_n(rst_n),
          .load((row_refab | row_refsb) & row_hit),
          .load_value(row_refab ? cfg_t_rfc1 : cfg_t_rfcsb),
          .ready(rfc_ready_unused),
          .ready_next(rfc_ready_next[r]),
          .running(running[4])
      );

      lh_bank_timer #(
          .WIDTH(TIMER_W),
          .KEEP_LONGER(0)
      ) u_rank_cas (
          .clk(clk),
          .rst_n(rst_n),
          .load(col_any & col_hit),
          .load_value(cfg_t_rank),
          .ready(rank_cas_ready[r]),
          .ready_next(rank_cas_next_unused),
          .running(running[5])
      );

      // four activate window, one timer per remembered activate
      for (f = 0; f < FAW_SLOTS; f = f + 1) begin : g_faw
        wire faw_next_unused;

        lh_bank_timer #(
            .WIDTH(TIMER_W),
            .KEEP_LONGER(0)
        ) u_faw (
            .clk(clk),
            .rst_n(rst_n),
            .load(row_act & row_hit & (faw_pointer_reg == f)),
            .load_value(cfg_t_faw),
            .ready(faw_ready[f]),
            .ready_next(faw_next_unused),
            .running(faw_running[f])
        );
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          faw_pointer_reg <= 2'd0;
        end else if (row_act & row_hit) begin
          faw_pointer_reg <= faw_pointer_after;
        end
      end

      // an activate in the issue register becomes the newest of the window
      assign faw_ok[r] = (row_act & row_hit) ? faw_ready[faw_pointer_after] : faw_ready[faw_pointer_reg];
      assign rank_running[r] = |running | |faw_running;
    end

    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      localparam integer G_RANK_I = g / BGS;
      localparam integer G_BG_I = g % BGS;
      localparam [0:0] G_RANK = G_RANK_I[0:0];
      localparam [2:0] G_BG = G_BG_I[2:0];
      wire row_hit = (row_rank == G_RANK) & (row_bg == G_BG);
      wire col_hit = (col_rank == G_RANK) & (col_bg == G_BG);
      wire rrd_l_next_unused;
      wire ccd_l_rd_next_unused;
      wire ccd_l_wr_next_unused;
      wire wtr_l_next_unused;
      wire [GROUP_TIMERS-1:0] running;

      lh_bank_timer #(
          .WIDTH(TIMER_W),
          .KEEP_LONGER(0)
      ) u_rrd_l (
          .clk(clk),
          .rst_n(rst_n),
          .load(row_act & row_hit),
          .load_value(cfg_t_rrd_l),
          .ready(rrd_l_ready[g]),
          .ready_next(rrd_l_next_unused),
          .running(running[0])
      );

      lh_bank_timer #(
          .WIDTH(TIMER_W),
          .KEEP_LONGER(0)
      ) u_ccd_l_rd (
          .clk(clk),
          .rst_n(rst_n),
          .load(col_rd & col_hit),
          .load_value(cfg_t_ccd_l),
          .ready(ccd_l_rd_ready[g]),
          .ready_next(ccd_l_rd_next_unused),
          .running(running[1])
      );

      lh_bank_timer #(
          .WIDTH(TIMER_W),
          .KEEP_LONGER(0)
      ) u_ccd_l_wr (
          .clk(clk),
          .rst_n(rst_n),
          .load(col_wr & col_hit),
          .load_value(cfg_t_ccd_l),
          .ready(ccd_l_wr_ready[g]),
          .ready_next(ccd_l_wr_next_unused),
          .running(running[2])
      );

      lh_bank_timer #(
          .WIDTH(TIMER_W),
          .KEEP_LONGER(0)
      ) u_wtr_l (
          .clk(clk),
          .rst_n(rst_n),
          .load(col_wr & col_hit),
          .load_value(cfg_t_wtr_l),
          .ready(wtr_l_ready[g]),
          .ready_next(wtr_l_next_unused),
          .running(running[3])
      );

      assign group_running[g] = |running;
    end

    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam integer B_RANK_I = b / `LH_BANKS;
      localparam integer B_BG_I = (b / `LH_BANKS_PER_BG) % BGS;
      localparam integer B_BANK_I = b % `LH_BANKS_PER_BG;
      localparam [0:0] B_RANK = B_RANK_I[0:0];
      localparam [2:0] B_BG = B_BG_I[2:0];
      localparam [1:0] B_BANK = B_BANK_I[1:0];
      localparam G_INDEX = b / `LH_BANKS_PER_BG;
      localparam OTHER_RANK = (RANKS > 1) ? (1 - (b / `LH_BANKS)) : 0;

      wire row_rank_hit = (row_rank == B_RANK);
      wire row_group_hit = row_rank_hit & (row_bg == B_BG);
      wire row_bank_hit = row_group_hit & (row_bank == B_BANK);
      wire col_rank_hit = (col_rank == B_RANK);
      wire col_group_hit = col_rank_hit & (col_bg == B_BG);
      wire col_bank_hit = col_group_hit & (col_bank == B_BANK);
      wire refsb_hit = row_refsb & row_rank_hit & (row_bank == B_BANK);
      wire other_rank_ready = (RANKS > 1) ? rank_cas_ready[OTHER_RANK] : 1'b1;
      wire other_rank_cas = (RANKS > 1) ? (col_any & ~col_rank_hit) : 1'b0;
      wire cas_next_unused;
      wire [BANK_TIMERS-1:0] running;

      wire act_load = (row_bank_hit & (row_act | row_pre)) | (row_rank_hit & (row_preab | row_refab))
                    | refsb_hit | (col_bank_hit & col_ap);
      wire act_row_first = (row_bank_hit & row_act) | (row_rank_hit & row_refab) | refsb_hit;
      wire act_from_col = col_bank_hit & col_ap & ~act_row_first;
      wire [LONG_TIMER_W-1:0] act_load_value = act_from_col ? col_act_value : row_act_value;

      lh_bank_timer #(
          .WIDTH(LONG_TIMER_W),
          .KEEP_LONGER(1)
      ) u_act (
          .clk(clk),
          .rst_n(rst_n),
          .load(act_load),
          .load_value(act_load_value),
          .ready(act_ready[b]),
          .ready_next(act_ready_next[b]),
          .running(running[0])
      );

      lh_bank_timer #(
          .WIDTH(TIMER_W),
          .KEEP_LONGER(0)
      ) u_cas (
          .clk(clk),
          .rst_n(rst_n),
          .load(row_bank_hit & row_act),
          .load_value(cfg_t_rcd),
          .ready(cas_ready[b]),
          .ready_next(cas_next_unused),
          .running(running[1])
      );

      lh_bank_timer #(
          .WIDTH(TIMER_W),
          .KEEP_LONGER(1)
      ) u_pre (
          .clk(clk),
          .rst_n(rst_n),
          .load((row_bank_hit & row_act) | (col_bank_hit & col_any)),
          .load_value((row_bank_hit & row_act) ? cfg_t_ras :
                      (col_rd ? cfg_t_rtp : cfg_t_wr)),
          .ready(pre_ready[b]),
          .ready_next(pre_ready_next[b]),
          .running(running[2])
      );

      assign bank_running[b] = |running;

      // open row
      assign open_next[b] = (row_bank_hit & row_act) |
          (open_reg[b] & ~(row_bank_hit & row_pre) & ~(row_rank_hit & row_preab) & ~(col_bank_hit & col_ap));

      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg[b] <= 1'b0;
          row_reg[b*`LH_ROW_W+:`LH_ROW_W] <= {`LH_ROW_W{1'b0}};
        end else begin
          open_reg[b] <= open_next[b];
          if (row_bank_hit & row_act) begin
            row_reg[b*`LH_ROW_W+:`LH_ROW_W] <= cmd0[`LH_C_ROW+:`LH_ROW_W];
          end
        end
      end

      // readiness with the issue-register masks
      wire row_mask = (row_bank_hit & (row_act | row_pre)) | (row_rank_hit & row_rank_wide);
      wire act_mask = row_mask | (row_group_hit & row_act & rrd_l_long) |
          (row_rank_hit & row_act & rrd_s_long) | (col_bank_hit & col_ap);
      wire rd_mask = row_mask | (col_group_hit & col_rd & ccd_l_long) |
          (col_rank_hit & col_rd & ccd_s_long) | (col_group_hit & col_wr & wtr_l_long) |
          (col_rank_hit & col_wr & wtr_s_long) | (other_rank_cas & rank_long) | (col_bank_hit & col_ap);
      wire wr_mask = row_mask | (col_group_hit & col_wr & ccd_l_long) |
          (col_rank_hit & col_wr & ccd_s_long) | (col_rd & rtw_long) | (other_rank_cas & rank_long) |
          (col_bank_hit & col_ap);

      assign act_ok[b] = ~open_reg[b] & act_ready[b] & rrd_l_ready[G_INDEX] & rrd_s_ready[B_RANK_I] &
          faw_ok[B_RANK_I] & ~act_mask;
      assign pre_ok[b] = open_reg[b] & pre_ready[b] & ~row_mask & ~(col_bank_hit & col_any);
      assign rd_ok[b] = open_reg[b] & cas_ready[b] & ccd_l_rd_ready[G_INDEX] & wtr_l_ready[G_INDEX] &
          ccd_s_rd_ready[B_RANK_I] & wtr_s_ready[B_RANK_I] & other_rank_ready & ~rd_mask;
      assign wr_ok[b] = open_reg[b] & cas_ready[b] & ccd_l_wr_ready[G_INDEX] & ccd_s_wr_ready[B_RANK_I] &
          rtw_ready & other_rank_ready & ~wr_mask;
    end

    // rank-wide commands, registered from the next state of every bank
    for (r = 0; r < RANKS; r = r + 1) begin : g_rank_ready
      localparam FIRST = r * `LH_BANKS;
      localparam [0:0] R_RANK = r;
      wire row_hit = (row_rank == R_RANK);
      wire col_hit = (col_rank == R_RANK);
      wire [`LH_BANKS-1:0] bank_idle_next = ~open_next[FIRST+:`LH_BANKS] & act_ready_next[FIRST+:`LH_BANKS];
      wire [`LH_BANKS-1:0] bank_closable_next =
          (open_next[FIRST+:`LH_BANKS] & pre_ready_next[FIRST+:`LH_BANKS]) |
          (~open_next[FIRST+:`LH_BANKS] & act_ready_next[FIRST+:`LH_BANKS]);
      reg preab_reg;
      reg refab_reg;
      reg [3:0] refsb_reg;
      reg [3:0] refsb_next;
      integer k;
      integer j;

      always @* begin
        for (k = 0; k < 4; k = k + 1) begin
          refsb_next[k] = rfc_ready_next[r];
          for (j = 0; j < BGS; j = j + 1) begin
            refsb_next[k] = refsb_next[k] & bank_idle_next[j*`LH_BANKS_PER_BG+k];
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          preab_reg <= 1'b0;
          refab_reg <= 1'b0;
          refsb_reg <= 4'd0;
        end else begin
          preab_reg <= (&bank_closable_next) & (|open_next[FIRST+:`LH_BANKS]);
          refab_reg <= (&bank_idle_next) & rfc_ready_next[r];
          refsb_reg <= refsb_next;
        end
      end

      assign preab_ok[r] = preab_reg & ~(row_any & row_hit) & ~(col_any & col_hit);
      assign refab_ok[r] = refab_reg & ~(row_any & row_hit) & ~(col_any & col_hit);
      // an ACT or PRE in the issue register touches only its own bank index, so it masks only
      // that index, and refreshes of the other indices are not held off by a busy row slot
      assign refsb_ok[r*4+:4] = refsb_reg & ~({4{row_any & row_hit & ~row_bank_cmd}} |
                                              ({4{row_hit & row_bank_cmd}} & row_index_onehot));
    end
  endgenerate

  // timers running, a cycle after the counts
  reg timers_running_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      timers_running_reg <= 1'b0;
    end else begin
      timers_running_reg <= rtw_running | |rank_running | |group_running | |bank_running;
    end
  end

  assign bank_open = open_reg;
  assign bank_row = row_reg;
  assign timers_running = timers_running_reg;

endmodule
