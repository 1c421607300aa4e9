// watches one row of one sub-bank, the proof leaves the choice free
module lh_rh_seq_chk #(
    parameter ENTRIES = 4,
    parameter SUBBANKS = 2,
    parameter ROWS = 16
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [                      3:0] cfg_t,
    input logic [$clog2(SUBBANKS)-1:0]      watch_sb,
    input logic [     $clog2(ROWS)-1:0]     watch_row,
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

  // ACTs to the row since its last count trigger, boundary or clear
  logic [3:0] acts;

  always_ff @(posedge clk) begin
    if (!rst_n || window_tick || clear_all || clear_sb[watch_sb]) acts <= 4'd0;
    else if (act_valid && act_sb == watch_sb && act_tag == watch_row) begin
      if (trig_valid && !trig_sample) acts <= 4'd0;
      else if (acts != 4'hf) acts <= acts + 4'd1;
    end
  end

  // count plus S, or S for a row not in the table
  logic [4:0] estimate;
  logic duplicate;
  logic light;
  logic [3:0] spill;

  always_comb begin
    spill = spill_flat[4*watch_sb+:4];
    light = mode_flat[2*watch_sb+:2] != HEAVY;
    estimate = {1'b0, spill};
    duplicate = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (table_flat[8*(watch_sb*ENTRIES+e)+4+:4] != 4'd0
          && table_flat[8*(watch_sb*ENTRIES+e)+:4] == watch_row)
        estimate = estimate + {1'b0, table_flat[8*(watch_sb*ENTRIES+e)+4+:4]};
      for (int f = e + 1; f < ENTRIES; f++) begin
        if (table_flat[8*(watch_sb*ENTRIES+e)+4+:4] != 4'd0
            && table_flat[8*(watch_sb*ENTRIES+f)+4+:4] != 4'd0
            && table_flat[8*(watch_sb*ENTRIES+e)+:4] == table_flat[8*(watch_sb*ENTRIES+f)+:4])
          duplicate = 1'b1;
      end
    end
  end

`ifdef FORMAL
  a_mode_legal :
  assert property (@(posedge clk) !rst_n || mode_flat[2*watch_sb+:2] != 2'd3);

  a_tags_unique :
  assert property (@(posedge clk) !rst_n || !duplicate);

  a_spill_bound :
  assert property (@(posedge clk) !rst_n || spill <= cfg_t[3:1]);

  a_counted :
  assert property (@(posedge clk) !rst_n || !light || {1'b0, acts} <= estimate);

  a_estimate_below_t :
  assert property (@(posedge clk) !rst_n || !light || estimate < {1'b0, cfg_t});

  a_protected :
  assert property (@(posedge clk) !rst_n || !light || acts < cfg_t);
`else
  a_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n) mode_flat[2*watch_sb+:2] != 2'd3);

  a_tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

  a_spill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) spill <= cfg_t[3:1]);

  a_counted :
  assert property (@(posedge clk) disable iff (!rst_n) light |-> {1'b0, acts} <= estimate);

  a_estimate_below_t :
  assert property (@(posedge clk) disable iff (!rst_n) light |-> estimate < {1'b0, cfg_t});

  a_protected :
  assert property (@(posedge clk) disable iff (!rst_n) light |-> acts < cfg_t);
`endif

endmodule
