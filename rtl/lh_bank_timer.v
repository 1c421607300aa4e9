module lh_bank_timer #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             load,
    input  wire [WIDTH-1:0] load_value,
    output wire             ready,
    output wire             ready_next
);

  reg  [WIDTH-1:0] count_reg;
  reg  [WIDTH-1:0] count_next;
  reg              ready_reg;

  wire [WIDTH-1:0] count_decrement;
  wire [WIDTH-1:0] load_remaining;

  assign count_decrement = (count_reg != {WIDTH{1'b0}}) ? count_reg - 1'b1 : {WIDTH{1'b0}};

  // the load comes from the issue register and the pick runs one cycle ahead of it,
  // so a constraint of n cycles leaves n-2 cycles to count (the issue-register mask covers the first)
  localparam [WIDTH-1:0] FREE_CYCLES = 2;

  assign load_remaining = (load_value > FREE_CYCLES) ? load_value - FREE_CYCLES : {WIDTH{1'b0}};

  always @* begin
    count_next = count_decrement;
    if (load && (load_remaining > count_decrement)) begin
      count_next = load_remaining;
    end
  end

  assign ready_next = (count_next == {WIDTH{1'b0}});
  assign ready = ready_reg;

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
