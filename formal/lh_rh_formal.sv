`include "lh_defs.vh"

module lh_rh_formal (
    input wire       clk,
    input wire       act_valid,
    input wire       act_sb,
    input wire       act_bank,
    input wire [3:0] act_row,
    input wire       act_mit,
    input wire [1:0] act_port,
    input wire [3:0] cfg_l,
    input wire [15:0] cfg_prob,
    input wire [31:0] cfg_seed,
    input wire       fail_closed,
    input wire       clear_all,
    input wire       window_tick,
    input wire       inject_parity,
    input wire [1:0] watch_index_in,
    input wire [3:0] watch_row_in
);

  localparam ENTRIES = 4;
  localparam TAG_W = 4;
  localparam COUNT_W = 4;
  localparam ROW_W = 4;
  localparam ENTRY_W = TAG_W + COUNT_W + 1;
  localparam WORD_W = ENTRIES * ENTRY_W + COUNT_W + 3;
  localparam W_S = ENTRIES * ENTRY_W;
  localparam W_MODE = W_S + COUNT_W;
  localparam [COUNT_W-1:0] T = 4'd8;

  localparam [1:0] LIGHT = 2'd0;
  localparam [1:0] HEAVY = 2'd1;
  localparam [1:0] OVERLAP = 2'd2;
  localparam [1:0] STATE_WORD = 2'd0;
  localparam [1:0] STATE_FRESH_LIGHT = 2'd1;
  localparam [1:0] STATE_FRESH_HEAVY = 2'd2;

  reg rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // environment
  always @* begin
    assume (cfg_l >= 4'd1 && cfg_l <= T / 2);
  end

  // two sub-banks of bank 0, or all four sub-banks of banks 0 and 1 with BOTH_BANKS
`ifdef BOTH_BANKS
  wire [1:0] act_index = {act_bank, act_sb};
`else
  wire [1:0] act_index = {1'b0, act_sb};
`endif
  reg [`LH_A_W-1:0] act_addr;

  always @* begin
    act_addr = {`LH_A_W{1'b0}};
    act_addr[`LH_A_SB] = act_sb;
    act_addr[`LH_A_BANK] = act_index[1];
    act_addr[`LH_A_ROW+:ROW_W] = act_row;
  end

  wire                trig_valid;
  wire                trig_bank;
  wire [   ROW_W-1:0] trig_row;
  wire                trig_widen;
  wire                trig_sample;
  wire [         1:0] trig_port;
  wire                ev_to_heavy;
  wire                ev_heavy_window;
  wire                ev_to_light;
  wire                ev_parity_err;
  wire                idle;

  // the seed is loaded in every cycle, so the sample decision is free
  lh_rh #(
      .RANKS(1),
      .BANK_IDX_W(1),
      .SB_W(1),
      .ROW_W(ROW_W),
      .ENTRIES(ENTRIES),
      .TAG_W(TAG_W),
      .COUNT_W(COUNT_W)
  ) u_rh (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_row_bits(5'd5),
      .cfg_rh_t(T),
      .cfg_rh_l(cfg_l),
      .cfg_rh_prob(cfg_prob),
      .cfg_rh_seed(cfg_seed),
      .lfsr_load(1'b1),
      .fail_closed(fail_closed),
      .clear_all(clear_all),
      .window_tick(window_tick),
      .inject_parity(inject_parity),
      .act_valid(act_valid),
      .act_addr(act_addr),
      .act_mit(act_mit),
      .act_port(act_port),
      .trig_valid(trig_valid),
      .trig_bank(trig_bank),
      .trig_row(trig_row),
      .trig_widen(trig_widen),
      .trig_sample(trig_sample),
      .trig_port(trig_port),
      .ev_to_heavy(ev_to_heavy),
      .ev_heavy_window(ev_heavy_window),
      .ev_to_light(ev_to_light),
      .ev_parity_err(ev_parity_err),
      .idle(idle)
  );

  // watched row, any row of the driven sub-banks, taken in reset and held
  reg [1:0] watch_index;
  reg [ROW_W-1:0] watch_row;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_index <= watch_index_in;
      watch_row   <= watch_row_in;
    end
  end

`ifndef BOTH_BANKS
  always @* begin
    assume (!watch_index[1]);
  end
`endif

  // an ACT updates its table UPDATE_DELAY cycles after it is presented
  localparam UPDATE_DELAY = 2;

  reg [UPDATE_DELAY-1:0] valid_hist;
  reg [1:0] index_hist[0:UPDATE_DELAY-1];
  reg [3:0] row_hist  [0:UPDATE_DELAY-1];
  integer h;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_hist <= {UPDATE_DELAY{1'b0}};
    end else begin
      valid_hist <= {valid_hist[UPDATE_DELAY-2:0], act_valid};
    end
    index_hist[0] <= act_index;
    row_hist[0] <= act_row;
    for (h = 1; h < UPDATE_DELAY; h = h + 1) begin
      index_hist[h] <= index_hist[h-1];
      row_hist[h] <= row_hist[h-1];
    end
  end

  wire update_valid = valid_hist[UPDATE_DELAY-1];
  wire [1:0] update_index = index_hist[UPDATE_DELAY-1];
  wire [3:0] update_row = row_hist[UPDATE_DELAY-1];

  wire watch_update = update_valid && (update_index == watch_index);
  wire watch_act = watch_update && (update_row == watch_row);
  wire count_trig = u_rh.c_valid_reg && u_rh.c_count_trig;

  // ACTs to the watched row since its last count trigger, in this window and the one before
  reg [3:0] acts_reg;
  reg [3:0] acts_prev_reg;
  reg [3:0] acts_after;

  always @* begin
    acts_after = acts_reg;
    if (watch_act) begin
      acts_after = (acts_reg == 4'hf) ? acts_reg : acts_reg + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      acts_reg      <= 4'd0;
      acts_prev_reg <= 4'd0;
    end else if (watch_act && count_trig) begin
      acts_reg      <= 4'd0;
      acts_prev_reg <= 4'd0;
    end else if (window_tick) begin
      acts_reg      <= 4'd0;
      acts_prev_reg <= acts_after;
    end else begin
      acts_reg <= acts_after;
    end
  end

  // newest view of the watched sub-bank: the stage D word, else the ram word
  wire [WORD_W-1:0] ram_word = u_rh.u_ram.g_flops.mem_reg[watch_index];
  wire d_here = u_rh.d_valid_reg && (u_rh.d_sb_reg == watch_index);
  wire [WORD_W-1:0] newest = d_here ? u_rh.d_word_reg : ram_word;
  wire [1:0] state = u_rh.state_all[2*watch_index+:2];
  wire [1:0] age = u_rh.age_all[2*watch_index+:2];
  wire [1:0] word_mode = newest[W_MODE+:2];
  wire [COUNT_W-1:0] spill = newest[W_S+:COUNT_W];

  // expected state of the watched sub-bank, from its own ACTs, boundaries and clears. Only a
  // parity error is taken from the tracker's check, and a_parity_injected limits it to injections.
  reg [1:0] exp_state_reg;
  reg [1:0] exp_age_reg;
  reg [1:0] exp_mode_reg;
  reg [COUNT_W-1:0] exp_spill_reg;
  reg [TAG_W-1:0] exp_tag_reg[0:ENTRIES-1];
  reg [COUNT_W-1:0] exp_count_reg[0:ENTRIES-1];

  reg [1:0] exp_state_next;
  reg [1:0] exp_age_next;
  reg [1:0] exp_mode_next;
  reg [COUNT_W-1:0] exp_spill_next;
  reg [TAG_W-1:0] exp_tag_next[0:ENTRIES-1];
  reg [COUNT_W-1:0] exp_count_next[0:ENTRIES-1];

  wire watch_parity_err = watch_update && u_rh.c_parity_err;

  reg [1:0] exp_base;
  reg [1:0] mode;
  reg [1:0] update_mode;
  reg update_fresh;
  reg update_hit;
  reg update_free;
  integer x;

  always @* begin
    if (exp_state_reg == STATE_WORD) exp_base = exp_mode_reg;
    else if (exp_state_reg == STATE_FRESH_LIGHT) exp_base = LIGHT;
    else exp_base = HEAVY;

    if (exp_age_reg == 2'd0) mode = exp_base;
    else if (exp_age_reg == 2'd1) mode = (exp_base == HEAVY) ? OVERLAP : LIGHT;
    else mode = LIGHT;

    exp_state_next = exp_state_reg;
    exp_age_next = exp_age_reg;
    exp_mode_next = exp_mode_reg;
    exp_spill_next = exp_spill_reg;
    for (x = 0; x < ENTRIES; x = x + 1) begin
      exp_tag_next[x] = exp_tag_reg[x];
      exp_count_next[x] = exp_count_reg[x];
    end

    // table update of an ACT to the watched sub-bank
    update_fresh = watch_parity_err || (exp_state_reg != STATE_WORD) || (exp_age_reg != 2'd0);
    update_mode = watch_parity_err ? HEAVY : mode;
    update_hit = 1'b0;
    update_free = 1'b0;
    if (watch_update) begin
      if (update_fresh) begin
        for (x = 0; x < ENTRIES; x = x + 1) exp_count_next[x] = {COUNT_W{1'b0}};
        exp_spill_next = {COUNT_W{1'b0}};
        exp_mode_next = update_mode;
      end else if (exp_spill_reg > cfg_l) begin
        exp_spill_next = cfg_l;
        exp_mode_next = HEAVY;
      end

      for (x = 0; x < ENTRIES; x = x + 1) begin
        if (!update_hit && (exp_count_next[x] != 0) && (exp_tag_next[x] == update_row)) begin
          update_hit = 1'b1;
          if ({1'b0, exp_count_next[x]} + 5'd1 + {1'b0, exp_spill_next} >= {1'b0, T}) begin
            exp_count_next[x] = {COUNT_W{1'b0}};
          end else begin
            exp_count_next[x] = exp_count_next[x] + 1'b1;
          end
        end
      end
      for (x = 0; x < ENTRIES; x = x + 1) begin
        if (!update_hit && !update_free && (exp_count_next[x] == 0)) begin
          update_free = 1'b1;
          exp_tag_next[x] = update_row;
          exp_count_next[x] = 1;
        end
      end
      if (!update_hit && !update_free) begin
        for (x = 0; x < ENTRIES; x = x + 1) exp_count_next[x] = exp_count_next[x] - 1'b1;
        if (exp_mode_next != HEAVY) begin
          exp_spill_next = exp_spill_next + 1'b1;
          if (exp_spill_next >= cfg_l) begin
            exp_spill_next = cfg_l;
            exp_mode_next = HEAVY;
          end
        end
      end
    end

    // a clear discards the update of its cycle, and a touch in a tick's cycle starts at age 1
    if (clear_all) begin
      exp_state_next = STATE_FRESH_HEAVY;
      exp_age_next = 2'd0;
    end else if (watch_update) begin
      exp_state_next = STATE_WORD;
      exp_age_next = window_tick ? 2'd1 : 2'd0;
    end else if (window_tick && (exp_age_reg != 2'd2)) begin
      exp_age_next = exp_age_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      exp_state_reg <= STATE_FRESH_LIGHT;
      exp_age_reg <= 2'd0;
      exp_mode_reg <= LIGHT;
      exp_spill_reg <= {COUNT_W{1'b0}};
      for (x = 0; x < ENTRIES; x = x + 1) begin
        exp_tag_reg[x] <= {TAG_W{1'b0}};
        exp_count_reg[x] <= {COUNT_W{1'b0}};
      end
    end else begin
      exp_state_reg <= exp_state_next;
      exp_age_reg <= exp_age_next;
      exp_mode_reg <= exp_mode_next;
      exp_spill_reg <= exp_spill_next;
      for (x = 0; x < ENTRIES; x = x + 1) begin
        exp_tag_reg[x] <= exp_tag_next[x];
        exp_count_reg[x] <= exp_count_next[x];
      end
    end
  end

  // injections seen, and the tracker's word against the expected one
  reg inject_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) inject_seen_reg <= 1'b0;
    else if (inject_parity) inject_seen_reg <= 1'b1;
  end

  // a word as the tracker writes it, with every parity even and a legal mode
  function automatic word_good(input [WORD_W-1:0] word);
    integer z;
    begin
      word_good = !(^word[WORD_W-1:W_S]) && (word[W_MODE+:2] != 2'd3);
      for (z = 0; z < ENTRIES; z = z + 1) begin
        if (^word[z*ENTRY_W+:ENTRY_W]) word_good = 1'b0;
      end
    end
  endfunction

  // words compared by mode, S, counts and live tags
  function automatic [WORD_W-1:0] word_fields(input [WORD_W-1:0] word);
    integer y;
    begin
      word_fields = {WORD_W{1'b0}};
      word_fields[W_MODE+:2] = word[W_MODE+:2];
      word_fields[W_S+:COUNT_W] = word[W_S+:COUNT_W];
      for (y = 0; y < ENTRIES; y = y + 1) begin
        word_fields[y*ENTRY_W+TAG_W+:COUNT_W] = word[y*ENTRY_W+TAG_W+:COUNT_W];
        if (word[y*ENTRY_W+TAG_W+:COUNT_W] != 0) word_fields[y*ENTRY_W+:TAG_W] = word[y*ENTRY_W+:TAG_W];
      end
    end
  endfunction

  reg [WORD_W-1:0] exp_word;
  integer y;

  always @* begin
    exp_word = {WORD_W{1'b0}};
    exp_word[W_MODE+:2] = exp_mode_reg;
    exp_word[W_S+:COUNT_W] = exp_spill_reg;
    for (y = 0; y < ENTRIES; y = y + 1) begin
      exp_word[y*ENTRY_W+TAG_W+:COUNT_W] = exp_count_reg[y];
      exp_word[y*ENTRY_W+:TAG_W] = exp_tag_reg[y];
    end
  end

  function automatic word_expected(input [WORD_W-1:0] word);
    begin
      word_expected = (word_fields(word) == word_fields(exp_word));
    end
  endfunction

  wire table_match = word_expected(newest);
  wire c_here = u_rh.c_valid_reg && (u_rh.c_sb_reg == watch_index);
  wire b_here = u_rh.b_valid_reg && (u_rh.b_sb_reg == watch_index);
  wire e_here = u_rh.e_valid_reg && (u_rh.e_sb_reg == watch_index);

  // count plus S of the watched row, or S when it has no entry
  reg [4:0] estimate;
  reg [2:0] holders;
  integer e;

  always @* begin
    estimate = {1'b0, spill};
    holders  = 3'd0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if ((newest[e*ENTRY_W+TAG_W+:COUNT_W] != 4'd0) && (newest[e*ENTRY_W+:TAG_W] == watch_row)) begin
        estimate = estimate + {1'b0, newest[e*ENTRY_W+TAG_W+:COUNT_W]};
        holders  = holders + 3'd1;
      end
    end
  end

  wire table_live = (exp_state_reg == STATE_WORD) && (exp_age_reg == 2'd0);
  wire counting = (mode == LIGHT) || (mode == OVERLAP);
  wire [4:0] acts_total = {1'b0, acts_reg} + {1'b0, acts_prev_reg};

  // protection
  a_protected :
  assert property (@(posedge clk) !rst_n || !counting || acts_reg < T);

  a_protected_two_windows :
  assert property (@(posedge clk) !rst_n || (mode != LIGHT) || acts_total < {T, 1'b0});

  // strengthening invariants
  a_counted :
  assert property (@(posedge clk) !rst_n || !(counting && table_live) || {1'b0, acts_reg} <= estimate);

  a_estimate_below_t :
  assert property (@(posedge clk) !rst_n || !(table_live && exp_mode_reg != HEAVY) || estimate < {1'b0, T});

  a_holders :
  assert property (@(posedge clk) !rst_n || (state != STATE_WORD) || holders <= 3'd1);

  // mode changes
  a_state_expected :
  assert property (@(posedge clk) !rst_n || (state == exp_state_reg && age == exp_age_reg));

  a_word_expected :
  assert property (@(posedge clk) !rst_n || (exp_state_reg != STATE_WORD) || table_match);

  // words on their way to stage C hold the expected word unless a newer one is forwarded
  a_e_expected :
  assert property (@(posedge clk) !rst_n || (exp_state_reg != STATE_WORD) || !e_here || d_here ||
                   word_expected(u_rh.e_word_reg));

  a_b_expected :
  assert property (@(posedge clk) !rst_n || (exp_state_reg != STATE_WORD) || !b_here || c_here ||
                   u_rh.fwd_d_to_b || u_rh.fwd_e_to_b || word_expected(u_rh.ram_rd_data));

  a_c_expected :
  assert property (@(posedge clk) !rst_n || (exp_state_reg != STATE_WORD) || !c_here || u_rh.c_fwd_reg ||
                   word_expected(u_rh.c_word_reg));

  a_parity_injected :
  assert property (@(posedge clk) !rst_n || !watch_parity_err || inject_seen_reg);

  // words of the watched sub-bank that stage C may check, well formed until an injection
  wire watch_word = !inject_seen_reg && (exp_state_reg == STATE_WORD);

  a_pending_seen :
  assert property (@(posedge clk) !rst_n || !u_rh.inject_pending_reg || inject_seen_reg);

  a_ram_good :
  assert property (@(posedge clk) !rst_n || !watch_word || d_here || word_good(ram_word));

  a_d_good :
  assert property (@(posedge clk) !rst_n || !watch_word || !d_here || word_good(u_rh.d_word_reg));

  a_b_good :
  assert property (@(posedge clk) !rst_n || !watch_word || !(u_rh.b_valid_reg && u_rh.b_sb_reg == watch_index) ||
                   u_rh.fwd_d_to_b || u_rh.fwd_e_to_b || word_good(u_rh.ram_rd_data));

  a_c_good :
  assert property (@(posedge clk) !rst_n || !watch_word || !(u_rh.c_valid_reg && u_rh.c_sb_reg == watch_index) ||
                   !u_rh.c_check_reg || u_rh.c_fwd_reg || word_good(u_rh.c_word_reg));

  a_state_legal :
  assert property (@(posedge clk) !rst_n || (state != 2'd3 && age != 2'd3));

  a_mode_legal :
  assert property (@(posedge clk) !rst_n || (state != STATE_WORD) || word_mode != 2'd3);

  a_fresh_light :
  assert property (@(posedge clk) !rst_n || (exp_state_reg != STATE_FRESH_LIGHT) || acts_total == 5'd0);

  a_aged :
  assert property (@(posedge clk) !rst_n || (exp_age_reg == 2'd0) || acts_reg == 4'd0);

  a_aged_twice :
  assert property (@(posedge clk) !rst_n || (exp_age_reg != 2'd2) || acts_prev_reg == 4'd0);

  a_light_prev :
  assert property (@(posedge clk) !rst_n || (mode != LIGHT) || acts_prev_reg < T);

  // a count trigger decided in stage C is on the port in the next cycle
  reg count_trig_reg;

  always @(posedge clk) begin
    count_trig_reg <= rst_n && count_trig;
  end

  a_trig_port :
  assert property (@(posedge clk) !rst_n || (trig_valid && !trig_sample) == count_trig_reg);

  // reachable tables of the harness model
  reg model_tags_unique;
  reg model_counts_below;
  integer m;
  integer n;

  always @* begin
    model_tags_unique  = 1'b1;
    model_counts_below = 1'b1;
    for (m = 0; m < ENTRIES; m = m + 1) begin
      if ((exp_count_reg[m] != 0) &&
          ({1'b0, exp_count_reg[m]} + {1'b0, exp_spill_reg} >= {1'b0, T})) begin
        model_counts_below = 1'b0;
      end
      for (n = m + 1; n < ENTRIES; n = n + 1) begin
        if ((exp_count_reg[m] != 0) && (exp_count_reg[n] != 0) &&
            (exp_tag_reg[m] == exp_tag_reg[n])) begin
          model_tags_unique = 1'b0;
        end
      end
    end
  end

  a_model_tags_unique :
  assert property (@(posedge clk) !rst_n || model_tags_unique);

  a_model_counts :
  assert property (@(posedge clk) !rst_n || model_counts_below);

  a_model_spill :
  assert property (@(posedge clk) !rst_n || exp_spill_reg <= T / 2);

  a_model_mode :
  assert property (@(posedge clk) !rst_n || exp_mode_reg != 2'd3);

  c_count_trigger :
  cover property (@(posedge clk) rst_n && watch_act && count_trig && (mode == LIGHT));

  c_two_windows :
  cover property (@(posedge clk) rst_n && (mode == LIGHT) && acts_total == {1'b0, T} + 5'd6);

endmodule
