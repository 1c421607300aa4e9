`include "lh_defs.vh"

module lh_bank_chk #(
    parameter int RANKS = `LH_RANKS,
    parameter int BGS = `LH_BGS,
    parameter int BANKS = RANKS * `LH_BANKS
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [7:0]                 cfg_t_rcd,
    input logic [7:0]                 cfg_t_rp,
    input logic [7:0]                 cfg_t_ras,
    input logic [7:0]                 cfg_t_rc,
    input logic [7:0]                 cfg_t_rrd_s,
    input logic [7:0]                 cfg_t_rrd_l,
    input logic [7:0]                 cfg_t_ccd_s,
    input logic [7:0]                 cfg_t_ccd_l,
    input logic [7:0]                 cfg_t_faw,
    input logic [7:0]                 cfg_t_wtr_s,
    input logic [7:0]                 cfg_t_wtr_l,
    input logic [7:0]                 cfg_t_rtw,
    input logic [7:0]                 cfg_t_rtp,
    input logic [7:0]                 cfg_t_wr,
    input logic [7:0]                 cfg_t_rank,
    input logic [9:0]                 cfg_t_rfc1,
    input logic [9:0]                 cfg_t_rfcsb,
    input logic [`LH_CMD_W-1:0]       cmd0,
    input logic [`LH_CMD_W-1:0]       cmd1,
    input logic [BANKS-1:0]           bank_open,
    input logic [BANKS*`LH_ROW_W-1:0] bank_row,
    input logic [BANKS-1:0]           act_ok,
    input logic [BANKS-1:0]           pre_ok,
    input logic [BANKS-1:0]           rd_ok,
    input logic [BANKS-1:0]           wr_ok,
    input logic [RANKS-1:0]           preab_ok,
    input logic [RANKS-1:0]           refab_ok,
    input logic [RANKS*4-1:0]         refsb_ok,
    input logic                       timers_running
);

  localparam longint NEVER = -(longint'(1) << 30);

  // issue-register decode
  wire [3:0] row_op = cmd0[`LH_C_OP+:4];
  wire [3:0] col_op = cmd1[`LH_C_OP+:4];
  wire       row_rank = cmd0[`LH_C_RANK];
  wire       col_rank = cmd1[`LH_C_RANK];
  wire [2:0] row_bg = cmd0[`LH_C_BG+:3];
  wire [2:0] col_bg = cmd1[`LH_C_BG+:3];
  int row_bank;
  int col_bank;
  bit col_rd;
  bit col_wr;
  bit col_cas;
  assign row_bank = int'(row_rank) * `LH_BANKS + int'(row_bg) * 4 + int'(cmd0[`LH_C_BANK+:2]);
  assign col_bank = int'(col_rank) * `LH_BANKS + int'(col_bg) * 4 + int'(cmd1[`LH_C_BANK+:2]);
  assign col_rd = (col_op == `LH_OP_RD) || (col_op == `LH_OP_RDA);
  assign col_wr = (col_op == `LH_OP_WR) || (col_op == `LH_OP_WRA);
  assign col_cas = col_rd || col_wr;

  // command history in controller cycles
  longint cycle;
  longint act_at[BANKS];
  longint pre_at[BANKS];
  longint rd_at[BANKS];
  longint wr_at[BANKS];
  longint bg_act_at[RANKS*BGS];
  longint bg_rd_at[RANKS*BGS];
  longint bg_wr_at[RANKS*BGS];
  longint rank_act_at[RANKS];
  longint rank_rd_at[RANKS];
  longint rank_wr_at[RANKS];
  longint rank_cas_at[RANKS];
  longint any_rd_at;
  longint faw_at[RANKS][4];

  function automatic void require(bit ok, string what);
    if (!ok) $error("lh_bank_chk: %s at cycle %0d", what, cycle);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int b = 0; b < BANKS; b++) begin
        act_at[b] = NEVER;
        pre_at[b] = NEVER;
        rd_at[b] = NEVER;
        wr_at[b] = NEVER;
      end
      for (int g = 0; g < RANKS * BGS; g++) begin
        bg_act_at[g] = NEVER;
        bg_rd_at[g] = NEVER;
        bg_wr_at[g] = NEVER;
      end
      for (int r = 0; r < RANKS; r++) begin
        rank_act_at[r] = NEVER;
        rank_rd_at[r] = NEVER;
        rank_wr_at[r] = NEVER;
        rank_cas_at[r] = NEVER;
        for (int k = 0; k < 4; k++) faw_at[r][k] = NEVER;
      end
      any_rd_at = NEVER;
    end else begin
      cycle <= cycle + 1;

      // row slot
      if (row_op == `LH_OP_ACT) begin
        int g;
        g = row_bank / 4;
        require(!bank_open[row_bank], "ACT to an open bank");
        require(cycle - act_at[row_bank] >= cfg_t_rc, "tRC");
        require(cycle - pre_at[row_bank] >= cfg_t_rp, "tRP");
        require(cycle - bg_act_at[g] >= cfg_t_rrd_l, "tRRD_L");
        require(cycle - rank_act_at[row_rank] >= cfg_t_rrd_s, "tRRD_S");
        require(cycle - faw_at[row_rank][0] >= cfg_t_faw, "tFAW");
        act_at[row_bank] = cycle;
        bg_act_at[g] = cycle;
        rank_act_at[row_rank] = cycle;
        for (int k = 0; k < 3; k++) faw_at[row_rank][k] = faw_at[row_rank][k+1];
        faw_at[row_rank][3] = cycle;
      end
      if (row_op == `LH_OP_PRE) begin
        require(bank_open[row_bank], "PRE to a closed bank");
        require(cycle - act_at[row_bank] >= cfg_t_ras, "tRAS");
        require(cycle - rd_at[row_bank] >= cfg_t_rtp, "tRTP");
        require(cycle - wr_at[row_bank] >= cfg_t_wr, "tWR");
        pre_at[row_bank] = cycle;
      end

      // column slot
      if (col_cas) begin
        int g;
        g = col_bank / 4;
        require(bank_open[col_bank], "CAS to a closed bank");
        require(cycle - act_at[col_bank] >= cfg_t_rcd, "tRCD");
        for (int r = 0; r < RANKS; r++)
          if (r != col_rank) require(cycle - rank_cas_at[r] >= cfg_t_rank, "rank switch");
        if (col_rd) begin
          require(cycle - bg_rd_at[g] >= cfg_t_ccd_l, "tCCD_L read");
          require(cycle - rank_rd_at[col_rank] >= cfg_t_ccd_s, "tCCD_S read");
          require(cycle - bg_wr_at[g] >= cfg_t_wtr_l, "tWTR_L");
          require(cycle - rank_wr_at[col_rank] >= cfg_t_wtr_s, "tWTR_S");
          rd_at[col_bank] = cycle;
          bg_rd_at[g] = cycle;
          rank_rd_at[col_rank] = cycle;
          any_rd_at = cycle;
        end else begin
          require(cycle - bg_wr_at[g] >= cfg_t_ccd_l, "tCCD_L write");
          require(cycle - rank_wr_at[col_rank] >= cfg_t_ccd_s, "tCCD_S write");
          require(cycle - any_rd_at >= cfg_t_rtw, "tRTW");
          wr_at[col_bank] = cycle;
          bg_wr_at[g] = cycle;
          rank_wr_at[col_rank] = cycle;
        end
        rank_cas_at[col_rank] = cycle;
      end
    end
  end

  // one command per bank and cycle
  property one_per_bank;
    @(posedge clk) disable iff (!rst_n)
      (row_op != `LH_OP_NOP && col_cas) |->
        ((row_op == `LH_OP_ACT || row_op == `LH_OP_PRE) ? (row_bank != col_bank) :
         (row_op == `LH_OP_REFSB) ? (row_rank != col_rank || cmd0[`LH_C_BANK+:2] != cmd1[`LH_C_BANK+:2]) :
         (row_rank != col_rank));
  endproperty
  assert property (one_per_bank)
  else $error("lh_bank_chk: row and column command to one bank in a cycle");

  // readiness is never granted to a bank in the wrong state
  genvar b;
  generate
    for (b = 0; b < BANKS; b++) begin : g_bank
      assert property (@(posedge clk) disable iff (!rst_n) act_ok[b] |-> !bank_open[b])
      else $error("lh_bank_chk: act_ok on open bank %0d", b);
      assert property (@(posedge clk) disable iff (!rst_n) (pre_ok[b] || rd_ok[b] || wr_ok[b]) |-> bank_open[b])
      else $error("lh_bank_chk: pre, rd or wr ok on closed bank %0d", b);
    end
  endgenerate

  // with no timer running and no command in this cycle or the last, readiness follows the open
  // banks alone, so the scheduler group may be gated
  logic issue_empty_reg;
  wire issue_empty = (row_op == `LH_OP_NOP) && (col_op == `LH_OP_NOP);
  wire at_rest = !timers_running && issue_empty && issue_empty_reg;
  logic [RANKS-1:0] rest_preab;
  logic [RANKS-1:0] rest_refab;
  logic [RANKS*4-1:0] rest_refsb;

  always_ff @(posedge clk) begin
    if (!rst_n) issue_empty_reg <= 1'b0;
    else issue_empty_reg <= issue_empty;
  end

  always_comb begin
    for (int r = 0; r < RANKS; r++) begin
      rest_preab[r] = |bank_open[r*`LH_BANKS+:`LH_BANKS];
      rest_refab[r] = !rest_preab[r];
      for (int k = 0; k < 4; k++) begin
        rest_refsb[r*4+k] = 1'b1;
        for (int g = 0; g < BGS; g++) if (bank_open[r*`LH_BANKS+g*4+k]) rest_refsb[r*4+k] = 1'b0;
      end
    end
  end

  a_rest_readiness :
  assert property (@(posedge clk) disable iff (!rst_n)
                   at_rest |-> act_ok == ~bank_open && pre_ok == bank_open && rd_ok == bank_open &&
                               wr_ok == bank_open && preab_ok == rest_preab && refab_ok == rest_refab &&
                               refsb_ok == rest_refsb)
  else $error("lh_bank_chk: readiness held back with no timer running at cycle %0d", cycle);

  c_rest :
  cover property (@(posedge clk) disable iff (!rst_n) at_rest && bank_open == '0);

  wire rows_unused = ^{bank_row, cfg_t_rfc1, cfg_t_rfcsb};

endmodule

bind lh_bank lh_bank_chk u_lh_bank_chk (.*);
