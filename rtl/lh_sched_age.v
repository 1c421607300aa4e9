module lh_sched_age #(
    parameter DEPTH = 64,
    parameter IDX_W = 6
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   insert,
    input  wire [IDX_W-1:0]       insert_idx,
    input  wire [DEPTH-1:0]       valid,
    output wire [DEPTH*DEPTH-1:0] older
);

  // only the pairs i < j are stored: bit (i, j) is set when entry j is older than entry i.
  // row i of older reads a one for every entry older than entry i, and its bits for invalid
  // entries are don't-care, because every user masks them with a subset of valid.
  wire [DEPTH-1:0] insert_onehot = insert ? ({{(DEPTH - 1) {1'b0}}, 1'b1} << insert_idx) : {DEPTH{1'b0}};
  wire valid_unused = ^valid;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_row
      assign older[i*DEPTH+i] = 1'b0;
      for (j = i + 1; j < DEPTH; j = j + 1) begin : g_column
        reg pair_reg;

        // a new entry is younger than every other entry
        always @(posedge clk) begin
          if (!rst_n) begin
            pair_reg <= 1'b0;
          end else if (insert_onehot[i]) begin
            pair_reg <= 1'b1;
          end else if (insert_onehot[j]) begin
            pair_reg <= 1'b0;
          end
        end

        assign older[i*DEPTH+j] = pair_reg;
        assign older[j*DEPTH+i] = ~pair_reg;
      end
    end
  endgenerate

endmodule
