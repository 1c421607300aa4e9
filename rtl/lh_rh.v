`include "lh_defs.vh"

module lh_rh #(
    parameter RANKS = `LH_RANKS,
    parameter BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2,
    parameter SB_W = `LH_SB_W,
    parameter ROW_W = `LH_ROW_W,
    parameter ENTRIES = 24,
    parameter TAG_W = 14,
    parameter COUNT_W = 13
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [           4:0] cfg_row_bits,
    input  wire [   COUNT_W-1:0] cfg_rh_t,
    input  wire [   COUNT_W-1:0] cfg_rh_l,
    input  wire [          15:0] cfg_rh_prob,
    input  wire [          31:0] cfg_rh_seed,
    input  wire                  lfsr_load,
    input  wire                  fail_closed,
    input  wire                  clear_all,
    input  wire [     RANKS-1:0] window_tick,
    input  wire                  inject_parity,
    input  wire                  act_valid,
    input  wire [ `LH_A_W-1:0]   act_addr,
    input  wire                  act_mit,
    input  wire [           1:0] act_port,
    output wire                  trig_valid,
    output wire [BANK_IDX_W-1:0] trig_bank,
    output wire [     ROW_W-1:0] trig_row,
    output wire                  trig_widen,
    output wire                  trig_sample,
    output wire [           1:0] trig_port,
    output wire                  ev_to_heavy,
    output wire                  ev_heavy_window,
    output wire                  ev_to_light,
    output wire                  ev_parity_err,
    output wire                  idle
);

  localparam RANK_W = (RANKS > 1) ? 1 : 0;
  localparam SB_IDX_W = BANK_IDX_W + SB_W;
  localparam SUBBANKS = 1 << SB_IDX_W;
  localparam WORD_W = ENTRIES * (TAG_W + COUNT_W + 1) + COUNT_W + 3;
  localparam W_PARITY = WORD_W - 1;
  localparam PROB_W = 16;
  localparam LFSR_W = 32;

  localparam [PROB_W-1:0] PROB_DEFAULT = 16'h0800;

  localparam [1:0] MODE_LIGHT = 2'd0;

  localparam [1:0] STATE_WORD = 2'd0;
  localparam [1:0] STATE_FRESH_LIGHT = 2'd1;
  localparam [1:0] STATE_FRESH_HEAVY = 2'd2;

  localparam [1:0] AGE_MAX = 2'd2;

  // stage A: sub-bank index and ram read
  wire [  SB_IDX_W-1:0] a_sb;
  wire [BANK_IDX_W-1:0] a_bank;
  wire [`LH_BGF_W+`LH_BANK_W-1:0] a_bank_wide;

  assign a_bank_wide = {act_addr[`LH_A_BG+:`LH_BGF_W], act_addr[`LH_A_BANK+:`LH_BANK_W]};

  generate
    if (RANKS > 1) begin : g_two_ranks
      assign a_bank = {act_addr[`LH_A_RANK], a_bank_wide[BANK_IDX_W-2:0]};
    end else begin : g_one_rank
      assign a_bank = a_bank_wide[BANK_IDX_W-1:0];
    end
  endgenerate

  assign a_sb = {a_bank, act_addr[`LH_A_SB+:SB_W]};

  // the tag is the row's low TAG_W bits whatever ROW_BITS is, because for short rows the
  // sub-bank bits fall inside it and are equal for every row of the sub-bank
  wire inputs_unused;

  assign inputs_unused = ^{cfg_row_bits, act_addr, a_bank_wide};

  wire [WORD_W-1:0] ram_rd_data;
  wire              ram_wr_en;
  wire [WORD_W-1:0] ram_wr_data;

  reg               b_valid_reg;
  reg [SB_IDX_W-1:0] b_sb_reg;
  reg [ROW_W-1:0]   b_row_reg;
  reg               b_mit_reg;
  reg [1:0]         b_port_reg;

  reg               c_valid_reg;
  reg [SB_IDX_W-1:0] c_sb_reg;
  reg [ROW_W-1:0]   c_row_reg;
  reg               c_mit_reg;
  reg [1:0]         c_port_reg;
  reg [WORD_W-1:0]  c_word_reg;
  reg               c_check_reg;
  reg               c_fwd_reg;

  reg               d_valid_reg;
  reg [SB_IDX_W-1:0] d_sb_reg;
  reg [ROW_W-1:0]   d_row_reg;
  reg               d_mit_reg;
  reg [1:0]         d_port_reg;
  reg [WORD_W-1:0]  d_word_reg;
  reg               d_trig_reg;
  reg               d_sample_reg;
  reg               d_to_heavy_reg;
  reg               d_heavy_window_reg;
  reg               d_to_light_reg;
  reg               d_parity_err_reg;

  reg               e_valid_reg;
  reg [SB_IDX_W-1:0] e_sb_reg;
  reg [WORD_W-1:0]  e_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= act_valid;
    end
  end

  always @(posedge clk) begin
    if (act_valid) begin
      b_sb_reg   <= a_sb;
      b_row_reg  <= act_addr[`LH_A_ROW+:ROW_W];
      b_mit_reg  <= act_mit;
      b_port_reg <= act_port;
    end
  end

  // stage B: ram data or a forwarded word
  wire              fwd_d_to_b;
  wire              fwd_e_to_b;
  wire [WORD_W-1:0] b_word;

  assign fwd_d_to_b = d_valid_reg && (d_sb_reg == b_sb_reg);
  assign fwd_e_to_b = e_valid_reg && (e_sb_reg == b_sb_reg);
  assign b_word = fwd_d_to_b ? d_word_reg : (fwd_e_to_b ? e_word_reg : ram_rd_data);

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg) begin
      c_sb_reg    <= b_sb_reg;
      c_row_reg   <= b_row_reg;
      c_mit_reg   <= b_mit_reg;
      c_port_reg  <= b_port_reg;
      c_word_reg  <= b_word;
      c_check_reg <= !fwd_d_to_b && !fwd_e_to_b;
      c_fwd_reg   <= c_valid_reg && (c_sb_reg == b_sb_reg);
    end
  end

  // stage C: per-sub-bank state and age, with the D to C match decoded a cycle early
  wire              fwd_d_to_c;
  wire [WORD_W-1:0] c_word;
  wire              c_check;
  wire [2*SUBBANKS-1:0] state_all;
  wire [2*SUBBANKS-1:0] age_all;
  wire [1:0]        c_state;
  wire [1:0]        c_age;

  assign fwd_d_to_c = c_fwd_reg;
  assign c_word = fwd_d_to_c ? d_word_reg : c_word_reg;
  assign c_check = c_check_reg && !fwd_d_to_c;
  assign c_state = state_all[2*c_sb_reg+:2];
  assign c_age = age_all[2*c_sb_reg+:2];

  genvar k;
  generate
    for (k = 0; k < SUBBANKS; k = k + 1) begin : g_subbank
      localparam [SB_IDX_W-1:0] INDEX = k;
      localparam RANK = (RANKS > 1) ? (k >> (SB_IDX_W - RANK_W)) : 0;

      reg  [1:0] state_reg;
      reg  [1:0] state_next;
      reg  [1:0] age_reg;
      reg  [1:0] age_next;
      wire       tick;
      wire       touched;

      assign tick = window_tick[RANK];
      assign touched = c_valid_reg && (c_sb_reg == INDEX);

      // a clear wins over the update of this cycle, and the age of a touch restarts from the tick
      always @(*) begin
        state_next = state_reg;
        age_next   = age_reg;
        if (clear_all) begin
          state_next = STATE_FRESH_HEAVY;
          age_next   = 2'd0;
        end else if (touched) begin
          state_next = STATE_WORD;
          age_next   = tick ? 2'd1 : 2'd0;
        end else if (tick && (age_reg != AGE_MAX)) begin
          age_next = age_reg + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg <= STATE_FRESH_LIGHT;
          age_reg   <= 2'd0;
        end else begin
          state_reg <= state_next;
          age_reg   <= age_next;
        end
      end

      assign state_all[2*k+:2] = state_reg;
      assign age_all[2*k+:2]   = age_reg;
    end
  endgenerate

  // stage C: table update
  wire [WORD_W-1:0] c_word_next;
  wire [1:0]        c_mode_next;
  wire              c_count_trig;
  wire              c_to_heavy;
  wire              c_heavy_window;
  wire              c_to_light;
  wire              c_parity_err;

  lh_rh_update #(
      .ENTRIES(ENTRIES),
      .TAG_W(TAG_W),
      .COUNT_W(COUNT_W),
      .WORD_W(WORD_W)
  ) u_update (
      .word(c_word),
      .ram_word(c_word_reg),
      .check(c_check),
      .state(c_state),
      .age(c_age),
      .tag(c_row_reg[TAG_W-1:0]),
      .cfg_rh_t(cfg_rh_t),
      .cfg_rh_l(cfg_rh_l),
      .word_next(c_word_next),
      .mode_next(c_mode_next),
      .count_trig(c_count_trig),
      .ev_to_heavy(c_to_heavy),
      .ev_heavy_window(c_heavy_window),
      .ev_to_light(c_to_light),
      .ev_parity_err(c_parity_err)
  );

  // stage C: sampling, the load is seen by an act in the same cycle
  reg  [LFSR_W-1:0] lfsr_reg;
  reg  [LFSR_W-1:0] lfsr_next;
  reg               seed_pending_reg;
  wire [LFSR_W-1:0] lfsr_state;
  wire [LFSR_W-1:0] lfsr_advanced;
  wire [PROB_W-1:0] prob;
  wire              sampled;

  assign lfsr_state = (lfsr_load || seed_pending_reg) ? cfg_rh_seed : lfsr_reg;

  lh_rh_lfsr u_lfsr (
      .state(lfsr_state),
      .state_next(lfsr_advanced)
  );

  always @(*) begin
    lfsr_next = c_valid_reg ? lfsr_advanced : lfsr_state;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg         <= {LFSR_W{1'b0}};
      seed_pending_reg <= 1'b1;
    end else begin
      lfsr_reg         <= lfsr_next;
      seed_pending_reg <= 1'b0;
    end
  end

  assign prob = fail_closed ? PROB_DEFAULT : cfg_rh_prob;
  assign sampled = !c_mit_reg && (fail_closed || (c_mode_next != MODE_LIGHT)) &&
      (lfsr_state[PROB_W-1:0] < prob);

  // stage D: write back and trigger
  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg        <= 1'b0;
      d_trig_reg         <= 1'b0;
      d_sample_reg       <= 1'b0;
      d_to_heavy_reg     <= 1'b0;
      d_heavy_window_reg <= 1'b0;
      d_to_light_reg     <= 1'b0;
      d_parity_err_reg   <= 1'b0;
      d_sb_reg           <= {SB_IDX_W{1'b0}};
      d_row_reg          <= {ROW_W{1'b0}};
      d_mit_reg          <= 1'b0;
      d_port_reg         <= 2'd0;
    end else begin
      d_valid_reg        <= c_valid_reg;
      d_trig_reg         <= c_valid_reg && (c_count_trig || sampled);
      d_sample_reg       <= c_valid_reg && sampled && !c_count_trig;
      d_to_heavy_reg     <= c_valid_reg && c_to_heavy;
      d_heavy_window_reg <= c_valid_reg && c_heavy_window;
      d_to_light_reg     <= c_valid_reg && c_to_light;
      d_parity_err_reg   <= c_valid_reg && c_parity_err;
      if (c_valid_reg) begin
        d_sb_reg   <= c_sb_reg;
        d_row_reg  <= c_row_reg;
        d_mit_reg  <= c_mit_reg;
        d_port_reg <= c_port_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (c_valid_reg) begin
      d_word_reg <= c_word_next;
    end
  end

  // parity injection lands on the ram copy only
  reg inject_pending_reg;
  reg inject_pending_next;

  always @(*) begin
    inject_pending_next = inject_pending_reg;
    if (inject_parity) begin
      inject_pending_next = 1'b1;
    end else if (d_valid_reg) begin
      inject_pending_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inject_pending_reg <= 1'b0;
    end else begin
      inject_pending_reg <= inject_pending_next;
    end
  end

  assign ram_wr_en = d_valid_reg;
  assign ram_wr_data = {d_word_reg[W_PARITY] ^ inject_pending_reg, d_word_reg[W_PARITY-1:0]};

  // stage E: copy of the word written last cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= d_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (d_valid_reg) begin
      e_sb_reg   <= d_sb_reg;
      e_word_reg <= d_word_reg;
    end
  end

  lh_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(SUBBANKS),
      .ADDR_W(SB_IDX_W),
      .MASK_GRAN(WORD_W)
  ) u_ram (
      .clk(clk),
      .wr_en(ram_wr_en),
      .wr_addr(d_sb_reg),
      .wr_data(ram_wr_data),
      .wr_mask(1'b1),
      .rd_en(act_valid),
      .rd_addr(a_sb),
      .rd_data(ram_rd_data)
  );

  // outputs
  assign trig_valid = d_trig_reg;
  assign trig_bank = d_sb_reg[SB_IDX_W-1:SB_W];
  assign trig_row = d_row_reg;
  assign trig_widen = d_mit_reg;
  assign trig_sample = d_sample_reg;
  assign trig_port = d_port_reg;
  assign ev_to_heavy = d_to_heavy_reg;
  assign ev_heavy_window = d_heavy_window_reg;
  assign ev_to_light = d_to_light_reg;
  assign ev_parity_err = d_parity_err_reg;
  assign idle = !act_valid && !b_valid_reg && !c_valid_reg && !d_valid_reg;

endmodule
