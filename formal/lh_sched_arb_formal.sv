`include "lh_defs.vh"

module lh_sched_arb_formal (
    input wire                   clk,
    input wire [  `LH_PORTS-1:0] request_in,
    input wire [`LH_PORTS*2-1:0] class_in,
    input wire                   shared_block_in,
    input wire [  `LH_PORTS-1:0] own_block_in,
    input wire [           15:0] age_cap_in
);

  localparam PORTS = `LH_PORTS;

  // largest insertion age cap of the proof
  localparam [15:0] CAP_MAX = 16'd3;

  reg rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // insertion age cap taken in reset and held
  reg [15:0] age_cap;

  always @(posedge clk) begin
    if (!rst_n) age_cap <= age_cap_in;
  end

  always @* begin
    assume (age_cap >= 16'd1 && age_cap <= CAP_MAX);
  end

  wire [PORTS-1:0] grant;
  wire [PORTS-1:0] blocked = {PORTS{shared_block_in}} | own_block_in;
  wire [PORTS-1:0] eligible = request_in & ~blocked;

  lh_sched_arb #(
      .PORTS(PORTS)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(request_in),
      .request_class(class_in),
      .blocked(blocked),
      .cfg_age_cap(age_cap),
      .grant(grant)
  );

  // a head that is not granted stays, and its own block (port cap, bank limit) only clears,
  // because the port's entries can only leave while it inserts nothing
  reg [  PORTS-1:0] stay_reg;
  reg [  PORTS-1:0] own_reg;
  reg [PORTS*2-1:0] class_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stay_reg <= {PORTS{1'b0}};
    end else begin
      stay_reg <= request_in & ~grant;
    end
    own_reg   <= own_block_in;
    class_reg <= class_in;
  end

  // head wait, aged state and grants to other ports while the port is aged and eligible
  reg [15:0] wait_reg  [0:PORTS-1];
  reg [ 2:0] passed_reg[0:PORTS-1];

  genvar gp;
  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_port
      wire aged = wait_reg[gp] >= age_cap;
      wire passed = aged && eligible[gp] && |(grant & ~(1 << gp));

      // ports ahead of this one in the round-robin order
      wire [1:0] turn = gp[1:0] - u_arb.last_reg - 2'd1;

      always @* begin
        if (!rst_n) assume (!request_in[gp]);
        if (stay_reg[gp]) begin
          assume (request_in[gp]);
          if (!own_reg[gp]) assume (!own_block_in[gp]);
`ifdef STABLE_CLASS
          assume (class_in[gp*2+:2] == class_reg[gp*2+:2]);
`endif
        end
      end

      always @(posedge clk) begin
        if (!rst_n || !request_in[gp] || grant[gp]) begin
          wait_reg[gp]   <= 16'd0;
          passed_reg[gp] <= 3'd0;
        end else begin
          if (!aged) wait_reg[gp] <= wait_reg[gp] + 16'd1;
          if (passed && passed_reg[gp] != 3'd7) passed_reg[gp] <= passed_reg[gp] + 3'd1;
        end
      end

      // arbiter state matches the model
      always @* begin
        if (rst_n && stay_reg[gp]) begin
          assert (u_arb.aged_reg[gp] == aged);
          assert (aged || u_arb.wait_reg[gp] == wait_reg[gp]);
        end
        if (rst_n && !stay_reg[gp]) begin
          assert (!u_arb.aged_reg[gp] && u_arb.wait_reg[gp] == 16'd0);
        end
        if (rst_n && !aged) assert (passed_reg[gp] == 3'd0);
`ifndef STABLE_CLASS
        if (rst_n && passed_reg[gp] != 3'd0) begin
          assert (stay_reg[gp] && !own_reg[gp]);
          assert ({1'b0, passed_reg[gp]} + {2'b00, turn} <= PORTS - 1);
        end
`endif
      end

      // an aged port that is eligible is granted within four grants
      always @* begin
        if (rst_n) assert (passed_reg[gp] <= PORTS - 1);
      end
    end
  endgenerate

endmodule
