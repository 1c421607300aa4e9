`include "lh_defs.vh"

`ifndef LH_SWEEP_REFS
`define LH_SWEEP_REFS 8192
`endif

module lh_ref #(
    // refreshes per bank index in one sweep of the device in normal mode, doubled in fgr mode
    parameter SWEEP_REFS = `LH_SWEEP_REFS
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   run,
    input  wire [            1:0] rate,
    input  wire [           15:0] cfg_t_refi,
    input  wire [           15:0] cfg_t_refi2,
    input  wire                   cfg_ref_fgr,
    input  wire                   cfg_ref_sb_en,
    input  wire [            3:0] cfg_ref_postpone,
    input  wire [            3:0] cfg_ref_pullin,
    output wire [  `LH_RANKS-1:0] ref_due,
    output wire [  `LH_RANKS-1:0] ref_urgent,
    output wire [  `LH_RANKS-1:0] ref_pull_ok,
    output wire [  `LH_RANKS-1:0] ref_sb,
    output wire [2*`LH_RANKS-1:0] ref_sb_bank,
    input  wire [  `LH_RANKS-1:0] ref_issue,
    output wire [  `LH_RANKS-1:0] window_tick
);

  localparam INTERVAL_W = 16;
  localparam BOUND_W = 4;
  localparam BALANCE_W = 6;
  localparam INDEX_W = 2;
  localparam INDEXES = 4;
  localparam COUNT_W = $clog2(2 * SWEEP_REFS);

  localparam signed [BALANCE_W-1:0] BALANCE_MAX = {1'b0, {(BALANCE_W - 1) {1'b1}}};
  localparam [COUNT_W-1:0] LAST_NORMAL = SWEEP_REFS - 1;
  localparam [COUNT_W-1:0] LAST_FGR = 2 * SWEEP_REFS - 1;
  localparam [INDEX_W-1:0] LAST_INDEX = {INDEX_W{1'b1}};

  // interval scaled by the temperature rate
  reg  [INTERVAL_W-1:0] interval_reg;
  reg  [INTERVAL_W-1:0] interval_next;
  reg  [INTERVAL_W-1:0] timer_reg;
  reg  [INTERVAL_W-1:0] timer_next;
  reg                   interval_end;
  wire [INTERVAL_W-1:0] interval_base;
  wire                  sb_mode;
  wire [   COUNT_W-1:0] count_last;

  assign interval_base = cfg_ref_fgr ? cfg_t_refi2 : cfg_t_refi;
  assign sb_mode = cfg_ref_fgr && cfg_ref_sb_en;
  assign count_last = cfg_ref_fgr ? LAST_FGR : LAST_NORMAL;

  always @(*) begin
    case (rate)
      2'd0: interval_next = interval_base;
      2'd1: interval_next = {1'b0, interval_base[INTERVAL_W-1:1]};
      default: interval_next = {2'b00, interval_base[INTERVAL_W-1:2]};
    endcase
  end

  always @(*) begin
    interval_end = run && (timer_reg == interval_reg - 1'b1);
    if (!run || interval_end) begin
      timer_next = {INTERVAL_W{1'b0}};
    end else begin
      timer_next = timer_reg + 1'b1;
    end
  end

  // a new rate or mode takes effect from the next interval
  always @(posedge clk) begin
    if (!rst_n) begin
      interval_reg <= {INTERVAL_W{1'b0}};
      timer_reg    <= {INTERVAL_W{1'b0}};
    end else begin
      if (!run || interval_end) begin
        interval_reg <= interval_next;
      end
      timer_reg <= timer_next;
    end
  end

  // per-rank credit, bank index and sweep count
  genvar r;
  genvar b;
  generate
    for (r = 0; r < `LH_RANKS; r = r + 1) begin : g_rank
      reg signed  [BALANCE_W-1:0] balance_reg;
      reg signed  [BALANCE_W-1:0] balance_next;
      reg         [  INDEX_W-1:0] sb_bank_reg;
      reg         [  INDEX_W-1:0] sb_bank_next;
      reg         [  INDEXES-1:0] swept_reg;
      reg         [  INDEXES-1:0] swept_next;
      reg                         window_tick_reg;
      reg                         window_tick_next;
      wire        [  INDEXES-1:0] index_refreshed;
      wire        [  INDEXES-1:0] index_wrapped;
      wire                        refresh_done;
      wire signed [BALANCE_W-1:0] postpone;
      wire signed [BALANCE_W-1:0] pullin;

      assign postpone = $signed({{(BALANCE_W - BOUND_W) {1'b0}}, cfg_ref_postpone});
      assign pullin = $signed({{(BALANCE_W - BOUND_W) {1'b0}}, cfg_ref_pullin});

      // the fourth REFSB of a set counts as the refresh
      assign refresh_done = ref_issue[r] && (!sb_mode || (sb_bank_reg == LAST_INDEX));

      always @(*) begin
        balance_next = balance_reg;
        if (!run) begin
          balance_next = {BALANCE_W{1'b0}};
        end else if (interval_end && !refresh_done) begin
          if (balance_reg != BALANCE_MAX) begin
            balance_next = balance_reg + 1'b1;
          end
        end else if (!interval_end && refresh_done) begin
          balance_next = balance_reg - 1'b1;
        end

        sb_bank_next = sb_bank_reg;
        if (!run) begin
          sb_bank_next = {INDEX_W{1'b0}};
        end else if (ref_issue[r]) begin
          sb_bank_next = sb_mode ? sb_bank_reg + 1'b1 : {INDEX_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          balance_reg <= {BALANCE_W{1'b0}};
          sb_bank_reg <= {INDEX_W{1'b0}};
        end else begin
          balance_reg <= balance_next;
          sb_bank_reg <= sb_bank_next;
        end
      end

      assign ref_due[r] = run && (balance_reg > $signed({BALANCE_W{1'b0}}));
      assign ref_urgent[r] = run && (balance_reg >= postpone);
      assign ref_pull_ok[r] = run && (balance_reg > -pullin);
      assign ref_sb[r] = sb_mode;
      assign ref_sb_bank[r*INDEX_W+:INDEX_W] = sb_mode ? sb_bank_reg : {INDEX_W{1'b0}};

      // refreshes received by each bank index, wrapping once per sweep
      for (b = 0; b < INDEXES; b = b + 1) begin : g_index
        reg [COUNT_W-1:0] count_reg;

        assign index_refreshed[b] = ref_issue[r] && (!sb_mode || (sb_bank_reg == b));
        assign index_wrapped[b]   = index_refreshed[b] && (count_reg >= count_last);

        always @(posedge clk) begin
          if (!rst_n || !run) begin
            count_reg <= {COUNT_W{1'b0}};
          end else if (index_wrapped[b]) begin
            count_reg <= {COUNT_W{1'b0}};
          end else if (index_refreshed[b]) begin
            count_reg <= count_reg + 1'b1;
          end
        end
      end

      // a window ends once every bank index has wrapped
      always @(*) begin
        window_tick_next = run && ((swept_reg | index_wrapped) == {INDEXES{1'b1}});
        if (!run || window_tick_next) begin
          swept_next = {INDEXES{1'b0}};
        end else begin
          swept_next = swept_reg | index_wrapped;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          swept_reg       <= {INDEXES{1'b0}};
          window_tick_reg <= 1'b0;
        end else begin
          swept_reg       <= swept_next;
          window_tick_reg <= window_tick_next;
        end
      end

      assign window_tick[r] = window_tick_reg;
    end
  endgenerate

endmodule
