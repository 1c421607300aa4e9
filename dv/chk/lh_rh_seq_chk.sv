module lh_rh_seq_chk #(
    parameter ENTRIES = 4,
    parameter SUBBANKS = 2,
    parameter ROWS = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [                      3:0] cfg_t,
    input logic                             window_tick,
    input logic                             clear_all,
    input logic [             SUBBANKS-1:0] clear_sb,
    input logic                             act_valid,
    input logic [$clog2(SUBBANKS)-1:0]      act_sb,
    input logic [     $clog2(ROWS)-1:0]     act_tag,
    input logic                             trig_valid,
    input logic                             trig_sample,
    input logic [           2*SUBBANKS-1:0] mode_flat,
    input logic [           4*SUBBANKS-1:0] spill_flat,
    input logic [SUBBANKS*ENTRIES*8-1:0]    table_flat
);

  localparam [1:0] HEAVY = 2'd1;

  // ACTs to each row since its last count trigger, boundary or clear
  logic [4*SUBBANKS*ROWS-1:0] acts;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SUBBANKS; s++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (!rst_n || window_tick || clear_all || clear_sb[s]) acts[4*(s*ROWS+r)+:4] <= 4'd0;
        else if (act_valid && act_sb == s && act_tag == r) begin
          if (trig_valid && !trig_sample) acts[4*(s*ROWS+r)+:4] <= 4'd0;
          else if (acts[4*(s*ROWS+r)+:4] != 4'hf) acts[4*(s*ROWS+r)+:4] <= acts[4*(s*ROWS+r)+:4] + 4'd1;
        end
      end
    end
  end

  // count plus S, or S for a row not in the table
  logic [5*SUBBANKS*ROWS-1:0] estimate;
  logic duplicate[SUBBANKS];

  always_comb begin
    for (int s = 0; s < SUBBANKS; s++) begin
      duplicate[s] = 1'b0;
      for (int r = 0; r < ROWS; r++) begin
        estimate[5*(s*ROWS+r)+:5] = {1'b0, spill_flat[4*s+:4]};
        for (int e = 0; e < ENTRIES; e++) begin
          if (table_flat[8*(s*ENTRIES+e)+4+:4] != 4'd0 && table_flat[8*(s*ENTRIES+e)+:4] == r)
            estimate[5*(s*ROWS+r)+:5] = estimate[5*(s*ROWS+r)+:5] + {1'b0, table_flat[8*(s*ENTRIES+e)+4+:4]};
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        for (int f = e + 1; f < ENTRIES; f++) begin
          if (table_flat[8*(s*ENTRIES+e)+4+:4] != 4'd0 && table_flat[8*(s*ENTRIES+f)+4+:4] != 4'd0
              && table_flat[8*(s*ENTRIES+e)+:4] == table_flat[8*(s*ENTRIES+f)+:4])
            duplicate[s] = 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < SUBBANKS; s++) begin : g_sub
    wire light = mode_flat[2*s+:2] != HEAVY;

    a_mode_legal :
    assert property (@(posedge clk) !rst_n || mode_flat[2*s+:2] != 2'd3);

    a_tags_unique :
    assert property (@(posedge clk) !rst_n || !duplicate[s]);

    a_spill_bound :
    assert property (@(posedge clk) !rst_n || spill_flat[4*s+:4] <= cfg_t[3:1]);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
`ifdef FORMAL
      a_counted :
      assert property (@(posedge clk) !rst_n || !light || {1'b0, acts[4*(s*ROWS+r)+:4]} <= estimate[5*(s*ROWS+r)+:5]);

      a_protected :
      assert property (@(posedge clk) !rst_n || !light || {1'b0, acts[4*(s*ROWS+r)+:4]} < {1'b0, cfg_t});

      a_estimate_below_t :
      assert property (@(posedge clk) !rst_n || !light || estimate[5*(s*ROWS+r)+:5] < {1'b0, cfg_t});
`else
      a_counted :
      assert property (@(posedge clk) disable iff (!rst_n)
                       light |-> {1'b0, acts[4*(s*ROWS+r)+:4]} <= estimate[5*(s*ROWS+r)+:5]);

      a_protected :
      assert property (@(posedge clk) disable iff (!rst_n)
                       light |-> {1'b0, acts[4*(s*ROWS+r)+:4]} < {1'b0, cfg_t});

      a_estimate_below_t :
      assert property (@(posedge clk) disable iff (!rst_n)
                       light |-> estimate[5*(s*ROWS+r)+:5] < {1'b0, cfg_t});
`endif
    end
  end

endmodule
