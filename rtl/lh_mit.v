`include "lh_defs.vh"

module lh_mit #(
    parameter RANKS = `LH_RANKS,
    parameter BANKS = `LH_RANKS * `LH_BANKS,
    parameter BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2,
    parameter DEPTH = `LH_MIT_DEPTH,
    parameter ROW_W = `LH_ROW_W
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [           4:0] cfg_row_bits,
    input  wire [           1:0] cfg_radius,
    input  wire                  trig_valid,
    input  wire [BANK_IDX_W-1:0] trig_bank,
    input  wire [     ROW_W-1:0] trig_row,
    input  wire                  trig_widen,
    input  wire                  trig_sample,
    input  wire [           1:0] trig_port,
    input  wire [ `LH_CMD_W-1:0] cmd0,
    input  wire                  cmd0_mit,
    input  wire [     BANKS-1:0] bank_open,
    input  wire [     BANKS-1:0] act_allowed,
    input  wire [     BANKS-1:0] bank_work,
    output reg                   mit_valid,
    output reg  [ `LH_CMD_W-1:0] mit_cmd,
    output reg  [           1:0] mit_port,
    output wire [     BANKS-1:0] bank_hold,
    output wire [     BANKS-1:0] bank_busy,
    output wire                  charge_valid,
    output wire [           1:0] charge_port,
    output wire                  ev_mit_count,
    output wire                  ev_mit_sample,
    output wire                  ev_stall,
    output wire                  idle
);

  localparam NEXT_W = ROW_W + 1;
  localparam COUNT_W = 3;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH;

  integer b;

  // issue register decode
  wire [3:0] row_op = cmd0[`LH_C_OP+:4];
  wire [5:0] row_wide = {cmd0[`LH_C_RANK], cmd0[`LH_C_BG+:3], cmd0[`LH_C_BANK+:2]};
  wire [BANK_IDX_W-1:0] row_bank = row_wide[BANK_IDX_W-1:0];
  wire row_act = (row_op == `LH_OP_ACT);
  wire cmd_fields_unused = ^{row_wide, cmd0[`LH_C_ROW+:ROW_W], cmd0[`LH_C_COL+:`LH_COL_W],
                             cmd0[`LH_C_PHASE+:3]};

  reg [BANKS-1:0] act_now;

  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      act_now[b] = row_act & (row_bank == b[BANK_IDX_W-1:0]);
    end
  end

  wire [BANKS-1:0] demand_now = act_now & {BANKS{~cmd0_mit}};
  wire [BANKS-1:0] mit_now = act_now & {BANKS{cmd0_mit}};

  // ACTs whose triggers have not reached the queues, one cycle per stage behind the issue register
  reg [BANKS-1:0] demand_stage1_reg;
  reg [BANKS-1:0] demand_stage2_reg;
  reg [BANKS-1:0] demand_stage3_reg;
  reg [BANKS-1:0] mit_stage1_reg;
  reg [BANKS-1:0] mit_stage2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      demand_stage1_reg <= {BANKS{1'b0}};
      demand_stage2_reg <= {BANKS{1'b0}};
      demand_stage3_reg <= {BANKS{1'b0}};
      mit_stage1_reg <= {BANKS{1'b0}};
      mit_stage2_reg <= {BANKS{1'b0}};
    end else begin
      demand_stage1_reg <= demand_now;
      demand_stage2_reg <= demand_stage1_reg;
      demand_stage3_reg <= demand_stage2_reg;
      mit_stage1_reg <= mit_now;
      mit_stage2_reg <= mit_stage1_reg;
    end
  end

  wire [BANKS-1:0] mit_in_flight = mit_now | mit_stage1_reg | mit_stage2_reg;

  // victim range of a row, clipped to the bank
  wire [NEXT_W-1:0] row_limit = ~({NEXT_W{1'b1}} << cfg_row_bits);
  wire [NEXT_W-1:0] radius_wide = {{(NEXT_W - 2) {1'b0}}, cfg_radius};

  function [NEXT_W-1:0] range_low;
    input [ROW_W-1:0] row;
    input [NEXT_W-1:0] radius;
    begin
      range_low = ({1'b0, row} >= radius) ? {1'b0, row} - radius : {NEXT_W{1'b0}};
    end
  endfunction

  function [ROW_W-1:0] range_high;
    input [ROW_W-1:0] row;
    input [NEXT_W-1:0] radius;
    input [NEXT_W-1:0] limit;
    reg [NEXT_W-1:0] sum;
    begin
      sum = {1'b0, row} + radius;
      range_high = (sum > limit) ? limit[ROW_W-1:0] : sum[ROW_W-1:0];
    end
  endfunction

  wire [NEXT_W-1:0] trig_low = range_low(trig_row, radius_wide);
  wire [ROW_W-1:0] trig_high = range_high(trig_row, radius_wide, row_limit);

  reg [1:0] offer_port_reg;

  wire [BANKS-1:0] head_ready;
  wire [BANKS*ROW_W-1:0] head_row;
  wire [BANKS*2-1:0] head_port;
  wire [BANKS*COUNT_W-1:0] queue_count;
  wire [BANKS-1:0] busy;
  wire [BANKS-1:0] hold;
  wire [BANKS-1:0] bank_push;

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      localparam [BANK_IDX_W-1:0] BANK_INDEX = gb;

      // entry 0 is the head, later entries shift down when it retires
      // only the head has a victim range, formed when the entry becomes the head
      reg [COUNT_W-1:0] count_reg;
      reg [NEXT_W-1:0] low_reg;
      reg [ROW_W-1:0] high_reg;
      reg skip_reg;
      reg [ROW_W-1:0] aggressor_reg[0:DEPTH-1];
      reg [1:0] port_reg[0:DEPTH-1];

      wire trig_here = trig_valid & (trig_bank == BANK_INDEX);
      wire push = trig_here & ~trig_widen;
      wire widen = trig_here & trig_widen;
      wire serve = mit_now[gb];
      wire has_head = (count_reg != {COUNT_W{1'b0}});
      wire exhausted = low_reg > {1'b0, high_reg};
      wire retire = has_head & exhausted & ~bank_open[gb] & ~mit_in_flight[gb] & ~widen;
      wire [COUNT_W-1:0] count_after_retire = count_reg - {{(COUNT_W - 1) {1'b0}}, retire};

      // demand ACTs still on their way to the queue
      wire [2:0] pending = {2'b00, demand_now[gb]} + {2'b00, demand_stage1_reg[gb]} +
          {2'b00, demand_stage2_reg[gb]} + {2'b00, demand_stage3_reg[gb]};

      // new head: entry 1 when the head retires behind others, else a push into an empty queue
      wire second_waits = (count_reg > {{(COUNT_W - 1) {1'b0}}, 1'b1});
      wire form = retire ? (second_waits | push) : (push & ~has_head);
      wire [ROW_W-1:0] form_row = second_waits ? aggressor_reg[1] : trig_row;
      wire [NEXT_W-1:0] form_low = range_low(form_row, radius_wide);
      wire [ROW_W-1:0] form_high = range_high(form_row, radius_wide, row_limit);

      // head after this cycle's mitigation ACT, then widened by a trigger of its own ACTs
      reg [NEXT_W-1:0] served_low;
      reg [NEXT_W-1:0] head_low;
      reg [ROW_W-1:0] head_high;
      reg head_skip;
      wire [NEXT_W-1:0] aggressor_wide = {1'b0, aggressor_reg[0]};

      always @* begin
        served_low = low_reg;
        if (serve) begin
          served_low = low_reg + 1'b1;
          if (skip_reg && (served_low == aggressor_wide)) begin
            served_low = low_reg + {{(NEXT_W - 2) {1'b0}}, 2'd2};
          end
        end

        head_low = served_low;
        head_high = high_reg;
        head_skip = skip_reg;
        if (widen) begin
          if (trig_low < served_low) begin
            head_low = trig_low;
          end
          if (trig_high > high_reg) begin
            head_high = trig_high;
          end
          if ((aggressor_wide >= trig_low) && (aggressor_reg[0] <= trig_high)) begin
            head_skip = 1'b0;
          end
        end

        // a new head starts at its lowest victim, stepping over its aggressor at row 0
        if (form) begin
          head_low = form_low;
          if (form_low == {1'b0, form_row}) begin
            head_low = form_low + 1'b1;
          end
          head_high = form_high;
          head_skip = 1'b1;
        end
      end

      integer e;

      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {COUNT_W{1'b0}};
          low_reg <= {NEXT_W{1'b0}};
          high_reg <= {ROW_W{1'b0}};
          skip_reg <= 1'b0;
          for (e = 0; e < DEPTH; e = e + 1) begin
            aggressor_reg[e] <= {ROW_W{1'b0}};
            port_reg[e] <= 2'd0;
          end
        end else begin
          count_reg <= count_after_retire + {{(COUNT_W - 1) {1'b0}}, push};
          low_reg <= head_low;
          high_reg <= head_high;
          skip_reg <= head_skip;

          if (retire) begin
            for (e = 0; e < DEPTH - 1; e = e + 1) begin
              aggressor_reg[e] <= aggressor_reg[e+1];
              port_reg[e] <= port_reg[e+1];
            end
          end

          // new entry at the tail
          for (e = 0; e < DEPTH; e = e + 1) begin
            if (push && (count_after_retire == e[COUNT_W-1:0])) begin
              aggressor_reg[e] <= trig_row;
              port_reg[e] <= trig_port;
            end
          end
        end
      end

      // a widening moves the low end at the end of its cycle, so the head is not offered in it
      assign head_ready[gb] = has_head & ~exhausted & ~widen;
      assign head_row[gb*ROW_W+:ROW_W] = low_reg[ROW_W-1:0];
      assign head_port[gb*2+:2] = port_reg[0];
      assign queue_count[gb*COUNT_W+:COUNT_W] = count_reg;
      assign busy[gb] = |queue_count[gb*COUNT_W+:COUNT_W];
      assign bank_push[gb] = push;

      // every trigger in flight must find room
      assign hold[gb] = has_head | ({1'b0, count_reg} + {1'b0, pending} >= {1'b0, DEPTH_COUNT});
    end
  endgenerate

  // request order: a bank joins the back when its queue fills from empty and again with each
  // of its mitigation ACTs. Pair (i, j), i < j, is set when bank j is ahead of bank i, and two
  // banks that join together are ordered by index.
  wire [BANKS-1:0] enqueue = mit_now | (bank_push & ~busy);
  wire [BANKS*BANKS-1:0] ahead;

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < BANKS; gi = gi + 1) begin : g_order
      assign ahead[gi*BANKS+gi] = 1'b0;
      for (gj = gi + 1; gj < BANKS; gj = gj + 1) begin : g_pair
        reg pair_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            pair_reg <= 1'b0;
          end else if (enqueue[gj]) begin
            pair_reg <= 1'b0;
          end else if (enqueue[gi]) begin
            pair_reg <= 1'b1;
          end
        end

        assign ahead[gi*BANKS+gj] = pair_reg;
        assign ahead[gj*BANKS+gi] = ~pair_reg;
      end
    end
  endgenerate

  // offer: the ready bank that is first in request order
  wire [BANKS-1:0] ready = head_ready & act_allowed;
  reg [BANKS-1:0] pick;

  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      pick[b] = ready[b] & ~|(ready & ahead[b*BANKS+:BANKS]);
    end
  end

  reg [BANK_IDX_W-1:0] pick_bank;
  reg [ROW_W-1:0] pick_row;
  reg [5:0] pick_wide;

  always @* begin
    pick_bank = {BANK_IDX_W{1'b0}};
    pick_row = {ROW_W{1'b0}};
    mit_port = 2'd0;
    for (b = 0; b < BANKS; b = b + 1) begin
      if (pick[b]) begin
        pick_bank = pick_bank | b[BANK_IDX_W-1:0];
        pick_row = pick_row | head_row[b*ROW_W+:ROW_W];
        mit_port = mit_port | head_port[b*2+:2];
      end
    end

    pick_wide = {{(6 - BANK_IDX_W) {1'b0}}, pick_bank};
    mit_valid = |ready;
    mit_cmd = {`LH_CMD_W{1'b0}};
    if (mit_valid) begin
      mit_cmd[`LH_C_OP+:4] = `LH_OP_ACT;
      mit_cmd[`LH_C_PHASE+:3] = `LH_ROW_PHASE;
      mit_cmd[`LH_C_RANK] = pick_wide[BANK_IDX_W-1] & (RANKS > 1);
      mit_cmd[`LH_C_BG+:`LH_BG_BITS] = pick_wide[2+:`LH_BG_BITS];
      mit_cmd[`LH_C_BANK+:2] = pick_wide[1:0];
      mit_cmd[`LH_C_ROW+:ROW_W] = pick_row;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_port_reg <= 2'd0;
    end else begin
      offer_port_reg <= mit_port;
    end
  end

  assign bank_hold = hold;
  assign bank_busy = busy;
  assign charge_valid = row_act & cmd0_mit;
  assign charge_port = offer_port_reg;
  assign ev_mit_count = trig_valid & ~trig_sample;
  assign ev_mit_sample = trig_valid & trig_sample;
  assign ev_stall = |(hold & bank_work);
  assign idle = ~|busy;

endmodule
