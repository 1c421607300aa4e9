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

  // row i holds a one for every entry that is older than entry i
  reg  [DEPTH*DEPTH-1:0] older_reg;
  wire [DEPTH-1:0]       insert_onehot;

  assign insert_onehot = {{(DEPTH - 1) {1'b0}}, 1'b1} << insert_idx;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_row
      for (j = 0; j < DEPTH; j = j + 1) begin : g_column
        always @(posedge clk) begin
          if (!rst_n) begin
            older_reg[i*DEPTH+j] <= 1'b0;
          end else if (insert && insert_onehot[i]) begin
            older_reg[i*DEPTH+j] <= valid[j] & ~insert_onehot[j];
          end else if (insert && insert_onehot[j]) begin
            older_reg[i*DEPTH+j] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  assign older = older_reg;

endmodule
