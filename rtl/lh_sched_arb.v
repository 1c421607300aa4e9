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
  reg  [PORTS*3-1:0] key;
  reg  [PORTS*2-1:0] turn;
  reg  [PORTS*PORTS-1:0] beaten;
  reg  [PORTS-1:0] grant_comb;

  integer p;
  integer q;

  // aged heads first, then the highest class, then round robin from the port after the last grant.
  // Aged heads take no class, because higher classes that keep re-aging would otherwise pass a
  // low-class aged head forever.
  // the order between every two ports is settled from the classes and registers alone, so that
  // the late blocked bits pass through one AND-OR level to the grant
  always @* begin
    for (p = 0; p < PORTS; p = p + 1) begin
      key[p*3+:3] = aged_reg[p] ? 3'b100 : {1'b0, request_class[p*2+:2]};
      turn[p*2+:2] = p[1:0] - last_reg - 2'd1;
    end

    for (p = 0; p < PORTS; p = p + 1) begin
      for (q = 0; q < PORTS; q = q + 1) begin
        beaten[p*PORTS+q] = (key[q*3+:3] > key[p*3+:3]) ||
            ((key[q*3+:3] == key[p*3+:3]) && (turn[q*2+:2] < turn[p*2+:2]));
      end
    end

    for (p = 0; p < PORTS; p = p + 1) begin
      grant_comb[p] = eligible[p] & ~|(eligible & beaten[p*PORTS+:PORTS]);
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
