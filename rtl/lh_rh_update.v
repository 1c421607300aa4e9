module lh_rh_update #(
    parameter ENTRIES = 24,
    parameter TAG_W = 14,
    parameter COUNT_W = 13,
    parameter WORD_W = ENTRIES * (TAG_W + COUNT_W + 1) + COUNT_W + 3
) (
    input  wire [ WORD_W-1:0] word,
    input  wire [ WORD_W-1:0] ram_word,
    input  wire               check,
    input  wire [        1:0] state,
    input  wire [        1:0] age,
    input  wire [  TAG_W-1:0] tag,
    input  wire [COUNT_W-1:0] cfg_rh_t,
    input  wire [COUNT_W-1:0] cfg_rh_l,
    output wire [ WORD_W-1:0] word_next,
    output wire [        1:0] mode_next,
    output wire               count_trig,
    output wire               ev_to_heavy,
    output wire               ev_heavy_window,
    output wire               ev_to_light,
    output wire               ev_parity_err
);

  // word layout
  localparam ENTRY_W = TAG_W + COUNT_W + 1;
  localparam E_TAG = 0;
  localparam E_COUNT = TAG_W;
  localparam E_PARITY = TAG_W + COUNT_W;
  localparam W_S = ENTRIES * ENTRY_W;
  localparam W_MODE = W_S + COUNT_W;
  localparam W_PARITY = W_MODE + 2;
  localparam THR_W = COUNT_W + 1;

  localparam [1:0] MODE_LIGHT = 2'd0;
  localparam [1:0] MODE_HEAVY = 2'd1;
  localparam [1:0] MODE_OVERLAP = 2'd2;
  localparam [1:0] MODE_ILLEGAL = 2'd3;

  localparam [1:0] STATE_WORD = 2'd0;
  localparam [1:0] STATE_FRESH_LIGHT = 2'd1;

  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};
  localparam [ENTRY_W-1:0] ENTRY_FREE = {ENTRY_W{1'b0}};

  wire [COUNT_W-1:0] s_word;
  wire [        1:0] mode_word;
  wire               word_parity_unused;

  // the header parity of the word in use is rebuilt, and only ram data is checked
  assign word_parity_unused = word[W_PARITY];

  assign s_word = word[W_S+:COUNT_W];
  assign mode_word = word[W_MODE+:2];

  // entry fields and candidates
  wire [ENTRIES-1:0] live;
  wire [ENTRIES-1:0] match;
  wire [ENTRIES-1:0] entry_bad;
  wire [ENTRIES-1:0] reach;
  wire [ENTRY_W-1:0] entry_keep    [0:ENTRIES-1];
  wire [ENTRY_W-1:0] entry_inc     [0:ENTRIES-1];
  wire [ENTRY_W-1:0] entry_dec     [0:ENTRIES-1];
  wire [ENTRY_W-1:0] entry_new;
  wire [  THR_W-1:0] thr;

  assign entry_new[E_TAG+:TAG_W] = tag;
  assign entry_new[E_COUNT+:COUNT_W] = COUNT_ONE;
  assign entry_new[E_PARITY] = ~(^tag);

  genvar i;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      wire [  TAG_W-1:0] entry_tag;
      wire [COUNT_W-1:0] entry_count;
      wire [COUNT_W-1:0] count_inc;
      wire [COUNT_W-1:0] count_dec;

      assign entry_keep[i] = word[i*ENTRY_W+:ENTRY_W];
      assign entry_tag = entry_keep[i][E_TAG+:TAG_W];
      assign entry_count = entry_keep[i][E_COUNT+:COUNT_W];
      assign count_inc = entry_count + 1'b1;
      assign count_dec = entry_count - 1'b1;

      assign live[i] = |entry_count;
      assign match[i] = live[i] && (entry_tag == tag);
      assign entry_bad[i] = ^ram_word[i*ENTRY_W+:ENTRY_W];

      // count + 1 + S reaches T exactly when count reaches T - 1 - S
      assign reach[i] = thr[THR_W-1] || (entry_count >= thr[COUNT_W-1:0]);

      assign entry_inc[i] = {^{entry_tag, count_inc}, count_inc, entry_tag};
      assign entry_dec[i] = {^{entry_tag, count_dec}, count_dec, entry_tag};
    end
  endgenerate

  // parity check of ram data, which skips the forwarding mux because a forwarded word is not checked
  wire header_bad;
  wire parity_err;

  assign header_bad = (^ram_word[W_PARITY:W_S]) || (ram_word[W_MODE+:2] == MODE_ILLEGAL);
  assign parity_err = check && (state == STATE_WORD) && (header_bad || (|entry_bad));

  // state and window age
  reg  [1:0] mode_base;
  reg  [1:0] mode_window;
  wire       aged;
  wire       keep_table;
  wire [1:0] mode_fresh;

  always @(*) begin
    if (state == STATE_WORD) begin
      mode_base = mode_word;
    end else if (state == STATE_FRESH_LIGHT) begin
      mode_base = MODE_LIGHT;
    end else begin
      mode_base = MODE_HEAVY;
    end

    case (age)
      2'd0: mode_window = mode_base;
      2'd1: mode_window = (mode_base == MODE_HEAVY) ? MODE_OVERLAP : MODE_LIGHT;
      default: mode_window = MODE_LIGHT;
    endcase
  end

  assign aged = (age != 2'd0);
  assign keep_table = (state == STATE_WORD) && !aged && !parity_err;
  assign mode_fresh = parity_err ? MODE_HEAVY : mode_window;

  assign ev_parity_err = parity_err;
  assign ev_heavy_window = !parity_err && aged && (mode_base == MODE_HEAVY);
  assign ev_to_light = !parity_err && aged && (mode_base != MODE_LIGHT) && (mode_window == MODE_LIGHT);

  // kept table: spill count above a lowered limit
  wire               over;
  wire [COUNT_W-1:0] s_start;
  wire [  THR_W-1:0] thr_s;
  wire [  THR_W-1:0] thr_l;

  assign over = (s_word > cfg_rh_l);
  assign s_start = over ? cfg_rh_l : s_word;
  assign thr_s = {1'b0, cfg_rh_t} - {{(THR_W - 1) {1'b0}}, 1'b1} - {1'b0, s_word};
  assign thr_l = {1'b0, cfg_rh_t} - {{(THR_W - 1) {1'b0}}, 1'b1} - {1'b0, cfg_rh_l};
  assign thr = over ? thr_l : thr_s;

  // kept table: hit, free entry or spill
  reg  [ENTRIES-1:0] first_free;
  reg                taken;
  wire               hit;
  wire               full;
  wire               spill;
  wire [COUNT_W-1:0] s_inc;
  wire               spill_heavy;
  wire [COUNT_W-1:0] s_kept;
  wire [        1:0] mode_kept;
  wire               new_reach;
  wire               miss_reach;
  wire               trig_kept;
  integer            f;

  always @(*) begin
    taken = 1'b0;
    for (f = 0; f < ENTRIES; f = f + 1) begin
      first_free[f] = !live[f] && !taken;
      taken = taken || !live[f];
    end
  end

  assign hit = |match;
  assign full = &live;
  assign spill = !hit && full && !over && (mode_word != MODE_HEAVY);
  assign s_inc = s_word + 1'b1;
  assign spill_heavy = spill && (s_inc >= cfg_rh_l);
  assign s_kept = spill ? (spill_heavy ? cfg_rh_l : s_inc) : s_start;
  assign mode_kept = (over || spill_heavy) ? MODE_HEAVY : mode_word;

  assign new_reach = thr[THR_W-1] || (thr == {THR_W{1'b0}});
  assign miss_reach = full ? (s_kept >= cfg_rh_t) : new_reach;
  assign trig_kept = hit ? (|(match & reach)) : miss_reach;

  // fresh table: the row takes entry 0
  wire trig_fresh;

  assign trig_fresh = (cfg_rh_t <= COUNT_ONE);

  // new word
  wire [WORD_W-1:0] word_kept;
  wire [WORD_W-1:0] word_fresh;

  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_next
      reg [ENTRY_W-1:0] kept;

      always @(*) begin
        if (hit) begin
          if (match[i]) begin
            kept = reach[i] ? ENTRY_FREE : entry_inc[i];
          end else begin
            kept = entry_keep[i];
          end
        end else if (full) begin
          kept = entry_dec[i];
        end else if (first_free[i] && !new_reach) begin
          kept = entry_new;
        end else begin
          kept = entry_keep[i];
        end
      end

      assign word_kept[i*ENTRY_W+:ENTRY_W] = kept;
      if (i == 0) begin : g_first
        assign word_fresh[i*ENTRY_W+:ENTRY_W] = trig_fresh ? ENTRY_FREE : entry_new;
      end else begin : g_rest
        assign word_fresh[i*ENTRY_W+:ENTRY_W] = ENTRY_FREE;
      end
    end
  endgenerate

  assign word_kept[W_S+:COUNT_W] = s_kept;
  assign word_kept[W_MODE+:2] = mode_kept;
  assign word_kept[W_PARITY] = ^{mode_kept, s_kept};
  assign word_fresh[W_S+:COUNT_W] = {COUNT_W{1'b0}};
  assign word_fresh[W_MODE+:2] = mode_fresh;
  assign word_fresh[W_PARITY] = ^mode_fresh;

  assign word_next = keep_table ? word_kept : word_fresh;
  assign mode_next = keep_table ? mode_kept : mode_fresh;
  assign count_trig = keep_table ? trig_kept : trig_fresh;
  assign ev_to_heavy = keep_table && ((over && (mode_word != MODE_HEAVY)) || spill_heavy);

endmodule
