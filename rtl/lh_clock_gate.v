module lh_clock_gate (
    input  wire clk,
    input  wire enable,
    input  wire test_en,
    output wire gclk
);

  // enable latched while the clock is low, so gclk never glitches
  reg enable_latch;

  always @(*) begin
    if (!clk) begin
      enable_latch = enable | test_en;
    end
  end

  assign gclk = clk & enable_latch;

endmodule
