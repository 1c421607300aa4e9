`include "lh_defs.vh"

module lh_map (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [                4:0] cfg_row_bits,
    input  wire                       cfg_two_ranks,
    input  wire [  `LH_COL_LOW_W-1:0] cfg_col_low,
    input  wire [  7*`LH_ROW_W - 1:0] cfg_xor,
    input  wire                       in_valid,
    input  wire [`LH_LINE_ADDR_W-1:0] in_line,
    output wire                       out_valid,
    output wire                       out_sub,
    output wire [        `LH_A_W-1:0] out_addr,
    output wire                       out_decerr
);

  // line address fields from bit 0 upward
  localparam SUB_W = `LH_SC_BITS;
  localparam BG_W = `LH_BG_BITS;
  localparam SUB_LSB = 0;
  localparam BG_LSB = SUB_LSB + SUB_W;
  localparam BANK_W = `LH_BANK_W;
  localparam COL_W = `LH_COL_W;
  localparam MID_LSB = BG_LSB + BG_W;
  localparam MID_W = BANK_W + COL_W;
  localparam RANK_LSB = MID_LSB + MID_W;
  localparam PLACEMENTS = `LH_COL_LOW_MAX + 1;
  localparam UPPER_W = `LH_LINE_ADDR_W - RANK_LSB;

  // hashed bits, in the order of the cfg_xor masks
  localparam HASH_SUB = 0;
  localparam HASH_RANK = 1;
  localparam HASH_BG0 = 2;
  localparam HASH_BG1 = 3;
  localparam HASH_BG2 = 4;
  localparam HASH_BANK0 = 5;
  localparam HASH_BANK1 = 6;
  localparam HASH_N = 7;

  localparam ROW_W = `LH_ROW_W;

  wire [            MID_W-1:0] mid_bits;
  wire [PLACEMENTS*BANK_W-1:0] placed_bank;
  wire [ PLACEMENTS*COL_W-1:0] placed_col;
  reg  [           BANK_W-1:0] bank_field;
  reg  [            COL_W-1:0] col_field;
  wire                         rank_present;
  wire [          UPPER_W-1:0] upper_line;
  wire [            ROW_W-1:0] row_mask;
  wire [            ROW_W-1:0] row_field;
  wire [          UPPER_W-1:0] over_bits;
  reg  [         `LH_SB_W-1:0] sub_bank;
  wire [           HASH_N-1:0] hash_base;
  wire [           HASH_N-1:0] hash_parity;
  wire [           HASH_N-1:0] hash_bits;

  reg                          stage1_valid_reg;
  reg  [        `LH_COL_W-1:0] stage1_col_reg;
  reg  [            ROW_W-1:0] stage1_row_reg;
  reg  [         `LH_SB_W-1:0] stage1_sub_bank_reg;
  reg  [           HASH_N-1:0] stage1_base_reg;
  reg  [           HASH_N-1:0] stage1_parity_reg;
  reg  [          UPPER_W-1:0] stage1_over_reg;

  reg                          stage2_valid_reg;
  reg                          stage2_sub_reg;
  reg  [          `LH_A_W-1:0] stage2_addr_reg;
  reg                          stage2_decerr_reg;

  wire [          `LH_A_W-1:0] stage2_addr_next;

  // rank bit and row position
  assign rank_present = (`LH_RANKS > 1) && cfg_two_ranks;
  assign upper_line = in_line[`LH_LINE_ADDR_W-1:RANK_LSB] >> rank_present;
  assign row_mask = ~({ROW_W{1'b1}} << cfg_row_bits);
  assign row_field = upper_line[ROW_W-1:0] & row_mask;
  assign over_bits = upper_line & ~{{(UPPER_W - ROW_W) {1'b0}}, row_mask};

  // bank and column between bg and rank, col low bits under the bank
  assign mid_bits = in_line[MID_LSB+:MID_W];

  genvar c;
  generate
    for (c = 0; c < PLACEMENTS; c = c + 1) begin : g_placement
      assign placed_bank[c*BANK_W+:BANK_W] = mid_bits[c+:BANK_W];
      if (c == 0) begin : g_high_only
        assign placed_col[c*COL_W+:COL_W] = mid_bits[MID_W-1:BANK_W];
      end else begin : g_split
        assign placed_col[c*COL_W+:COL_W] = {mid_bits[MID_W-1:c+BANK_W], mid_bits[c-1:0]};
      end
    end
  endgenerate

  // placement chosen by col_low, values above 4 are never applied
  always @(*) begin
    case (cfg_col_low)
      3'd1: begin
        bank_field = placed_bank[1*BANK_W+:BANK_W];
        col_field  = placed_col[1*COL_W+:COL_W];
      end
      3'd2: begin
        bank_field = placed_bank[2*BANK_W+:BANK_W];
        col_field  = placed_col[2*COL_W+:COL_W];
      end
      3'd3: begin
        bank_field = placed_bank[3*BANK_W+:BANK_W];
        col_field  = placed_col[3*COL_W+:COL_W];
      end
      3'd4: begin
        bank_field = placed_bank[4*BANK_W+:BANK_W];
        col_field  = placed_col[4*COL_W+:COL_W];
      end
      default: begin
        bank_field = placed_bank[0+:BANK_W];
        col_field  = placed_col[0+:COL_W];
      end
    endcase
  end

  // sub-bank from the two top bits of the configured row
  always @(*) begin
    case (cfg_row_bits)
      5'd12:   sub_bank = row_field[11:10];
      5'd13:   sub_bank = row_field[12:11];
      5'd14:   sub_bank = row_field[13:12];
      5'd15:   sub_bank = row_field[14:13];
      5'd16:   sub_bank = row_field[15:14];
      default: sub_bank = {`LH_SB_W{1'b0}};
    endcase
  end

  // base bits, zero where the field is absent
  generate
    if (SUB_W > 0) begin : g_sub
      assign hash_base[HASH_SUB] = in_line[SUB_LSB];
    end else begin : g_no_sub
      assign hash_base[HASH_SUB] = 1'b0;
    end
  endgenerate

  assign hash_base[HASH_RANK] = rank_present & in_line[RANK_LSB];
  assign hash_base[HASH_BG0]  = in_line[BG_LSB];

  generate
    if (BG_W > 1) begin : g_bg1
      assign hash_base[HASH_BG1] = in_line[BG_LSB+1];
    end else begin : g_no_bg1
      assign hash_base[HASH_BG1] = 1'b0;
    end
    if (BG_W > 2) begin : g_bg2
      assign hash_base[HASH_BG2] = in_line[BG_LSB+2];
    end else begin : g_no_bg2
      assign hash_base[HASH_BG2] = 1'b0;
    end
  endgenerate

  assign hash_base[HASH_BANK0] = bank_field[0];
  assign hash_base[HASH_BANK1] = bank_field[1];

  // row parity under each mask, kept only for present bits
  genvar k;
  generate
    for (k = 0; k < HASH_N; k = k + 1) begin : g_parity
      wire present;
      if (k == HASH_SUB) begin : g_sub_present
        assign present = (SUB_W > 0);
      end else if (k == HASH_RANK) begin : g_rank_present
        assign present = rank_present;
      end else if (k == HASH_BG1) begin : g_bg1_present
        assign present = (BG_W > 1);
      end else if (k == HASH_BG2) begin : g_bg2_present
        assign present = (BG_W > 2);
      end else begin : g_always_present
        assign present = 1'b1;
      end
      assign hash_parity[k] = present & (^(row_field & cfg_xor[k*ROW_W+:ROW_W]));
    end
  endgenerate

  // stage 1: fields, parity and bits above the row
  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 1'b0;
    end else begin
      stage1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      stage1_col_reg <= col_field;
      stage1_row_reg <= row_field;
      stage1_sub_bank_reg <= sub_bank;
      stage1_base_reg <= hash_base;
      stage1_parity_reg <= hash_parity;
      stage1_over_reg <= over_bits;
    end
  end

  // stage 2: hash and range check
  assign hash_bits = stage1_base_reg ^ stage1_parity_reg;

  assign stage2_addr_next[`LH_A_COL+:`LH_COL_W] = stage1_col_reg;
  assign stage2_addr_next[`LH_A_ROW+:ROW_W] = stage1_row_reg;
  assign stage2_addr_next[`LH_A_SB+:`LH_SB_W] = stage1_sub_bank_reg;
  assign stage2_addr_next[`LH_A_BANK] = hash_bits[HASH_BANK0];
  assign stage2_addr_next[`LH_A_BANK+1] = hash_bits[HASH_BANK1];
  assign stage2_addr_next[`LH_A_BG] = hash_bits[HASH_BG0];
  assign stage2_addr_next[`LH_A_BG+1] = hash_bits[HASH_BG1];
  assign stage2_addr_next[`LH_A_BG+2] = hash_bits[HASH_BG2];
  assign stage2_addr_next[`LH_A_RANK] = hash_bits[HASH_RANK];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid_reg <= 1'b0;
    end else begin
      stage2_valid_reg <= stage1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (stage1_valid_reg) begin
      stage2_sub_reg <= hash_bits[HASH_SUB];
      stage2_addr_reg <= stage2_addr_next;
      stage2_decerr_reg <= |stage1_over_reg;
    end
  end

  assign out_valid = stage2_valid_reg;
  assign out_sub = stage2_sub_reg;
  assign out_addr = stage2_addr_reg;
  assign out_decerr = stage2_decerr_reg;

endmodule
