`include "lh_defs.vh"

module tb_lh_subch;
  import lh_ddr5_pkg::*;

  localparam int PORTS = `LH_PORTS;
  localparam int RANKS = `LH_RANKS;
  localparam int BGS = `LH_BGS;
  localparam int SLOTS = `LH_ROB_SLOTS;
  localparam int TAGS = 1 << `LH_WTAG_W;
  localparam int INIT_CYCLES = 64;
  localparam int RL = 10;
  localparam int WL = 8;
  localparam int PRINT_LIMIT = 20;

  // write states
  localparam int W_PENDING = 0;
  localparam int W_APPLIED = 1;
  localparam int W_DROPPED = 2;

  typedef logic [`LH_A_W-1:0] addr_t;
  typedef logic [`LH_LINE_W-1:0] line_t;
  typedef logic [`LH_AXI_STRB_W-1:0] strb_t;
  typedef logic [`LH_CMD_W-1:0] word_t;

  class tb_read;
    int id;
    int port;
    int slot;
    int cls;
    addr_t addr;
    longint ins;
    longint issue;
    longint ret;
    line_t ret_data;
    bit ret_err;
  endclass

  class tb_write;
    int id;
    int port;
    int tag;
    int cls;
    bit partial;
    addr_t addr;
    line_t data;
    strb_t strb;
    longint ins;
    longint issue;
    longint done;
    int state;
  endclass

  class tb_line;
    addr_t addr;
    line_t init;
    tb_write writes[$];
    tb_read reads[$];
    int version;
    longint last_wr;
  endclass

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // configuration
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
  logic cfg_timing_epoch = 1'b0;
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
  logic [1:0] rate;
  logic [12:0] rh_t;
  logic [12:0] rh_l;
  logic [1:0] rh_radius;

  // design inputs
  // The design takes copies made at the falling edge and at the end of the setup at time 1,
  // because Verilator evaluates all logic fed by a variable that a task writes again at every
  // clock edge. The tasks write them only at a falling edge, so a copy changes in the same step.
  logic [7:0] cfg_t_rcd_dut;
  logic [7:0] cfg_t_rp_dut;
  logic [7:0] cfg_t_ras_dut;
  logic [7:0] cfg_t_rc_dut;
  logic [7:0] cfg_t_rrd_s_dut;
  logic [7:0] cfg_t_rrd_l_dut;
  logic [7:0] cfg_t_ccd_s_dut;
  logic [7:0] cfg_t_ccd_l_dut;
  logic [7:0] cfg_t_faw_dut;
  logic [7:0] cfg_t_wtr_s_dut;
  logic [7:0] cfg_t_wtr_l_dut;
  logic [7:0] cfg_t_rtw_dut;
  logic [7:0] cfg_t_rtp_dut;
  logic [7:0] cfg_t_wr_dut;
  logic [7:0] cfg_t_rank_dut;
  logic [9:0] cfg_t_rfc1_dut;
  logic [9:0] cfg_t_rfcsb_dut;
  logic [15:0] cfg_t_refi_dut;
  logic [15:0] cfg_t_refi2_dut;
  logic cfg_ref_fgr_dut;
  logic cfg_ref_sb_en_dut;
  logic [3:0] cfg_ref_postpone_dut;
  logic [3:0] cfg_ref_pullin_dut;
  logic cfg_timing_epoch_dut = 1'b0;
  logic [5:0] cfg_lat_rl_dut;
  logic [5:0] cfg_lat_wl_dut;
  logic [5:0] cfg_wm_high_dut;
  logic [5:0] cfg_wm_low_dut;
  logic [15:0] cfg_age_cap_dut;
  logic [15:0] cfg_ins_age_cap_dut;
  logic [7:0] cfg_rank_run_dut;
  logic [6:0] cfg_port_cap_rd_dut;
  logic [5:0] cfg_port_cap_wr_dut;
  logic [1:0] cfg_page_policy_dut;
  logic [15:0] cfg_page_idle_close_dut;
  logic [1:0] rate_dut;
  logic [12:0] rh_t_dut;
  logic [12:0] rh_l_dut;
  logic [1:0] rh_radius_dut;
  logic rst_n_dut = 1'b0;
  logic scrub_on_dut = 1'b0;
  logic [23:0] scrub_interval_dut = 24'd1;

  // port side
  logic [PORTS-1:0] rd_voq_valid;
  logic [PORTS*`LH_RQ_W-1:0] rd_voq_req;
  wire [PORTS-1:0] rd_voq_ready;
  logic [PORTS-1:0] wr_voq_valid;
  logic [PORTS*`LH_WQ_W-1:0] wr_voq_req;
  wire [PORTS-1:0] wr_voq_ready;
  logic [PORTS-1:0] wr_data_valid;
  logic [PORTS*`LH_LINE_W-1:0] wr_data;
  logic [PORTS*`LH_AXI_STRB_W-1:0] wr_strb;
  wire ret_valid;
  wire [1:0] ret_port;
  wire [`LH_ROB_SLOT_W-1:0] ret_slot;
  wire [`LH_LINE_W-1:0] ret_data;
  wire ret_err;
  wire wdone_valid;
  wire [1:0] wdone_port;
  wire [`LH_WTAG_W-1:0] wdone_tag;
  wire wdone_err;

  // phy side
  wire [`LH_CMD_W-1:0] m_phy_cmd0;
  wire [`LH_CMD_W-1:0] m_phy_cmd1;
  wire m_phy_wdata_valid;
  wire [`LH_BURST_W-1:0] m_phy_wdata;
  wire m_phy_rdata_valid;
  wire [`LH_BURST_W-1:0] m_phy_rdata;
  wire m_phy_init_done;
  wire init_done;
  wire idle;
  wire ecc_ce_event;
  wire ecc_ue_event;
  wire phy_err_event;

  lh_subch dut (
      .clk(clk),
      .rst_n(rst_n_dut),
      .cg_test_en(1'b0),
      .cfg_t_rcd(cfg_t_rcd_dut),
      .cfg_t_rp(cfg_t_rp_dut),
      .cfg_t_ras(cfg_t_ras_dut),
      .cfg_t_rc(cfg_t_rc_dut),
      .cfg_t_rrd_s(cfg_t_rrd_s_dut),
      .cfg_t_rrd_l(cfg_t_rrd_l_dut),
      .cfg_t_ccd_s(cfg_t_ccd_s_dut),
      .cfg_t_ccd_l(cfg_t_ccd_l_dut),
      .cfg_t_faw(cfg_t_faw_dut),
      .cfg_t_wtr_s(cfg_t_wtr_s_dut),
      .cfg_t_wtr_l(cfg_t_wtr_l_dut),
      .cfg_t_rtw(cfg_t_rtw_dut),
      .cfg_t_rtp(cfg_t_rtp_dut),
      .cfg_t_wr(cfg_t_wr_dut),
      .cfg_t_rank(cfg_t_rank_dut),
      .cfg_t_rfc1(cfg_t_rfc1_dut),
      .cfg_t_rfcsb(cfg_t_rfcsb_dut),
      .cfg_t_refi(cfg_t_refi_dut),
      .cfg_t_refi2(cfg_t_refi2_dut),
      .cfg_ref_fgr(cfg_ref_fgr_dut),
      .cfg_ref_sb_en(cfg_ref_sb_en_dut),
      .cfg_ref_postpone(cfg_ref_postpone_dut),
      .cfg_ref_pullin(cfg_ref_pullin_dut),
      .cfg_timing_epoch(cfg_timing_epoch_dut),
      .cfg_lat_rl(cfg_lat_rl_dut),
      .cfg_lat_wl(cfg_lat_wl_dut),
      .cfg_wm_high(cfg_wm_high_dut),
      .cfg_wm_low(cfg_wm_low_dut),
      .cfg_age_cap(cfg_age_cap_dut),
      .cfg_ins_age_cap(cfg_ins_age_cap_dut),
      .cfg_rank_run(cfg_rank_run_dut),
      .cfg_port_cap_rd(cfg_port_cap_rd_dut),
      .cfg_port_cap_wr(cfg_port_cap_wr_dut),
      .cfg_page_policy(cfg_page_policy_dut),
      .cfg_page_idle_close(cfg_page_idle_close_dut),
      .rate(rate_dut),
      .cfg_map_row_bits(5'd16),
      .cfg_rh_radius(rh_radius_dut),
      .cfg_rh_t(rh_t_dut),
      .cfg_rh_l(rh_l_dut),
      .cfg_rh_prob(16'h0800),
      .cfg_rh_seed(32'h2545_F491),
      .cfg_rh_window(16'd8192),
      .rh_lfsr_load(1'b0),
      .rh_fail_closed(1'b0),
      .rh_clear_all(1'b0),
      .rh_inject_parity(1'b0),
      .cfg_pd_en(1'b0),
      .cfg_sr_en(1'b0),
      .cfg_pd_idle(16'd256),
      .cfg_sr_idle(24'd16384),
      .cfg_t_pd(8'd3),
      .cfg_t_xp(8'd3),
      .cfg_t_cpded(8'd2),
      .cfg_t_csl(8'd4),
      .cfg_t_xs(10'd98),
      .cfg_t_xs_dll(12'd256),
      .rd_voq_valid(rd_voq_valid),
      .rd_voq_req(rd_voq_req),
      .rd_voq_ready(rd_voq_ready),
      .wr_voq_valid(wr_voq_valid),
      .wr_voq_req(wr_voq_req),
      .wr_voq_ready(wr_voq_ready),
      .wr_data_valid(wr_data_valid),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .ret_valid(ret_valid),
      .ret_port(ret_port),
      .ret_slot(ret_slot),
      .ret_data(ret_data),
      .ret_err(ret_err),
      .wdone_valid(wdone_valid),
      .wdone_port(wdone_port),
      .wdone_tag(wdone_tag),
      .wdone_err(wdone_err),
      .m_phy_cmd0(m_phy_cmd0),
      .m_phy_cmd1(m_phy_cmd1),
      .m_phy_wdata_valid(m_phy_wdata_valid),
      .m_phy_wdata(m_phy_wdata),
      .m_phy_rdata_valid(m_phy_rdata_valid),
      .m_phy_rdata(m_phy_rdata),
      .m_phy_init_done(m_phy_init_done),
      .init_done(init_done),
      .idle(idle),
      .ecc_ce_event(ecc_ce_event),
      .ecc_ue_event(ecc_ue_event),
      .phy_err_event(phy_err_event),
      .ecc_mark_valid('0),
      .ecc_mark_device('0),
      .ecc_event_valid(ecc_event_valid),
      .ecc_event(ecc_event),
      .scrub_run(scrub_on_dut),
      .cfg_scrub_enable(scrub_on_dut),
      .cfg_scrub_interval(scrub_interval_dut),
      .cfg_map_two_ranks(RANKS > 1),
      .scrub_pass_event(scrub_pass_event),
      .rank_state(),
      .ev_pd_entry(),
      .ev_sr_entry(),
      .gate_enable()
  );

  lh_ddr5_model #(
      .RANKS(RANKS),
      .BGS(BGS),
      .INIT_CYCLES(INIT_CYCLES),
      .RL(RL),
      .WL(WL)
  ) dram (
      .clk(clk),
      .rst_n(rst_n_dut),
      .cmd0(m_phy_cmd0),
      .cmd1(m_phy_cmd1),
      .wdata_valid(m_phy_wdata_valid),
      .wdata(m_phy_wdata),
      .rdata_valid(m_phy_rdata_valid),
      .rdata(m_phy_rdata),
      .init_done(m_phy_init_done)
  );

  // test state
  string mode;
  bit trace;
  int seed;
  int errors;
  longint cycle;
  longint watchdog_limit;
  bit running;

  tb_line lines[longint];
  tb_read rd_pending[PORTS][$];
  tb_write wr_pending[PORTS][$];
  tb_read rd_head[PORTS];
  tb_write wr_head[PORTS];
  tb_read rob[PORTS][SLOTS];
  tb_write tag_owner[PORTS][TAGS];
  tb_read check_queue[$];
  tb_read all_reads[$];
  tb_write all_writes[$];
  int read_ids;
  int write_ids;
  int partials_open;
  int reads_open;
  int reads_checked;
  int reads_written;
  int reads_concurrent;

  // error policy
  bit ue_line[longint];
  bit phy_mode;
  longint phy_err_last;
  int phy_err_count;
  int ce_count;
  int ue_count;
  int scrub_events;
  int scrub_passes;
  logic scrub_on = 1'b0;
  logic [23:0] scrub_interval = 24'd1;
  bit configured = 1'b0;

  always @(negedge clk or posedge configured) begin
    cfg_t_rcd_dut <= cfg_t_rcd;
    cfg_t_rp_dut <= cfg_t_rp;
    cfg_t_ras_dut <= cfg_t_ras;
    cfg_t_rc_dut <= cfg_t_rc;
    cfg_t_rrd_s_dut <= cfg_t_rrd_s;
    cfg_t_rrd_l_dut <= cfg_t_rrd_l;
    cfg_t_ccd_s_dut <= cfg_t_ccd_s;
    cfg_t_ccd_l_dut <= cfg_t_ccd_l;
    cfg_t_faw_dut <= cfg_t_faw;
    cfg_t_wtr_s_dut <= cfg_t_wtr_s;
    cfg_t_wtr_l_dut <= cfg_t_wtr_l;
    cfg_t_rtw_dut <= cfg_t_rtw;
    cfg_t_rtp_dut <= cfg_t_rtp;
    cfg_t_wr_dut <= cfg_t_wr;
    cfg_t_rank_dut <= cfg_t_rank;
    cfg_t_rfc1_dut <= cfg_t_rfc1;
    cfg_t_rfcsb_dut <= cfg_t_rfcsb;
    cfg_t_refi_dut <= cfg_t_refi;
    cfg_t_refi2_dut <= cfg_t_refi2;
    cfg_ref_fgr_dut <= cfg_ref_fgr;
    cfg_ref_sb_en_dut <= cfg_ref_sb_en;
    cfg_ref_postpone_dut <= cfg_ref_postpone;
    cfg_ref_pullin_dut <= cfg_ref_pullin;
    cfg_timing_epoch_dut <= cfg_timing_epoch;
    cfg_lat_rl_dut <= cfg_lat_rl;
    cfg_lat_wl_dut <= cfg_lat_wl;
    cfg_wm_high_dut <= cfg_wm_high;
    cfg_wm_low_dut <= cfg_wm_low;
    cfg_age_cap_dut <= cfg_age_cap;
    cfg_ins_age_cap_dut <= cfg_ins_age_cap;
    cfg_rank_run_dut <= cfg_rank_run;
    cfg_port_cap_rd_dut <= cfg_port_cap_rd;
    cfg_port_cap_wr_dut <= cfg_port_cap_wr;
    cfg_page_policy_dut <= cfg_page_policy;
    cfg_page_idle_close_dut <= cfg_page_idle_close;
    rate_dut <= rate;
    rh_t_dut <= rh_t;
    rh_l_dut <= rh_l;
    rh_radius_dut <= rh_radius;
    rst_n_dut <= rst_n;
    scrub_on_dut <= scrub_on;
    scrub_interval_dut <= scrub_interval;
  end
  logic ecc_event_valid;
  logic [`LH_EV_W-1:0] ecc_event;
  logic scrub_pass_event;

  // phy monitor
  int open_row[RANKS][BGS][4];
  longint cas_count;
  longint rd_count;
  longint wr_count;
  longint first_cas;
  longint act_count;
  longint first_act;
  longint last_act;
  int refab_count[RANKS];
  int refsb_count[RANKS];

  // age order watch
  bit age_watch;
  addr_t age_older_addr;
  addr_t age_younger_addr;
  bit age_both_ready;

  // next-cycle drive
  logic [PORTS-1:0] rd_valid_next;
  logic [PORTS*`LH_RQ_W-1:0] rd_req_next;
  logic [PORTS-1:0] wr_valid_next;
  logic [PORTS*`LH_WQ_W-1:0] wr_req_next;
  logic [PORTS-1:0] data_valid_next;
  logic [PORTS*`LH_LINE_W-1:0] data_next;
  logic [PORTS*`LH_AXI_STRB_W-1:0] strb_next;

  function automatic void fail(string text);
    errors++;
    if (errors <= PRINT_LIMIT) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // address and data helpers
  function automatic addr_t make_addr(int rank, int bg, int bank, int row, int col);
    addr_t a;
    a = '0;
    a[`LH_A_ROW-1:`LH_A_COL] = `LH_COL_W'(col);
    a[`LH_A_SB-1:`LH_A_ROW] = `LH_ROW_W'(row);
    a[`LH_A_BANK-1:`LH_A_SB] = 2'(row >> 14);
    a[`LH_A_BG-1:`LH_A_BANK] = 2'(bank);
    a[`LH_A_RANK-1:`LH_A_BG] = 3'(bg);
    a[`LH_A_RANK] = 1'(rank);
    return a;
  endfunction

  function automatic int addr_rank(addr_t a);
    return int'(a[`LH_A_RANK]);
  endfunction

  function automatic int addr_bg(addr_t a);
    return int'(a[`LH_A_RANK-1:`LH_A_BG]);
  endfunction

  function automatic int addr_bank(addr_t a);
    return int'(a[`LH_A_BG-1:`LH_A_BANK]);
  endfunction

  function automatic int addr_row(addr_t a);
    return int'(a[`LH_A_SB-1:`LH_A_ROW]);
  endfunction

  function automatic int addr_col(addr_t a);
    return int'(a[`LH_A_ROW-1:`LH_A_COL]);
  endfunction

  function automatic string addr_text(addr_t a);
    return $sformatf("r%0d bg%0d b%0d row %0d col %0d", addr_rank(a), addr_bg(a), addr_bank(a),
                     addr_row(a), addr_col(a));
  endfunction

  function automatic line_t random_line();
    line_t v;
    for (int i = 0; i < `LH_LINE_W / 32; i++) v[i*32+:32] = $urandom;
    return v;
  endfunction

  function automatic strb_t random_strb();
    strb_t s;
    s = {$urandom, $urandom};
    if ($urandom_range(7) == 0) s = '0;
    if (s == '1) s[0] = 1'b0;
    return s;
  endfunction

  function automatic line_t merge_line(line_t base, line_t data, strb_t strb);
    line_t v;
    v = base;
    for (int b = 0; b < `LH_AXI_STRB_W; b++) if (strb[b]) v[b*8+:8] = data[b*8+:8];
    return v;
  endfunction

  function automatic logic [`LH_BURST_W-1:0] encode(line_t v);
    bit [639:0] burst;
    lh_ecc_encode(v, burst);
    return burst;
  endfunction

  // every line is stored with a known coded value before its first request
  function automatic tb_line line_of(addr_t a);
    longint key;
    tb_line l;
    key = longint'(a);
    if (lines.exists(key)) return lines[key];
    l = new;
    l.addr = a;
    l.init = random_line();
    l.version = 0;
    l.last_wr = -1;
    dram.poke(addr_rank(a), addr_bg(a), addr_bank(a), addr_row(a), addr_col(a), encode(l.init));
    lines[key] = l;
    return l;
  endfunction

  function automatic tb_read add_read(int port, addr_t a, int cls);
    tb_read r;
    void'(line_of(a));
    r = new;
    r.id = read_ids++;
    r.port = port;
    r.slot = -1;
    r.cls = cls;
    r.addr = a;
    r.ins = -1;
    r.issue = -1;
    r.ret = -1;
    rd_pending[port].push_back(r);
    all_reads.push_back(r);
    reads_open++;
    return r;
  endfunction

  function automatic tb_write add_write(int port, addr_t a, int cls, bit partial, line_t data,
                                        strb_t strb);
    tb_write w;
    void'(line_of(a));
    w = new;
    w.id = write_ids++;
    w.port = port;
    w.tag = -1;
    w.cls = cls;
    w.partial = partial;
    w.addr = a;
    w.data = data;
    w.strb = partial ? strb : '1;
    w.ins = -1;
    w.issue = -1;
    w.done = -1;
    w.state = partial ? W_PENDING : W_APPLIED;
    wr_pending[port].push_back(w);
    all_writes.push_back(w);
    if (partial) partials_open++;
    return w;
  endfunction

  // read checking, once every write that the read may see has a known outcome
  function automatic bit error_allowed(tb_read r);
    if (ue_line.exists(longint'(r.addr))) return 1'b1;
    if (phy_mode && phy_err_last >= 0 && r.ret - phy_err_last <= 100) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit check_read(tb_read r);
    tb_line l;
    int first;
    int last;
    int found;
    bit older;
    line_t value;
    l = lines[longint'(r.addr)];
    first = 0;
    last = 0;
    foreach (l.writes[i]) begin
      if (l.writes[i].ins <= r.ins) first = i + 1;
      if (l.writes[i].ins < r.ret) last = i + 1;
    end
    for (int i = 0; i < last; i++) if (l.writes[i].state == W_PENDING) return 1'b0;
    if (r.ret_err) begin
      if (!error_allowed(r))
        fail($sformatf("read %0d port %0d slot %0d %s returned uncorrectable", r.id, r.port, r.slot,
                       addr_text(r.addr)));
      return 1'b1;
    end
    value = l.init;
    found = -1;
    older = 1'b0;
    for (int k = 0; k <= last; k++) begin
      if (k > 0 && l.writes[k-1].state == W_APPLIED)
        value = merge_line(value, l.writes[k-1].data, l.writes[k-1].strb);
      if (k >= first && value == r.ret_data) begin
        if (k >= l.version) begin
          found = k;
          break;
        end
        older = 1'b1;
      end
    end
    if (found >= 0) begin
      l.version = found;
      reads_checked++;
      if (found > 0) reads_written++;
      if (found > first) reads_concurrent++;
    end else if (older)
      fail($sformatf("read %0d %s returned data older than an earlier read of the line", r.id,
                     addr_text(r.addr)));
    else
      fail($sformatf("read %0d port %0d %s inserted %0d returned %0d: data matches no allowed value (writes before %0d, inserted by return %0d)",
                     r.id, r.port, addr_text(r.addr), r.ins, r.ret, first, last));
    return 1'b1;
  endfunction

  function automatic void drain_checks();
    while (check_queue.size() > 0) begin
      if (!check_read(check_queue[0])) break;
      void'(check_queue.pop_front());
    end
  endfunction

  // one cycle of the port side, sampled at the rising edge that ends it
  function automatic void port_cycle(longint now);
    // insertions, write before read
    data_valid_next = '0;
    data_next = wr_data;
    strb_next = wr_strb;
    for (int p = 0; p < PORTS; p++) begin
      if (wr_voq_valid[p] && wr_voq_ready[p]) begin
        tb_write w;
        tb_line l;
        w = wr_head[p];
        w.ins = now;
        l = line_of(w.addr);
        l.writes.push_back(w);
        if (!w.partial) tag_owner[p][w.tag] = null;
        data_valid_next[p] = 1'b1;
        data_next[p*`LH_LINE_W+:`LH_LINE_W] = w.data;
        strb_next[p*`LH_AXI_STRB_W+:`LH_AXI_STRB_W] = w.strb;
        wr_head[p] = null;
      end
    end
    // a read head can leave its VOQ for a hold slot, so insertion is taken from the queue side
    for (int p = 0; p < PORTS; p++) begin
      if (rd_voq_valid[p] && rd_voq_ready[p]) rd_head[p] = null;
    end
    if (dut.u_sched.rd_insert) begin
      tb_read r;
      r = rob[dut.u_sched.rd_insert_port][dut.u_sched.rd_insert_req[`LH_RQ_SLOT+:`LH_ROB_SLOT_W]];
      if (r == null || r.ins >= 0) begin
        fail($sformatf("port %0d read inserted from slot %0d that holds no waiting read",
                       dut.u_sched.rd_insert_port, dut.u_sched.rd_insert_req[`LH_RQ_SLOT+:`LH_ROB_SLOT_W]));
      end else begin
        r.ins = now;
        line_of(r.addr).reads.push_back(r);
      end
    end

    // demand returns
    if (ret_valid) begin
      tb_read r;
      r = rob[ret_port][ret_slot];
      if (r == null || r.ins < 0) begin
        fail($sformatf("return for port %0d slot %0d that holds no read", ret_port, ret_slot));
      end else begin
        tb_line l;
        l = lines[longint'(r.addr)];
        r.ret = now;
        r.ret_data = ret_data;
        r.ret_err = ret_err;
        if (l.reads.size() == 0 || l.reads[0] != r) begin
          fail($sformatf("read %0d %s returned ahead of an older read of the line", r.id,
                         addr_text(r.addr)));
          foreach (l.reads[i])
            if (l.reads[i] == r) begin
              l.reads.delete(i);
              break;
            end
        end else begin
          void'(l.reads.pop_front());
        end
        rob[ret_port][ret_slot] = null;
        reads_open--;
        check_queue.push_back(r);
      end
    end

    // partial write completions
    if (wdone_valid) begin
      tb_write w;
      w = tag_owner[wdone_port][wdone_tag];
      if (w == null || !w.partial || w.ins < 0 || w.state != W_PENDING) begin
        fail($sformatf("write completion for port %0d tag %0d that holds no partial write",
                       wdone_port, wdone_tag));
      end else begin
        tb_line l;
        l = lines[longint'(w.addr)];
        if (wdone_err) begin
          w.state = W_DROPPED;
          if (!ue_line.exists(longint'(w.addr)) && !phy_mode)
            fail($sformatf("partial write %0d %s dropped", w.id, addr_text(w.addr)));
        end else begin
          w.state = W_APPLIED;
          if (l.last_wr <= w.ins)
            fail($sformatf("partial write %0d %s completed before any WR to its line", w.id,
                           addr_text(w.addr)));
        end
        w.done = now;
        tag_owner[wdone_port][wdone_tag] = null;
        partials_open--;
      end
    end

    // new heads, valid never waits for ready
    for (int p = 0; p < PORTS; p++) begin
      if (rd_head[p] == null && rd_pending[p].size() > 0) begin
        for (int s = 0; s < SLOTS; s++)
          if (rob[p][s] == null) begin
            tb_read r;
            r = rd_pending[p].pop_front();
            r.slot = s;
            rob[p][s] = r;
            rd_head[p] = r;
            break;
          end
      end
      if (wr_head[p] == null && wr_pending[p].size() > 0) begin
        for (int t = 0; t < TAGS; t++)
          if (tag_owner[p][t] == null) begin
            tb_write w;
            w = wr_pending[p].pop_front();
            w.tag = t;
            tag_owner[p][t] = w;
            wr_head[p] = w;
            break;
          end
      end
      rd_valid_next[p] = (rd_head[p] != null);
      rd_req_next[p*`LH_RQ_W+:`LH_RQ_W] = rd_head[p] == null ? '0 :
          {rd_head[p].addr, 5'(rd_head[p].slot), 2'(rd_head[p].cls)};
      wr_valid_next[p] = (wr_head[p] != null);
      wr_req_next[p*`LH_WQ_W+:`LH_WQ_W] = wr_head[p] == null ? '0 :
          {wr_head[p].addr, 5'(wr_head[p].tag), wr_head[p].partial, 2'(wr_head[p].cls)};
    end

    drain_checks();
  endfunction

  // phy command monitor
  function automatic void phy_cycle(longint now);
    int op;
    int r;
    int g;
    int b;
    if (trace && (m_phy_cmd0[3:0] != `LH_OP_NOP || m_phy_cmd1[3:0] != `LH_OP_NOP))
      $display("cmd %0d: %h %h", now, m_phy_cmd0, m_phy_cmd1);
    op = int'(m_phy_cmd0[`LH_C_PHASE-1:`LH_C_OP]);
    r = int'(m_phy_cmd0[`LH_C_RANK]);
    if (op == int'(`LH_OP_ACT)) begin
      open_row[r][m_phy_cmd0[`LH_C_BANK-1:`LH_C_BG]][m_phy_cmd0[`LH_C_ROW-1:`LH_C_BANK]] =
          int'(m_phy_cmd0[`LH_C_COL-1:`LH_C_ROW]);
      if (first_act < 0) first_act = now;
      last_act = now;
      act_count++;
    end
    if (op == int'(`LH_OP_REFAB)) refab_count[r]++;
    if (op == int'(`LH_OP_REFSB)) refsb_count[r]++;

    op = int'(m_phy_cmd1[`LH_C_PHASE-1:`LH_C_OP]);
    if (op >= int'(`LH_OP_RD) && op <= int'(`LH_OP_WRA)) begin
      addr_t a;
      longint key;
      r = int'(m_phy_cmd1[`LH_C_RANK]);
      g = int'(m_phy_cmd1[`LH_C_BANK-1:`LH_C_BG]);
      b = int'(m_phy_cmd1[`LH_C_ROW-1:`LH_C_BANK]);
      a = make_addr(r, g, b, open_row[r][g][b], int'(m_phy_cmd1[`LH_CMD_W-1:`LH_C_COL]));
      key = longint'(a);
      if (first_cas < 0) first_cas = now;
      cas_count++;
      if (op <= int'(`LH_OP_RDA)) begin
        rd_count++;
        if (lines.exists(key))
          foreach (lines[key].reads[i])
            if (lines[key].reads[i].issue < 0) begin
              lines[key].reads[i].issue = now;
              break;
            end
      end else begin
        wr_count++;
        if (lines.exists(key)) begin
          lines[key].last_wr = now;
          foreach (lines[key].writes[i])
            if (lines[key].writes[i].issue < 0 && lines[key].writes[i].state != W_DROPPED) begin
              lines[key].writes[i].issue = now;
              break;
            end
        end
      end
    end
  endfunction

  // both reads of an age case offered for a column command, past the age cap, in one cycle
  function automatic void age_cycle();
    bit older_ready;
    bit younger_ready;
    older_ready = 1'b0;
    younger_ready = 1'b0;
    for (int i = 0; i < `LH_RQ_DEPTH; i++) begin
      if (dut.u_sched.u_rq.cas_candidate[i] && dut.u_sched.u_rq.aged_reg[i]) begin
        if (dut.u_sched.u_rq.addr_reg[i] == age_older_addr) older_ready = 1'b1;
        if (dut.u_sched.u_rq.addr_reg[i] == age_younger_addr) younger_ready = 1'b1;
      end
    end
    if (older_ready && younger_ready) age_both_ready = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_voq_valid <= '0;
      rd_voq_req <= '0;
      wr_voq_valid <= '0;
      wr_voq_req <= '0;
      wr_data_valid <= '0;
      wr_data <= '0;
      wr_strb <= '0;
    end else if (running) begin
      if (phy_err_event) begin
        phy_err_count++;
        phy_err_last = cycle;
      end
      if (ecc_ce_event) ce_count++;
      if (ecc_ue_event) ue_count++;
      if (ecc_event_valid && ecc_event[`LH_EV_SOURCE+:2] == 2'd2) scrub_events++;
      if (scrub_pass_event) scrub_passes++;
      phy_cycle(cycle);
      if (age_watch) age_cycle();
      port_cycle(cycle);
      rd_voq_valid <= rd_valid_next;
      rd_voq_req <= rd_req_next;
      wr_voq_valid <= wr_valid_next;
      wr_voq_req <= wr_req_next;
      wr_data_valid <= data_valid_next;
      wr_data <= data_next;
      wr_strb <= strb_next;
      cycle++;
      if (cycle > watchdog_limit) begin
        $display("TEST FAILED: watchdog at cycle %0d in mode %s", cycle, mode);
        dram.report();
        $fatal(1, "watchdog");
      end
    end
  end

  // stimulus helpers
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit quiet();
    for (int p = 0; p < PORTS; p++)
      if (rd_pending[p].size() != 0 || wr_pending[p].size() != 0 || rd_head[p] != null ||
          wr_head[p] != null)
        return 1'b0;
    return reads_open == 0 && partials_open == 0 && check_queue.size() == 0 && idle;
  endfunction

  function automatic void report_stuck();
    int shown;
    shown = 0;
    foreach (all_writes[i])
      if (all_writes[i].ins >= 0 && all_writes[i].issue < 0 && all_writes[i].state != W_DROPPED &&
          shown < 8) begin
        $display("  write %0d port %0d %s%s inserted at %0d has no WR", all_writes[i].id,
                 all_writes[i].port, addr_text(all_writes[i].addr),
                 all_writes[i].partial ? " partial" : "", all_writes[i].ins);
        shown++;
      end
    foreach (all_reads[i])
      if (all_reads[i].ins >= 0 && all_reads[i].ret < 0 && shown < 16) begin
        $display("  read %0d port %0d %s inserted at %0d has not returned", all_reads[i].id,
                 all_reads[i].port, addr_text(all_reads[i].addr), all_reads[i].ins);
        shown++;
      end
    for (int p = 0; p < PORTS; p++)
      if (rd_head[p] != null || wr_head[p] != null)
        $display("  port %0d head waits: read %0b write %0b", p, rd_head[p] != null,
                 wr_head[p] != null);
  endfunction

  task automatic drain(string what, int limit = 20000);
    int waited;
    waited = 0;
    while (!quiet()) begin
      tick();
      waited++;
      if (waited > limit) begin
        fail($sformatf("%s: no drain after %0d cycles (reads open %0d, partial writes open %0d, checks %0d, idle %0b)",
                       what, limit, reads_open, partials_open, check_queue.size(), idle));
        report_stuck();
        return;
      end
    end
    tick(WL + 4);
  endtask

  task automatic wait_room(int port, int depth);
    while (rd_pending[port].size() + wr_pending[port].size() >= depth) tick();
  endtask

  task automatic wait_read_inserted(tb_read r);
    while (r.ins < 0) tick();
  endtask

  task automatic wait_write_inserted(tb_write w);
    while (w.ins < 0) tick();
  endtask

  task automatic wait_read_returned(tb_read r);
    while (r.ret < 0) tick();
  endtask

  function automatic int random_class();
    return $urandom_range(3);
  endfunction

  // final contents of every line against the stored bursts
  function automatic void check_memory();
    foreach (lines[key]) begin
      tb_line l;
      line_t value;
      logic [`LH_BURST_W-1:0] stored;
      l = lines[key];
      value = l.init;
      foreach (l.writes[i]) begin
        if (l.writes[i].state == W_PENDING)
          fail($sformatf("partial write %0d %s never completed", l.writes[i].id, addr_text(l.addr)));
        if (l.writes[i].state == W_APPLIED)
          value = merge_line(value, l.writes[i].data, l.writes[i].strb);
      end
      void'(dram.peek(addr_rank(l.addr), addr_bg(l.addr), addr_bank(l.addr), addr_row(l.addr),
                      addr_col(l.addr), stored));
      if (stored != encode(value))
        fail($sformatf("line %s holds the wrong final contents", addr_text(l.addr)));
    end
  endfunction

  // traffic generators
  task automatic random_port(int port, int count, int hot_lines, int rows, bit partials,
                             bit any_rank, int gap);
    for (int i = 0; i < count; i++) begin
      addr_t a;
      int kind;
      wait_room(port, 4);
      if (hot_lines > 0 && $urandom_range(1) == 0) begin
        int h;
        h = $urandom_range(hot_lines - 1);
        a = make_addr(h % 2, (h / 2) % BGS, h % 4, h % 3, h / 4);
      end else begin
        a = make_addr(any_rank ? $urandom_range(RANKS - 1) : 0, $urandom_range(BGS - 1),
                      $urandom_range(3), $urandom_range(rows - 1), $urandom_range(127));
      end
      kind = $urandom_range(5);
      if (kind < 4) void'(add_read(port, a, random_class()));
      else if (kind == 4 || !partials)
        void'(add_write(port, a, random_class(), 1'b0, random_line(), '1));
      else void'(add_write(port, a, random_class(), 1'b1, random_line(), random_strb()));
      if (gap > 0) tick($urandom_range(gap));
    end
  endtask

  int ports_done;
  bit background_on;

  task automatic run_random(int count, int hot_lines, int rows, bit partials, int gap);
    ports_done = 0;
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          random_port(port, count, hot_lines, rows, partials, 1'b1, gap);
          ports_done++;
        end
      join_none
    end
    while (ports_done < PORTS) tick();
  endtask

  // offline queue occupancy per port from insertion and issue cycles
  function automatic void check_occupancy(string what, longint ins[$], longint issue[$], int cap,
                                          int port, output int peak);
    longint events[$];
    int level;
    peak = 0;
    foreach (ins[i]) begin
      events.push_back(ins[i] * 4 + 1);
      if (issue[i] < 0) fail($sformatf("%s of port %0d inserted at %0d never issued", what, port, ins[i]));
      else events.push_back((issue[i] - 1) * 4);
    end
    events.sort();
    level = 0;
    foreach (events[i]) begin
      if (events[i] % 4 == 1) level++;
      else level--;
      if (level > peak) peak = level;
    end
    if (peak > cap) fail($sformatf("port %0d held %0d %s queue entries, cap %0d", port, peak, what, cap));
  endfunction

  // test modes
  task automatic mode_random();
    run_random(700, 24, 12, 1'b1, 3);
    drain("random");
  endtask

  task automatic mode_caps();
    int cap_rd;
    int cap_wr;
    int peak;
    int next_row;
    cap_rd = 4;
    cap_wr = 3;
    cfg_port_cap_rd = 7'(cap_rd);
    cfg_port_cap_wr = 6'(cap_wr);
    ports_done = 0;
    next_row = 0;
    // port 0 misses in one bank, the others spread over rank 1 with unique lines
    fork
      begin
        for (int i = 0; i < 120; i++) begin
          wait_room(0, 6);
          if ($urandom_range(2) == 0)
            void'(add_write(0, make_addr(0, 0, 0, 100 + i, 3), 0, 1'b0, random_line(), '1));
          else void'(add_read(0, make_addr(0, 0, 0, 400 + i, 5), 0));
        end
        ports_done++;
      end
    join_none
    for (int p = 1; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          for (int i = 0; i < 300; i++) begin
            addr_t a;
            wait_room(port, 4);
            a = make_addr(1, $urandom_range(BGS - 1), $urandom_range(3), port * 8 + i / 128, i % 128);
            if ($urandom_range(2) == 0) void'(add_write(port, a, 0, 1'b0, random_line(), '1));
            else void'(add_read(port, a, 0));
          end
          ports_done++;
        end
      join_none
    end
    while (ports_done < PORTS) tick();
    drain("caps");
    for (int p = 0; p < PORTS; p++) begin
      longint ins[$];
      longint issue[$];
      foreach (all_reads[i])
        if (all_reads[i].port == p) begin
          ins.push_back(all_reads[i].ins);
          issue.push_back(all_reads[i].issue);
        end
      check_occupancy("read", ins, issue, cap_rd, p, peak);
      $display("port %0d read queue peak %0d (cap %0d)", p, peak, cap_rd);
      if (p == 0 && peak < cap_rd) fail("port 0 never reached its read cap");
      ins.delete();
      issue.delete();
      foreach (all_writes[i])
        if (all_writes[i].port == p) begin
          ins.push_back(all_writes[i].ins);
          issue.push_back(all_writes[i].issue);
        end
      check_occupancy("write", ins, issue, cap_wr, p, peak);
      $display("port %0d write queue peak %0d (cap %0d)", p, peak, cap_wr);
      if (p == 0 && peak < cap_wr) fail("port 0 never reached its write cap");
    end
  endtask

  task automatic mode_closes();
    // row hits in short runs, with an idle close and refresh forcing the bank shut between them
    ports_done = 0;
    for (int p = 0; p < 2; p++) begin
      fork
        automatic int port = p;
        begin
          for (int run = 0; run < 120; run++) begin
            int g;
            int b;
            int row;
            int length;
            g = $urandom_range(1);
            b = $urandom_range(1);
            row = ($urandom_range(5) == 0) ? 6 : 5;
            length = 1 + $urandom_range(5);
            for (int i = 0; i < length; i++) begin
              addr_t a;
              int kind;
              wait_room(port, 3);
              a = make_addr(0, g, b, row, $urandom_range(15));
              kind = $urandom_range(5);
              if (kind < 3) void'(add_read(port, a, random_class()));
              else if (kind < 5) void'(add_write(port, a, 0, 1'b0, random_line(), '1));
              else void'(add_write(port, a, 0, 1'b1, random_line(), random_strb()));
            end
            tick($urandom_range(12));
          end
          ports_done++;
        end
      join_none
    end
    while (ports_done < 2) tick();
    drain("closes");
  endtask

  task automatic check_refresh_counts(longint start, int interval);
    longint intervals;
    intervals = (cycle - start) / interval;
    for (int r = 0; r < RANKS; r++) begin
      int done;
      done = cfg_ref_fgr && cfg_ref_sb_en ? refsb_count[r] / 4 : refab_count[r];
      $display("rank %0d: %0d refreshes (REFAB %0d, REFSB %0d) in %0d intervals", r, done,
               refab_count[r], refsb_count[r], intervals);
      if (done + int'(cfg_ref_postpone) + 1 < intervals)
        fail($sformatf("rank %0d refreshed %0d times in %0d intervals", r, done, intervals));
      if (done > intervals + int'(cfg_ref_pullin) + 1)
        fail($sformatf("rank %0d refreshed %0d times in %0d intervals, pull-in %0d", r, done,
                       intervals, cfg_ref_pullin));
      if (!(cfg_ref_fgr && cfg_ref_sb_en) && refsb_count[r] != 0) fail("REFSB in normal mode");
    end
  endtask

  task automatic mode_refresh(int interval);
    longint start;
    start = cycle;
    // row misses on every bank of both ranks, so a refresh is never free to issue
    run_random(1200, 0, 4096, 1'b1, 0);
    drain("refresh");
    check_refresh_counts(start, interval);
  endtask

  task automatic mode_ref_idle(int interval);
    longint start;
    // no traffic, so refresh is pulled in to its bound and then follows the interval
    start = cycle;
    tick(12 * interval);
    check_refresh_counts(start, interval);
  endtask

  task automatic mode_seq_bw();
    tb_read reads[$];
    longint first;
    longint last;
    real rate_seen;
    // two ports interleave 16-line blocks of one row in map order (bg, bank, col)
    for (int n = 0; n < 4096; n++) begin
      int p;
      p = (n / 16) % 2;
      reads.push_back(add_read(p, make_addr(0, n % BGS, (n / BGS) % 4, 77, n / (4 * BGS)), 0));
    end
    drain("seq_bw", 40000);
    first = -1;
    last = -1;
    foreach (reads[i]) begin
      if (first < 0 || reads[i].ret < first) first = reads[i].ret;
      if (reads[i].ret > last) last = reads[i].ret;
    end
    rate_seen = real'(reads.size() - 1) / real'(last - first);
    $display("seq_bw: %0d lines returned in %0d cycles, %0.3f lines per cycle", reads.size(),
             last - first, rate_seen);
    if (rate_seen < 0.90) fail($sformatf("sequential read rate %0.3f below 0.90", rate_seen));
  endtask

  task automatic mode_rand_bw();
    longint start_cas;
    longint window;
    longint done;
    real rate_seen;
    ports_done = 0;
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          for (int i = 0; i < 900; i++) begin
            addr_t a;
            wait_room(port, 4);
            a = make_addr($urandom_range(RANKS - 1), $urandom_range(BGS - 1), $urandom_range(3),
                          $urandom_range(65535), $urandom_range(127));
            if ($urandom_range(2) == 0) void'(add_write(port, a, 0, 1'b0, random_line(), '1));
            else void'(add_read(port, a, 0));
          end
          ports_done++;
        end
      join_none
    end
    while (ports_done < PORTS) tick();
    // steady state: from the first column command to the last insertion
    for (int p = 0; p < PORTS; p++) while (rd_head[p] != null || wr_head[p] != null) tick();
    window = cycle - first_cas;
    done = cas_count;
    rate_seen = real'(done) / real'(window);
    $display("rand_bw: %0d column commands (%0d RD, %0d WR) in %0d cycles, %0.3f per cycle", done,
             rd_count, wr_count, window, rate_seen);
    if (rate_seen < 0.65) fail($sformatf("random 2:1 rate %0.3f below 0.65", rate_seen));
    drain("rand_bw", 40000);
  endtask

  task automatic reader_stream(int port, int count, int rank, int row, output longint span);
    tb_read reads[$];
    longint first;
    first = cycle;
    for (int n = 0; n < count; n++) begin
      wait_room(port, 8);
      reads.push_back(add_read(port, make_addr(rank, n % BGS, (n / BGS) % 4, row, (n / (4 * BGS)) % 128), 0));
    end
    foreach (reads[i]) wait_read_returned(reads[i]);
    span = cycle - first;
  endtask

  task automatic mode_wm_exit();
    longint alone;
    longint shared;
    int writes_issued;
    real kept;
    // two writers fill the write queue past the high watermark with new rows of one bank
    reader_stream(0, 600, 1, 40, alone);
    drain("wm_exit alone");
    background_on = 1'b1;
    for (int p = 2; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          int row;
          row = 1000 + port * 4000;
          while (background_on) begin
            wait_room(port, 4);
            void'(add_write(port, make_addr(0, 0, 0, row, port), 0, 1'b0, random_line(), '1));
            row++;
          end
        end
      join_none
    end
    tick(400);
    reader_stream(0, 600, 1, 41, shared);
    background_on = 1'b0;
    drain("wm_exit shared", 20000);
    writes_issued = 0;
    foreach (all_writes[i]) if (all_writes[i].issue >= 0) writes_issued++;
    kept = real'(alone) / real'(shared);
    $display("wm_exit: reader alone %0d cycles, beside the writers %0d cycles (%0.2f kept), %0d of %0d writes issued",
             alone, shared, kept, writes_issued, all_writes.size());
    if (kept < 0.5) fail($sformatf("reader kept %0.2f of its bandwidth beside two writers", kept));
  endtask

  // row misses on every bank of both ranks under closed page, so that the activate rate is set
  // by tRRD_S and tFAW alone: RANKS * min(1 / tRRD_S, 4 / tFAW) per cycle
  task automatic act_rate_phase(string what, int rrd_s, int rrd_l, int faw, int row_base);
    real ideal;
    real rate_seen;
    cfg_t_rrd_s = 8'(rrd_s);
    cfg_t_rrd_l = 8'(rrd_l);
    cfg_t_faw = 8'(faw);
    act_count = 0;
    first_act = -1;
    last_act = -1;
    ports_done = 0;
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          for (int i = 0; i < 400; i++) begin
            int n;
            wait_room(port, 4);
            n = i * PORTS + port;
            void'(add_read(port, make_addr(n % RANKS, (n / RANKS) % BGS, (n / (RANKS * BGS)) % 4,
                                           row_base + n / (RANKS * BGS * 4), n % 128), 0));
          end
          ports_done++;
        end
      join_none
    end
    while (ports_done < PORTS) tick();
    drain(what, 40000);
    ideal = real'(RANKS) * ((1.0 / rrd_s < 4.0 / faw) ? 1.0 / rrd_s : 4.0 / faw);
    rate_seen = real'(act_count - 1) / real'(last_act - first_act);
    $display("%s: %0d activates in %0d cycles, %0.3f per cycle, ideal %0.3f", what, act_count,
             last_act - first_act, rate_seen, ideal);
    if (rate_seen < 0.9 * ideal)
      fail($sformatf("%s: activate rate %0.3f below 0.9 of %0.3f", what, rate_seen, ideal));
  endtask

  task automatic mode_act_rate();
    act_rate_phase("act_rate rrd", 4, 4, 16, 100);
    act_rate_phase("act_rate faw", 1, 2, 16, 300);
  endtask

  // other ports keep one direction busy while port 0 runs the case

  task automatic background(int port, bit writes, int rank, int row_base);
    int n;
    n = 0;
    while (background_on) begin
      addr_t a;
      wait_room(port, 4);
      a = make_addr(rank, n % BGS, (n / BGS) % 4, row_base + (n / 4096) % 8, (n / (4 * BGS)) % 128);
      if (writes) void'(add_write(port, a, 0, 1'b0, random_line(), '1));
      else void'(add_read(port, a, 0));
      n++;
    end
  endtask

  task automatic start_background(int first_port, int last_port, bit writes);
    background_on = 1'b1;
    for (int p = first_port; p <= last_port; p++) begin
      fork
        automatic int port = p;
        background(port, writes, 1, 200 + port * 8);
      join_none
    end
  endtask

  // a partial write that a read waits on must complete promptly, and the read then
  // within the age cap
  task automatic urgent_case(string what, int case_index, tb_write part, tb_read r,
                             inout longint worst_write, inout longint worst_read);
    wait_read_returned(r);
    while (part.done < 0) tick();
    $display("%s: case %0d partial write done after %0d cycles, read latency %0d cycles", what,
             case_index, part.done - part.ins, r.ret - r.ins);
    if (part.done - part.ins > worst_write) worst_write = part.done - part.ins;
    if (r.ret - r.ins > worst_read) worst_read = r.ret - r.ins;
  endtask

  task automatic urgent_verdict(string what, longint worst_write, longint worst_read);
    $display("%s: worst partial write %0d cycles, worst read %0d cycles (age cap %0d)", what,
             worst_write, worst_read, cfg_age_cap);
    if (worst_write > 400)
      fail($sformatf("%s: an urgent partial write took %0d cycles", what, worst_write));
    if (worst_read > cfg_age_cap + 200)
      fail($sformatf("%s: a read waited %0d cycles, past the age cap", what, worst_read));
  endtask

  task automatic mode_pw_urgency();
    longint worst_write;
    longint worst_read;
    cfg_age_cap = 16'd1000;
    start_background(1, 3, 1'b1);
    tick(300);
    worst_write = 0;
    worst_read = 0;
    for (int i = 0; i < 8; i++) begin
      tb_write w;
      tb_read r;
      addr_t x;
      x = make_addr(0, i % BGS, i % 4, 60 + i, 7);
      w = add_write(0, x, 0, 1'b1, random_line(), random_strb());
      wait_write_inserted(w);
      r = add_read(0, x, 0);
      urgent_case("pw_urgency", i, w, r, worst_write, worst_read);
      tick(20);
    end
    background_on = 1'b0;
    drain("pw_urgency", 40000);
    urgent_verdict("pw_urgency", worst_write, worst_read);
  endtask

  task automatic mode_single_writer();
    longint worst_write;
    longint worst_read;
    tb_write writes[$];
    start_background(0, 2, 1'b0);
    for (int i = 0; i < 300; i++) begin
      wait_room(3, 4);
      writes.push_back(add_write(3, make_addr(0, i % BGS, (i / BGS) % 4, 90, (i / (4 * BGS)) % 128),
                                 0, 1'b0, random_line(), '1));
    end
    foreach (writes[i]) while (writes[i].issue < 0) tick();
    background_on = 1'b0;
    drain("single_writer", 40000);
    worst_write = 0;
    worst_read = 0;
    foreach (all_writes[i])
      if (all_writes[i].issue - all_writes[i].ins > worst_write)
        worst_write = all_writes[i].issue - all_writes[i].ins;
    foreach (all_reads[i])
      if (all_reads[i].ret - all_reads[i].ins > worst_read)
        worst_read = all_reads[i].ret - all_reads[i].ins;
    $display("single_writer: worst write insert to WR %0d cycles, worst read %0d cycles (age cap %0d)",
             worst_write, worst_read, cfg_age_cap);
    if (worst_write > 2 * cfg_age_cap + 100)
      fail($sformatf("a write waited %0d cycles for its WR", worst_write));
    if (worst_read > 2 * cfg_age_cap + 100)
      fail($sformatf("a read waited %0d cycles", worst_read));
  endtask

  // port 0 queues eight row misses to one bank, then reads of other banks. The misses are slowed
  // so that the bank stays at the port's share of four entries, and the later reads must enter
  // past the four held ones.
  task automatic mode_bank_share();
    tb_read blocked[$];
    tb_read others[$];
    longint last_blocked;
    longint last_other;
    int passed;
    int peak;
    longint ins[$];
    longint issue[$];
    cfg_t_ras = 8'd60;
    cfg_t_rp = 8'd20;
    cfg_t_rc = 8'd80;
    for (int i = 0; i < 8; i++) blocked.push_back(add_read(0, make_addr(0, 0, 0, 200 + i, 9), 0));
    for (int i = 0; i < 64; i++) begin
      int bank;
      bank = 1 + i % (RANKS * BGS * 4 - 1);
      others.push_back(add_read(0, make_addr(bank / (BGS * 4), (bank / 4) % BGS, bank % 4, 50, i), 0));
    end
    drain("bank_share", 40000);

    last_blocked = 0;
    foreach (blocked[i]) if (blocked[i].ins > last_blocked) last_blocked = blocked[i].ins;
    passed = 0;
    last_other = 0;
    foreach (others[i]) begin
      if (others[i].ins < last_blocked) passed++;
      if (others[i].ins > last_other) last_other = others[i].ins;
    end
    foreach (blocked[i]) begin
      ins.push_back(blocked[i].ins);
      issue.push_back(blocked[i].issue);
      if (i > 0 && blocked[i].ins <= blocked[i-1].ins)
        fail($sformatf("read %0d of the blocked bank entered ahead of an older one", blocked[i].id));
    end
    check_occupancy("blocked bank read", ins, issue, 4, 0, peak);
    $display("bank_share: blocked bank peak %0d entries, last of its reads inserted at %0d, %0d of %0d other reads inserted before it, the last at %0d",
             peak, last_blocked, passed, others.size(), last_other);
    if (peak < 4) fail("the blocked bank never reached the port's share");
    if (passed < others.size())
      fail($sformatf("only %0d of %0d reads to other banks entered while the blocked bank was at its share",
                     passed, others.size()));
  endtask

  // An opener read leaves a row open and a write then holds every read of its rank for T_WTR.
  // The two reads of the case are inserted behind the write, older first, pass the age cap and
  // become column candidates in the same cycle, where the younger one is preferred by the level
  // under test. The older read's RD must come first.
  task automatic age_case(string what, addr_t open_addr, addr_t write_addr, addr_t older_addr,
                          int older_class, addr_t younger_addr, int younger_class);
    tb_read opener;
    tb_write w;
    tb_read older;
    tb_read younger;
    opener = add_read(2, open_addr, 0);
    wait_read_returned(opener);
    w = add_write(3, write_addr, 0, 1'b0, random_line(), '1);
    while (w.issue < 0) tick();

    age_older_addr = older_addr;
    age_younger_addr = younger_addr;
    age_both_ready = 1'b0;
    age_watch = 1'b1;
    older = add_read(0, older_addr, older_class);
    wait_read_inserted(older);
    younger = add_read(1, younger_addr, younger_class);
    wait_read_returned(older);
    wait_read_returned(younger);
    age_watch = 1'b0;

    $display("%s: write WR at %0d, older read inserted %0d RD %0d, younger read inserted %0d RD %0d, both aged candidates in one cycle %0b",
             what, w.issue, older.ins, older.issue, younger.ins, younger.issue, age_both_ready);
    if (!age_both_ready) fail($sformatf("%s: the two reads were never aged candidates together", what));
    if (younger.issue <= older.issue)
      fail($sformatf("%s: younger aged read RD at %0d passed the older one at %0d", what, younger.issue,
                     older.issue));
    tick(100);
  endtask

  task automatic mode_age_order();
    // rows of rank 0 bank group 2 and of the write's group stay open through the case
    age_case("age_order class", make_addr(0, 2, 0, 400, 1), make_addr(0, 1, 0, 400, 2),
             make_addr(0, 2, 0, 400, 3), 0, make_addr(0, 2, 0, 400, 4), 3);
    age_case("age_order group", make_addr(0, 2, 1, 410, 1), make_addr(0, 1, 1, 410, 2),
             make_addr(0, 1, 1, 410, 3), 0, make_addr(0, 2, 1, 410, 4), 0);
    if (RANKS > 1)
      age_case("age_order rank", make_addr(0, 3, 2, 420, 1), make_addr(1, 3, 2, 420, 2),
               make_addr(0, 3, 2, 420, 3), 0, make_addr(1, 3, 2, 420, 4), 0);
    drain("age_order");
  endtask

  task automatic mode_urgency_pass();
    longint worst_write;
    longint worst_read;
    longint worst_full;
    // a large age cap, so that only passed urgency lets the older write out
    cfg_age_cap = 16'd1024;
    start_background(2, 3, 1'b0);
    tick(200);
    worst_write = 0;
    worst_read = 0;
    worst_full = 0;
    for (int i = 0; i < 8; i++) begin
      tb_write full;
      tb_write part;
      tb_read r;
      addr_t x;
      x = make_addr(0, (i * 3) % BGS, i % 4, 500 + i, 11);
      full = add_write(0, x, 0, 1'b0, random_line(), '1);
      wait_write_inserted(full);
      part = add_write(1, x, 0, 1'b1, random_line(), random_strb() | 64'h1);
      wait_write_inserted(part);
      r = add_read(0, x, 0);
      urgent_case("urgency_pass", i, part, r, worst_write, worst_read);
      if (full.issue - part.ins > worst_full) worst_full = full.issue - part.ins;
      tick(10);
    end
    background_on = 1'b0;
    drain("urgency_pass", 40000);
    $display("urgency_pass: worst older full write WR %0d cycles after the partial write", worst_full);
    if (worst_full > 200)
      fail($sformatf("older full write issued %0d cycles after the partial write", worst_full));
    urgent_verdict("urgency_pass", worst_write, worst_read);
  endtask

  task automatic mode_ue();
    addr_t x;
    addr_t y;
    tb_read r;
    tb_write w;
    logic [`LH_BURST_W-1:0] stored;
    tb_line lx;
    x = make_addr(0, 1, 2, 300, 5);
    y = make_addr(1, 3, 1, 400, 9);
    lx = line_of(x);
    void'(line_of(y));
    // two failed devices on the row of x, one on the row of y
    dram.fail_device(2, 1'b0, 4'h5, 0, 1, 2, 300, 300);
    dram.fail_device(6, 1'b0, 4'ha, 0, 1, 2, 300, 300);
    dram.fail_device(4, 1'b0, 4'h3, 1, 3, 1, 400, 400);
    ue_line[longint'(x)] = 1'b1;

    r = add_read(1, x, 0);
    wait_read_returned(r);
    if (!r.ret_err) fail("read of a line with two failed devices returned no error");
    r = add_read(0, y, 0);
    wait_read_returned(r);
    if (r.ret_err) fail("read of a line with one failed device returned an error");
    drain("ue reads");
    if (ce_count == 0) fail("no corrected event for one failed device");

    // a partial write over an uncorrectable line is dropped and releases the read behind it
    for (int i = 0; i < 4; i++) begin
      w = add_write(i % 2, x, 0, 1'b1, random_line(), random_strb());
      wait_write_inserted(w);
      r = add_read(2 + i % 2, x, i % 4);
      wait_read_returned(r);
      drain("ue partial write", 3000);
      if (w.state != W_DROPPED) fail("partial write over an uncorrectable line was not dropped");
      if (!r.ret_err) fail("read behind a dropped partial write returned no error");
    end
    void'(dram.peek(0, 1, 2, 300, 5, stored));
    if (stored != encode(lx.init)) fail("dropped partial writes changed the line");

    // a partial write over a corrected line merges over the corrected data
    w = add_write(2, y, 0, 1'b1, random_line(), random_strb());
    r = add_read(3, y, 0);
    drain("ue corrected merge");
    if (w.state != W_APPLIED) fail("partial write over a corrected line did not complete");

    // with the devices repaired the line reads back unchanged, then takes a full write
    dram.clear_device_faults();
    ue_line.delete();
    r = add_read(1, x, 0);
    drain("ue repaired");
    w = add_write(0, x, 0, 1'b0, random_line(), '1);
    wait_write_inserted(w);
    r = add_read(1, x, 0);
    drain("ue rewrite");
    if (ue_count == 0) fail("no uncorrectable event seen");
  endtask

  // patrol scrub over the first lines of a pass, row 0 of bank 0, bank group 0 and rank 0, with
  // a stuck device on that row, so every scrub read is corrected and written back while a
  // port keeps writing one of the lines
  localparam int ScrubLines = 64;

  task automatic mode_scrub();
    addr_t hot;
    tb_line flipped;
    logic [`LH_BURST_W-1:0] stored;
    logic [`LH_BURST_W-1:0] mask;
    int writes;
    int waited;
    int dropped;

    for (int col = 0; col < ScrubLines; col++) void'(line_of(make_addr(0, 0, 0, 0, col)));
    flipped = line_of(make_addr(0, 0, 0, 0, 5));
    hot = make_addr(0, 0, 0, 0, 30);
    mask = '0;
    for (int k = 0; k < 16; k++) mask[k*40+12+:4] = 4'(k + 1);
    dram.flip_bits(0, 0, 0, 0, 5, mask);
    dram.fail_device(3, 1'b0, 4'h6, 0, 0, 0, 0, 0);

    scrub_interval = 24'd1;
    scrub_on = 1'b1;
    writes = 0;
    waited = 0;
    dropped = 0;
    while (dut.u_scrub.index_reg < ScrubLines) begin
      if (dut.u_sched.scrub_wr_ready && dut.u_sched.scrub_wr_drop) dropped++;
      if (dut.u_scrub.index_reg >= 26 && dut.u_scrub.index_reg <= 34 && waited % 3 == 0) begin
        void'(add_write(writes % PORTS, hot, 0, 1'b0, random_line(), '1));
        writes++;
      end
      tick();
      waited++;
      if (waited > 20000) begin
        fail("the scrub did not pass the first lines within 20000 cycles");
        break;
      end
    end
    scrub_on = 1'b0;
    drain("scrub");
    dram.clear_device_faults();

    void'(dram.peek(0, 0, 0, 0, 5, stored));
    if (stored != encode(flipped.init)) fail("the scrub did not write back the corrected line");
    if (scrub_events < ScrubLines || scrub_events > ScrubLines + 1)
      fail($sformatf("%0d scrub events for %0d lines, each read corrected", scrub_events,
                     ScrubLines));
    if (scrub_passes != 0) fail("a scrub pass completed on the first lines");
    if (writes == 0) fail("no port write met the scrub");

    // the scrubbed lines read back with their last written data
    void'(add_read(0, hot, 0));
    void'(add_read(1, make_addr(0, 0, 0, 0, 5), 0));
    drain("scrub reads");
    $display("scrub: %0d scrub events, %0d port writes to the line under the scrub,", scrub_events,
             writes);
    $display("scrub: %0d write-backs dropped by the scheduler, %0d cycles", dropped, waited);
  endtask

  task automatic mode_phy_err();
    // one bank group per rank keeps CAS two cycles apart, so an early burst never
    // lands on the cycle of the previous read
    phy_mode = 1'b1;
    dram.phy_fault_at_read(PHY_LATE, 60);
    dram.phy_fault_at_read(PHY_EARLY, 260);
    dram.phy_fault_at_read(PHY_DROP, 460);
    ports_done = 0;
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          for (int i = 0; i < 300; i++) begin
            addr_t a;
            int kind;
            wait_room(port, 4);
            a = make_addr($urandom_range(1), 0, $urandom_range(3), $urandom_range(3),
                          $urandom_range(31));
            kind = $urandom_range(5);
            if (kind < 4) void'(add_read(port, a, 0));
            else if (kind == 4) void'(add_write(port, a, 0, 1'b0, random_line(), '1));
            else void'(add_write(port, a, 0, 1'b1, random_line(), random_strb()));
          end
          ports_done++;
        end
      join_none
    end
    while (ports_done < PORTS) tick();
    drain("phy_err", 40000);
    $display("phy_err: %0d PHY errors, %0d reads issued", phy_err_count, dram.reads_issued());
    if (phy_err_count != 3) fail($sformatf("%0d PHY read errors reported, 3 injected", phy_err_count));
  endtask

  // every bank of rank 0 alternates two rows under closed page at a threshold of 16, and
  // T_FAW of 64 makes the four-activate window, not T_RRD_S, set the pace of the ACTs. Banks
  // retire while others wait a whole window for their next mitigation ACT.
  task automatic mode_mit_faw();
    int banks;
    banks = BGS * 4;
    ports_done = 0;
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          for (int i = 0; i < 600; i++) begin
            int n;
            int k;
            wait_room(port, 4);
            n = i * PORTS + port;
            k = n % banks;
            void'(add_read(port, make_addr(0, k % BGS, k / BGS, 64 + 4 * ((n / banks) % 2), n % 128), 0));
          end
          ports_done++;
        end
      join_none
    end
    while (ports_done < PORTS) tick();
    drain("mit_faw", 40000);
  endtask

  // a chosen number of banks of rank 0, spread over the bank groups, each alternate two rows
  // under closed page at a threshold of 16 and a radius of 2. Round-robin traffic brings every
  // bank to its trigger within one round, so all of them wait for mitigation ACTs together
  // while T_FAW of 64 lets the rank take four ACTs per window.
  task automatic mode_mit_faw_banks();
    int banks;
    if (!$value$plusargs("banks=%d", banks)) banks = 16;
    $display("mit_faw_banks: %0d banks of rank 0", banks);
    ports_done = 0;
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          for (int i = 0; i < 400; i++) begin
            int n;
            int k;
            wait_room(port, 4);
            n = i * PORTS + port;
            k = n % banks;
            void'(add_read(port, make_addr(0, k % BGS, k / BGS, 64 + 4 * ((n / banks) % 2), n % 128), 0));
          end
          ports_done++;
        end
      join_none
    end
    while (ports_done < PORTS) tick();
    drain("mit_faw_banks", 60000);
  endtask

  // ports 0 to 2 keep rank 0 busy with row misses to bank indices 1 to 3 under closed page,
  // and port 3 hammers two rows of bank group 0, bank 0 at a threshold of 16. A same-bank
  // refresh of index 0 that reaches its bound must still issue, and the mitigation of bank 0
  // must keep to its bound around it.
  task automatic mode_ref_busy_rank();
    ports_done = 0;
    for (int p = 0; p < PORTS; p++) begin
      fork
        automatic int port = p;
        begin
          for (int i = 0; i < 1500; i++) begin
            int n;
            wait_room(port, 4);
            n = i * (PORTS - 1) + port;
            if (port == PORTS - 1)
              void'(add_read(port, make_addr(0, 0, 0, 64 + 4 * (i % 2), i % 128), 0));
            else
              void'(add_read(port, make_addr(0, n % BGS, 1 + (n / BGS) % 3, 200 + (n / (3 * BGS)) % 64, n % 128), 0));
          end
          ports_done++;
        end
      join_none
    end
    while (ports_done < PORTS) tick();
    drain("ref_busy_rank", 40000);
  endtask

  // closed page with several writes waiting on one row, so every WRA leaves writes that must
  // go back to an ACT, and partial writes that must open the row for their merge read
  task automatic mode_closed_writes();
    for (int round = 0; round < 9; round++) begin
      for (int i = 0; i < 6; i++) begin
        addr_t a;
        wait_room(0, 8);
        a = make_addr(0, round % BGS, round % 4, 20 + round, 8 * i);
        if (i % 3 == round % 3) void'(add_write(0, a, 0, 1'b1, random_line(), random_strb()));
        else void'(add_write(0, a, 0, 1'b0, random_line(), '1));
      end
      drain("closed_writes", 2000);
      if (errors != 0) break;
    end
  endtask

`include "dv/tb/tb_lh_subch_lat.sv"
`include "dv/tb/tb_lh_subch_ref.sv"
`include "dv/tb/tb_lh_subch_claim.sv"

  // configuration of the test configuration's register reset values
  task automatic config_defaults();
    cfg_t_rcd = 8'd5;
    cfg_t_rp = 8'd6;
    cfg_t_ras = 8'd11;
    cfg_t_rc = 8'd16;
    cfg_t_rrd_s = 8'd1;
    cfg_t_rrd_l = 8'd2;
    cfg_t_ccd_s = 8'd1;
    cfg_t_ccd_l = 8'd2;
    cfg_t_faw = 8'd4;
    cfg_t_wtr_s = 8'd7;
    cfg_t_wtr_l = 8'd10;
    cfg_t_rtw = 8'd2;
    cfg_t_rtp = 8'd3;
    cfg_t_wr = 8'd17;
    cfg_t_rank = 8'd2;
    cfg_t_rfc1 = 10'd95;
    cfg_t_rfcsb = 10'd42;
    cfg_t_refi = 16'd1248;
    cfg_t_refi2 = 16'd624;
    cfg_ref_fgr = 1'b1;
    cfg_ref_sb_en = 1'b1;
    cfg_ref_postpone = 4'd4;
    cfg_ref_pullin = 4'd4;
    cfg_lat_rl = 6'(RL);
    cfg_lat_wl = 6'(WL);
    cfg_wm_high = 6'd24;
    cfg_wm_low = 6'd8;
    cfg_age_cap = 16'd256;
    cfg_ins_age_cap = 16'd128;
    cfg_rank_run = 8'd16;
    cfg_port_cap_rd = 7'd32;
    cfg_port_cap_wr = 6'd16;
    cfg_page_policy = 2'd0;
    cfg_page_idle_close = 16'd64;
    rate = 2'd0;
    rh_t = 13'd2048;
    rh_l = 13'd512;
    rh_radius = 2'd1;
  endtask

  task automatic config_refresh(bit fgr, bit sb_en, int postpone, int pullin, int refi, int refi2,
                                int temp_rate);
    cfg_ref_fgr = fgr;
    cfg_ref_sb_en = sb_en;
    cfg_ref_postpone = 4'(postpone);
    cfg_ref_pullin = 4'(pullin);
    cfg_t_refi = 16'(refi);
    cfg_t_refi2 = 16'(refi2);
    rate = 2'(temp_rate);
    dram.set_refresh(fgr, sb_en, postpone, pullin, refi * 8, refi2 * 8);
    dram.set_rate(temp_rate);
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    running = 1'b0;
    watchdog_limit = 200000;
    age_watch = 1'b0;
    phy_mode = 1'b0;
    phy_err_last = -1;
    phy_err_count = 0;
    ce_count = 0;
    scrub_events = 0;
    scrub_passes = 0;
    ue_count = 0;
    cas_count = 0;
    rd_count = 0;
    wr_count = 0;
    first_cas = -1;
    act_count = 0;
    first_act = -1;
    last_act = -1;
    read_ids = 0;
    write_ids = 0;
    reads_checked = 0;
    reads_written = 0;
    reads_concurrent = 0;
    partials_open = 0;
    reads_open = 0;
    background_on = 1'b0;
    for (int r = 0; r < RANKS; r++) begin
      refab_count[r] = 0;
      refsb_count[r] = 0;
      for (int g = 0; g < BGS; g++) for (int b = 0; b < 4; b++) open_row[r][g][b] = 0;
    end
    for (int p = 0; p < PORTS; p++) begin
      rd_head[p] = null;
      wr_head[p] = null;
      for (int s = 0; s < SLOTS; s++) rob[p][s] = null;
      for (int t = 0; t < TAGS; t++) tag_owner[p][t] = null;
    end
    config_defaults();
    #1;
    case (mode)
      "closes": begin
        config_refresh(1, 1, 4, 4, 1248, same_bank_interval(), 0);
        cfg_page_idle_close = 16'd3;
      end
      "ref_ab": config_refresh(0, 0, 1, 1, 320, 624, 0);
      "ref_sb": config_refresh(1, 1, 2, 2, 1248, 624, 1);
      "ref_idle": config_refresh(0, 0, 1, 3, 320, 624, 0);
      "ref_apply_balance": config_refresh(1, 1, 8, 2, 1248, 624, 0);
      "temp_rate_skew": config_refresh(0, 0, 1, 3, 1248, 624, 1);
      "ref_edge": config_ref_edge();
      "mit_faw": begin
        cfg_page_policy = 2'd2;
        cfg_t_faw = 8'd64;
        rh_t = 13'd16;
        rh_l = 13'd8;
      end
      "mit_faw_banks": begin
        cfg_page_policy = 2'd2;
        cfg_t_faw = 8'd64;
        rh_t = 13'd16;
        rh_l = 13'd8;
        rh_radius = 2'd2;
      end
      "ref_busy_rank": begin
        cfg_page_policy = 2'd2;
        rh_t = 13'd16;
        rh_l = 13'd8;
      end
      "age_order": begin
        config_refresh(1, 1, 4, 4, 65535, 65535, 0);
        cfg_age_cap = 16'd4;
        cfg_t_wtr_s = 8'd40;
        cfg_t_wtr_l = 8'd40;
        cfg_t_rank = 8'd40;
        cfg_page_idle_close = 16'd2000;
      end
      "closed_writes": begin
        config_refresh(1, 1, 4, 4, 65535, 65535, 0);
        cfg_page_policy = 2'd2;
      end
      "act_rate": begin
        config_refresh(1, 1, 4, 4, 65535, 65535, 0);
        cfg_page_policy = 2'd2;
        // about six times a passing run, so a stalled activate stream ends inside the mutant time-out
        watchdog_limit = 40000;
      end
      "idle_close_run": begin
        cfg_page_idle_close = 16'd1;
        cfg_rank_run = 8'd1;
        watchdog_limit = 80000;
      end
      "slow_timing": begin
        cfg_t_rcd = 8'd100;
        cfg_t_rp = 8'd100;
        cfg_t_ras = 8'd100;
        cfg_t_rc = 8'd100;
        cfg_t_rrd_s = 8'd100;
        cfg_t_rrd_l = 8'd100;
        cfg_t_ccd_s = 8'd100;
        cfg_t_ccd_l = 8'd100;
        cfg_t_faw = 8'd100;
        cfg_t_wtr_s = 8'd100;
        cfg_t_wtr_l = 8'd100;
        cfg_t_rtw = 8'd100;
        cfg_t_rtp = 8'd100;
        cfg_t_wr = 8'd100;
        cfg_t_rank = 8'd100;
        watchdog_limit = 80000;
      end
      "aged_pair": begin
        cfg_age_cap = 16'd32;
        cfg_t_rcd = 8'd40;
        cfg_page_idle_close = 16'd2000;
        cfg_page_policy = 2'd1;
        cfg_port_cap_wr = 6'd24;
        if ($value$plusargs("rank_run=%d", knob)) cfg_rank_run = 8'(knob);
        if ($value$plusargs("rcd=%d", knob)) cfg_t_rcd = 8'(knob);
        watchdog_limit = 80000;
      end
      default: ;
    endcase
    configured = 1'b1;

    // reset, then wait for the device to finish initialization
    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    running = 1'b1;
    while (!init_done) tick();
    tick(4);
    $display("mode %s seed %0d: traffic starts at cycle %0d", mode, seed, cycle);

    case (mode)
      "random": mode_random();
      "caps": mode_caps();
      "closes": mode_closes();
      "ref_ab": mode_refresh(320);
      "ref_sb": mode_refresh(312);
      "ref_idle": mode_ref_idle(320);
      "ref_apply_mode": mode_ref_apply_mode();
      "ref_apply_balance": mode_ref_apply_balance();
      "temp_rate_skew": mode_temp_rate_skew();
      "ref_edge": mode_ref_edge();
      "seq_bw": mode_seq_bw();
      "rand_bw": mode_rand_bw();
      "wm_exit": mode_wm_exit();
      "pw_urgency": mode_pw_urgency();
      "single_writer": mode_single_writer();
      "bank_share": mode_bank_share();
      "urgency_pass": mode_urgency_pass();
      "ue": mode_ue();
      "phy_err": mode_phy_err();
      "act_rate": mode_act_rate();
      "scrub": mode_scrub();
      "mit_faw": mode_mit_faw();
      "mit_faw_banks": mode_mit_faw_banks();
      "ref_busy_rank": mode_ref_busy_rank();
      "age_order": mode_age_order();
      "closed_writes": mode_closed_writes();
      "wl_apply": mode_wl_apply();
      "rl_apply": mode_rl_apply();
      "rl_inflight": mode_rl_inflight();
      "idle_close_run": mode_idle_close_run();
      "slow_timing": mode_slow_timing();
      "aged_pair": mode_aged_pair();
      default: fail($sformatf("unknown mode %s", mode));
    endcase

    check_memory();
    $display("mode %s: %0d reads, %0d writes, %0d cycles", mode, all_reads.size(), all_writes.size(),
             cycle);
    $display("reads checked %0d: %0d saw a written value, %0d a write inserted after them",
             reads_checked, reads_written, reads_concurrent);
    dram.report();
    if (dram.violation_total() != 0) fail("device model counted command violations");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
