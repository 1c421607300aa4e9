`include "lh_defs.vh"

module tb_lh_csr;

  import "DPI-C" function int lh_csr_reg_count();
  import "DPI-C" function string lh_csr_reg_name(input int index);
  import "DPI-C" function string lh_csr_reg_kind(input int index);
  import "DPI-C" function int lh_csr_reg_offset(input int index);
  import "DPI-C" function int lh_csr_reg_reset(input int index, input int reduced);
  import "DPI-C" function int lh_csr_reg_mask(input int index, input int reduced);
  import "DPI-C" function int lh_csr_field(input string name);
  import "DPI-C" function int lh_csr_pack_lat(input int rl, input int wl);
  import "DPI-C" function int lh_csr_pack_ref_ctrl(
    input int fgr,
    input int sb_en,
    input int postpone,
    input int pullin
  );
  import "DPI-C" function int lh_csr_pack_map_cfg(input int row_bits, input int two_ranks);
  import "DPI-C" function int lh_map_dpi_valid(
    input int reduced,
    input int map_cfg,
    input int xor0,
    input int xor1,
    input int xor2,
    input int xor3
  );

`ifdef LH_REDUCED
  localparam int Reduced = 1;
`else
  localparam int Reduced = 0;
`endif
  localparam int Sub = `LH_SUBCH;
  localparam int CycleLimit = 200000;
  localparam int MaxReports = 12;
  localparam int RandomAccesses = 600;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [`LH_APB_ADDR_W-1:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;

  logic [Sub-1:0] init_done;
  logic quiescent;
  logic [Sub-1:0] ecc_ce_event;
  logic [Sub-1:0] ecc_ue_event;
  logic [Sub-1:0] phy_err_event;
  logic ctrl_enable;
  logic apply_pending;
  logic irq;

  logic [4:0] cfg_map_row_bits;
  logic cfg_map_two_ranks;
  logic [`LH_COL_LOW_W-1:0] cfg_map_col_low;
  logic [111:0] cfg_map_xor;
  logic rh_clear_all;
  logic [7:0] cfg_t_rcd;
  logic [7:0] cfg_t_rp;
  logic [7:0] cfg_t_ras;
  logic [7:0] cfg_t_rc;
  logic [7:0] cfg_t_rrd_s;
  logic [7:0] cfg_t_rrd_l;
  logic [7:0] cfg_t_ccd_s;
  logic [7:0] cfg_t_ccd_l;
  logic [7:0] cfg_t_faw;
  logic [7:0] cfg_t_wtr_s;
  logic [7:0] cfg_t_wtr_l;
  logic [7:0] cfg_t_rtw;
  logic [7:0] cfg_t_rtp;
  logic [7:0] cfg_t_wr;
  logic [7:0] cfg_t_rank;
  logic [9:0] cfg_t_rfc1;
  logic [9:0] cfg_t_rfcsb;
  logic [15:0] cfg_t_refi;
  logic [15:0] cfg_t_refi2;
  logic cfg_ref_fgr;
  logic cfg_ref_sb_en;
  logic [3:0] cfg_ref_postpone;
  logic [3:0] cfg_ref_pullin;
  logic cfg_timing_epoch;
  logic [5:0] cfg_lat_rl;
  logic [5:0] cfg_lat_wl;
  logic [5:0] cfg_wm_high;
  logic [5:0] cfg_wm_low;
  logic [15:0] cfg_age_cap;
  logic [15:0] cfg_ins_age_cap;
  logic [7:0] cfg_rank_run;
  logic [6:0] cfg_port_cap_rd;
  logic [5:0] cfg_port_cap_wr;
  logic [1:0] cfg_page_policy;
  logic [15:0] cfg_page_idle_close;
  logic [31:0] cfg_qos_map;
  logic [15:0] cfg_throttle_interval;
  logic [3:0] cfg_throttle_force;
  logic [Sub*`LH_RANKS-1:0] mark_valid;
  logic [4*Sub*`LH_RANKS-1:0] mark_device;
  logic cfg_scrub_enable;
  logic [23:0] cfg_scrub_interval;

  // register table from the c side, keyed by name and by offset
  int reg_off[string];
  string reg_kind[int];
  string reg_name[int];
  logic [31:0] reg_reset[int];
  logic [31:0] reg_mask[int];
  int timing_names[$];
  string power_names[3] = '{"T_PD", "T_XP", "T_CPDED"};

  // expected register contents and active copies
  logic [31:0] mirror[int];
  logic [31:0] active[int];
  logic [31:0] irq_status;
  logic [31:0] counter[int];
  logic map_refused;
  logic timing_refused;
  logic mirror_pending_map = 1'b0;
  logic mirror_pending_timing = 1'b0;
  logic epoch_expected = 1'b0;
  logic mirror_lock = 1'b0;
  logic log_overflow = 1'b0;
  logic [Sub-1:0] ecc_event_valid;
  logic [Sub*`LH_EV_W-1:0] ecc_event;
  int ras_count[2][2][10];
  int mark_cfg_threshold = 0;
  int log_count = 0;
  logic [31:0] log_first_info = '0;
  logic [31:0] log_latest_info = '0;
  logic [15:0] log_first_row = '0;
  logic [15:0] log_latest_row = '0;
  int log_events = 0;
  int auto_marks = 0;

  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;
  int errors = 0;
  int cycles = 0;
  int accesses = 0;
  int applied = 0;
  int refused = 0;

  // tracker clears, expected after an apply that changes ROW_BITS, TWO_RANKS or FGR
  int rh_clears = 0;
  int clear_applies = 0;
  int keep_applies = 0;
  logic clear_expected = 1'b0;

  always #5 clk = ~clk;

  lh_csr dut (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pstrb(s_apb_pstrb),
    .s_apb_pprot(s_apb_pprot),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .init_done(init_done),
    .quiescent(quiescent),
    .ecc_ce_event(ecc_ce_event),
    .ecc_ue_event(ecc_ue_event),
    .phy_err_event(phy_err_event),
    .rh_ev_to_heavy('0),
    .rh_ev_heavy_window('0),
    .rh_ev_to_light('0),
    .rh_ev_parity_err('0),
    .mit_ev_count('0),
    .mit_ev_sample('0),
    .mit_ev_stall('0),
    .mit_charge_valid('0),
    .mit_charge_port('0),
    .ctrl_enable(ctrl_enable),
    .apply_pending(apply_pending),
    .irq(irq),
    .cfg_map_row_bits(cfg_map_row_bits),
    .cfg_map_two_ranks(cfg_map_two_ranks),
    .cfg_map_col_low(cfg_map_col_low),
    .cfg_map_xor(cfg_map_xor),
    .rh_clear_all(rh_clear_all),
    .cfg_t_rcd(cfg_t_rcd),
    .cfg_t_rp(cfg_t_rp),
    .cfg_t_ras(cfg_t_ras),
    .cfg_t_rc(cfg_t_rc),
    .cfg_t_rrd_s(cfg_t_rrd_s),
    .cfg_t_rrd_l(cfg_t_rrd_l),
    .cfg_t_ccd_s(cfg_t_ccd_s),
    .cfg_t_ccd_l(cfg_t_ccd_l),
    .cfg_t_faw(cfg_t_faw),
    .cfg_t_wtr_s(cfg_t_wtr_s),
    .cfg_t_wtr_l(cfg_t_wtr_l),
    .cfg_t_rtw(cfg_t_rtw),
    .cfg_t_rtp(cfg_t_rtp),
    .cfg_t_wr(cfg_t_wr),
    .cfg_t_rank(cfg_t_rank),
    .cfg_t_rfc1(cfg_t_rfc1),
    .cfg_t_rfcsb(cfg_t_rfcsb),
    .cfg_t_refi(cfg_t_refi),
    .cfg_t_refi2(cfg_t_refi2),
    .cfg_ref_fgr(cfg_ref_fgr),
    .cfg_ref_sb_en(cfg_ref_sb_en),
    .cfg_ref_postpone(cfg_ref_postpone),
    .cfg_ref_pullin(cfg_ref_pullin),
    .cfg_timing_epoch(cfg_timing_epoch),
    .cfg_lat_rl(cfg_lat_rl),
    .cfg_lat_wl(cfg_lat_wl),
    .cfg_wm_high(cfg_wm_high),
    .cfg_wm_low(cfg_wm_low),
    .cfg_age_cap(cfg_age_cap),
    .cfg_ins_age_cap(cfg_ins_age_cap),
    .cfg_rank_run(cfg_rank_run),
    .cfg_port_cap_rd(cfg_port_cap_rd),
    .cfg_port_cap_wr(cfg_port_cap_wr),
    .cfg_page_policy(cfg_page_policy),
    .cfg_page_idle_close(cfg_page_idle_close),
    .cfg_qos_map(cfg_qos_map),
    .cfg_throttle_interval(cfg_throttle_interval),
    .cfg_throttle_force(cfg_throttle_force),
    .ecc_event_valid(ecc_event_valid),
    .ecc_event(ecc_event),
    .scrub_pass_event('0),
    .mark_valid(mark_valid),
    .mark_device(mark_device),
    .cfg_scrub_enable(cfg_scrub_enable),
    .cfg_scrub_interval(cfg_scrub_interval),
    .pm_state('0),
    .pm_ev_pd_entry('0),
    .pm_ev_sr_entry('0),
    .pm_gate_enable('1),
    .cfg_pd_en(),
    .cfg_sr_en(),
    .cfg_pd_idle(),
    .cfg_sr_idle(),
    .cfg_t_pd(),
    .cfg_t_xp(),
    .cfg_t_cpded(),
    .cfg_t_csl(),
    .cfg_t_xs(),
    .cfg_t_xs_dll()
  );

  always @(posedge clk) if (rst_n && rh_clear_all) rh_clears <= rh_clears + 1;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % longint'(limit));
  endfunction

  function automatic int unsigned rand_range(int unsigned low, int unsigned high);
    return low + rand_below(high - low + 1);
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= MaxReports) $display("ERROR cycle %0d: %s", cycles, what);
  endtask

  function automatic int off(string name);
    if (!reg_off.exists(name)) $fatal(1, "no register %s in the register table", name);
    return reg_off[name];
  endfunction

  function automatic logic [31:0] field(string name);
    int value = lh_csr_field(name);
    if (value == -1) $fatal(1, "no field %s in the register header", name);
    return value;
  endfunction

  // apb

  // one driver process, so that its code is not copied into every caller
  logic apb_write;
  int apb_addr;
  logic [31:0] apb_wdata;
  logic [3:0] apb_strb;
  logic [31:0] apb_rdata;
  logic apb_err;
  int apb_requests = 0;
  int apb_answers = 0;
  int apb_waits;

  task automatic apb(input logic write, input int addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    apb_write = write;
    apb_addr = addr;
    apb_wdata = wdata;
    apb_strb = strb;
    apb_requests++;
    wait (apb_answers == apb_requests);
    rdata = apb_rdata;
    err = apb_err;
  endtask

  always @(apb_requests) if (apb_requests != apb_answers) begin
    repeat (rand_below(4)) @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = apb_write;
    s_apb_paddr = `LH_APB_ADDR_W'(apb_addr) | `LH_APB_ADDR_W'(rand_below(4));
    s_apb_pwdata = apb_write ? apb_wdata : 32'(rand64());
    s_apb_pstrb = apb_write ? apb_strb : 4'd0;
    s_apb_pprot = 3'(rand_below(8));
    @(negedge clk);
    s_apb_penable = 1'b1;
    apb_waits = 0;
    #4;
    while (s_apb_pready !== 1'b1) begin
      if (apb_waits > 1) fail("pready low for more than one wait state");
      apb_waits++;
      @(negedge clk);
      #4;
    end
    if (apb_waits != 1) fail($sformatf("access took %0d wait states, expected 1", apb_waits));
    apb_rdata = s_apb_prdata;
    apb_err = s_apb_pslverr;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = `LH_APB_ADDR_W'(rand64());
    accesses++;
    apb_answers = apb_requests;
  end

  task automatic write_reg(input int addr, input logic [31:0] data, input logic expect_err = 1'b0,
                           input logic [3:0] strb = 4'hf);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %03h = %h strb %b: pslverr %b, expected %b", addr, data, strb, err,
                     expect_err));
  endtask

  task automatic read_reg(input int addr, output logic [31:0] data, input logic expect_err = 1'b0);
    logic err;
    apb(1'b0, addr, '0, '0, data, err);
    if (err !== expect_err)
      fail($sformatf("read %03h: pslverr %b, expected %b", addr, err, expect_err));
  endtask

  task automatic check_reg(input int addr, input logic [31:0] expected, input string why = "");
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== expected)
      fail($sformatf("read %s (%03h) %s: %h, expected %h", reg_name[addr], addr, why, data,
                     expected));
  endtask

  // expected values

  function automatic logic all_init_done();
    return &init_done;
  endfunction

  function automatic logic [31:0] status_expected();
    logic [31:0] value = '0;
    logic pending = mirror_pending_map || mirror_pending_timing;
    if (init_done[0]) value |= field("LH_STATUS_INIT_DONE0");
    if (Reduced != 0 || init_done[Sub-1]) value |= field("LH_STATUS_INIT_DONE1");
    if (mirror_pending_map) value |= field("LH_STATUS_MAP_PENDING");
    if (mirror_pending_timing) value |= field("LH_STATUS_TIMING_PENDING");
    if (map_refused) value |= field("LH_STATUS_MAP_REFUSED");
    if (timing_refused) value |= field("LH_STATUS_TIMING_REFUSED");
    if (quiescent) value |= field("LH_STATUS_QUIESCENT");
    if (mirror[off("CTRL")][0] && all_init_done() && !pending) value |= field("LH_STATUS_READY");
    return value;
  endfunction

  function automatic logic [31:0] read_expected(int addr);
    case (reg_kind[addr])
      "ro": begin
        if (addr == off("STATUS")) return status_expected();
        if (addr == off("LOG_FIRST_INFO")) return log_first_info;
        if (addr == off("LOG_FIRST_ROW")) return {16'd0, log_first_row};
        if (addr == off("LOG_LATEST_INFO")) return log_latest_info;
        if (addr == off("LOG_LATEST_ROW")) return {16'd0, log_latest_row};
        return reg_reset[addr];
      end
      "wo": return '0;
      "w1c": return addr == off("IRQ_STATUS") ? irq_status : {31'd0, log_overflow};
      "rc": return counter[addr];
      "lock": return {31'd0, mirror_lock};
      default: return mirror[addr];
    endcase
  endfunction

  function automatic logic writable(int addr);
    string kind = reg_kind[addr];
    return kind == "rw" || kind == "lrw" || kind == "map" || kind == "timing";
  endfunction

  function automatic int max_of(int a, int b);
    return a > b ? a : b;
  endfunction

  // a timing term of the interval rule: the larger of the active and the new value
  function automatic int larger_active(string name, int value);
    return max_of(value, int'(active[off(name)] & reg_mask[off(name)]));
  endfunction

  function automatic logic same_bank_active();
    return active[off("REF_CTRL")][0] && active[off("REF_CTRL")][1];
  endfunction

  // power-down exit with the power timing in force
  function automatic int power_down_exit();
    int t_pd = int'(mirror[off("T_PD")] & 32'hff);
    int t_xp = int'(mirror[off("T_XP")] & 32'hff);
    int t_cpded = int'(mirror[off("T_CPDED")] & 32'hff);
    return max_of(t_pd, t_cpded) + t_xp;
  endfunction

  // closing one bank once it may be precharged
  function automatic int bank_close(int t_ras, int t_wr, int t_rtp, int t_rp);
    int row = max_of(larger_active("T_RAS", t_ras), max_of(larger_active("T_WR", t_wr), larger_active("T_RTP", t_rtp)));
    return row + larger_active("T_RP", t_rp);
  endfunction

  // T_CLOSE, the close of the banks after a power-down exit
  function automatic int timing_close(int t_ras, int t_wr, int t_rtp, int t_rp);
    return power_down_exit() + bank_close(t_ras, t_wr, t_rtp, t_rp) + 16;
  endfunction

  // T_SB, one REFSB of a set
  function automatic int same_bank_step(int t_rfcsb, int t_ras, int t_wr, int t_rtp, int t_rp);
    return max_of(larger_active("T_RFCSB", t_rfcsb), bank_close(t_ras, t_wr, t_rtp, t_rp)) + 32;
  endfunction

  // shortest interval of the refresh mode that an apply takes, against the active values
  function automatic int interval_needed(logic fgr, logic sb_en, int t_rfc1, int t_rfcsb, int t_ras, int t_wr,
                                         int t_rtp, int t_rp);
    int close = timing_close(t_ras, t_wr, t_rtp, t_rp);
    int step = same_bank_step(t_rfcsb, t_ras, t_wr, t_rtp, t_rp);
    int rfc1 = larger_active("T_RFC1", t_rfc1);
    int t_xs = int'(mirror[off("T_XS")] & 32'h3ff);
    int refresh;
    if (!(fgr && sb_en)) refresh = rfc1 + close;
    else if (same_bank_active()) refresh = power_down_exit() + 4 * step;
    else refresh = power_down_exit() + max_of(rfc1 + 32, step) + 3 * step;
    return max_of(refresh, t_xs + 16);
  endfunction

  // shortest T_REFI2 at which an apply that leaves same-bank refresh completes a set in progress
  function automatic int kept_set_needed(logic fgr, logic sb_en, int t_rfcsb, int t_ras, int t_wr, int t_rtp,
                                         int t_rp);
    if (!same_bank_active() || (fgr && sb_en)) return 0;
    return power_down_exit() + 4 * same_bank_step(t_rfcsb, t_ras, t_wr, t_rtp, t_rp);
  endfunction

  function automatic int shadow_value(string name);
    return int'(mirror[off(name)] & reg_mask[off(name)]);
  endfunction

  function automatic int shadow_interval_needed();
    logic [31:0] ref_ctrl = mirror[off("REF_CTRL")];
    return interval_needed(ref_ctrl[0], ref_ctrl[1], shadow_value("T_RFC1"), shadow_value("T_RFCSB"),
                           shadow_value("T_RAS"), shadow_value("T_WR"), shadow_value("T_RTP"), shadow_value("T_RP"));
  endfunction

  function automatic int shadow_kept_set_needed();
    logic [31:0] ref_ctrl = mirror[off("REF_CTRL")];
    return kept_set_needed(ref_ctrl[0], ref_ctrl[1], shadow_value("T_RFCSB"), shadow_value("T_RAS"),
                           shadow_value("T_WR"), shadow_value("T_RTP"), shadow_value("T_RP"));
  endfunction

  function automatic logic timing_valid();
    logic [31:0] lat = mirror[off("LAT")];
    logic [31:0] ref_ctrl = mirror[off("REF_CTRL")];
    logic fgr = (ref_ctrl & field("LH_REF_CTRL_FGR")) != 0;
    logic sb_en = (ref_ctrl & field("LH_REF_CTRL_SB_EN")) != 0;
    int limit = fgr ? 8 : 4;
    foreach (timing_names[i]) begin
      if ((mirror[timing_names[i]] & reg_mask[timing_names[i]]) == 0) return 1'b0;
    end
    if ((mirror[off("T_REFI")] & 32'hffff) < 64) return 1'b0;
    if ((mirror[off("T_REFI2")] & 32'hffff) < 64) return 1'b0;
    if (lat[5:0] < 2) return 1'b0;
    if (lat[13:8] < 4 || lat[13:8] > 16) return 1'b0;
    if (ref_ctrl[7:4] < 1 || ref_ctrl[7:4] > limit) return 1'b0;
    if (ref_ctrl[11:8] < 1 || ref_ctrl[11:8] > limit) return 1'b0;
    if (shadow_value(fgr ? "T_REFI2" : "T_REFI") < shadow_interval_needed()) return 1'b0;
    if (shadow_value("T_REFI2") < shadow_kept_set_needed()) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic map_valid();
    return lh_map_dpi_valid(Reduced, int'(mirror[off("MAP_CFG")]), int'(mirror[off("MAP_XOR0")]),
                            int'(mirror[off("MAP_XOR1")]), int'(mirror[off("MAP_XOR2")]),
                            int'(mirror[off("MAP_XOR3")])) != 0;
  endfunction

  function automatic logic [31:0] act(string name);
    return active[off(name)];
  endfunction

  // compare every configuration output with the active copies
  string check_where;
  logic check_pending_known;
  int check_requests = 0;
  int check_answers = 0;

  task automatic check_active(string where, logic pending_known = 1'b1);
    check_where = where;
    check_pending_known = pending_known;
    check_requests++;
    wait (check_answers == check_requests);
  endtask

  always @(check_requests) if (check_requests != check_answers) begin
    string bad;
    logic [111:0] xor_expected;
    logic [63:0] marks;
    logic [31:0] mark;
    int rank;
    bad = "";
    xor_expected = {act("MAP_XOR3")[15:0], act("MAP_XOR2"), act("MAP_XOR1"), act("MAP_XOR0")};
    if (cfg_map_row_bits !== act("MAP_CFG")[4:0]) bad = {bad, " map_row_bits"};
    if (cfg_map_two_ranks !== act("MAP_CFG")[8]) bad = {bad, " map_two_ranks"};
    if (cfg_map_col_low !== act("MAP_CFG")[`LH_MAP_CFG_COL_LOW+:`LH_COL_LOW_W]) bad = {bad, " map_col_low"};
    if (cfg_map_xor !== xor_expected) bad = {bad, " map_xor"};
    if (cfg_t_rcd !== act("T_RCD")[7:0]) bad = {bad, " t_rcd"};
    if (cfg_t_rp !== act("T_RP")[7:0]) bad = {bad, " t_rp"};
    if (cfg_t_ras !== act("T_RAS")[7:0]) bad = {bad, " t_ras"};
    if (cfg_t_rc !== act("T_RC")[7:0]) bad = {bad, " t_rc"};
    if (cfg_t_rrd_s !== act("T_RRD_S")[7:0]) bad = {bad, " t_rrd_s"};
    if (cfg_t_rrd_l !== act("T_RRD_L")[7:0]) bad = {bad, " t_rrd_l"};
    if (cfg_t_ccd_s !== act("T_CCD_S")[7:0]) bad = {bad, " t_ccd_s"};
    if (cfg_t_ccd_l !== act("T_CCD_L")[7:0]) bad = {bad, " t_ccd_l"};
    if (cfg_t_faw !== act("T_FAW")[7:0]) bad = {bad, " t_faw"};
    if (cfg_t_wtr_s !== act("T_WTR_S")[7:0]) bad = {bad, " t_wtr_s"};
    if (cfg_t_wtr_l !== act("T_WTR_L")[7:0]) bad = {bad, " t_wtr_l"};
    if (cfg_t_rtw !== act("T_RTW")[7:0]) bad = {bad, " t_rtw"};
    if (cfg_t_rtp !== act("T_RTP")[7:0]) bad = {bad, " t_rtp"};
    if (cfg_t_wr !== act("T_WR")[7:0]) bad = {bad, " t_wr"};
    if (cfg_t_rank !== act("T_RANK")[7:0]) bad = {bad, " t_rank"};
    if (cfg_t_rfc1 !== act("T_RFC1")[9:0]) bad = {bad, " t_rfc1"};
    if (cfg_t_rfcsb !== act("T_RFCSB")[9:0]) bad = {bad, " t_rfcsb"};
    if (cfg_t_refi !== act("T_REFI")[15:0]) bad = {bad, " t_refi"};
    if (cfg_t_refi2 !== act("T_REFI2")[15:0]) bad = {bad, " t_refi2"};
    if (cfg_ref_fgr !== act("REF_CTRL")[0]) bad = {bad, " ref_fgr"};
    if (cfg_ref_sb_en !== act("REF_CTRL")[1]) bad = {bad, " ref_sb_en"};
    if (cfg_ref_postpone !== act("REF_CTRL")[7:4]) bad = {bad, " ref_postpone"};
    if (cfg_ref_pullin !== act("REF_CTRL")[11:8]) bad = {bad, " ref_pullin"};
    if (cfg_timing_epoch !== epoch_expected) bad = {bad, " timing_epoch"};
    if (cfg_lat_rl !== act("LAT")[5:0]) bad = {bad, " lat_rl"};
    if (cfg_lat_wl !== act("LAT")[13:8]) bad = {bad, " lat_wl"};
    if (cfg_wm_high !== act("SCHED_WM")[5:0]) bad = {bad, " wm_high"};
    if (cfg_wm_low !== act("SCHED_WM")[13:8]) bad = {bad, " wm_low"};
    if (cfg_age_cap !== act("AGE_CAP")[15:0]) bad = {bad, " age_cap"};
    if (cfg_ins_age_cap !== act("INS_AGE_CAP")[15:0]) bad = {bad, " ins_age_cap"};
    if (cfg_rank_run !== act("RANK_RUN")[7:0]) bad = {bad, " rank_run"};
    if (cfg_port_cap_rd !== act("PORT_CAP")[6:0]) bad = {bad, " port_cap_rd"};
    if (cfg_port_cap_wr !== act("PORT_CAP")[13:8]) bad = {bad, " port_cap_wr"};
    if (cfg_page_policy !== act("PAGE")[1:0]) bad = {bad, " page_policy"};
    if (cfg_page_idle_close !== act("PAGE")[31:16]) bad = {bad, " page_idle_close"};
    if (cfg_qos_map !== act("QOS_MAP")) bad = {bad, " qos_map"};
    if (cfg_throttle_interval !== act("THROTTLE")[15:0]) bad = {bad, " throttle_interval"};
    if (cfg_throttle_force !== act("THROTTLE")[19:16]) bad = {bad, " throttle_force"};
    marks = {act("MARK1"), act("MARK0")};
    for (int m = 0; m < Sub * `LH_RANKS; m++) begin
      mark = marks[32*(m/`LH_RANKS)+:32];
      rank = m % `LH_RANKS;
      if (mark_valid[m] !== mark[8*rank] || mark_device[4*m+:4] !== mark[8*rank+4+:4])
        bad = {bad, $sformatf(" mark%0d", m)};
    end
    if (cfg_scrub_enable !== act("SCRUB_CTRL")[0]) bad = {bad, " scrub_enable"};
    if (cfg_scrub_interval !== act("SCRUB_INTERVAL")[23:0]) bad = {bad, " scrub_interval"};
    if (ctrl_enable !== mirror[off("CTRL")][0]) bad = {bad, " ctrl_enable"};
    if (check_pending_known && apply_pending !== (mirror_pending_map || mirror_pending_timing))
      bad = {bad, " apply_pending"};
    if (irq !== |(irq_status & ~mirror[off("IRQ_MASK")])) bad = {bad, " irq"};
    if (bad != "") fail($sformatf("%s: outputs differ:%s", check_where, bad));
    check_answers = check_requests;
  end

  string sweep_where;
  int sweep_requests = 0;
  int sweep_answers = 0;

  task automatic check_all_regs(string where);
    sweep_where = where;
    sweep_requests++;
    wait (sweep_answers == sweep_requests);
  endtask

  always @(sweep_requests) if (sweep_requests != sweep_answers) begin
    foreach (reg_name[addr]) check_reg(addr, read_expected(addr), sweep_where);
    sweep_answers = sweep_requests;
  end

  task automatic settle();
    repeat (3) @(negedge clk);
  endtask

  // writes that the mirror follows

  int mirrored_addr;
  logic [31:0] mirrored_data;
  int mirrored_requests = 0;
  int mirrored_answers = 0;

  task automatic write_mirrored(input int addr, input logic [31:0] data);
    mirrored_addr = addr;
    mirrored_data = data;
    mirrored_requests++;
    wait (mirrored_answers == mirrored_requests);
  endtask

  always @(mirrored_requests) if (mirrored_requests != mirrored_answers) begin
    int addr;
    logic [31:0] data;
    addr = mirrored_addr;
    data = mirrored_data;
    write_reg(addr, data);
    case (reg_kind[addr])
      "rw": begin
        mirror[addr] = data & reg_mask[addr];
        active[addr] = mirror[addr];
      end
      "lrw": begin
        if (!mirror_lock) begin
          mirror[addr] = data & reg_mask[addr];
          if (addr == off("MARK_CFG")) begin
            clear_ras_counts();
            mark_cfg_threshold = int'(data[7:0]);
          end
        end
        active[addr] = mirror[addr];
      end
      "map", "timing": mirror[addr] = data & reg_mask[addr];
      "w1c": begin
        if (addr == off("IRQ_STATUS")) irq_status &= ~data;
        else if (data[0]) clear_log();
      end
      "rc": counter[addr] = '0;
      "lock": if (data[0]) mirror_lock = 1'b1;
      default: ;
    endcase
    mirrored_answers = mirrored_requests;
  end

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    ecc_ce_event = '0;
    ecc_ue_event = '0;
    phy_err_event = '0;
    repeat (16) @(negedge clk);
    rst_n = 1'b1;
    foreach (reg_name[addr]) begin
      mirror[addr] = reg_reset[addr];
      active[addr] = reg_reset[addr];
      if (reg_kind[addr] == "rc") counter[addr] = '0;
    end
    irq_status = '0;
    map_refused = 1'b0;
    timing_refused = 1'b0;
    mirror_pending_map = 1'b0;
    mirror_pending_timing = 1'b0;
    epoch_expected = 1'b0;
    mirror_lock = 1'b0;
    ecc_event_valid = '0;
    ecc_event = '0;
    clear_log();
    clear_ras_counts();
    mark_cfg_threshold = 0;
  endtask

  function automatic void clear_log();
    log_overflow = 1'b0;
    log_count = 0;
    log_first_info = '0;
    log_latest_info = '0;
    log_first_row = '0;
    log_latest_row = '0;
  endfunction

  function automatic void clear_ras_counts();
    for (int s = 0; s < 2; s++)
      for (int r = 0; r < 2; r++) for (int d = 0; d < 10; d++) ras_count[s][r][d] = 0;
  endfunction

  // phases

  task automatic test_reset_values();
    check_active("after reset");
    check_all_regs("after reset");
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    logic [31:0] patterns[5];
    foreach (reg_name[addr]) begin
      if (!writable(addr)) continue;
      if (addr == off("CTRL")) continue;
      patterns = '{32'hffff_ffff, 32'h0, 32'h5555_aaaa, 32'haaaa_5555, 32'(rand64())};
      foreach (patterns[i]) begin
        value = patterns[i];
        write_mirrored(addr, value);
        check_reg(addr, read_expected(addr), "after write");
        settle();
        check_active($sformatf("after write of %s", reg_name[addr]));
      end
    end

    // restore the reset map and timing so later applies start from known values
    foreach (reg_name[addr]) begin
      if (reg_kind[addr] == "map" || reg_kind[addr] == "timing") write_mirrored(addr, reg_reset[addr]);
    end
    check_all_regs("after read and write");
  endtask

  task automatic test_ro_and_unmapped();
    logic [31:0] data;
    int unmapped = 0;
    foreach (reg_kind[addr]) begin
      if (reg_kind[addr] == "ro") write_reg(addr, 32'(rand64()), 1'b1);
    end
    for (int addr = 0; addr < (1 << `LH_APB_ADDR_W); addr += 4) begin
      if (reg_kind.exists(addr)) continue;
      read_reg(addr, data, 1'b1);
      write_reg(addr, 32'(rand64()), 1'b1, rand_below(2) != 0 ? 4'hf : 4'(rand64()));
      unmapped++;
    end
    check_all_regs("after refused writes");
    $display("%0d unmapped offsets refused", unmapped);
  endtask

  task automatic test_strobes();
    logic [3:0] strb;
    foreach (reg_name[addr]) begin
      if (!writable(addr)) continue;
      strb = 4'(rand_below(15));
      write_reg(addr, ~mirror[addr], 1'b0, strb);
    end
    settle();
    check_active("after partial strobes");
    check_all_regs("after partial strobes");
  endtask

  task automatic test_ctrl_status();
    for (int n = 0; n < 12; n++) begin
      init_done = Sub'(rand64());
      quiescent = 1'(rand64());
      write_mirrored(off("CTRL"), 32'(rand64()));
      settle();
      check_active("ctrl");
      check_reg(off("STATUS"), status_expected(), "status");
    end
    init_done = '1;
    quiescent = 1'b0;
    write_mirrored(off("CTRL"), field("LH_CTRL_ENABLE"));
    settle();
    check_reg(off("STATUS"), status_expected(), "status ready");
  endtask

  // ecc event records: erasure counts, automatic marking and the error log
  task automatic drive_record(int s, int kind, int rank, int device);
    logic [`LH_EV_W-1:0] record;
    logic [31:0] info;
    logic [15:0] row;
    int bg;
    int bank;
    int col;
    int source;
    string mark_name;
    logic [31:0] mark;
    int count;

    bg = int'(rand_below(Reduced != 0 ? 2 : 8));
    bank = int'(rand_below(4));
    col = int'(rand_below(128));
    source = int'(rand_below(3));
    row = 16'(rand64());
    record = '0;
    record[`LH_EV_TYPE+:2] = 2'(kind);
    record[`LH_EV_SOURCE+:2] = 2'(source);
    record[`LH_EV_DEVICE+:4] = 4'(device);
    record[`LH_EV_ADDR+`LH_A_COL+:`LH_COL_W] = `LH_COL_W'(col);
    record[`LH_EV_ADDR+`LH_A_ROW+:`LH_ROW_W] = row;
    record[`LH_EV_ADDR+`LH_A_BANK+:2] = 2'(bank);
    record[`LH_EV_ADDR+`LH_A_BG+:3] = 3'(bg);
    record[`LH_EV_ADDR+`LH_A_RANK] = 1'(rank);
    ecc_event_valid[s] = 1'b1;
    ecc_event[s*`LH_EV_W+:`LH_EV_W] = record;

    // erasure counts and automatic marks
    mark_name = s == 0 ? "MARK0" : "MARK1";
    mark = mirror[off(mark_name)];
    if (kind == 2) begin
      counter[off(s == 0 ? "ECC_EC0" : "ECC_EC1")]++;
      irq_status |= field("LH_IRQ_ECC_EC");
    end
    if (kind == 1) begin
      count = ras_count[s][rank][device];
      if (count != 255) ras_count[s][rank][device] = count + 1;
      if (mark_cfg_threshold != 0 && count + 1 == mark_cfg_threshold && count != 255 &&
          !(mark[8*rank] && mark[8*rank+4+:4] <= 4'd9)) begin
        mark[8*rank+:8] = 8'(1 | (device << 4));
        mirror[off(mark_name)] = mark;
        active[off(mark_name)] = mark;
        irq_status |= field("LH_IRQ_MARK_AUTO");
        auto_marks++;
      end
    end

    // first and latest record, subchannels in order
    info = 32'(kind) | (32'(source) << 2) | (32'(s) << 4) | (32'(rank) << 5) | (32'(device) << 8) |
        (32'(bg) << 12) | (32'(bank) << 16) | (32'(col) << 24);
    if (log_count == 0) begin
      log_first_info = info;
      log_first_row = row;
    end
    if (log_count == 2) begin
      if (!log_overflow) irq_status |= field("LH_IRQ_LOG_OVERFLOW");
      log_overflow = 1'b1;
    end else begin
      log_count++;
    end
    log_latest_info = info;
    log_latest_row = row;
    log_events++;
  endtask

  task automatic test_ras_events();
    int threshold;
    int cycles_on;
    int devices[2];
    write_mirrored(off("MARK0"), '0);
    write_mirrored(off("MARK1"), '0);
    for (int round = 0; round < 6; round++) begin
      threshold = round == 0 ? 0 : int'(rand_range(1, 4));
      devices = '{int'(rand_below(10)), int'(rand_below(10))};
      write_mirrored(off("MARK_CFG"), 32'(threshold));
      if (rand_below(2) != 0) write_mirrored(off("LOG_STATUS"), 32'd1);
      if (round == 3) begin
        write_mirrored(off("MARK0"), '0);
        write_mirrored(off("MARK1"), '0);
      end
      cycles_on = int'(rand_range(20, 60));
      for (int n = 0; n < cycles_on; n++) begin
        @(negedge clk);
        ecc_event_valid = '0;
        ecc_event = '0;
        for (int s = 0; s < Sub; s++) begin
          if (rand_below(2) == 0) begin
            int kind = int'(rand_range(1, 3));
            int rank = Reduced != 0 ? 0 : int'(rand_below(2));
            int device = kind == 3 ? (rand_below(2) != 0 ? 15 : int'(rand_below(10))) :
                devices[rand_below(2)];
            drive_record(s, kind, rank, device);
          end
        end
      end
      @(negedge clk);
      ecc_event_valid = '0;
      ecc_event = '0;
      settle();
      check_active($sformatf("after record round %0d", round));
      check_all_regs($sformatf("after record round %0d", round));
      foreach (counter[addr]) if (rand_below(2) != 0) write_mirrored(addr, 32'(rand64()));
      write_mirrored(off("IRQ_STATUS"), 32'(rand64()));
      settle();
      check_reg(off("IRQ_STATUS"), irq_status, "after record w1c");
    end
    $display("%0d event records, %0d automatic marks", log_events, auto_marks);
    if (auto_marks == 0) fail("no automatic mark was made");
  endtask

  // random event pulses, then counters and interrupt status
  task automatic test_events();
    string ce[2] = '{"ECC_CE0", "ECC_CE1"};
    string ue[2] = '{"ECC_UE0", "ECC_UE1"};
    string phy[2] = '{"PHY_ERR0", "PHY_ERR1"};
    string irq_phy[2] = '{"LH_IRQ_PHY_ERR0", "LH_IRQ_PHY_ERR1"};

    for (int round = 0; round < 4; round++) begin
      int cycles_on = int'(rand_range(1, 40));
      int density = int'(rand_range(1, 4));
      for (int n = 0; n < cycles_on; n++) begin
        @(negedge clk);
        for (int s = 0; s < Sub; s++) begin
          ecc_ce_event[s] = rand_below(density) == 0;
          ecc_ue_event[s] = rand_below(density) == 0;
          phy_err_event[s] = rand_below(density) == 0;
          if (ecc_ce_event[s]) begin
            counter[off(ce[s])]++;
            irq_status |= field("LH_IRQ_ECC_CE");
          end
          if (ecc_ue_event[s]) begin
            counter[off(ue[s])]++;
            irq_status |= field("LH_IRQ_ECC_UE");
          end
          if (phy_err_event[s]) begin
            counter[off(phy[s])]++;
            irq_status |= field(irq_phy[s]);
          end
        end
      end
      @(negedge clk);
      ecc_ce_event = '0;
      ecc_ue_event = '0;
      phy_err_event = '0;
      settle();
      check_active("after events");
      check_all_regs($sformatf("after event round %0d", round));

      // reads leave counters alone, a write of any value clears one
      foreach (counter[addr]) check_reg(addr, counter[addr], "second read");
      foreach (counter[addr]) if (rand_below(2) != 0) write_mirrored(addr, 32'(rand64()));
      check_all_regs("after counter clears");

      // mask and clear interrupt bits
      write_mirrored(off("IRQ_MASK"), 32'(rand64()));
      settle();
      check_active("irq mask");
      write_mirrored(off("IRQ_STATUS"), 32'(rand64()));
      settle();
      check_active("irq clear");
      check_reg(off("IRQ_STATUS"), irq_status, "after w1c");
    end
    foreach (counter[addr]) write_mirrored(addr, '0);
    write_mirrored(off("IRQ_STATUS"), '1);
  endtask

  // random valid or invalid shadow contents

  task automatic write_random_map(input logic make_valid);
    int row_bits = int'(rand_range(12, 16));
    logic two_ranks = Reduced == 0 && rand_below(2) != 0;
    int col_low = int'(rand_below(`LH_COL_LOW_MAX + 1));
    logic [15:0] mask[7];
    // often the active row width and ranks, so that an apply keeps the tracker words
    if (rand_below(2) != 0) begin
      row_bits = int'(act("MAP_CFG")[4:0]);
      two_ranks = act("MAP_CFG")[8];
    end
    for (int i = 0; i < 7; i++) begin
      mask[i] = rand_below(3) == 0 ? '0 : 16'(rand64());
      mask[i] &= 16'((32'd1 << row_bits) - 1);
    end
    if (!two_ranks) mask[1] = '0;
    if (Reduced != 0) begin
      mask[0] = '0;
      mask[3] = '0;
      mask[4] = '0;
    end
    if (!make_valid) begin
      case (rand_below(6))
        0: row_bits = rand_below(2) != 0 ? int'(rand_below(12)) : int'(rand_range(17, 31));
        4: col_low = int'(rand_range(`LH_COL_LOW_MAX + 1, 7));
        1: begin
          if (row_bits == 16) row_bits = 15;
          mask[rand_below(7)][rand_range(row_bits, 15)] = 1'b1;
        end
        2: begin
          two_ranks = 1'b0;
          mask[1][rand_below(12)] = 1'b1;
        end
        3: if (Reduced != 0) mask[0][rand_below(12)] = 1'b1;
            else row_bits = 0;
        default: if (Reduced != 0) two_ranks = 1'b1;
            else row_bits = 17;
      endcase
    end
    write_mirrored(off("MAP_CFG"), (lh_csr_pack_map_cfg(row_bits, int'(two_ranks)) &
                                    ~field("LH_MAP_CFG_COL_LOW_MASK")) | (col_low << `LH_MAP_CFG_COL_LOW));
    write_mirrored(off("MAP_XOR0"), {mask[1], mask[0]});
    write_mirrored(off("MAP_XOR1"), {mask[3], mask[2]});
    write_mirrored(off("MAP_XOR2"), {mask[5], mask[4]});
    write_mirrored(off("MAP_XOR3"), {16'(rand64()), mask[6]});
    if (map_valid() !== make_valid) $fatal(1, "testbench map validity is wrong");
  endtask

  task automatic write_random_timing(input logic make_valid);
    int value[int];
    int count = timing_names.size();
    int broken = int'(rand_below(count + 6));
    int rl = int'(rand_range(2, 63));
    int wl = int'(rand_range(4, 16));
    int fgr = int'(rand_below(2));
    int sb_en = int'(rand_below(2));
    int limit = fgr != 0 ? 8 : 4;
    int postpone = int'(rand_range(1, limit));
    int pullin = int'(rand_range(1, limit));
    int refi = off("T_REFI");
    int refi2 = off("T_REFI2");
    int rfc1 = off("T_RFC1");
    int rfcsb = off("T_RFCSB");
    int interval;
    int needed;

    // a valid set first, often at the shortest interval
    foreach (timing_names[i]) begin
      int addr = timing_names[i];
      int high = int'(reg_mask[addr]);
      int low = addr == refi || addr == refi2 ? 64 : 1;
      value[addr] = rand_below(2) != 0 ? int'(rand_range(low, low + 40)) : int'(rand_range(low, high));
    end
    interval = fgr != 0 ? refi2 : refi;
    needed = interval_needed(fgr != 0, sb_en != 0, value[rfc1], value[rfcsb], value[off("T_RAS")],
                             value[off("T_WR")], value[off("T_RTP")], value[off("T_RP")]);
    if (value[interval] < needed) value[interval] = needed + (rand_below(4) == 0 ? 0 : int'(rand_below(40)));
    needed = kept_set_needed(fgr != 0, sb_en != 0, value[rfcsb], value[off("T_RAS")], value[off("T_WR")],
                             value[off("T_RTP")], value[off("T_RP")]);
    if (value[refi2] < needed) value[refi2] = needed + int'(rand_below(40));

    // then break one rule
    if (!make_valid) begin
      if (broken < count) begin
        value[timing_names[broken]] = int'(rand_below(timing_names[broken] == off("T_REFI") ||
                                                      timing_names[broken] == refi2 ? 64 : 1));
      end else begin
        case (broken - count)
          0: rl = int'(rand_below(2));
          1: wl = rand_below(2) != 0 ? int'(rand_below(4)) : int'(rand_range(17, 63));
          2: postpone = rand_below(2) != 0 ? 0 : int'(rand_range(limit + 1, 15));
          3: pullin = rand_below(2) != 0 ? 0 : int'(rand_range(limit + 1, 15));
          default: begin
            value[rfc1] = int'(rand_range(64, 1023));
            value[rfcsb] = int'(rand_range(17, 1023));
            needed = interval_needed(fgr != 0, sb_en != 0, value[rfc1], value[rfcsb], value[off("T_RAS")],
                                     value[off("T_WR")], value[off("T_RTP")], value[off("T_RP")]);
            value[interval] = rand_below(3) == 0 ? needed - 1 : int'(rand_range(64, needed - 1));
          end
        endcase
      end
    end

    foreach (value[addr]) write_mirrored(addr, value[addr]);
    write_mirrored(off("LAT"), lh_csr_pack_lat(rl, wl));
    write_mirrored(off("REF_CTRL"), lh_csr_pack_ref_ctrl(fgr, sb_en, postpone, pullin));
    if (timing_valid() !== make_valid) $fatal(1, "testbench timing validity is wrong");
  endtask

  task automatic take_apply(logic map, logic timing);
    logic map_ok = map_valid();
    logic timing_ok = timing_valid();
    clear_expected = 1'b0;
    if (map && map_ok && (mirror[off("MAP_CFG")][8:0] != act("MAP_CFG")[8:0])) clear_expected = 1'b1;
    if (timing && timing_ok && (mirror[off("REF_CTRL")][0] != act("REF_CTRL")[0])) clear_expected = 1'b1;
    if (map && map_ok) begin
      if (clear_expected) clear_applies++;
      else keep_applies++;
    end
    if (map) begin
      if (map_ok) begin
        foreach (reg_kind[addr]) if (reg_kind[addr] == "map") active[addr] = mirror[addr];
      end else begin
        irq_status |= field("LH_IRQ_APPLY_REFUSED");
      end
      map_refused = !map_ok;
      mirror_pending_map = 1'b0;
      if (map_ok) applied++;
      else refused++;
    end
    if (timing) begin
      if (timing_ok) begin
        foreach (reg_kind[addr]) if (reg_kind[addr] == "timing") active[addr] = mirror[addr];
        epoch_expected = !epoch_expected;
      end else begin
        irq_status |= field("LH_IRQ_APPLY_REFUSED");
      end
      timing_refused = !timing_ok;
      mirror_pending_timing = 1'b0;
      if (timing_ok) applied++;
      else refused++;
    end
  endtask

  // an apply while busy, then quiescence; the outputs move exactly two cycles after it rises
  task automatic apply_when_quiescent(logic map, logic timing, logic rewrite);
    logic [31:0] request = (map ? field("LH_APPLY_MAP") : '0) | (timing ? field("LH_APPLY_TIMING") : '0);
    int wait_cycles = int'(rand_range(1, 30));
    int clears_before = rh_clears;
    quiescent = 1'b0;
    write_mirrored(off("APPLY"), request);
    mirror_pending_map |= map;
    mirror_pending_timing |= timing;
    settle();
    check_active("apply pending");
    check_reg(off("STATUS"), status_expected(), "apply pending");

    // shadow writes while pending are taken by the apply
    if (rewrite) begin
      if (map) write_random_map(rand_below(3) != 0);
      if (timing) write_random_timing(rand_below(3) != 0);
    end
    repeat (wait_cycles) begin
      @(negedge clk);
      check_active("apply waiting");
    end

    quiescent = 1'b1;
    check_active("quiescent cycle");
    @(negedge clk);
    check_active("apply cycle", 1'b0);
    @(negedge clk);
    take_apply(map, timing);
    check_active("cycle after apply");
    if (rand_below(2) != 0) quiescent = 1'b0;
    settle();
    check_active("after apply");
    check_all_regs("after apply");
    check_clears(clears_before, "apply when quiescent");
  endtask

  task automatic apply_already_quiescent(logic map, logic timing);
    logic [31:0] request = (map ? field("LH_APPLY_MAP") : '0) | (timing ? field("LH_APPLY_TIMING") : '0);
    int clears_before = rh_clears;
    quiescent = 1'b1;
    write_mirrored(off("APPLY"), request);
    take_apply(map, timing);
    repeat (4) @(negedge clk);
    check_active("apply while quiescent");
    check_all_regs("apply while quiescent");
    check_clears(clears_before, "apply while quiescent");
  endtask

  task automatic check_clears(int clears_before, string where);
    if (rh_clears - clears_before != int'(clear_expected))
      fail($sformatf("%s: %0d tracker clears, expected %0d", where, rh_clears - clears_before,
                     int'(clear_expected)));
  endtask

  // power timing of 1 to 255, which counts in the interval rule
  task automatic write_random_power();
    foreach (power_names[i]) write_mirrored(off(power_names[i]), rand_range(1, rand_below(2) != 0 ? 8 : 255));
  endtask

  task automatic test_apply();
    write_random_power();
    for (int n = 0; n < 16; n++) begin
      logic map = rand_below(4) != 0;
      logic timing = !map || rand_below(3) == 0;
      if (map) write_random_map(rand_below(3) != 0);
      if (timing && rand_below(4) == 0) write_random_power();
      if (timing) write_random_timing(rand_below(3) != 0);
      if (rand_below(4) == 0) apply_already_quiescent(map, timing);
      else apply_when_quiescent(map, timing, rand_below(3) == 0);
      if (rand_below(3) == 0) write_mirrored(off("IRQ_STATUS"), '1);
      if (rand_below(3) == 0) write_mirrored(off("IRQ_MASK"), 32'(rand64()));
    end

    // a refused map after a good one keeps the good one
    write_random_map(1'b1);
    apply_when_quiescent(1'b1, 1'b0, 1'b0);
    write_random_map(1'b0);
    apply_when_quiescent(1'b1, 1'b0, 1'b0);
    write_random_timing(1'b0);
    apply_when_quiescent(1'b0, 1'b1, 1'b0);
    write_mirrored(off("APPLY"), '0);
    settle();
    check_all_regs("apply of nothing");
  endtask

  // the timing rule at its bounds, every value at its minimum and then one below it
  task automatic write_minimum_timing();
    foreach (timing_names[i]) write_mirrored(timing_names[i], 1);
    write_mirrored(off("T_REFI"), 64);
    write_mirrored(off("T_REFI2"), 64);
    write_mirrored(off("LAT"), lh_csr_pack_lat(2, 4));
    write_mirrored(off("REF_CTRL"), lh_csr_pack_ref_ctrl(1, 0, 1, 1));
  endtask

  // one apply of the minimum set with some registers changed
  task automatic apply_timing_case(input string name[$], input int value[$]);
    write_minimum_timing();
    foreach (name[i]) write_mirrored(off(name[i]), value[i]);
    apply_already_quiescent(1'b0, 1'b1);
  endtask

  task automatic power_timing(int t_pd, int t_xp, int t_cpded);
    write_mirrored(off("T_PD"), t_pd);
    write_mirrored(off("T_XP"), t_xp);
    write_mirrored(off("T_CPDED"), t_cpded);
  endtask

  // one same-bank case from an active minimum set, in same-bank refresh or not: refused with
  // T_REFI2 one below the given bound and taken at it
  task automatic same_bank_edge(logic from_same_bank, int fgr, int sb_en, input string name[$], input int value[$],
                                int needed, string what);
    write_minimum_timing();
    write_mirrored(off("REF_CTRL"), lh_csr_pack_ref_ctrl(1, from_same_bank, 1, 1));
    write_mirrored(off("T_REFI2"), 65535);
    apply_expecting(1'b1, {what, ", the set before"});
    write_minimum_timing();
    write_mirrored(off("REF_CTRL"), lh_csr_pack_ref_ctrl(fgr, sb_en, 1, 1));
    foreach (name[i]) write_mirrored(off(name[i]), value[i]);
    write_mirrored(off("T_REFI2"), needed - 1);
    apply_expecting(1'b0, $sformatf("%s, T_REFI2 %0d", what, needed - 1));
    write_mirrored(off("T_REFI2"), needed);
    apply_expecting(1'b1, $sformatf("%s, T_REFI2 %0d", what, needed));
  endtask

  task automatic test_timing_bounds();
    string names[$];
    power_timing(3, 3, 2);
    write_mirrored(off("T_XS"), 1);
    write_minimum_timing();
    apply_when_quiescent(1'b0, 1'b1, 1'b0);
    foreach (timing_names[i]) names.push_back(reg_name[timing_names[i]]);
    foreach (names[i]) begin
      write_minimum_timing();
      write_mirrored(off(names[i]), names[i] == "T_REFI" || names[i] == "T_REFI2" ? 63 : 0);
      apply_already_quiescent(1'b0, 1'b1);
    end
    apply_timing_case('{"LAT"}, '{lh_csr_pack_lat(1, 4)});
    apply_timing_case('{"LAT"}, '{lh_csr_pack_lat(2, 3)});
    apply_timing_case('{"LAT"}, '{lh_csr_pack_lat(2, 16)});
    apply_timing_case('{"LAT"}, '{lh_csr_pack_lat(2, 17)});

    // postponement and pull-in limits in both refresh modes
    for (int fgr = 0; fgr < 2; fgr++) begin
      int limit = fgr != 0 ? 8 : 4;
      apply_timing_case('{"REF_CTRL"}, '{lh_csr_pack_ref_ctrl(fgr, 0, limit, limit)});
      apply_timing_case('{"REF_CTRL"}, '{lh_csr_pack_ref_ctrl(fgr, 0, limit + 1, 1)});
      apply_timing_case('{"REF_CTRL"}, '{lh_csr_pack_ref_ctrl(fgr, 0, 1, limit + 1)});
      apply_timing_case('{"REF_CTRL"}, '{lh_csr_pack_ref_ctrl(fgr, 0, 0, 1)});
      apply_timing_case('{"REF_CTRL"}, '{lh_csr_pack_ref_ctrl(fgr, 0, 1, 0)});
    end

    // T_RFCSB counts only with same-bank refresh on
    apply_timing_case('{"T_RFCSB"}, '{1023});
    apply_timing_case('{"T_RFCSB", "REF_CTRL"}, '{1023, lh_csr_pack_ref_ctrl(0, 1, 1, 1)});

    // same-bank refresh with T_PDX = 6 and T_SB set by T_RFCSB or by the close of a bank
    same_bank_edge(1'b1, 1, 1, '{"T_RFCSB"}, '{100}, 6 + 4 * (100 + 32), "staying, T_RFCSB");
    same_bank_edge(1'b1, 1, 1, '{"T_RAS", "T_RP", "T_RFCSB"}, '{200, 50, 100}, 6 + 4 * (250 + 32),
                   "staying, T_RAS and T_RP");
    same_bank_edge(1'b1, 1, 1, '{"T_WR", "T_RP", "T_RFCSB"}, '{200, 50, 251}, 6 + 4 * (251 + 32),
                   "staying, T_RFCSB one above the close");
    same_bank_edge(1'b0, 1, 1, '{"T_RFC1", "T_RFCSB"}, '{300, 100}, 6 + (300 + 32) + 3 * (100 + 32),
                   "entering, T_RFC1 the larger");
    same_bank_edge(1'b0, 1, 1, '{"T_RFC1", "T_RFCSB"}, '{101, 100}, 6 + (101 + 32) + 3 * (100 + 32),
                   "entering, T_RFC1 + 32 one above T_SB");
    same_bank_edge(1'b0, 1, 1, '{"T_RFC1", "T_RFCSB"}, '{50, 100}, 6 + 4 * (100 + 32),
                   "entering, T_SB the larger");
    same_bank_edge(1'b0, 1, 1, '{"T_RFC1", "T_RTP", "T_RP", "T_RFCSB"}, '{50, 200, 50, 10}, 6 + 4 * (250 + 32),
                   "entering, T_RTP and T_RP");
    same_bank_edge(1'b1, 0, 1, '{"T_RFCSB", "T_REFI"}, '{100, 1000}, 6 + 4 * (100 + 32),
                   "leaving for normal mode, T_RFCSB");
    same_bank_edge(1'b1, 1, 0, '{"T_RAS", "T_RP", "T_RFCSB"}, '{200, 50, 10}, 6 + 4 * (250 + 32),
                   "leaving for fine granularity, T_RAS and T_RP");
    write_minimum_timing();
    apply_already_quiescent(1'b0, 1'b1);

    // maximum delays and latencies with the shortest intervals that allow them
    foreach (timing_names[i]) write_mirrored(timing_names[i], reg_mask[timing_names[i]]);
    write_mirrored(off("LAT"), lh_csr_pack_lat(63, 16));
    write_mirrored(off("REF_CTRL"), lh_csr_pack_ref_ctrl(1, 1, 8, 8));
    write_mirrored(off("T_REFI"), 64);
    write_mirrored(off("T_REFI2"), shadow_interval_needed());
    apply_when_quiescent(1'b0, 1'b1, 1'b0);
    write_mirrored(off("T_XS"), reg_reset[off("T_XS")]);
  endtask

  // one timing apply whose outcome the rule must give as expected
  task automatic apply_expecting(logic expected, string what);
    if (timing_valid() !== expected)
      $fatal(1, "testbench timing rule gives %0d for %s, expected %0d", timing_valid(), what, expected);
    apply_already_quiescent(1'b0, 1'b1);
  endtask

  // the reset set in one refresh mode with its interval at the rule and one below it
  task automatic interval_edge(int fgr, int sb_en, string what);
    string interval = fgr != 0 ? "T_REFI2" : "T_REFI";
    write_mirrored(off("REF_CTRL"), lh_csr_pack_ref_ctrl(fgr, sb_en, 2, 2));
    if (shadow_value("T_REFI2") < shadow_kept_set_needed()) write_mirrored(off("T_REFI2"), shadow_kept_set_needed());
    write_mirrored(off(interval), shadow_interval_needed());
    apply_expecting(1'b1, $sformatf("%s at %0d", what, shadow_interval_needed()));
    write_mirrored(off(interval), shadow_interval_needed() - 1);
    apply_expecting(1'b0, $sformatf("%s at %0d", what, shadow_interval_needed() - 1));
    write_mirrored(off(interval), shadow_interval_needed());
  endtask

  // an apply that waits for quiescence while a power timing register is written
  task automatic apply_with_power_write(string name, int value, logic expected);
    int clears_before = rh_clears;
    quiescent = 1'b0;
    write_mirrored(off("APPLY"), field("LH_APPLY_TIMING"));
    mirror_pending_timing = 1'b1;
    settle();
    write_mirrored(off(name), value);
    repeat (2) @(negedge clk);
    if (timing_valid() !== expected)
      $fatal(1, "testbench timing rule gives %0d after %s = %0d, expected %0d", timing_valid(), name, value, expected);
    quiescent = 1'b1;
    check_active("quiescent cycle");
    @(negedge clk);
    check_active("apply cycle", 1'b0);
    @(negedge clk);
    take_apply(1'b0, 1'b1);
    check_active("cycle after apply");
    settle();
    check_active("after apply with a power write");
    check_all_regs("after apply with a power write");
    check_clears(clears_before, "apply with a power write");
  endtask

  // the interval rule of each refresh mode at its edge, with each term of T_CLOSE the larger one
  task automatic test_interval_rule();
    foreach (timing_names[i]) write_mirrored(timing_names[i], reg_reset[timing_names[i]]);
    write_mirrored(off("LAT"), reg_reset[off("LAT")]);

    // the reset values made active under the longest intervals, so that no larger active value
    // of an earlier case counts
    write_mirrored(off("REF_CTRL"), lh_csr_pack_ref_ctrl(1, 1, 2, 2));
    write_mirrored(off("T_REFI"), 65535);
    write_mirrored(off("T_REFI2"), 65535);
    apply_expecting(1'b1, "reset timing at the longest intervals");

    // the self-refresh exit term at its edge, then out of the way of the others
    write_mirrored(off("T_XS"), 1);
    write_mirrored(off("T_REFI2"), shadow_interval_needed() + 100);
    write_mirrored(off("T_XS"), shadow_value("T_REFI2") - 16);
    apply_expecting(1'b1, "T_XS + 16 at the interval");
    write_mirrored(off("T_XS"), shadow_value("T_REFI2") - 15);
    apply_expecting(1'b0, "T_XS + 16 one above the interval");
    write_mirrored(off("T_XS"), 1);

    power_timing(5, 4, 7);
    write_mirrored(off("T_RAS"), 40);
    write_mirrored(off("T_RP"), 8);
    write_mirrored(off("T_WR"), 24);
    write_mirrored(off("T_RFC1"), 100);
    interval_edge(0, 0, "normal mode, T_RAS and T_CPDED the larger");

    power_timing(9, 2, 7);
    write_mirrored(off("T_WR"), 60);
    interval_edge(1, 0, "fine granularity, T_WR and T_PD the larger");

    power_timing(6, 6, 6);
    write_mirrored(off("T_RTP"), 70);
    write_mirrored(off("T_RFCSB"), 16);
    interval_edge(1, 1, "same-bank refresh, T_RTP the larger");
    write_mirrored(off("T_RTP"), reg_reset[off("T_RTP")]);
    write_mirrored(off("T_WR"), reg_reset[off("T_WR")]);
    interval_edge(1, 1, "same-bank refresh, T_RAS the larger");

    // power timing written before the apply: the larger of T_PD and T_CPDED counts, and T_XP
    write_mirrored(off("T_REFI2"), shadow_interval_needed());
    write_mirrored(off("T_CPDED"), 3);
    apply_expecting(1'b1, "T_CPDED raised below T_PD");
    write_mirrored(off("T_PD"), 7);
    apply_expecting(1'b0, "T_PD raised by one");
    write_mirrored(off("T_PD"), 6);
    write_mirrored(off("T_XP"), 5);
    apply_expecting(1'b1, "T_XP lowered by one with the interval unchanged");

    // and while the apply waits for quiescence, which is the cycle of the check that counts
    apply_with_power_write("T_XP", 7, 1'b0);
    write_mirrored(off("T_REFI2"), shadow_interval_needed() - 1);
    apply_with_power_write("T_XP", 6, 1'b1);
    power_timing(3, 3, 2);
    write_mirrored(off("T_XS"), reg_reset[off("T_XS")]);
  endtask

  task automatic test_lock();
    write_mirrored(off("LOCK"), '0);
    check_reg(off("LOCK"), '0, "lock written with 0");
    write_mirrored(off("LOCK"), field("LH_LOCK_LOCK"));
    check_reg(off("LOCK"), field("LH_LOCK_LOCK"), "locked");
    quiescent = 1'b1;

    // shadows, marks, apply and lock refuse writes
    foreach (reg_kind[addr]) begin
      if (reg_kind[addr] == "map" || reg_kind[addr] == "timing" || reg_kind[addr] == "lrw")
        write_reg(addr, ~mirror[addr], 1'b1);
    end
    write_reg(off("APPLY"), field("LH_APPLY_MAP") | field("LH_APPLY_TIMING"), 1'b1);
    write_reg(off("LOCK"), '0, 1'b1);
    write_reg(off("LOCK"), field("LH_LOCK_LOCK"), 1'b1);
    settle();
    check_active("locked");
    check_all_regs("locked");

    // direct registers, control and status clears still work
    foreach (reg_kind[addr]) begin
      if (reg_kind[addr] == "rw" || reg_kind[addr] == "rc" || reg_kind[addr] == "w1c")
        write_mirrored(addr, 32'(rand64()));
    end
    write_mirrored(off("CTRL"), field("LH_CTRL_ENABLE"));
    settle();
    check_active("locked, direct writes");
    check_all_regs("locked, direct writes");
  endtask

  task automatic test_random();
    int targets[$];
    foreach (reg_kind[addr]) begin
      if (writable(addr)) targets.push_back(addr);
    end
    quiescent = 1'b0;
    for (int n = 0; n < RandomAccesses; n++) begin
      int addr = targets[rand_below(targets.size())];
      if (rand_below(2) != 0) write_mirrored(addr, 32'(rand64()));
      else check_reg(addr, read_expected(addr), "random phase");
    end
    settle();
    check_active("random phase");
  endtask

  initial begin
    int seed;

    if ($value$plusargs("seed=%d", seed)) rng_state ^= 64'(seed) * 64'h9e37_79b9_7f4a_7c15;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;
    init_done = '0;
    quiescent = 1'b0;
    ecc_ce_event = '0;
    ecc_ue_event = '0;
    phy_err_event = '0;

    for (int i = 0; i < lh_csr_reg_count(); i++) begin
      int addr;
      addr = lh_csr_reg_offset(i);
      reg_off[lh_csr_reg_name(i)] = addr;
      reg_name[addr] = lh_csr_reg_name(i);
      reg_kind[addr] = lh_csr_reg_kind(i);
      reg_reset[addr] = lh_csr_reg_reset(i, Reduced);
      reg_mask[addr] = lh_csr_reg_mask(i, Reduced);
      if (reg_kind[addr] == "timing" && reg_name[addr].substr(0, 1) == "T_") timing_names.push_back(addr);
    end

    do_reset();
    test_reset_values();
    test_read_write();
    test_ro_and_unmapped();
    test_strobes();
    test_ctrl_status();
    test_events();
    test_ras_events();
    test_apply();
    test_timing_bounds();
    test_interval_rule();
    test_random();
    test_lock();

    // reset clears the lock and every register
    do_reset();
    settle();
    test_reset_values();
    test_apply();

    $display("%0d apb accesses, %0d applies taken, %0d refused, %0d cycles", accesses, applied,
             refused, cycles);
    $display("map applies: %0d cleared the tracker, %0d kept it", clear_applies, keep_applies);
    if (clear_applies == 0 || keep_applies == 0) fail("map applies did not take both tracker outcomes");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
