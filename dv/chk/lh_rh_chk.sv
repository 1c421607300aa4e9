`include "lh_defs.vh"

module lh_rh_chk #(
    parameter int RANKS = `LH_RANKS,
    parameter int BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2,
    parameter int SB_IDX_W = BANK_IDX_W + `LH_SB_W,
    parameter int WORD_W = 688
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear_all,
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
    .WORD_W(WORD_W)
) u_lh_rh_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear_all(clear_all),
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
