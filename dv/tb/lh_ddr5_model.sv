`include "lh_defs.vh"

module lh_ddr5_model
  import lh_ddr5_pkg::*;
#(
    parameter int RANKS = `LH_RANKS,
    parameter int BGS = `LH_BGS,
    parameter int INIT_CYCLES = 64,
    parameter int RL = 10,
    parameter int WL = 8,
    parameter int TRCD_NCK = 41,
    parameter int TRP_NCK = 41,
    parameter int TRAS_NCK = 82,
    parameter int TRC_NCK = 123,
    parameter int TRRD_S_NCK = 8,
    parameter int TRRD_L_NCK = 13,
    parameter int TCCD_S_NCK = 8,
    parameter int TCCD_L_NCK = 13,
    parameter int TFAW_NCK = 32,
    parameter int TWTR_S_NCK = 55,
    parameter int TWTR_L_NCK = 74,
    parameter int TRTW_NCK = 12,
    parameter int TRTP_NCK = 20,
    parameter int TWR_NCK = 125,
    parameter int TRANK_NCK = 10,
    parameter int TRFC1_NCK = 756,
    parameter int TRFCSB_NCK = 333,
    parameter int TPD_NCK = 20,
    parameter int TXP_NCK = 20,
    parameter int TCPDED_NCK = 13,
    parameter int TCSL_NCK = 26,
    parameter int TXS_NCK = 781,
    parameter int TXS_DLL_NCK = 2048,
    parameter int TREFI_NCK = 9984,
    parameter int TREFI2_NCK = 4992,
    parameter bit REF_FGR = 1'b1,
    parameter bit REF_SB_EN = 1'b1,
    parameter int REF_POSTPONE = 4,
    parameter int REF_PULLIN = 4,
    // the controller counts intervals from its own registered copy of init done
    parameter int REF_SLACK_CYCLES = 16,
    // cycles between rst_n at the pins and the controller acting on it
    parameter int RESET_LATENCY = 0,
    parameter int PRINT_LIMIT = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [`LH_CMD_W-1:0] cmd0,
    input logic [`LH_CMD_W-1:0] cmd1,
    input logic wdata_valid,
    input logic [`LH_BURST_W-1:0] wdata,
    output logic rdata_valid,
    output logic [`LH_BURST_W-1:0] rdata,
    output logic init_done
);

  lh_ddr5_device device;

  // location of the burst on rdata, -1 for none
  longint rdata_key;

  initial begin
    int rl;
    int wl;
    int refi;
    int refi2;
    rl = RL;
    wl = WL;
    refi = TREFI_NCK;
    refi2 = TREFI2_NCK;
    void'($value$plusargs("ddr5_rl=%d", rl));
    void'($value$plusargs("ddr5_wl=%d", wl));
    void'($value$plusargs("ddr5_refi=%d", refi));
    void'($value$plusargs("ddr5_refi2=%d", refi2));
    device = new($sformatf("%m"), RANKS, BGS, INIT_CYCLES, rl, wl, REF_SLACK_CYCLES, PRINT_LIMIT);
    device.set_timing(T_RCD, TRCD_NCK);
    device.set_timing(T_RP, TRP_NCK);
    device.set_timing(T_RAS, TRAS_NCK);
    device.set_timing(T_RC, TRC_NCK);
    device.set_timing(T_RRD_S, TRRD_S_NCK);
    device.set_timing(T_RRD_L, TRRD_L_NCK);
    device.set_timing(T_CCD_S, TCCD_S_NCK);
    device.set_timing(T_CCD_L, TCCD_L_NCK);
    device.set_timing(T_FAW, TFAW_NCK);
    device.set_timing(T_WTR_S, TWTR_S_NCK);
    device.set_timing(T_WTR_L, TWTR_L_NCK);
    device.set_timing(T_RTW, TRTW_NCK);
    device.set_timing(T_RTP, TRTP_NCK);
    device.set_timing(T_WR, TWR_NCK);
    device.set_timing(T_RANK, TRANK_NCK);
    device.set_timing(T_RFC1, TRFC1_NCK);
    device.set_timing(T_RFCSB, TRFCSB_NCK);
    device.set_timing(T_PD, TPD_NCK);
    device.set_timing(T_XP, TXP_NCK);
    device.set_timing(T_CPDED, TCPDED_NCK);
    device.set_timing(T_CSL, TCSL_NCK);
    device.set_timing(T_XS, TXS_NCK);
    device.set_timing(T_XS_DLL, TXS_DLL_NCK);
    device.set_refresh(REF_FGR, REF_SB_EN, REF_POSTPONE, REF_PULLIN, refi, refi2);
    device.reset_latency = RESET_LATENCY;
    device.refresh_trace = $test$plusargs("ddr5_refresh_trace");
    init_done = 1'b0;
    rdata_valid = 1'b0;
    rdata = '0;
    rdata_key = -1;
  end

  always @(posedge clk) begin
    device.clock(rst_n, cmd0, cmd1, wdata_valid, wdata);
    init_done <= device.init_done;
    rdata_valid <= device.out_valid;
    rdata <= device.out_data;
    rdata_key <= device.out_valid ? device.out_key : -1;
  end

  // test hooks
  function automatic int violation_total();
    return device.violations;
  endfunction

  function automatic void set_timing(int kind, int nck);
    device.set_timing(kind, nck);
  endfunction

  function automatic void set_latency(int rl, int wl);
    device.set_latency(rl, wl);
  endfunction

  // takes effect at the next init done or self-refresh exit
  function automatic void set_refresh(bit fgr, bit sb_en, int postpone, int pullin, int refi_nck,
                                      int refi2_nck);
    device.set_refresh(fgr, sb_en, postpone, pullin, refi_nck, refi2_nck);
  endfunction

  function automatic void set_rate(int value);
    device.set_rate(value);
  endfunction

  function automatic void set_refresh_check(bit on);
    device.set_refresh_check(on);
  endfunction

  // a timing apply from its APB access cycle, and the STATUS reads that place its cycle q
  function automatic void timing_apply(longint access, bit fgr, bit sb_en, int postpone, int pullin, int refi_nck,
                                       int refi2_nck);
    device.timing_apply(access, fgr, sb_en, postpone, pullin, refi_nck, refi2_nck);
  endfunction

  function automatic void timing_status(longint access, bit pending);
    device.timing_status(access, pending);
  endfunction

  function automatic int refresh_balance(int rank);
    return device.refresh_balance(rank);
  endfunction

  function automatic void refresh_finish();
    device.refresh_finish();
  endfunction

  function automatic void set_refresh_mode_check(bit on);
    device.set_refresh_mode_check(on);
  endfunction

  function automatic void set_unwritten(int mode);
    device.set_unwritten(mode);
  endfunction

  // disturbance oracle: victims whose aggressor ACTs since their last refresh reach the bound
  function automatic void set_oracle(bit on, int radius, int bound, int window, int rows);
    device.set_oracle(on, radius, bound, window, rows);
  endfunction

  function automatic void set_oracle_bound(int bound);
    device.set_oracle_bound(bound);
  endfunction

  function automatic void clear_oracle();
    device.clear_oracle();
  endfunction

  function automatic int oracle_violation_total();
    return device.oracle_violation_total();
  endfunction

  function automatic int oracle_max_count();
    return device.oracle_max_count();
  endfunction

  function automatic void clear_violations();
    device.clear_violations();
  endfunction

  function automatic int violation_count(int kind);
    return device.violation_count(kind);
  endfunction

  function automatic void report();
    device.report();
  endfunction

  function automatic longint reads_issued();
    return device.reads_issued();
  endfunction

  function automatic bit peek(int rank, int bg, int bank, int row, int col, output burst_t data);
    return device.peek(rank, bg, bank, row, col, data);
  endfunction

  function automatic void poke(int rank, int bg, int bank, int row, int col, burst_t data);
    device.poke(rank, bg, bank, row, col, data);
  endfunction

  // stored bursts keep the flip, so every later read sees it until a write
  function automatic void flip_bits(int rank, int bg, int bank, int row, int col, burst_t mask);
    device.flip_bits(rank, bg, bank, row, col, mask);
  endfunction

  // rank, bg or bank of -1 match any
  function automatic void fail_device(int failed, bit random, logic [3:0] value, int rank, int bg,
                                      int bank, int row_low, int row_high);
    device.fail_device(failed, random, value, rank, bg, bank, row_low, row_high);
  endfunction

  // kind is FAULT_STUCK, FAULT_RANDOM or FAULT_BIT, and percent the share of matching reads hit
  function automatic void fault_device(int kind, int percent, int failed, logic [3:0] value, int rank,
                                       int bg, int bank, int row_low, int row_high);
    device.fault_device(kind, percent, failed, value, rank, bg, bank, row_low, row_high);
  endfunction

  function automatic void clear_device_faults();
    device.clear_device_faults();
  endfunction

  // mask is xored into one symbol of the next read of the location only
  function automatic void one_shot_error(int rank, int bg, int bank, int row, int col, int codeword,
                                         int failed, logic [7:0] mask);
    device.one_shot_error(rank, bg, bank, row, col, codeword, failed, mask);
  endfunction

  function automatic int one_shots_armed();
    return device.one_shots_armed();
  endfunction

  function automatic void clear_one_shots();
    device.clear_one_shots();
  endfunction

  function automatic longint read_commands_at(int rank, int bg, int bank, int row, int col);
    return device.read_commands_at(rank, bg, bank, row, col);
  endfunction

  function automatic longint write_commands_at(int rank, int bg, int bank, int row, int col);
    return device.write_commands_at(rank, bg, bank, row, col);
  endfunction

  function automatic int injection_count();
    return device.injections.size();
  endfunction

  function automatic void injection_at(int index, output longint at_cycle, output longint key,
                                       output int kind, output int failed);
    at_cycle = device.injections[index].cycle;
    key = device.injections[index].key;
    kind = device.injections[index].kind;
    failed = device.injections[index].device;
  endfunction

  // read index counts every RD and RDA since time zero
  function automatic void phy_fault_at_read(int kind, longint index);
    device.phy_fault_at_read(kind, index);
  endfunction

  function automatic void phy_fault_at_line(int kind, int rank, int bg, int bank, int row, int col);
    device.phy_fault_at_line(kind, rank, bg, bank, row, col);
  endfunction

endmodule
