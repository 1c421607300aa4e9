`include "lh_defs.vh"

module lh_sched_arb #(
    parameter PORTS = `LH_PORTS
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [PORTS-1:0]   request,
    input  wire [PORTS*2-1:0] request_class,
    input  wire [PORTS-1:0]   blocked,
    input  wire [15:0]        cfg_age_cap,
    output wire [PORTS-1:0]   grant
);

  reg  [15:0]      wait_reg      [0:PORTS-1];
  reg  [PORTS-1:0] aged_reg;
  reg  [1:0]       last_reg;

  wire [PORTS-1:0] eligible = request & ~blocked;
  reg  [PORTS-1:0] narrowed;
  reg  [PORTS-1:0] top_class;
  reg  [PORTS-1:0] class_low;
  reg  [PORTS-1:0] grant_comb;
  reg  [1:0]       port;
  reg              taken;

  integer p;
  integer k;

  // aged heads first, then the highest waiting class
  always @* begin
    top_class = {PORTS{1'b0}};
    class_low = {PORTS{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      top_class[p] = request_class[p*2+1];
      class_low[p] = request_class[p*2];
    end

    narrowed = eligible;
    if (|(narrowed & aged_reg)) begin
      narrowed = narrowed & aged_reg;
    end
    if (|(narrowed & top_class)) begin
      narrowed = narrowed & top_class;
    end
    if (|(narrowed & class_low)) begin
      narrowed = narrowed & class_low;
    end

    // round robin from the port after the last grant
    grant_comb = {PORTS{1'b0}};
    taken = 1'b0;
    port = last_reg;
    for (k = 0; k < PORTS; k = k + 1) begin
      port = port + 2'd1;
      if (!taken && narrowed[port]) begin
        grant_comb[port] = 1'b1;
        taken = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      last_reg <= PORTS[1:0] - 2'd1;
    end else begin
      for (p = 0; p < PORTS; p = p + 1) begin
        if (grant_comb[p]) begin
          last_reg <= p[1:0];
        end
      end
    end
  end

  // head wait counters
  always @(posedge clk) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      if (!rst_n || !request[p] || grant_comb[p]) begin
        wait_reg[p] <= 16'd0;
        aged_reg[p] <= 1'b0;
      end else begin
        if (!aged_reg[p]) begin
          wait_reg[p] <= wait_reg[p] + 16'd1;
        end
        aged_reg[p] <= aged_reg[p] | (wait_reg[p] + 16'd1 >= cfg_age_cap);
      end
    end
  end

  assign grant = grant_comb;

endmodule
