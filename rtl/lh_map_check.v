`include "lh_defs.vh"

module lh_map_check (
    input  wire [              4:0] cfg_row_bits,
    input  wire                     cfg_two_ranks,
    input  wire [`LH_COL_LOW_W-1:0] cfg_col_low,
    input  wire [7*`LH_ROW_W - 1:0] cfg_xor,
    output wire                     valid
);

  localparam ROW_W = `LH_ROW_W;
  localparam ROW_BITS_MIN = 12;
  localparam ROW_BITS_MAX = 16;

  // mask order in cfg_xor
  localparam MASK_SUB = 0;
  localparam MASK_RANK = 1;
  localparam MASK_BG0 = 2;
  localparam MASK_BG1 = 3;
  localparam MASK_BG2 = 4;
  localparam MASK_BANK0 = 5;
  localparam MASK_BANK1 = 6;
  localparam MASK_N = 7;

  wire              rows_ok;
  wire              ranks_ok;
  wire              col_low_ok;
  wire [ ROW_W-1:0] row_mask;
  wire [MASK_N-1:0] mask_present;
  wire [MASK_N-1:0] mask_ok;

  assign rows_ok = (cfg_row_bits >= ROW_BITS_MIN) && (cfg_row_bits <= ROW_BITS_MAX);
  assign ranks_ok = (`LH_RANKS > 1) || !cfg_two_ranks;
  assign col_low_ok = cfg_col_low <= `LH_COL_LOW_MAX;
  assign row_mask = ~({ROW_W{1'b1}} << cfg_row_bits);

  // fields that exist in this build and configuration
  assign mask_present[MASK_SUB] = (`LH_SC_BITS > 0);
  assign mask_present[MASK_RANK] = (`LH_RANKS > 1) && cfg_two_ranks;
  assign mask_present[MASK_BG0] = 1'b1;
  assign mask_present[MASK_BG1] = (`LH_BG_BITS > 1);
  assign mask_present[MASK_BG2] = (`LH_BG_BITS > 2);
  assign mask_present[MASK_BANK0] = 1'b1;
  assign mask_present[MASK_BANK1] = 1'b1;

  // a present mask stays inside the row, an absent one is zero
  genvar k;
  generate
    for (k = 0; k < MASK_N; k = k + 1) begin : g_mask
      wire [ROW_W-1:0] mask;
      assign mask = cfg_xor[k*ROW_W+:ROW_W];
      assign mask_ok[k] = mask_present[k] ? ~|(mask & ~row_mask) : ~|mask;
    end
  endgenerate

  assign valid = rows_ok && ranks_ok && col_low_ok && (&mask_ok);

endmodule
