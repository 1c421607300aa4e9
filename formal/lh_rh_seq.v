// sequential tracker of a few sub-banks, one ACT per cycle, boundaries and
// clears applied at once
module lh_rh_seq #(
    parameter ENTRIES = 4,
    parameter SUBBANKS = 2,
    parameter SB_W = 1,
    parameter TAG_W = 4,
    parameter COUNT_W = 4
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [            COUNT_W-1:0] cfg_t,
    input  wire [            COUNT_W-1:0] cfg_l,
    input  wire                           window_tick,
    input  wire                           clear_all,
    input  wire [           SUBBANKS-1:0] clear_sb,
    input  wire                           act_valid,
    input  wire [               SB_W-1:0] act_sb,
    input  wire [              TAG_W-1:0] act_tag,
    input  wire                           act_mit,
    input  wire                           sample,
    output reg                            trig_valid,
    output reg                            trig_sample,
    output wire [         2*SUBBANKS-1:0] mode_flat,
    output wire [SUBBANKS*COUNT_W-1:0]    spill_flat,
    output wire [SUBBANKS*ENTRIES*(TAG_W+COUNT_W)-1:0] table_flat
);

  localparam [1:0] LIGHT = 2'd0;
  localparam [1:0] HEAVY = 2'd1;
  localparam [1:0] OVERLAP = 2'd2;
  localparam EW = TAG_W + COUNT_W;

  reg [TAG_W-1:0] tag[0:SUBBANKS*ENTRIES-1];
  reg [COUNT_W-1:0] count[0:SUBBANKS*ENTRIES-1];
  reg [COUNT_W-1:0] spill[0:SUBBANKS-1];
  reg [1:0] mode[0:SUBBANKS-1];

  genvar g;
  generate
    for (g = 0; g < SUBBANKS; g = g + 1) begin : g_out
      assign mode_flat[2*g+:2] = mode[g];
      assign spill_flat[COUNT_W*g+:COUNT_W] = spill[g];
    end
    for (g = 0; g < SUBBANKS * ENTRIES; g = g + 1) begin : g_table
      assign table_flat[EW*g+:EW] = {count[g], tag[g]};
    end
  endgenerate

  // update of the ACT's sub-bank
  integer e;
  integer hit;
  integer free;
  integer base;
  reg [COUNT_W-1:0] next_count[0:ENTRIES-1];
  reg [TAG_W-1:0] next_tag[0:ENTRIES-1];
  reg [COUNT_W-1:0] next_spill;
  reg [1:0] next_mode;
  reg count_trigger;

  always @* begin
    base = act_sb * ENTRIES;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      next_count[e] = count[base+e];
      next_tag[e] = tag[base+e];
    end
    next_spill = spill[act_sb];
    next_mode = mode[act_sb];
    count_trigger = 1'b0;

    // L lowered by an apply
    if (next_spill > cfg_l) begin
      next_mode = HEAVY;
      next_spill = cfg_l;
    end

    hit = ENTRIES;
    free = ENTRIES;
    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
      if (next_count[e] != 0 && next_tag[e] == act_tag) hit = e;
      if (next_count[e] == 0) free = e;
    end

    if (hit != ENTRIES) begin
      next_count[hit] = next_count[hit] + 1'b1;
      if ({1'b0, next_count[hit]} + {1'b0, next_spill} >= {1'b0, cfg_t}) begin
        count_trigger = 1'b1;
        next_count[hit] = 0;
      end
    end else if (free != ENTRIES) begin
      next_tag[free] = act_tag;
      next_count[free] = 1;
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) next_count[e] = next_count[e] - 1'b1;
      if (next_mode != HEAVY) begin
        next_spill = next_spill + 1'b1;
        if (next_spill >= cfg_l) begin
          next_mode = HEAVY;
          next_spill = cfg_l;
        end
      end
    end

    trig_valid = act_valid && (count_trigger || (sample && !act_mit));
    trig_sample = act_valid && !count_trigger && sample && !act_mit;
  end

  integer k;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < SUBBANKS * ENTRIES; k = k + 1) begin
        count[k] <= 0;
        tag[k] <= 0;
      end
      for (k = 0; k < SUBBANKS; k = k + 1) begin
        spill[k] <= 0;
        mode[k] <= LIGHT;
      end
    end else begin
      if (act_valid) begin
        for (e = 0; e < ENTRIES; e = e + 1) begin
          count[base+e] <= next_count[e];
          tag[base+e] <= next_tag[e];
        end
        spill[act_sb] <= next_spill;
        mode[act_sb] <= next_mode;
      end

      // boundary and clear after the update
      for (k = 0; k < SUBBANKS; k = k + 1) begin
        if (clear_all || clear_sb[k] || window_tick) begin
          for (e = 0; e < ENTRIES; e = e + 1) count[k*ENTRIES+e] <= 0;
          spill[k] <= 0;
        end
        if (clear_all || clear_sb[k]) mode[k] <= HEAVY;
        else if (window_tick) begin
          if (act_valid && act_sb == k) mode[k] <= (next_mode == HEAVY) ? OVERLAP : LIGHT;
          else mode[k] <= (mode[k] == HEAVY) ? OVERLAP : LIGHT;
        end
      end
    end
  end

endmodule
