`include "lh_defs.vh"

module m034_miter #(
    parameter RANKS = `LH_RANKS,
    parameter BANKS = `LH_RANKS * `LH_BANKS,
    parameter BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2,
    parameter ROW_W = `LH_ROW_W
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [           4:0] cfg_row_bits,
    input wire [           1:0] cfg_radius,
    input wire                  trig_valid,
    input wire [BANK_IDX_W-1:0] trig_bank,
    input wire [     ROW_W-1:0] trig_row,
    input wire                  trig_widen,
    input wire                  trig_sample,
    input wire [           1:0] trig_port,
    input wire [ `LH_CMD_W-1:0] cmd0,
    input wire                  cmd0_mit,
    input wire [     BANKS-1:0] bank_open,
    input wire [     BANKS-1:0] act_allowed,
    input wire [     BANKS-1:0] bank_work
);

  localparam OUT_W = 1 + `LH_CMD_W + 2 + BANKS + BANKS + 1 + 2 + 4;

  wire [OUT_W-1:0] gold_out;
  wire [OUT_W-1:0] gate_out;

  lh_mit #(
      .RANKS(RANKS),
      .BANKS(BANKS),
      .BANK_IDX_W(BANK_IDX_W),
      .ROW_W(ROW_W)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_row_bits(cfg_row_bits),
      .cfg_radius(cfg_radius),
      .trig_valid(trig_valid),
      .trig_bank(trig_bank),
      .trig_row(trig_row),
      .trig_widen(trig_widen),
      .trig_sample(trig_sample),
      .trig_port(trig_port),
      .cmd0(cmd0),
      .cmd0_mit(cmd0_mit),
      .bank_open(bank_open),
      .act_allowed(act_allowed),
      .bank_work(bank_work),
      .mit_valid(gold_out[0]),
      .mit_cmd(gold_out[1+:`LH_CMD_W]),
      .mit_port(gold_out[1+`LH_CMD_W+:2]),
      .bank_hold(gold_out[3+`LH_CMD_W+:BANKS]),
      .bank_busy(gold_out[3+`LH_CMD_W+BANKS+:BANKS]),
      .charge_valid(gold_out[3+`LH_CMD_W+2*BANKS]),
      .charge_port(gold_out[4+`LH_CMD_W+2*BANKS+:2]),
      .ev_mit_count(gold_out[6+`LH_CMD_W+2*BANKS]),
      .ev_mit_sample(gold_out[7+`LH_CMD_W+2*BANKS]),
      .ev_stall(gold_out[8+`LH_CMD_W+2*BANKS]),
      .idle(gold_out[9+`LH_CMD_W+2*BANKS])
  );

  lh_mit_mutant #(
      .RANKS(RANKS),
      .BANKS(BANKS),
      .BANK_IDX_W(BANK_IDX_W),
      .ROW_W(ROW_W)
  ) u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_row_bits(cfg_row_bits),
      .cfg_radius(cfg_radius),
      .trig_valid(trig_valid),
      .trig_bank(trig_bank),
      .trig_row(trig_row),
      .trig_widen(trig_widen),
      .trig_sample(trig_sample),
      .trig_port(trig_port),
      .cmd0(cmd0),
      .cmd0_mit(cmd0_mit),
      .bank_open(bank_open),
      .act_allowed(act_allowed),
      .bank_work(bank_work),
      .mit_valid(gate_out[0]),
      .mit_cmd(gate_out[1+:`LH_CMD_W]),
      .mit_port(gate_out[1+`LH_CMD_W+:2]),
      .bank_hold(gate_out[3+`LH_CMD_W+:BANKS]),
      .bank_busy(gate_out[3+`LH_CMD_W+BANKS+:BANKS]),
      .charge_valid(gate_out[3+`LH_CMD_W+2*BANKS]),
      .charge_port(gate_out[4+`LH_CMD_W+2*BANKS+:2]),
      .ev_mit_count(gate_out[6+`LH_CMD_W+2*BANKS]),
      .ev_mit_sample(gate_out[7+`LH_CMD_W+2*BANKS]),
      .ev_stall(gate_out[8+`LH_CMD_W+2*BANKS]),
      .idle(gate_out[9+`LH_CMD_W+2*BANKS])
  );

  // bounded check from a reset cycle at step 0, state compared at STEPS
  localparam STEPS = 2;

  reg [1:0] step = 2'd0;
  reg run_since_reset = 1'b1;

  always @(posedge clk) begin
    if (step != STEPS) step <= step + 2'd1;
    if ((step != 2'd0) && !rst_n) run_since_reset <= 1'b0;
  end

  always @(*) begin
    if (step == 2'd0) assume (!rst_n);
    if (step != 2'd0) assert (gold_out == gate_out);
  end

  // every register of lh_mit, the pair registers through ahead
  wire [BANKS-1:0] same_bank;

  genvar gb;
  genvar ge;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      wire [`LH_MIT_DEPTH-1:0] same_entry;

      for (ge = 0; ge < `LH_MIT_DEPTH; ge = ge + 1) begin : g_entry
        assign same_entry[ge] =
            (u_gold.g_bank[gb].aggressor_reg[ge] == u_gate.g_bank[gb].aggressor_reg[ge]) &&
            (u_gold.g_bank[gb].port_reg[ge] == u_gate.g_bank[gb].port_reg[ge]);
      end

      assign same_bank[gb] = (u_gold.g_bank[gb].count_reg == u_gate.g_bank[gb].count_reg) &&
          (u_gold.g_bank[gb].low_reg == u_gate.g_bank[gb].low_reg) &&
          (u_gold.g_bank[gb].high_reg == u_gate.g_bank[gb].high_reg) &&
          (u_gold.g_bank[gb].skip_reg == u_gate.g_bank[gb].skip_reg) && &same_entry;
    end
  endgenerate

  wire same_state = &same_bank &&
      (u_gold.demand_stage1_reg == u_gate.demand_stage1_reg) &&
      (u_gold.demand_stage2_reg == u_gate.demand_stage2_reg) &&
      (u_gold.demand_stage3_reg == u_gate.demand_stage3_reg) &&
      (u_gold.mit_stage1_reg == u_gate.mit_stage1_reg) &&
      (u_gold.mit_stage2_reg == u_gate.mit_stage2_reg) &&
      (u_gold.offer_port_reg == u_gate.offer_port_reg) &&
      (u_gold.ahead == u_gate.ahead);

  always @(*) begin
    if ((step == STEPS) && run_since_reset) assert (same_state);
  end

endmodule
