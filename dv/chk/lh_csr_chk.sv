`include "lh_defs.vh"

module lh_csr_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_apb_psel,
    input logic                      s_apb_penable,
    input logic                      s_apb_pwrite,
    input logic [`LH_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [              31:0] s_apb_pwdata,
    input logic [               3:0] s_apb_pstrb,
    input logic [              31:0] s_apb_prdata,
    input logic                      s_apb_pready,
    input logic                      s_apb_pslverr,
    input logic                      quiescent,
    input logic                      apply_pending,
    input logic                      irq,
    input logic [              15:0] irq_status_reg,
    input logic [              15:0] irq_mask_reg,
    input logic                      reg_mapped,
    input logic                      reg_lockable,
    input logic                      lock_reg,
    input logic                      map_pending_reg,
    input logic                      map_apply_reg,
    input logic                      map_refused_reg,
    input logic                      timing_pending_reg,
    input logic                      timing_apply_reg,
    input logic                      timing_refused_reg,
    input logic [               4:0] map_row_bits_shadow_reg,
    input logic                      map_two_ranks_shadow_reg,
    input logic [ `LH_COL_LOW_W-1:0] map_col_low_shadow_reg,
    input logic [             111:0] map_xor_shadow_reg,
    input logic                      write_counter,
    input logic [               2:0] count_index,
    input logic [             191:0] count_value,
    input logic [               4:0] cfg_map_row_bits,
    input logic                      cfg_map_two_ranks,
    input logic [ `LH_COL_LOW_W-1:0] cfg_map_col_low,
    input logic [             111:0] cfg_map_xor,
    input logic                      rh_clear_all,
    input logic [               7:0] cfg_t_rcd,
    input logic [               7:0] cfg_t_rp,
    input logic [               7:0] cfg_t_ras,
    input logic [               7:0] cfg_t_rc,
    input logic [               7:0] cfg_t_rrd_s,
    input logic [               7:0] cfg_t_rrd_l,
    input logic [               7:0] cfg_t_ccd_s,
    input logic [               7:0] cfg_t_ccd_l,
    input logic [               7:0] cfg_t_faw,
    input logic [               7:0] cfg_t_wtr_s,
    input logic [               7:0] cfg_t_wtr_l,
    input logic [               7:0] cfg_t_rtw,
    input logic [               7:0] cfg_t_rtp,
    input logic [               7:0] cfg_t_wr,
    input logic [               7:0] cfg_t_rank,
    input logic [               9:0] cfg_t_rfc1,
    input logic [               9:0] cfg_t_rfcsb,
    input logic [              15:0] cfg_t_refi,
    input logic [              15:0] cfg_t_refi2,
    input logic                      cfg_ref_fgr,
    input logic                      cfg_ref_sb_en,
    input logic [               3:0] cfg_ref_postpone,
    input logic [               3:0] cfg_ref_pullin,
    input logic [               5:0] cfg_lat_rl,
    input logic [               5:0] cfg_lat_wl,
    input logic [               7:0] cfg_t_pd,
    input logic [               7:0] cfg_t_xp,
    input logic [               7:0] cfg_t_cpded,
    input logic [               9:0] cfg_t_xs,
    input logic                      cfg_timing_epoch,
    input logic [             193:0] timing_shadow_next,
    input logic                      ref_interval_fits
);

  logic         seen_reset = 1'b0;
  logic         rst_n_prev = 1'b0;
  logic         checking;
  logic         past_ok;
  logic         apb_setup;
  logic         apb_read_access;
  logic         apb_access_cycle;
  logic         apb_request_stable;
  logic         read_known;
  logic [ 12:0] apb_command_prev;
  logic [ 35:0] apb_write_prev;
  logic         quiescent_prev;
  logic         map_pending_prev;
  logic         timing_pending_prev;
  logic         map_refused_prev;
  logic         timing_refused_prev;
  logic         refused_rose;
  logic         apb_access;
  logic         active_map_valid;
  logic         active_timing_valid;
  logic [  3:0] ref_bound;
  logic [193:0] timing_active;
  logic [120:0] map_active;
  logic [120:0] map_shadow;
  logic [ 87:0] t8_active;
  logic         epoch_prev;
  logic [ 15:0] power_exit;
  logic [ 15:0] power_exit_prev;
  logic [193:0] timing_active_prev;
  logic [  9:0] t_xs_prev;

  // start after the first reset, and look back only across cycles out of reset
  always_ff @(posedge clk) begin
    rst_n_prev <= rst_n;
    if (!rst_n) seen_reset <= 1'b1;
    apb_command_prev <= {s_apb_paddr, s_apb_pwrite};
    apb_write_prev <= {s_apb_pwdata, s_apb_pstrb};
    quiescent_prev <= quiescent;
    map_pending_prev <= map_pending_reg;
    timing_pending_prev <= timing_pending_reg;
    map_refused_prev <= map_refused_reg;
    timing_refused_prev <= timing_refused_reg;
    epoch_prev <= cfg_timing_epoch;
    power_exit_prev <= power_exit;
    timing_active_prev <= timing_active;
    t_xs_prev <= cfg_t_xs;
  end

  assign checking = rst_n && seen_reset;
  assign past_ok = checking && rst_n_prev;

  assign apb_setup = s_apb_psel && !s_apb_penable;
  assign apb_read_access = apb_access && !s_apb_pwrite;
  assign apb_access_cycle = apb_access && !s_apb_pready;
  assign apb_request_stable = apb_command_prev == {s_apb_paddr, s_apb_pwrite}
      && (!s_apb_pwrite || apb_write_prev == {s_apb_pwdata, s_apb_pstrb});
  assign read_known = !$isunknown({s_apb_prdata, s_apb_pslverr});
  assign refused_rose = (map_refused_reg && !map_refused_prev)
      || (timing_refused_reg && !timing_refused_prev);
  assign apb_access = s_apb_psel && s_apb_penable;
  assign t8_active = {
    cfg_t_rank,
    cfg_t_wr,
    cfg_t_rtp,
    cfg_t_rtw,
    cfg_t_wtr_l,
    cfg_t_wtr_s,
    cfg_t_faw,
    cfg_t_ccd_l,
    cfg_t_ccd_s,
    cfg_t_rrd_l,
    cfg_t_rrd_s
  };
  assign timing_active = {
    cfg_lat_wl,
    cfg_lat_rl,
    cfg_ref_pullin,
    cfg_ref_postpone,
    cfg_ref_sb_en,
    cfg_ref_fgr,
    cfg_t_refi2,
    cfg_t_refi,
    cfg_t_rfcsb,
    cfg_t_rfc1,
    t8_active,
    cfg_t_rc,
    cfg_t_ras,
    cfg_t_rp,
    cfg_t_rcd
  };
  assign map_active = {cfg_map_xor, cfg_map_col_low, cfg_map_two_ranks, cfg_map_row_bits};
  assign map_shadow = {map_xor_shadow_reg, map_col_low_shadow_reg, map_two_ranks_shadow_reg, map_row_bits_shadow_reg};

  lh_map_check u_active_check (
      .cfg_row_bits (cfg_map_row_bits),
      .cfg_two_ranks(cfg_map_two_ranks),
      .cfg_col_low  (cfg_map_col_low),
      .cfg_xor      (cfg_map_xor),
      .valid        (active_map_valid)
  );

  // timing apply rule on the active values
  assign ref_bound = cfg_ref_fgr ? 4'd8 : 4'd4;
  always_comb begin
    active_timing_valid = cfg_lat_rl >= 6'd2 && cfg_lat_wl >= 6'd4 && cfg_lat_wl <= 6'd16;
    active_timing_valid &= cfg_t_rfc1 != 0 && cfg_t_rfcsb != 0;
    active_timing_valid &= cfg_t_refi >= 16'd64 && cfg_t_refi2 >= 16'd64;
    active_timing_valid &= cfg_ref_postpone != 0 && cfg_ref_postpone <= ref_bound;
    active_timing_valid &= cfg_ref_pullin != 0 && cfg_ref_pullin <= ref_bound;
    for (int t = 0; t < 15; t++) begin
      active_timing_valid &= timing_active[t*8+:8] != 8'd0;
    end
  end

  // interval rule of a new timing record against the active one, with the power exit times given
  function automatic logic [15:0] interval_of(logic [193:0] tm);
    return tm[172] ? tm[156+:16] : tm[140+:16];
  endfunction

  function automatic logic [15:0] larger(logic [15:0] a, logic [15:0] b);
    return a > b ? a : b;
  endfunction

  function automatic logic interval_fits(logic [193:0] tm, logic [193:0] old, logic [15:0] power_exit,
                                          logic [15:0] t_xs);
    logic [15:0] bank_close, close, same_bank, rfc1, rfcsb, refresh;
    logic sb_new, sb_old;
    bank_close = larger(larger(16'(tm[2*8+:8]), 16'(old[2*8+:8])), larger(16'(tm[13*8+:8]), 16'(old[13*8+:8])));
    bank_close = larger(bank_close, larger(16'(tm[12*8+:8]), 16'(old[12*8+:8])));
    bank_close += larger(16'(tm[1*8+:8]), 16'(old[1*8+:8]));
    rfc1 = larger(16'(tm[120+:10]), 16'(old[120+:10]));
    rfcsb = larger(16'(tm[130+:10]), 16'(old[130+:10]));
    close = power_exit + bank_close + 16'd16;
    same_bank = larger(rfcsb, bank_close) + 16'd32;
    sb_new = tm[172] && tm[173];
    sb_old = old[172] && old[173];
    if (!sb_new) refresh = rfc1 + close;
    else if (sb_old) refresh = power_exit + 16'd4 * same_bank;
    else refresh = power_exit + larger(rfc1 + 16'd32, same_bank) + 16'd3 * same_bank;
    interval_fits = interval_of(tm) >= refresh && interval_of(tm) >= t_xs + 16'd16;
    if (sb_old && !sb_new) interval_fits &= tm[156+:16] >= power_exit + 16'd4 * same_bank;
  endfunction

  assign power_exit = 16'(cfg_t_pd > cfg_t_cpded ? cfg_t_pd : cfg_t_cpded) + 16'(cfg_t_xp);

  // apb4 master rules
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!checking) s_apb_penable |-> s_apb_psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!checking) apb_setup |=> apb_access);
  a_access_stable :
  assert property (@(posedge clk) disable iff (!checking) apb_setup |=> apb_request_stable);
  a_wait_stable :
  assert property (@(posedge clk) disable iff (!checking)
                   apb_access_cycle |=> apb_access && apb_request_stable);
  a_access_ends :
  assert property (@(posedge clk) disable iff (!checking) apb_access && s_apb_pready |=> !s_apb_penable);
  a_select_known :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown({s_apb_psel, s_apb_penable}));

  // slave responses, one wait state
  a_one_wait :
  assert property (@(posedge clk) disable iff (!checking) apb_access_cycle |=> s_apb_pready);
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!checking) s_apb_pready |-> apb_access);
  a_ready_after_wait :
  assert property (@(posedge clk) disable iff (!past_ok) s_apb_pready |-> $past(apb_access_cycle));
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!checking) s_apb_pslverr |-> s_apb_pready);
  a_data_with_ready :
  assert property (@(posedge clk) disable iff (!checking)
                   s_apb_prdata != 32'd0 |-> apb_read_access && s_apb_pready);
  a_unmapped_error :
  assert property (@(posedge clk) disable iff (!checking)
                   apb_access_cycle && !reg_mapped |=> s_apb_pslverr);
  a_read_mapped_ok :
  assert property (@(posedge clk) disable iff (!checking)
                   apb_access_cycle && !s_apb_pwrite && reg_mapped |=> !s_apb_pslverr);
  a_read_known :
  assert property (@(posedge clk) disable iff (!checking) apb_read_access && s_apb_pready |-> read_known);

  // lock
  a_lock_holds :
  assert property (@(posedge clk) past_ok && $past(lock_reg) |-> lock_reg);
  a_locked_write_error :
  assert property (@(posedge clk) disable iff (!checking)
                   apb_access_cycle && s_apb_pwrite && lock_reg && reg_lockable |=> s_apb_pslverr);
  a_locked_shadow_stable :
  assert property (@(posedge clk) past_ok && $past(lock_reg) |-> $stable(map_shadow));

  // apply only after quiescence, and the active map is always valid
  a_map_apply_quiescent :
  assert property (@(posedge clk) disable iff (!checking)
                   map_apply_reg |-> quiescent_prev && map_pending_prev);
  a_timing_apply_quiescent :
  assert property (@(posedge clk) disable iff (!checking)
                   timing_apply_reg |-> quiescent_prev && timing_pending_prev);
  a_map_changes_on_apply :
  assert property (@(posedge clk) past_ok && $changed(map_active) |-> $past(map_apply_reg));
  a_timing_changes_on_apply :
  assert property (@(posedge clk) past_ok && $changed(timing_active) |-> $past(timing_apply_reg));
  a_geometry_clears_tracker :
  assert property (@(posedge clk) past_ok && $changed({cfg_map_two_ranks, cfg_map_row_bits}) |-> rh_clear_all);
  a_active_map_valid :
  assert property (@(posedge clk) disable iff (!checking) active_map_valid);
  a_active_timing_valid :
  assert property (@(posedge clk) disable iff (!checking) active_timing_valid);
  a_copy_interval_fits :
  assert property (@(posedge clk) disable iff (!past_ok)
                   cfg_timing_epoch != epoch_prev |->
                   interval_fits(timing_active, timing_active_prev, power_exit_prev, 16'(t_xs_prev)));
  a_check_interval_fits :
  assert property (@(posedge clk) disable iff (!past_ok) timing_apply_reg |->
                   ref_interval_fits == interval_fits(timing_shadow_next, timing_active, power_exit, 16'(cfg_t_xs)));
  a_pending_blocks :
  assert property (@(posedge clk) disable iff (!checking)
                   map_pending_reg || map_apply_reg || timing_pending_reg || timing_apply_reg
                   |-> apply_pending);
  a_refused_irq :
  assert property (@(posedge clk) disable iff (!checking) refused_rose |-> irq_status_reg[4]);

  // interrupt line. Bits 12 to 15 of IRQ_STATUS are held outside this unit, so only a base bit is
  // checked here, and the chipkill tests compare irq with IRQ_STATUS at the ports.
  a_irq_level :
  assert property (@(posedge clk) disable iff (!checking) |(irq_status_reg & ~irq_mask_reg) |-> irq);

  // counters step by at most one, saturate and change otherwise only when cleared
  for (genvar c = 0; c < 6; c++) begin : g_count
    logic [31:0] count;
    logic [31:0] count_prev;
    logic        clear;
    logic        clear_prev;

    assign count = count_value[c*32+:32];
    assign clear = write_counter && count_index == 3'(c);

    // explicit history flops, because $past inside this loop picked up another iteration
    always_ff @(posedge clk) begin
      count_prev <= count;
      clear_prev <= clear;
    end

    a_saturate :
    assert property (@(posedge clk) disable iff (!past_ok)
                     count_prev == 32'hFFFF_FFFF && !clear_prev |-> count == 32'hFFFF_FFFF);
    a_step :
    assert property (@(posedge clk) disable iff (!past_ok)
                     !clear_prev |-> count == count_prev || count == count_prev + 32'd1);
    a_clear :
    assert property (@(posedge clk) disable iff (!past_ok) clear_prev |-> count <= 32'd1);
  end

endmodule

bind lh_csr lh_csr_chk u_lh_csr_chk (.*);
