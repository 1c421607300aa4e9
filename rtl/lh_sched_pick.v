module lh_sched_pick #(
    parameter DEPTH = 64,
    parameter LEVELS = 4
) (
    input  wire [DEPTH-1:0]        candidate,
    input  wire [LEVELS*DEPTH-1:0] prefer,
    input  wire [DEPTH*DEPTH-1:0]  older,
    output wire [DEPTH-1:0]        winner,
    output wire                    found
);

  // each level narrows the set to its preferred entries when it has any
  reg [DEPTH-1:0] narrowed;
  reg [DEPTH-1:0] preferred;
  reg [DEPTH-1:0] oldest;

  integer level;
  integer i;

  always @* begin
    narrowed = candidate;
    for (level = 0; level < LEVELS; level = level + 1) begin
      preferred = narrowed & prefer[level*DEPTH+:DEPTH];
      if (|preferred) begin
        narrowed = preferred;
      end
    end

    for (i = 0; i < DEPTH; i = i + 1) begin
      oldest[i] = narrowed[i] & ~|(narrowed & older[i*DEPTH+:DEPTH]);
    end
  end

  assign winner = oldest;
  assign found = |candidate;

endmodule
