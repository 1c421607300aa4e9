`include "lh_defs.vh"

module tb_lh_map;

  import "DPI-C" function void lh_map_dpi_set_cfg(
    input int reduced,
    input int map_cfg,
    input int xor0,
    input int xor1,
    input int xor2,
    input int xor3
  );
  import "DPI-C" function int lh_map_dpi_valid(
    input int reduced,
    input int map_cfg,
    input int xor0,
    input int xor1,
    input int xor2,
    input int xor3
  );
  import "DPI-C" function longint lh_map_dpi_capacity();
  import "DPI-C" function longint lh_map_dpi_encode(
    input int sub,
    input int addr
  );
  import "DPI-C" function void lh_map_dpi_decode(
    input longint line,
    output int sub,
    output int addr,
    output int decerr
  );

`ifdef LH_REDUCED
  localparam int Reduced = 1;
`else
  localparam int Reduced = 0;
`endif
  localparam int LinesPerCfg = 3000;
  localparam int CheckCfgs = 4000;
  localparam int CycleLimit = 400000;
  localparam int MaxReports = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [4:0] cfg_row_bits;
  logic cfg_two_ranks;
  logic [`LH_COL_LOW_W-1:0] cfg_col_low;
  logic [31:0] cfg_xor_reg[4];
  logic [111:0] cfg_xor;
  logic in_valid;
  logic [`LH_LINE_ADDR_W-1:0] in_line;
  logic out_valid;
  logic out_sub;
  logic [`LH_A_W-1:0] out_addr;
  logic out_decerr;

  logic [4:0] chk_row_bits;
  logic chk_two_ranks;
  logic [`LH_COL_LOW_W-1:0] chk_col_low;
  logic [31:0] chk_xor_reg[4];
  logic [111:0] chk_xor;
  logic chk_valid;

  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;
  int errors = 0;
  int cycles = 0;
  int lines_checked = 0;
  int decerr_checked = 0;
  int cfgs_run = 0;
  int col_low_cfgs[`LH_COL_LOW_MAX+1];

  // history of the last two input cycles, older first
  logic hist_valid[2];
  logic [`LH_LINE_ADDR_W-1:0] hist_line[2];

  always #5 clk = ~clk;

  assign cfg_xor = {cfg_xor_reg[3][15:0], cfg_xor_reg[2], cfg_xor_reg[1], cfg_xor_reg[0]};
  assign chk_xor = {chk_xor_reg[3][15:0], chk_xor_reg[2], chk_xor_reg[1], chk_xor_reg[0]};

  lh_map dut (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_row_bits(cfg_row_bits),
    .cfg_two_ranks(cfg_two_ranks),
    .cfg_col_low(cfg_col_low),
    .cfg_xor(cfg_xor),
    .in_valid(in_valid),
    .in_line(in_line),
    .out_valid(out_valid),
    .out_sub(out_sub),
    .out_addr(out_addr),
    .out_decerr(out_decerr)
  );

  lh_map_check check (
    .cfg_row_bits(chk_row_bits),
    .cfg_two_ranks(chk_two_ranks),
    .cfg_col_low(chk_col_low),
    .cfg_xor(chk_xor),
    .valid(chk_valid)
  );

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % longint'(limit));
  endfunction

  function automatic logic [15:0] rand_mask(int row_bits);
    logic [15:0] mask;
    case (rand_below(4))
      0: mask = '0;
      1: mask = 16'hffff;
      default: mask = 16'(rand64());
    endcase
    return mask & 16'((32'd1 << row_bits) - 1);
  endfunction

  function automatic int map_cfg_word(logic [4:0] row_bits, logic two_ranks,
                                      logic [`LH_COL_LOW_W-1:0] col_low);
    return int'(row_bits) | (int'(two_ranks) << 8) | (int'(col_low) << `LH_MAP_CFG_COL_LOW);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= MaxReports) $display("ERROR %s", what);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // compare the outputs with the input of two cycles ago, then drive this cycle
  task automatic step(input logic valid, input logic [`LH_LINE_ADDR_W-1:0] line);
    int exp_sub;
    int exp_addr;
    int exp_decerr;
    @(negedge clk);
    if (out_valid !== hist_valid[0]) begin
      fail($sformatf("cycle %0d: out_valid %b, expected %b", cycles, out_valid, hist_valid[0]));
    end else if (hist_valid[0]) begin
      lh_map_dpi_decode(longint'(hist_line[0]), exp_sub, exp_addr, exp_decerr);
      if (out_decerr !== exp_decerr[0]) begin
        fail($sformatf("cycle %0d: line %h rows %0d ranks %b col low %0d: decerr %b, expected %b",
                       cycles, hist_line[0], cfg_row_bits, cfg_two_ranks, cfg_col_low, out_decerr,
                       exp_decerr[0]));
      end else if (exp_decerr == 0) begin
        lines_checked++;
        // the model itself must map in-range lines one to one
        if (lh_map_dpi_encode(exp_sub, exp_addr) != longint'(hist_line[0]))
          fail($sformatf("model does not invert line %h", hist_line[0]));
        if (out_sub !== exp_sub[0] || out_addr !== exp_addr[`LH_A_W-1:0]) begin
          fail($sformatf({"cycle %0d: line %h rows %0d ranks %b col low %0d xor %h: sub %b addr %h, ",
                          "expected sub %b addr %h"}, cycles, hist_line[0], cfg_row_bits,
                         cfg_two_ranks, cfg_col_low, cfg_xor, out_sub, out_addr, exp_sub[0],
                         exp_addr[`LH_A_W-1:0]));
        end
      end else begin
        decerr_checked++;
      end
    end
    hist_valid[0] = hist_valid[1];
    hist_line[0] = hist_line[1];
    hist_valid[1] = valid;
    hist_line[1] = line;
    in_valid = valid;
    in_line = valid ? line : `LH_LINE_ADDR_W'(rand64());
  endtask

  function automatic logic [`LH_LINE_ADDR_W-1:0] pick_line(longint unsigned capacity);
    longint unsigned offset;
    case (rand_below(16))
      0: return `LH_LINE_ADDR_W'(capacity - 1 - longint'(rand_below(16)));
      1: return `LH_LINE_ADDR_W'(capacity + longint'(rand_below(16)));
      2: return `LH_LINE_ADDR_W'(rand64());
      3: begin
        offset = rand64() % capacity;
        return `LH_LINE_ADDR_W'(offset | (capacity << rand_below(3)));
      end
      default: return `LH_LINE_ADDR_W'(rand64() % capacity);
    endcase
  endfunction

  task automatic run_cfg(input logic [4:0] row_bits, input logic two_ranks,
                         input logic [`LH_COL_LOW_W-1:0] col_low, input logic [15:0] mask[7]);
    longint unsigned capacity;
    int sent;
    int map_cfg;

    // the active map only changes while nothing is in flight
    repeat (3) step(1'b0, '0);
    cfg_row_bits = row_bits;
    cfg_two_ranks = two_ranks;
    cfg_col_low = col_low;
    cfg_xor_reg[0] = {mask[1], mask[0]};
    cfg_xor_reg[1] = {mask[3], mask[2]};
    cfg_xor_reg[2] = {mask[5], mask[4]};
    cfg_xor_reg[3] = {16'd0, mask[6]};
    map_cfg = map_cfg_word(row_bits, two_ranks, col_low);
    lh_map_dpi_set_cfg(Reduced, map_cfg, int'(cfg_xor_reg[0]), int'(cfg_xor_reg[1]),
                       int'(cfg_xor_reg[2]), int'(cfg_xor_reg[3]));
    if (lh_map_dpi_valid(Reduced, map_cfg, int'(cfg_xor_reg[0]), int'(cfg_xor_reg[1]),
                         int'(cfg_xor_reg[2]), int'(cfg_xor_reg[3])) == 0)
      $fatal(1, "testbench built an invalid map");
    capacity = longint'(lh_map_dpi_capacity());
    repeat (2) step(1'b0, '0);

    sent = 0;
    while (sent < LinesPerCfg) begin
      if (rand_below(4) != 0) begin
        step(1'b1, pick_line(capacity));
        sent++;
      end else begin
        step(1'b0, '0);
      end
    end
    cfgs_run++;
    col_low_cfgs[col_low]++;
  endtask

  task automatic random_masks(input int row_bits, input logic two_ranks, output logic [15:0] mask[7]);
    for (int i = 0; i < 7; i++) mask[i] = rand_mask(row_bits);
    clear_absent(two_ranks, mask);
  endtask

  task automatic clear_absent(input logic two_ranks, inout logic [15:0] mask[7]);
    if (!two_ranks) mask[1] = '0;
    if (Reduced != 0) begin
      mask[0] = '0;
      mask[3] = '0;
      mask[4] = '0;
    end
  endtask

  // lh_map_check against the validity rule, with invalid maps made on purpose
  task automatic run_check();
    int row_bits;
    logic two_ranks;
    logic [`LH_COL_LOW_W-1:0] col_low;
    logic [15:0] mask[7];
    int map_cfg;
    int expected;
    int valid_seen = 0;
    for (int n = 0; n < CheckCfgs; n++) begin
      row_bits = rand_below(4) == 0 ? int'(rand_below(32)) : 10 + int'(rand_below(8));
      two_ranks = 1'(rand_below(2));
      if (Reduced != 0 && rand_below(4) != 0) two_ranks = 1'b0;
      col_low = rand_below(4) == 0 ? `LH_COL_LOW_W'(rand_below(8)) :
          `LH_COL_LOW_W'(rand_below(`LH_COL_LOW_MAX + 1));
      random_masks(row_bits > 16 ? 16 : row_bits, two_ranks, mask);
      case (rand_below(6))
        0: mask[rand_below(7)][rand_below(16)] = 1'b1;
        1: mask[rand_below(7)] = 16'(rand64());
        2: if (row_bits < 16) mask[rand_below(7)][row_bits+int'(rand_below(16-row_bits))] = 1'b1;
        default: ;
      endcase
      chk_row_bits = 5'(row_bits);
      chk_two_ranks = two_ranks;
      chk_col_low = col_low;
      chk_xor_reg[0] = {mask[1], mask[0]};
      chk_xor_reg[1] = {mask[3], mask[2]};
      chk_xor_reg[2] = {mask[5], mask[4]};
      chk_xor_reg[3] = {16'd0, mask[6]};
      map_cfg = map_cfg_word(chk_row_bits, two_ranks, col_low);
      expected = lh_map_dpi_valid(Reduced, map_cfg, int'(chk_xor_reg[0]), int'(chk_xor_reg[1]),
                                  int'(chk_xor_reg[2]), int'(chk_xor_reg[3]));
      valid_seen += expected;
      #1;
      if (chk_valid !== expected[0]) begin
        fail($sformatf("lh_map_check rows %0d ranks %b col low %0d xor %h: valid %b, expected %b",
                       chk_row_bits, chk_two_ranks, chk_col_low, chk_xor, chk_valid, expected[0]));
      end
    end
    $display("lh_map_check: %0d maps, %0d valid", CheckCfgs, valid_seen);
  endtask

  initial begin
    logic [15:0] mask[7];
    int seed;

    if ($value$plusargs("seed=%d", seed)) rng_state ^= 64'(seed) * 64'h9e37_79b9_7f4a_7c15;
    hist_valid[0] = 1'b0;
    hist_valid[1] = 1'b0;
    hist_line[0] = '0;
    hist_line[1] = '0;
    in_valid = 1'b0;
    in_line = '0;
    chk_row_bits = 5'd16;
    chk_two_ranks = 1'b0;
    chk_col_low = `LH_COL_LOW_RESET;
    for (int i = 0; i < 4; i++) chk_xor_reg[i] = '0;
    foreach (col_low_cfgs[c]) col_low_cfgs[c] = 0;

    // reset map
    for (int i = 0; i < 7; i++) mask[i] = '0;
    cfg_row_bits = 5'd16;
    cfg_two_ranks = Reduced == 0;
    cfg_col_low = `LH_COL_LOW_RESET;
    for (int i = 0; i < 4; i++) cfg_xor_reg[i] = '0;
    repeat (16) @(negedge clk);
    rst_n = 1'b1;

    // reset map, then every row width, rank setting and col low count
    run_cfg(5'd16, Reduced == 0, `LH_COL_LOW_RESET, mask);
    for (int col_low = 0; col_low <= `LH_COL_LOW_MAX; col_low++) begin
      for (int row_bits = 12; row_bits <= 16; row_bits++) begin
        for (int ranks = 0; ranks <= 1 - Reduced; ranks++) begin
          random_masks(row_bits, 1'(ranks), mask);
          run_cfg(5'(row_bits), 1'(ranks), `LH_COL_LOW_W'(col_low), mask);
        end
      end

      // dense masks at both ends of the row range
      for (int i = 0; i < 7; i++) mask[i] = 16'h0fff;
      clear_absent(Reduced == 0, mask);
      run_cfg(5'd12, Reduced == 0, `LH_COL_LOW_W'(col_low), mask);
      for (int i = 0; i < 7; i++) mask[i] = 16'hffff;
      clear_absent(Reduced == 0, mask);
      run_cfg(5'd16, Reduced == 0, `LH_COL_LOW_W'(col_low), mask);
    end

    repeat (3) step(1'b0, '0);
    run_check();

    $display("%0d maps, %0d lines decoded, %0d out of range", cfgs_run, lines_checked, decerr_checked);
    foreach (col_low_cfgs[c]) begin
      $display("col low %0d: %0d maps", c, col_low_cfgs[c]);
      if (col_low_cfgs[c] == 0) fail($sformatf("no map run with col low %0d", c));
    end
    if (errors == 0 && lines_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
