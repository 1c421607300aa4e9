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

  // The preferred entries of each level win over the others, the first level most, and the
  // oldest entry breaks a tie. Each pair of entries is ordered from the prefer bits and the age
  // matrix alone, so the candidate bits, which carry the late bank readiness, only enter the
  // final AND-OR. The first level is the age cap, and between two entries past it age alone
  // decides, so that an aged entry is never passed by a younger one.
  wire [DEPTH*DEPTH-1:0] beaten;

  genvar i;
  genvar j;
  genvar level;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_row
      assign beaten[i*DEPTH+i] = 1'b0;
      for (j = i + 1; j < DEPTH; j = j + 1) begin : g_column
        wire [LEVELS:0] ahead;

        // j ahead of i
        assign ahead[LEVELS] = older[i*DEPTH+j];
        for (level = LEVELS - 1; level >= 0; level = level - 1) begin : g_level
          wire prefer_i = prefer[level*DEPTH+i];
          wire prefer_j = prefer[level*DEPTH+j];
          assign ahead[level] = (prefer_i == prefer_j) ? ahead[level+1] : prefer_j;
        end

        wire both_aged = prefer[i] & prefer[j];
        wire j_first = both_aged ? older[i*DEPTH+j] : ahead[0];

        assign beaten[i*DEPTH+j] = j_first;
        assign beaten[j*DEPTH+i] = ~j_first;
      end
    end

    for (i = 0; i < DEPTH; i = i + 1) begin : g_winner
      assign winner[i] = candidate[i] & ~|(candidate & beaten[i*DEPTH+:DEPTH]);
    end
  endgenerate

  assign found = |candidate;

endmodule
