module lh_bank_timer #(
    parameter WIDTH = 8,
    parameter KEEP_LONGER = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             load,
    input  wire [WIDTH-1:0] load_value,
    output wire             ready,
    output wire             ready_next,
    output wire             running
);

  // the load comes from the issue register and the pick runs one cycle ahead of it, so a
  // constraint of n cycles leaves n-2 to count. The count runs down to FREE_CYCLES instead
  // of zero, which lets every timer load the register value as it is.
  localparam [WIDTH-1:0] FREE_CYCLES = 2;

  reg  [WIDTH-1:0] count_reg;
  reg  [WIDTH-1:0] count_next;
  reg              ready_reg;

  wire [WIDTH-1:0] count_decrement;
  wire             load_wins;

  assign count_decrement = (count_reg != {WIDTH{1'b0}}) ? count_reg - 1'b1 : {WIDTH{1'b0}};

  // a timer with several load values keeps the longer of the count and the load
  generate
    if (KEEP_LONGER != 0) begin : g_keep
      assign load_wins = load_value > count_decrement;
    end else begin : g_take
      assign load_wins = 1'b1;
    end
  endgenerate

  always @* begin
    count_next = count_decrement;
    if (load && load_wins) begin
      count_next = load_value;
    end
  end

  assign ready_next = (count_next <= FREE_CYCLES);
  assign ready = ready_reg;
  assign running = (count_reg != {WIDTH{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {WIDTH{1'b0}};
      ready_reg <= 1'b1;
    end else begin
      count_reg <= count_next;
      ready_reg <= ready_next;
    end
  end

endmodule
