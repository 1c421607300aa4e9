`include "lh_defs.vh"

module lh_csr_rh #(
    parameter SUBCH = `LH_SUBCH
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [`LH_APB_ADDR_W-1:0] reg_addr,
    input  wire                      reg_write,
    input  wire [              31:0] reg_wdata,
    output reg                       reg_hit,
    output reg                       reg_read_only,
    output reg                       reg_lockable,
    output reg  [              31:0] reg_rdata,
    input  wire                      apply,
    input  wire                      map_geometry_changed,
    input  wire                      fgr_changed,
    input  wire [         SUBCH-1:0] ev_to_heavy,
    input  wire [         SUBCH-1:0] ev_heavy_window,
    input  wire [         SUBCH-1:0] ev_to_light,
    input  wire [         SUBCH-1:0] ev_parity_err,
    input  wire [         SUBCH-1:0] ev_mit_count,
    input  wire [         SUBCH-1:0] ev_mit_sample,
    input  wire [         SUBCH-1:0] ev_stall,
    input  wire [         SUBCH-1:0] charge_valid,
    input  wire [       SUBCH*2-1:0] charge_port,
    output wire [               1:0] cfg_radius,
    output wire [              12:0] cfg_t,
    output wire [              12:0] cfg_l,
    output wire [              15:0] cfg_prob,
    output wire [              31:0] cfg_seed,
    output wire [              15:0] cfg_window,
    output wire                      lfsr_load,
    output wire                      fail_closed,
    output wire                      clear_all,
    output wire [         SUBCH-1:0] inject_parity,
    output wire [     `LH_PORTS-1:0] throttle,
    output wire                      apply_refused,
    output wire [               3:0] irq_set
);

  localparam PORTS = `LH_PORTS;

  // tracker group record in offset order
  localparam CF_RADIUS = 0;
  localparam CF_T = CF_RADIUS + 2;
  localparam CF_L = CF_T + 13;
  localparam CF_PROB = CF_L + 13;
  localparam CF_SEED = CF_PROB + 16;
  localparam CF_WINDOW = CF_SEED + 32;
  localparam CF_IVL = CF_WINDOW + 16;
  localparam CF_BUDGET = CF_IVL + 24;
  localparam CF_W = CF_BUDGET + 16;

  localparam [CF_W-1:0] CF_RESET = {
    16'd0,  // budget
    24'h01_0000,  // metering interval
    16'd8192,  // refreshes per window
    32'h2545_F491,  // seed
    16'h0800,  // probability
    13'd2048,  // spill limit
    13'd4096,  // threshold
    2'd1  // radius
  };

  // validity limits
  localparam [12:0] T_MIN = 13'd8;
  localparam [28:0] PROB_T_MIN = 29'h0008_0000;
  localparam [15:0] PROB_MAX = 16'd16384;
  localparam [15:0] REFS_MIN = 16'd4;
  localparam [23:0] IVL_MIN = 24'd16;

  // counters in offset order from RH_MIT_COUNT
  localparam CNT_MIT_COUNT = 0;
  localparam CNT_MIT_SAMPLE = 1;
  localparam CNT_MIT_ACTS = 2;
  localparam CNT_TO_HEAVY = 3;
  localparam CNT_HEAVY_WINDOWS = 4;
  localparam CNT_TO_LIGHT = 5;
  localparam CNT_ACT_STALLS = 6;
  localparam CNT_THROTTLES = 7;
  localparam CNT_PARITY_ERRS = 8;
  localparam CNT_N = 9;
  localparam CNT_W = 32;
  localparam INC_W = 3;

  localparam CHARGE_W = 17;

  integer p;
  integer s;

  // register decode
  wire write_cfg = reg_write && (reg_addr == `LH_REG_RH_CFG);
  wire write_thresh = reg_write && (reg_addr == `LH_REG_RH_THRESH);
  wire write_prob = reg_write && (reg_addr == `LH_REG_RH_PROB);
  wire write_seed = reg_write && (reg_addr == `LH_REG_RH_SEED);
  wire write_window = reg_write && (reg_addr == `LH_REG_RH_WINDOW);
  wire write_ivl = reg_write && (reg_addr == `LH_REG_METER_IVL);
  wire write_budget = reg_write && (reg_addr == `LH_REG_METER_BUDGET);
  wire write_inject = reg_write && (reg_addr == `LH_REG_RH_INJECT);
  wire write_counter = reg_write && (reg_addr >= `LH_REG_RH_MIT_COUNT) &&
      (reg_addr <= `LH_REG_RH_PARITY_ERRS);
  wire [3:0] count_index = reg_addr[5:2];

  reg [CF_W-1:0] shadow_reg;
  reg [CF_W-1:0] active_reg;
  reg parity_reg;
  reg fail_closed_reg;
  reg refused_reg;
  reg [PORTS-1:0] throttled_reg;
  wire [CNT_N*CNT_W-1:0] count_value;

  always @(*) begin
    reg_rdata = 32'd0;
    reg_hit = 1'b1;
    reg_read_only = 1'b0;
    reg_lockable = 1'b0;
    case (reg_addr)
      `LH_REG_RH_CFG: begin
        reg_rdata[1:0] = shadow_reg[CF_RADIUS+:2];
        reg_lockable   = 1'b1;
      end
      `LH_REG_RH_THRESH: begin
        reg_rdata[12:0] = shadow_reg[CF_T+:13];
        reg_rdata[28:16] = shadow_reg[CF_L+:13];
        reg_lockable = 1'b1;
      end
      `LH_REG_RH_PROB: begin
        reg_rdata[15:0] = shadow_reg[CF_PROB+:16];
        reg_lockable = 1'b1;
      end
      `LH_REG_RH_SEED: begin
        reg_rdata = shadow_reg[CF_SEED+:32];
        reg_lockable = 1'b1;
      end
      `LH_REG_RH_WINDOW: begin
        reg_rdata[15:0] = shadow_reg[CF_WINDOW+:16];
        reg_lockable = 1'b1;
      end
      `LH_REG_METER_IVL: begin
        reg_rdata[23:0] = shadow_reg[CF_IVL+:24];
        reg_lockable = 1'b1;
      end
      `LH_REG_METER_BUDGET: begin
        reg_rdata[15:0] = shadow_reg[CF_BUDGET+:16];
        reg_lockable = 1'b1;
      end
      `LH_REG_RH_STATUS: begin
        reg_rdata[0] = fail_closed_reg;
        reg_rdata[1] = refused_reg;
        reg_rdata[7:4] = throttled_reg;
        reg_read_only = 1'b1;
      end
      `LH_REG_RH_INJECT: reg_lockable = 1'b1;
      `LH_REG_RH_MIT_COUNT, `LH_REG_RH_MIT_SAMPLE, `LH_REG_RH_MIT_ACTS, `LH_REG_RH_TO_HEAVY,
      `LH_REG_RH_HEAVY_WINDOWS, `LH_REG_RH_TO_LIGHT, `LH_REG_RH_ACT_STALLS, `LH_REG_RH_THROTTLES,
      `LH_REG_RH_PARITY_ERRS:
      reg_rdata = count_value[count_index*CNT_W+:CNT_W];
      default: reg_hit = 1'b0;
    endcase
  end

  // shadows
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_reg <= CF_RESET;
    end else begin
      if (write_cfg) begin
        shadow_reg[CF_RADIUS+:2] <= reg_wdata[1:0];
      end
      if (write_thresh) begin
        shadow_reg[CF_T+:13] <= reg_wdata[12:0];
        shadow_reg[CF_L+:13] <= reg_wdata[28:16];
      end
      if (write_prob) begin
        shadow_reg[CF_PROB+:16] <= reg_wdata[15:0];
      end
      if (write_seed) begin
        shadow_reg[CF_SEED+:32] <= reg_wdata;
      end
      if (write_window) begin
        shadow_reg[CF_WINDOW+:16] <= reg_wdata[15:0];
      end
      if (write_ivl) begin
        shadow_reg[CF_IVL+:24] <= reg_wdata[23:0];
      end
      if (write_budget) begin
        shadow_reg[CF_BUDGET+:16] <= reg_wdata[15:0];
      end
    end
  end

  // validity of the shadows, registered because of the multiply
  wire [12:0] shadow_t = shadow_reg[CF_T+:13];
  wire [12:0] shadow_l = shadow_reg[CF_L+:13];
  wire [1:0] shadow_radius = shadow_reg[CF_RADIUS+:2];
  wire [15:0] shadow_prob = shadow_reg[CF_PROB+:16];
  wire [28:0] prob_t = {13'd0, shadow_prob} * {16'd0, shadow_t};
  wire shadow_valid = (shadow_t >= T_MIN)
      && (shadow_l != 13'd0)
      && (shadow_l <= {1'b0, shadow_t[12:1]})
      && ((shadow_radius == 2'd1) || (shadow_radius == 2'd2))
      && (prob_t >= PROB_T_MIN)
      && (shadow_prob <= PROB_MAX)
      && (shadow_reg[CF_SEED+:32] != 32'd0)
      && (shadow_reg[CF_WINDOW+:16] >= REFS_MIN)
      && (shadow_reg[CF_IVL+:24] >= IVL_MIN);

  // an accepted apply that weakens the tables' meaning restarts them in heavy mode
  wire shadow_weaker = (shadow_t < active_reg[CF_T+:13])
      || (shadow_radius > active_reg[CF_RADIUS+:2])
      || (shadow_reg[CF_WINDOW+:16] != active_reg[CF_WINDOW+:16]);

  reg valid_reg;
  reg weaker_reg;
  reg apply_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b1;
      weaker_reg <= 1'b0;
      apply_reg <= 1'b0;
    end else begin
      valid_reg <= shadow_valid;
      weaker_reg <= shadow_weaker;
      apply_reg <= apply;
    end
  end

  // apply in the cycle after the write, active from the next
  wire accept = apply_reg & valid_reg;
  wire refuse = apply_reg & ~valid_reg;
  wire inject_cfg = write_inject & reg_wdata[0];
  wire parity_error = (^active_reg) ^ parity_reg;
  reg parity_error_reg;
  wire parity_found = parity_error & ~parity_error_reg;

  reg load_reg;
  reg clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= CF_RESET;
      parity_reg <= ^CF_RESET;
      parity_error_reg <= 1'b0;
      fail_closed_reg <= 1'b0;
      refused_reg <= 1'b0;
      load_reg <= 1'b0;
      clear_reg <= 1'b0;
    end else begin
      if (accept) begin
        active_reg <= shadow_reg;
        parity_reg <= ^shadow_reg;
      end else if (inject_cfg) begin
        parity_reg <= ~parity_reg;
      end
      parity_error_reg <= parity_error & ~accept;
      if (accept) begin
        fail_closed_reg <= 1'b0;
        refused_reg <= 1'b0;
      end else if (refuse || parity_found) begin
        fail_closed_reg <= 1'b1;
        refused_reg <= refused_reg | refuse;
      end
      load_reg <= accept;
      clear_reg <= refuse | (accept & weaker_reg) | parity_found | map_geometry_changed | fgr_changed;
    end
  end

  // error injection into the tracker words
  reg [SUBCH-1:0] inject_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_word_reg <= {SUBCH{1'b0}};
    end else begin
      inject_word_reg <= {SUBCH{write_inject}} & reg_wdata[1+:SUBCH];
    end
  end

  // metering interval and per-port charges
  wire [23:0] meter_ivl = active_reg[CF_IVL+:24];
  wire [15:0] meter_budget = active_reg[CF_BUDGET+:16];
  reg [23:0] meter_timer_reg;
  reg [CHARGE_W-1:0] charge_reg[0:PORTS-1];
  reg [CHARGE_W-1:0] charge_next[0:PORTS-1];
  reg [PORTS-1:0] throttled_next;
  reg [PORTS-1:0] throttle_enter;
  reg [1:0] charge_add;
  wire interval_end = (meter_timer_reg >= meter_ivl - 24'd1);

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      charge_add = 2'd0;
      for (s = 0; s < SUBCH; s = s + 1) begin
        if (charge_valid[s] && (charge_port[s*2+:2] == p[1:0])) begin
          charge_add = charge_add + 2'd1;
        end
      end
      charge_next[p] = charge_reg[p] + {{(CHARGE_W - 2) {1'b0}}, charge_add};
      if (charge_next[p] < charge_reg[p]) begin
        charge_next[p] = {CHARGE_W{1'b1}};
      end
      throttled_next[p] = ~interval_end & (throttled_reg[p] |
          ((meter_budget != 16'd0) & (charge_next[p] > {1'b0, meter_budget})));
      throttle_enter[p] = throttled_next[p] & ~throttled_reg[p];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      meter_timer_reg <= 24'd0;
      throttled_reg <= {PORTS{1'b0}};
      for (p = 0; p < PORTS; p = p + 1) begin
        charge_reg[p] <= {CHARGE_W{1'b0}};
      end
    end else begin
      meter_timer_reg <= interval_end ? 24'd0 : meter_timer_reg + 24'd1;
      throttled_reg <= throttled_next;
      for (p = 0; p < PORTS; p = p + 1) begin
        charge_reg[p] <= interval_end ? {CHARGE_W{1'b0}} : charge_next[p];
      end
    end
  end

  // telemetry counters, both subchannels summed
  reg [CNT_N*INC_W-1:0] count_add;

  function [INC_W-1:0] ones;
    input [PORTS-1:0] events;
    integer i;
    begin
      ones = {INC_W{1'b0}};
      for (i = 0; i < PORTS; i = i + 1) begin
        ones = ones + {{(INC_W - 1) {1'b0}}, events[i]};
      end
    end
  endfunction

  always @(*) begin
    count_add = {CNT_N * INC_W{1'b0}};
    count_add[CNT_MIT_COUNT*INC_W+:INC_W] = ones({{(PORTS - SUBCH) {1'b0}}, ev_mit_count});
    count_add[CNT_MIT_SAMPLE*INC_W+:INC_W] = ones({{(PORTS - SUBCH) {1'b0}}, ev_mit_sample});
    count_add[CNT_MIT_ACTS*INC_W+:INC_W] = ones({{(PORTS - SUBCH) {1'b0}}, charge_valid});
    count_add[CNT_TO_HEAVY*INC_W+:INC_W] = ones({{(PORTS - SUBCH) {1'b0}}, ev_to_heavy});
    count_add[CNT_HEAVY_WINDOWS*INC_W+:INC_W] = ones({{(PORTS - SUBCH) {1'b0}}, ev_heavy_window});
    count_add[CNT_TO_LIGHT*INC_W+:INC_W] = ones({{(PORTS - SUBCH) {1'b0}}, ev_to_light});
    count_add[CNT_ACT_STALLS*INC_W+:INC_W] = ones({{(PORTS - SUBCH) {1'b0}}, ev_stall});
    count_add[CNT_THROTTLES*INC_W+:INC_W] = ones(throttle_enter);
    count_add[CNT_PARITY_ERRS*INC_W+:INC_W] = ones({{(PORTS - SUBCH) {1'b0}}, ev_parity_err});
  end

  genvar c;
  generate
    for (c = 0; c < CNT_N; c = c + 1) begin : g_counter
      localparam [3:0] INDEX = c;
      reg [CNT_W-1:0] count_reg;
      wire [INC_W-1:0] add = count_add[c*INC_W+:INC_W];
      wire [CNT_W:0] sum = {1'b0, count_reg} + {{(CNT_W - INC_W + 1) {1'b0}}, add};
      wire clear = write_counter && (count_index == INDEX);

      // a clear and events in one cycle leave the count of those events
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {CNT_W{1'b0}};
        end else if (clear) begin
          count_reg <= {{(CNT_W - INC_W) {1'b0}}, add};
        end else if (sum[CNT_W]) begin
          count_reg <= {CNT_W{1'b1}};
        end else begin
          count_reg <= sum[CNT_W-1:0];
        end
      end

      assign count_value[c*CNT_W+:CNT_W] = count_reg;
    end
  endgenerate

  // active configuration
  assign cfg_radius = active_reg[CF_RADIUS+:2];
  assign cfg_t = active_reg[CF_T+:13];
  assign cfg_l = active_reg[CF_L+:13];
  assign cfg_prob = active_reg[CF_PROB+:16];
  assign cfg_seed = active_reg[CF_SEED+:32];
  assign cfg_window = active_reg[CF_WINDOW+:16];
  assign lfsr_load = load_reg;
  assign fail_closed = fail_closed_reg;
  assign clear_all = clear_reg;
  assign inject_parity = inject_word_reg;
  assign throttle = throttled_reg;
  assign apply_refused = refuse;

  // irq bits 8 to 11
  assign irq_set[0] = |ev_to_heavy;
  assign irq_set[1] = refuse | parity_found;
  assign irq_set[2] = |ev_parity_err;
  assign irq_set[3] = |throttle_enter;

endmodule
