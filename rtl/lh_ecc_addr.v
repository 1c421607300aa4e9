`include "lh_defs.vh"

module lh_ecc_addr (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire [                                 5:0] cfg_lat_rl,
    input  wire [                       `LH_CMD_W-1:0] cmd1,
    input  wire [`LH_RANKS*`LH_BANKS*`LH_ROW_W-1:0] bank_row,
    output wire [                         `LH_A_W-1:0] rd_addr
);

  localparam LAT_W = 6;
  localparam SLOTS = 64;
  localparam OP_W = 4;
  localparam RANK_BITS = (`LH_RANKS > 1) ? 1 : 0;
  localparam BANK_IDX_W = RANK_BITS + `LH_BG_BITS + `LH_BANK_W;

  wire [          OP_W-1:0] op;
  wire                      rd_issue;
  wire                      rank;
  wire [  `LH_BGF_W-1:0]    bg;
  wire [  `LH_BANK_W-1:0]   bank;
  wire [   `LH_COL_W-1:0]   col;
  wire [  BANK_IDX_W-1:0]   bank_index;
  wire [   `LH_ROW_W-1:0]   row;
  wire [     `LH_A_W-1:0]   addr;
  wire [       LAT_W-1:0]   write_slot;
  reg  [       LAT_W-1:0]   time_reg;
  wire                      cmd_unused;

  assign op = cmd1[`LH_C_OP+:OP_W];
  assign rd_issue = (op == `LH_OP_RD) || (op == `LH_OP_RDA);
  assign rank = (`LH_RANKS > 1) ? cmd1[`LH_C_RANK] : 1'b0;
  assign bg = cmd1[`LH_C_BG+:`LH_BGF_W];
  assign bank = cmd1[`LH_C_BANK+:`LH_BANK_W];
  assign col = cmd1[`LH_C_COL+:`LH_COL_W];
  assign cmd_unused = ^{cmd1[`LH_C_PHASE+:3], cmd1[`LH_C_ROW+:`LH_ROW_W], cmd1[`LH_C_RANK]};

  // open row of the read's bank, indexed as lh_bank orders its banks
  generate
    if (RANK_BITS > 0) begin : g_two_ranks
      assign bank_index = {rank, bg[`LH_BG_BITS-1:0], bank};
    end else begin : g_one_rank
      assign bank_index = {bg[`LH_BG_BITS-1:0], bank};
    end
  endgenerate

  assign row = bank_row[bank_index*`LH_ROW_W+:`LH_ROW_W];

  assign addr[`LH_A_COL+:`LH_COL_W] = col;
  assign addr[`LH_A_ROW+:`LH_ROW_W] = row;
  assign addr[`LH_A_SB+:`LH_SB_W] = {`LH_SB_W{1'b0}};
  assign addr[`LH_A_BANK+:`LH_BANK_W] = bank;
  assign addr[`LH_A_BG+:`LH_BGF_W] = bg;
  assign addr[`LH_A_RANK] = rank;

  // written RL slots ahead of the time and read at the time, so the record leaves the
  // ram in the cycle lh_phy presents the burst
  assign write_slot = time_reg + cfg_lat_rl;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg <= {LAT_W{1'b0}};
    end else begin
      time_reg <= time_reg + 1'b1;
    end
  end

  lh_ram_1r1w #(
      .WIDTH    (`LH_A_W),
      .DEPTH    (SLOTS),
      .ADDR_W   (LAT_W),
      .MASK_GRAN(`LH_A_W)
  ) u_addr_ram (
      .clk    (clk),
      .wr_en  (rd_issue),
      .wr_addr(write_slot),
      .wr_data(addr),
      .wr_mask(1'b1),
      .rd_en  (1'b1),
      .rd_addr(time_reg),
      .rd_data(rd_addr)
  );

endmodule
