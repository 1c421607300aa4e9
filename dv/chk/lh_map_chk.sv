`include "lh_defs.vh"

module lh_map_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                4:0] cfg_row_bits,
    input logic                       cfg_two_ranks,
    input logic [  `LH_COL_LOW_W-1:0] cfg_col_low,
    input logic [  7*`LH_ROW_W - 1:0] cfg_xor,
    input logic                       in_valid,
    input logic [`LH_LINE_ADDR_W-1:0] in_line,
    input logic                       out_valid,
    input logic                       out_sub,
    input logic [        `LH_A_W-1:0] out_addr,
    input logic                       out_decerr
);

  typedef struct packed {
    logic               valid_cfg;
    logic               decerr;
    logic               sub;
    logic [`LH_A_W-1:0] addr;
  } decode_t;

  function automatic logic cfg_is_valid(logic [4:0] rows, logic two, logic [2:0] col_low,
                                        logic [111:0] masks);
    logic ok;
    ok = (rows >= 12) && (rows <= 16) && (col_low <= 3'd4) && (`LH_RANKS > 1 || !two);
    for (int m = 0; m < 7; m++) begin
      logic absent;
      absent = (m == 0 && `LH_SC_BITS == 0) || (m == 1 && !(`LH_RANKS > 1 && two)) ||
               (m == 3 && `LH_BG_BITS < 2) || (m == 4 && `LH_BG_BITS < 3);
      for (int b = 0; b < 16; b++) begin
        if (masks[m*16+b] && (absent || b >= rows)) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // reference decode, bit by bit from the address map table
  function automatic decode_t decode(logic [33:0] line, logic [4:0] rows, logic two,
                                     logic [2:0] col_low, logic [111:0] masks);
    decode_t d;
    int pos;
    int rank_w;
    logic [15:0] row;
    logic [6:0] base;
    logic [6:0] bits;
    d = '0;
    d.valid_cfg = cfg_is_valid(rows, two, col_low, masks);
    rank_w = (`LH_RANKS > 1 && two) ? 1 : 0;
    base = '0;
    pos = 0;
    if (`LH_SC_BITS > 0) begin
      base[0] = line[pos];
      pos++;
    end
    for (int b = 0; b < `LH_BG_BITS; b++) begin
      base[2+b] = line[pos];
      pos++;
    end
    for (int b = 0; b < 7; b++) if (b < int'(col_low)) d.addr[`LH_A_COL+b] = line[pos+b];
    pos += int'(col_low);
    base[5] = line[pos];
    base[6] = line[pos+1];
    pos += 2;
    for (int b = 0; b < 7; b++) if (b >= int'(col_low)) d.addr[`LH_A_COL+b] = line[pos+b-int'(col_low)];
    pos += 7 - int'(col_low);
    if (rank_w > 0) begin
      base[1] = line[pos];
      pos++;
    end
    row = '0;
    for (int b = 0; b < 16; b++) if (b < rows) row[b] = line[pos+b];
    for (int b = pos + int'(rows); b < 34; b++) if (line[b]) d.decerr = 1'b1;
    for (int m = 0; m < 7; m++) bits[m] = base[m] ^ (^(row & masks[m*16+:16]));
    d.sub = (`LH_SC_BITS > 0) ? bits[0] : 1'b0;
    d.addr[`LH_A_ROW+:16] = row;
    if (rows >= 2) begin
      d.addr[`LH_A_SB]   = row[rows-2];
      d.addr[`LH_A_SB+1] = row[rows-1];
    end
    d.addr[`LH_A_BANK] = bits[5];
    d.addr[`LH_A_BANK+1] = bits[6];
    d.addr[`LH_A_BG] = bits[2];
    d.addr[`LH_A_BG+1] = (`LH_BG_BITS > 1) ? bits[3] : 1'b0;
    d.addr[`LH_A_BG+2] = (`LH_BG_BITS > 2) ? bits[4] : 1'b0;
    d.addr[`LH_A_RANK] = (rank_w > 0) ? bits[1] : 1'b0;
    return d;
  endfunction

  decode_t       expect_d1;
  decode_t       expect_d2;
  logic    [1:0] reset_age;
  logic          seen_reset = 1'b0;
  logic          checking;
  logic          in_valid_d1;
  logic          in_valid_d2;
  logic          out_known;

  always_ff @(posedge clk) begin
    expect_d1   <= decode(in_line, cfg_row_bits, cfg_two_ranks, cfg_col_low, cfg_xor);
    expect_d2   <= expect_d1;
    in_valid_d1 <= in_valid;
    in_valid_d2 <= in_valid_d1;
    if (!rst_n) seen_reset <= 1'b1;
    if (!rst_n) reset_age <= '0;
    else if (reset_age != 2'd3) reset_age <= reset_age + 2'd1;
  end

  assign checking  = rst_n && seen_reset;
  assign out_known = !$isunknown({out_decerr, out_sub, out_addr});

  // fixed latency of two cycles
  a_latency :
  assert property (@(posedge clk) disable iff (!checking) in_valid |=> ##1 out_valid);
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!checking || reset_age < 2'd2)
                   out_valid |-> in_valid_d2);
  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (!checking) reset_age < 2'd2 |-> !out_valid);

  // outputs of a valid map match the reference decode
  a_decerr :
  assert property (@(posedge clk) disable iff (!checking)
                   out_valid && expect_d2.valid_cfg |-> out_decerr == expect_d2.decerr);
  a_decode :
  assert property (@(posedge clk) disable iff (!checking)
                   out_valid && expect_d2.valid_cfg && !expect_d2.decerr |->
                   out_addr == expect_d2.addr && out_sub == expect_d2.sub);
  a_known :
  assert property (@(posedge clk) disable iff (!checking) out_valid |-> out_known);

endmodule

bind lh_map lh_map_chk u_lh_map_chk (.*);
