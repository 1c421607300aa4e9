module lh_rh_lfsr (
    input  wire [31:0] state,
    output wire [31:0] state_next
);

  localparam WIDTH = 32;
  localparam STEPS = 32;
  localparam [WIDTH-1:0] ONE = {{(WIDTH - 1) {1'b0}}, 1'b1};

  // one step of x^32 + x^22 + x^2 + x + 1
  function [WIDTH-1:0] lfsr_step;
    input [WIDTH-1:0] value;
    begin
      lfsr_step = {value[WIDTH-2:0], value[31] ^ value[21] ^ value[1] ^ value[0]};
    end
  endfunction

  function [WIDTH-1:0] lfsr_steps;
    input [WIDTH-1:0] value;
    integer step;
    begin
      lfsr_steps = value;
      for (step = 0; step < STEPS; step = step + 1) begin
        lfsr_steps = lfsr_step(lfsr_steps);
      end
    end
  endfunction

  // state bits that feed output bit j after all steps
  function [WIDTH-1:0] matrix_row;
    input integer j;
    integer k;
    begin
      matrix_row = {WIDTH{1'b0}};
      for (k = 0; k < WIDTH; k = k + 1) begin
        matrix_row[k] = |(lfsr_steps(ONE << k) & (ONE << j));
      end
    end
  endfunction

  genvar j;
  generate
    for (j = 0; j < WIDTH; j = j + 1) begin : g_bit
      localparam [WIDTH-1:0] ROW = matrix_row(j);
      assign state_next[j] = ^(state & ROW);
    end
  endgenerate

endmodule
