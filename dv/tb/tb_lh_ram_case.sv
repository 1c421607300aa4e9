// one RAM shape of the tile build against a reference array with random traffic
module tb_lh_ram_case #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 32,
    parameter int ADDR_W = 5,
    parameter int MASK_GRAN = 8,
    parameter int SEED = 1
) (
    input  logic clk,
    input  logic reset,
    input  logic run,
    output int   reads_checked,
    output int   errors
);

  localparam int MASK_W = WIDTH / MASK_GRAN;

  logic                     wr_en;
  logic        [ADDR_W-1:0] wr_addr;
  logic        [ WIDTH-1:0] wr_data;
  logic        [MASK_W-1:0] wr_mask;
  logic                     rd_en;
  logic        [ADDR_W-1:0] rd_addr;
  logic        [ WIDTH-1:0] rd_data;

  logic        [ WIDTH-1:0] model          [DEPTH];
  logic        [ DEPTH-1:0] written;
  logic        [ WIDTH-1:0] expected;
  logic                     expected_known;
  logic                     check_pending;
  int unsigned              state;

  lh_ram_1r1w #(
      .WIDTH    (WIDTH),
      .DEPTH    (DEPTH),
      .ADDR_W   (ADDR_W),
      .MASK_GRAN(MASK_GRAN)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // a function with an inout argument loses the update in Verilator, so the state is global
  function int unsigned next_random();
    state = state * 32'd1664525 + 32'd1013904223;
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] bit_mask(logic [MASK_W-1:0] mask);
    for (int b = 0; b < WIDTH; b++) bit_mask[b] = mask[b/MASK_GRAN];
  endfunction

  initial state = SEED;

  // drive on the falling edge, check and update the model on the rising edge
  always @(negedge clk) begin
    int unsigned pick;
    pick = next_random();
    wr_en = run && pick[4:0] < 20;
    rd_en = run && pick[9:5] < 20;
    wr_addr = ADDR_W'(next_random() % DEPTH);
    // reads favour the word being written to exercise the collision
    rd_addr = pick[12:10] == 0 ? wr_addr : ADDR_W'(next_random() % DEPTH);
    for (int w = 0; w < WIDTH; w += 32) wr_data[w+:32] = next_random();
    // every fourth write is whole, so words become known to the model
    for (int m = 0; m < MASK_W; m++) wr_mask[m] = pick[15:14] == 0 || next_random() % 4 != 0;
  end

  always @(posedge clk) begin
    if (reset) begin
      written <= '0;
      expected_known <= 0;
      check_pending <= 0;
      reads_checked <= 0;
      errors <= 0;
    end else begin
      if (check_pending && expected_known) begin
        reads_checked <= reads_checked + 1;
        if (rd_data !== expected) begin
          errors <= errors + 1;
          $display("ERROR %0dx%0d: read data mismatch at %0t", DEPTH, WIDTH, $time);
        end
      end
      if (rd_en) begin
        expected_known <= written[rd_addr];
        expected <= model[rd_addr];
      end
      check_pending <= check_pending || rd_en;
      if (wr_en) begin
        model[wr_addr] <= written[wr_addr] ? (model[wr_addr] & ~bit_mask(
            wr_mask
        )) | (wr_data & bit_mask(
            wr_mask
        )) : wr_data;
        // a word counts as known only after a full write
        written[wr_addr] <= written[wr_addr] || &wr_mask;
      end
    end
  end

endmodule
