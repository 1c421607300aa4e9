`include "lh_defs.vh"

module lh_rh_chk #(
    parameter int RANKS = `LH_RANKS,
    parameter int BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2,
    parameter int SB_IDX_W = BANK_IDX_W + `LH_SB_W,
    parameter int WORD_W = 688,
    parameter int ENTRIES = 24,
    parameter int TAG_W = 14,
    parameter int COUNT_W = 13
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear_all,
    input logic [ COUNT_W-1:0]   cfg_rh_t,
    input logic [ COUNT_W-1:0]   cfg_rh_l,
    input logic                  inject_parity,
    input logic [   RANKS-1:0]   window_tick,
    input logic                  act_valid,
    input logic [ `LH_A_W-1:0]   act_addr,
    input logic                  act_mit,
    input logic [           1:0] act_port,
    input logic                  trig_valid,
    input logic [BANK_IDX_W-1:0] trig_bank,
    input logic [ `LH_ROW_W-1:0] trig_row,
    input logic                  trig_widen,
    input logic                  trig_sample,
    input logic [           1:0] trig_port,
    input logic                  ev_to_heavy,
    input logic                  ev_heavy_window,
    input logic                  ev_to_light,
    input logic                  ev_parity_err,
    input logic                  idle,
    input logic [  SB_IDX_W-1:0] a_sb,
    input logic                  b_valid_reg,
    input logic [  SB_IDX_W-1:0] b_sb_reg,
    input logic                  c_valid_reg,
    input logic [  SB_IDX_W-1:0] c_sb_reg,
    input logic [    WORD_W-1:0] c_word_reg,
    input logic                  c_check_reg,
    input logic [    WORD_W-1:0] c_word,
    input logic                  c_check,
    input logic [           1:0] c_state,
    input logic [    WORD_W-1:0] c_word_next,
    input logic [           1:0] c_age,
    input logic [ `LH_ROW_W-1:0] c_row_reg,
    input logic [           1:0] c_mode_next,
    input logic                  c_count_trig,
    input logic                  c_parity_err,
    input logic                  d_valid_reg,
    input logic [  SB_IDX_W-1:0] d_sb_reg,
    input logic [    WORD_W-1:0] d_word_reg,
    input logic                  e_valid_reg,
    input logic [  SB_IDX_W-1:0] e_sb_reg,
    input logic [    WORD_W-1:0] e_word_reg,
    input logic [    WORD_W-1:0] ram_rd_data,
    input logic                  ram_wr_en,
    input logic [    WORD_W-1:0] ram_wr_data,
    input logic                  inject_pending_reg
);

  localparam int SUBBANKS = 1 << SB_IDX_W;
  localparam int W_PARITY = WORD_W - 1;
  localparam logic [1:0] STATE_WORD = 2'd0;

  // cycles since reset, saturating
  int unsigned since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 8) since_reset <= since_reset + 1;
  end

  // one act per cycle, no stall
  a_stage_b :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 1)
                   b_valid_reg == $past(act_valid));
  a_stage_c :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 2)
                   c_valid_reg == $past(b_valid_reg));
  a_stage_d :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3)
                   d_valid_reg == $past(c_valid_reg));
  a_sb_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
                   act_valid |=> b_sb_reg == $past(a_sb) ##1 c_sb_reg == $past(a_sb, 2)
                   ##1 d_sb_reg == $past(a_sb, 3));

  // trigger exactly three cycles after its act
  a_trig_latency :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3)
                   trig_valid |-> $past(act_valid, 3));
  a_trig_fields :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3)
                   trig_valid |-> trig_row == $past(act_addr[`LH_A_ROW+:`LH_ROW_W], 3) &&
                   trig_widen == $past(act_mit, 3) && trig_port == $past(act_port, 3) &&
                   {trig_bank, 2'b00} == ($past(a_sb, 3) & ~{{(SB_IDX_W - 2) {1'b0}}, 2'b11}));
  a_events_latency :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 3)
                   ev_to_heavy || ev_heavy_window || ev_to_light || ev_parity_err |->
                   $past(act_valid, 3));
  a_sample_is_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) trig_sample |-> trig_valid && !trig_widen);
  a_light_or_heavy :
  assert property (@(posedge clk) disable iff (!rst_n) !(ev_to_heavy && ev_to_light));

  // write-back carries the word that stage C made
  a_write_back :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 1)
                   ram_wr_en |-> d_valid_reg && $past(c_valid_reg) &&
                   ram_wr_data == {d_word_reg[W_PARITY] ^ inject_pending_reg,
                                   d_word_reg[W_PARITY-1:0]} &&
                   d_word_reg == $past(c_word_next) && d_sb_reg == $past(c_sb_reg));
  a_write_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid_reg |-> ram_wr_en);

  // the three forwarding paths
  a_fwd_d_to_c :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg && d_valid_reg && (d_sb_reg == c_sb_reg) |->
                   c_word == d_word_reg && !c_check);
  a_no_fwd_c :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg && !(d_valid_reg && (d_sb_reg == c_sb_reg)) |->
                   c_word == c_word_reg && c_check == c_check_reg);
  a_fwd_d_to_b :
  assert property (@(posedge clk) disable iff (!rst_n)
                   b_valid_reg && d_valid_reg && (d_sb_reg == b_sb_reg) |=>
                   c_word_reg == $past(d_word_reg) && !c_check_reg);
  a_fwd_e_to_b :
  assert property (@(posedge clk) disable iff (!rst_n)
                   b_valid_reg && !(d_valid_reg && (d_sb_reg == b_sb_reg)) && e_valid_reg &&
                   (e_sb_reg == b_sb_reg) |=> c_word_reg == $past(e_word_reg) && !c_check_reg);
  a_ram_to_b :
  assert property (@(posedge clk) disable iff (!rst_n)
                   b_valid_reg && !(d_valid_reg && (d_sb_reg == b_sb_reg)) &&
                   !(e_valid_reg && (e_sb_reg == b_sb_reg)) |=>
                   c_word_reg == $past(ram_rd_data) && c_check_reg);
  a_stage_e :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 1)
                   e_valid_reg |-> $past(d_valid_reg) && e_sb_reg == $past(d_sb_reg) &&
                   e_word_reg == $past(d_word_reg));

  // parity is checked on ram data only
  a_parity_ram_only :
  assert property (@(posedge clk) disable iff (!rst_n) c_parity_err |-> c_check);

  // stage C always sees the newest word of a sub-bank in WORD state
  logic [WORD_W-1:0] newest[SUBBANKS];

  always_ff @(posedge clk) begin
    if (rst_n && c_valid_reg) newest[c_sb_reg] <= c_word_next;
  end

  a_newest_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg && (c_state == STATE_WORD) && !c_parity_err |->
                   c_word == newest[c_sb_reg]);

  // no unknown outputs once out of reset
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 1)
                   !$isunknown({trig_valid, ev_to_heavy, ev_heavy_window, ev_to_light,
                                ev_parity_err, idle}));
  a_known_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
                   trig_valid |-> !$isunknown({trig_bank, trig_row, trig_widen, trig_sample,
                                               trig_port}));
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   idle == !(act_valid || b_valid_reg || c_valid_reg || d_valid_reg));

  // protection, as proved on the small tracker: ACTs to each row since its last count
  // trigger, counted in this window and the one before, checked at every update
  localparam int ENTRY_W = TAG_W + COUNT_W + 1;
  localparam int W_S = ENTRIES * ENTRY_W;
  localparam int W_MODE = W_S + COUNT_W;
  localparam logic [1:0] STATE_FRESH_LIGHT = 2'd1;
  localparam logic [1:0] MODE_LIGHT = 2'd0;
  localparam logic [1:0] MODE_HEAVY = 2'd1;
  localparam logic [1:0] MODE_OVERLAP = 2'd2;

  longint unsigned acts[longint unsigned];
  longint unsigned acts_prev[longint unsigned];
  longint unsigned row_key;
  longint unsigned acts_before;
  longint unsigned acts_after;
  longint unsigned acts_earlier;
  longint unsigned estimate;
  int holders;
  logic counting;

  function automatic int key_rank(longint unsigned key);
    return (RANKS > 1) ? int'((key >> (TAG_W + SB_IDX_W - 1)) & 1) : 0;
  endfunction

  always_comb begin
    row_key = (longint'(c_sb_reg) << TAG_W) | longint'(c_row_reg[TAG_W-1:0]);
    acts_before = acts.exists(row_key) ? acts[row_key] : 0;
    acts_earlier = acts_prev.exists(row_key) ? acts_prev[row_key] : 0;
    acts_after = c_count_trig ? 0 : acts_before + 1;
    estimate = longint'(c_word_next[W_S+:COUNT_W]);
    holders = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      if ((c_word_next[e*ENTRY_W+TAG_W+:COUNT_W] != '0) &&
          (c_word_next[e*ENTRY_W+:TAG_W] == c_row_reg[TAG_W-1:0])) begin
        estimate += longint'(c_word_next[e*ENTRY_W+TAG_W+:COUNT_W]);
        holders++;
      end
    end
    counting = (c_mode_next == MODE_LIGHT) || (c_mode_next == MODE_OVERLAP);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acts.delete();
      acts_prev.delete();
    end else begin
      if (c_valid_reg) begin
        acts[row_key] = acts_after;
        if (c_count_trig) acts_prev[row_key] = 0;
      end
      for (int r = 0; r < RANKS; r++) begin
        if (window_tick[r]) begin
          foreach (acts_prev[k]) if (key_rank(k) == r) acts_prev[k] = 0;
          foreach (acts[k]) begin
            if (key_rank(k) == r) begin
              acts_prev[k] = acts[k];
              acts[k] = 0;
            end
          end
        end
      end
    end
  end

  a_protected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg && counting |-> acts_after < longint'(cfg_rh_t));
  a_protected_two_windows :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg && (c_mode_next == MODE_LIGHT) |->
                   acts_after + (c_count_trig ? 0 : acts_earlier) < 2 * longint'(cfg_rh_t));
  a_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg && counting |-> acts_after <= estimate);
  a_estimate_below_t :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg && (c_mode_next != MODE_HEAVY) |-> estimate < longint'(cfg_rh_t));
  a_holders :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid_reg |-> holders <= 1);
  a_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg |-> c_word_next[W_MODE+:2] != 2'd3);
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg |-> c_state != 2'd3 && c_age != 2'd3);
  a_fresh_light :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg && (c_state == STATE_FRESH_LIGHT) |-> acts_before == 0 && acts_earlier == 0);
  a_aged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg && (c_age != 2'd0) |-> acts_before == 0);
  a_aged_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg && (c_age == 2'd2) |-> acts_earlier == 0);
  a_light_prev :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg && (c_mode_next == MODE_LIGHT) |->
                   (c_count_trig ? 0 : acts_earlier) < longint'(cfg_rh_t));

  // state and age of every sub-bank, from the touches, ticks and clears alone
  localparam logic [1:0] STATE_FRESH_HEAVY = 2'd2;

  logic [1:0] exp_state[SUBBANKS];
  logic [1:0] exp_age[SUBBANKS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < SUBBANKS; b++) begin
        exp_state[b] <= STATE_FRESH_LIGHT;
        exp_age[b]   <= 2'd0;
      end
    end else begin
      for (int b = 0; b < SUBBANKS; b++) begin
        if (clear_all) begin
          exp_state[b] <= STATE_FRESH_HEAVY;
          exp_age[b]   <= 2'd0;
        end else if (c_valid_reg && (c_sb_reg == b)) begin
          exp_state[b] <= STATE_WORD;
          exp_age[b]   <= window_tick[key_rank(longint'(b) << TAG_W)] ? 2'd1 : 2'd0;
        end else if (window_tick[key_rank(longint'(b) << TAG_W)] && (exp_age[b] != 2'd2)) begin
          exp_age[b] <= exp_age[b] + 2'd1;
        end
      end
    end
  end

  a_state_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg |-> c_state == exp_state[c_sb_reg] && c_age == exp_age[c_sb_reg]);

  // the word of stage C updated by the counting rules, compared by mode, S, counts and live tags
  function automatic logic [WORD_W-1:0] word_fields(logic [WORD_W-1:0] word);
    logic [WORD_W-1:0] fields = '0;
    fields[W_MODE+:2] = word[W_MODE+:2];
    fields[W_S+:COUNT_W] = word[W_S+:COUNT_W];
    for (int e = 0; e < ENTRIES; e++) begin
      fields[e*ENTRY_W+TAG_W+:COUNT_W] = word[e*ENTRY_W+TAG_W+:COUNT_W];
      if (word[e*ENTRY_W+TAG_W+:COUNT_W] != '0) fields[e*ENTRY_W+:TAG_W] = word[e*ENTRY_W+:TAG_W];
    end
    return fields;
  endfunction

  logic [WORD_W-1:0] exp_word;
  logic [1:0] base_mode;
  logic [1:0] window_mode;
  logic [COUNT_W-1:0] exp_spill;
  logic [1:0] exp_mode;
  logic [COUNT_W-1:0] exp_count[ENTRIES];
  logic [TAG_W-1:0] exp_tag[ENTRIES];
  logic hit;
  logic free;

  always_comb begin
    if (c_state == STATE_WORD) base_mode = c_word[W_MODE+:2];
    else if (c_state == STATE_FRESH_LIGHT) base_mode = MODE_LIGHT;
    else base_mode = MODE_HEAVY;
    if (c_age == 2'd0) window_mode = base_mode;
    else if (c_age == 2'd1) window_mode = (base_mode == MODE_HEAVY) ? MODE_OVERLAP : MODE_LIGHT;
    else window_mode = MODE_LIGHT;

    exp_spill = c_word[W_S+:COUNT_W];
    exp_mode  = c_word[W_MODE+:2];
    for (int e = 0; e < ENTRIES; e++) begin
      exp_count[e] = c_word[e*ENTRY_W+TAG_W+:COUNT_W];
      exp_tag[e]   = c_word[e*ENTRY_W+:TAG_W];
    end

    if (c_parity_err || (c_state != STATE_WORD) || (c_age != 2'd0)) begin
      for (int e = 0; e < ENTRIES; e++) exp_count[e] = '0;
      exp_spill = '0;
      exp_mode  = c_parity_err ? MODE_HEAVY : window_mode;
    end else if (exp_spill > cfg_rh_l) begin
      exp_spill = cfg_rh_l;
      exp_mode  = MODE_HEAVY;
    end

    hit  = 1'b0;
    free = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (!hit && (exp_count[e] != '0) && (exp_tag[e] == c_row_reg[TAG_W-1:0])) begin
        hit = 1'b1;
        if (longint'(exp_count[e]) + 1 + longint'(exp_spill) >= longint'(cfg_rh_t))
          exp_count[e] = '0;
        else exp_count[e] = exp_count[e] + 1'b1;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (!hit && !free && (exp_count[e] == '0)) begin
        free = 1'b1;
        if (1 + longint'(exp_spill) < longint'(cfg_rh_t)) begin
          exp_tag[e]   = c_row_reg[TAG_W-1:0];
          exp_count[e] = 1;
        end
      end
    end
    if (!hit && !free) begin
      for (int e = 0; e < ENTRIES; e++) exp_count[e] = exp_count[e] - 1'b1;
      if (exp_mode != MODE_HEAVY) begin
        exp_spill = exp_spill + 1'b1;
        if (exp_spill >= cfg_rh_l) begin
          exp_spill = cfg_rh_l;
          exp_mode  = MODE_HEAVY;
        end
      end
    end

    exp_word = '0;
    exp_word[W_MODE+:2] = exp_mode;
    exp_word[W_S+:COUNT_W] = exp_spill;
    for (int e = 0; e < ENTRIES; e++) begin
      exp_word[e*ENTRY_W+TAG_W+:COUNT_W] = exp_count[e];
      exp_word[e*ENTRY_W+:TAG_W] = exp_tag[e];
    end
  end

  a_word_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_reg |-> word_fields(c_word_next) == word_fields(exp_word));

  // parity errors only after an injection, and every word written well formed
  logic inject_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) inject_seen <= 1'b0;
    else if (inject_parity) inject_seen <= 1'b1;
  end

  function automatic logic word_good(logic [WORD_W-1:0] word);
    logic good = !(^word[WORD_W-1:W_S]) && (word[W_MODE+:2] != 2'd3);
    for (int e = 0; e < ENTRIES; e++) if (^word[e*ENTRY_W+:ENTRY_W]) good = 1'b0;
    return good;
  endfunction

  a_parity_injected :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid_reg && c_parity_err |-> inject_seen);
  a_pending_seen :
  assert property (@(posedge clk) disable iff (!rst_n) inject_pending_reg |-> inject_seen);
  a_next_good :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid_reg |-> word_good(c_word_next));

  // a count trigger is on the port in the next cycle, not as a sample
  a_trig_port :
  assert property (@(posedge clk) disable iff (!rst_n || since_reset < 1)
                   (trig_valid && !trig_sample) == $past(c_valid_reg && c_count_trig));

  // the written table, with the count and S bounds only while T keeps its reset value
  logic t_changed;
  logic tags_unique;
  logic counts_below;

  always_ff @(posedge clk) begin
    if (!rst_n) t_changed <= 1'b0;
    else if (since_reset >= 1 && cfg_rh_t != $past(cfg_rh_t)) t_changed <= 1'b1;
  end

  always_comb begin
    tags_unique  = 1'b1;
    counts_below = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if ((c_word_next[e*ENTRY_W+TAG_W+:COUNT_W] != '0) &&
          (longint'(c_word_next[e*ENTRY_W+TAG_W+:COUNT_W]) + longint'(c_word_next[W_S+:COUNT_W]) >=
           longint'(cfg_rh_t))) begin
        counts_below = 1'b0;
      end
      for (int f = e + 1; f < ENTRIES; f++) begin
        if ((c_word_next[e*ENTRY_W+TAG_W+:COUNT_W] != '0) &&
            (c_word_next[f*ENTRY_W+TAG_W+:COUNT_W] != '0) &&
            (c_word_next[e*ENTRY_W+:TAG_W] == c_word_next[f*ENTRY_W+:TAG_W])) begin
          tags_unique = 1'b0;
        end
      end
    end
  end

  a_tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n) c_valid_reg |-> tags_unique);
  a_counts_below_t :
  assert property (@(posedge clk) disable iff (!rst_n || t_changed) c_valid_reg |-> counts_below);
  a_spill_bound :
  assert property (@(posedge clk) disable iff (!rst_n || t_changed)
                   c_valid_reg |-> c_word_next[W_S+:COUNT_W] <= cfg_rh_t / 2);

  c_protected_reach :
  cover property (@(posedge clk) disable iff (!rst_n)
                  c_valid_reg && counting && c_count_trig && acts_before + 1 == longint'(cfg_rh_t));

  c_fwd_d_to_c :
  cover property (@(posedge clk) disable iff (!rst_n)
                  c_valid_reg && d_valid_reg && (d_sb_reg == c_sb_reg));
  c_fwd_e_to_b :
  cover property (@(posedge clk) disable iff (!rst_n)
                  b_valid_reg && e_valid_reg && (e_sb_reg == b_sb_reg) &&
                  !(d_valid_reg && (d_sb_reg == b_sb_reg)));
  c_clear_touch :
  cover property (@(posedge clk) disable iff (!rst_n) clear_all && c_valid_reg);

endmodule

bind lh_rh lh_rh_chk #(
    .RANKS(RANKS),
    .BANK_IDX_W(BANK_IDX_W),
    .SB_IDX_W(SB_IDX_W),
    .WORD_W(WORD_W),
    .ENTRIES(ENTRIES),
    .TAG_W(TAG_W),
    .COUNT_W(COUNT_W)
) u_lh_rh_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear_all(clear_all),
    .cfg_rh_t(cfg_rh_t),
    .cfg_rh_l(cfg_rh_l),
    .inject_parity(inject_parity),
    .window_tick(window_tick),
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
    .idle(idle),
    .a_sb(a_sb),
    .b_valid_reg(b_valid_reg),
    .b_sb_reg(b_sb_reg),
    .c_valid_reg(c_valid_reg),
    .c_sb_reg(c_sb_reg),
    .c_word_reg(c_word_reg),
    .c_check_reg(c_check_reg),
    .c_word(c_word),
    .c_check(c_check),
    .c_state(c_state),
    .c_word_next(c_word_next),
    .c_age(c_age),
    .c_row_reg(c_row_reg),
    .c_mode_next(c_mode_next),
    .c_count_trig(c_count_trig),
    .c_parity_err(c_parity_err),
    .d_valid_reg(d_valid_reg),
    .d_sb_reg(d_sb_reg),
    .d_word_reg(d_word_reg),
    .e_valid_reg(e_valid_reg),
    .e_sb_reg(e_sb_reg),
    .e_word_reg(e_word_reg),
    .ram_rd_data(ram_rd_data),
    .ram_wr_en(ram_wr_en),
    .ram_wr_data(ram_wr_data),
    .inject_pending_reg(inject_pending_reg)
);
