module lh_sched_age_formal #(
    parameter DEPTH  = 4,
    parameter IDX_W  = 2,
    parameter LEVELS = 3
) (
    input wire                    clk,
    input wire                    insert_in,
    input wire [       IDX_W-1:0] insert_idx_in,
    input wire [       DEPTH-1:0] candidate_in,
    input wire [LEVELS*DEPTH-1:0] prefer_in
);

  reg rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // entries are inserted into free slots and leave when they win the pick
  reg [DEPTH-1:0] valid_reg;
  wire [DEPTH*DEPTH-1:0] older;
  wire [DEPTH-1:0] winner;
  wire found;

  always @* begin
    if (insert_in) assume (!valid_reg[insert_idx_in]);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {DEPTH{1'b0}};
    end else begin
      valid_reg <= (valid_reg & candidate_in & ~winner) | (valid_reg & ~candidate_in) |
          ({DEPTH{insert_in}} & (1 << insert_idx_in));
    end
  end

  lh_sched_age #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W)
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .insert(insert_in),
      .insert_idx(insert_idx_in),
      .valid(valid_reg),
      .older(older)
  );

  lh_sched_pick #(
      .DEPTH (DEPTH),
      .LEVELS(LEVELS)
  ) u_pick (
      .candidate(candidate_in & valid_reg),
      .prefer(prefer_in),
      .older(older),
      .winner(winner),
      .found(found)
  );

  // last insertion, to check that it is the youngest entry
  reg inserted_reg;
  reg [IDX_W-1:0] inserted_idx_reg;

  always @(posedge clk) begin
    inserted_reg <= rst_n && insert_in;
    inserted_idx_reg <= insert_idx_in;
  end

  genvar i;
  genvar j;
  genvar k;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_i
      for (j = 0; j < DEPTH; j = j + 1) begin : g_j
        always @* begin
          if (rst_n) begin
            // the age matrix is a strict order of all entries
            if (i != j) assert (older[i*DEPTH+j] != older[j*DEPTH+i]);
            if (i == j) assert (!older[i*DEPTH+j]);

            // an entry past the age cap is passed only by an older entry past the cap
            if (candidate_in[i] && valid_reg[i] && prefer_in[i] && winner[j] && i != j) begin
              assert (prefer_in[j] && older[i*DEPTH+j]);
            end

            // at most one winner
            if (winner[i] && winner[j]) assert (i == j);

            // a new entry is younger than every other entry
            if (inserted_reg && inserted_idx_reg == i && i != j) assert (older[i*DEPTH+j]);
          end
        end
        for (k = 0; k < DEPTH; k = k + 1) begin : g_k
          always @* begin
            if (rst_n && older[i*DEPTH+j] && older[j*DEPTH+k]) assert (older[i*DEPTH+k]);
          end
        end
      end
    end
  endgenerate

  always @* begin
    if (rst_n) assert (found == |winner);
  end

endmodule
