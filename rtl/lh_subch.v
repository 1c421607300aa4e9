`include "lh_defs.vh"

module lh_subch (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                cg_test_en,
    input  wire [7:0]                          cfg_t_rcd,
    input  wire [7:0]                          cfg_t_rp,
    input  wire [7:0]                          cfg_t_ras,
    input  wire [7:0]                          cfg_t_rc,
    input  wire [7:0]                          cfg_t_rrd_s,
    input  wire [7:0]                          cfg_t_rrd_l,
    input  wire [7:0]                          cfg_t_ccd_s,
    input  wire [7:0]                          cfg_t_ccd_l,
    input  wire [7:0]                          cfg_t_faw,
    input  wire [7:0]                          cfg_t_wtr_s,
    input  wire [7:0]                          cfg_t_wtr_l,
    input  wire [7:0]                          cfg_t_rtw,
    input  wire [7:0]                          cfg_t_rtp,
    input  wire [7:0]                          cfg_t_wr,
    input  wire [7:0]                          cfg_t_rank,
    input  wire [9:0]                          cfg_t_rfc1,
    input  wire [9:0]                          cfg_t_rfcsb,
    input  wire [15:0]                         cfg_t_refi,
    input  wire [15:0]                         cfg_t_refi2,
    input  wire                                cfg_ref_fgr,
    input  wire                                cfg_ref_sb_en,
    input  wire [3:0]                          cfg_ref_postpone,
    input  wire [3:0]                          cfg_ref_pullin,
    input  wire                                cfg_timing_epoch,
    input  wire [5:0]                          cfg_lat_rl,
    input  wire [5:0]                          cfg_lat_wl,
    input  wire [5:0]                          cfg_wm_high,
    input  wire [5:0]                          cfg_wm_low,
    input  wire [15:0]                         cfg_age_cap,
    input  wire [15:0]                         cfg_ins_age_cap,
    input  wire [7:0]                          cfg_rank_run,
    input  wire [6:0]                          cfg_port_cap_rd,
    input  wire [5:0]                          cfg_port_cap_wr,
    input  wire [1:0]                          cfg_page_policy,
    input  wire [15:0]                         cfg_page_idle_close,
    input  wire [4:0]                          cfg_map_row_bits,
    input  wire [1:0]                          cfg_rh_radius,
    input  wire [12:0]                         cfg_rh_t,
    input  wire [12:0]                         cfg_rh_l,
    input  wire [15:0]                         cfg_rh_prob,
    input  wire [31:0]                         cfg_rh_seed,
    input  wire [15:0]                         cfg_rh_window,
    input  wire                                rh_lfsr_load,
    input  wire                                rh_fail_closed,
    input  wire                                rh_clear_all,
    input  wire                                rh_inject_parity,
    input  wire                                cfg_pd_en,
    input  wire                                cfg_sr_en,
    input  wire [15:0]                         cfg_pd_idle,
    input  wire [23:0]                         cfg_sr_idle,
    input  wire [7:0]                          cfg_t_pd,
    input  wire [7:0]                          cfg_t_xp,
    input  wire [7:0]                          cfg_t_cpded,
    input  wire [7:0]                          cfg_t_csl,
    input  wire [9:0]                          cfg_t_xs,
    input  wire [11:0]                         cfg_t_xs_dll,
    input  wire [1:0]                          rate,
    input  wire [`LH_PORTS-1:0]                rd_voq_valid,
    input  wire [`LH_PORTS*`LH_RQ_W-1:0]       rd_voq_req,
    output wire [`LH_PORTS-1:0]                rd_voq_ready,
    input  wire [`LH_PORTS-1:0]                wr_voq_valid,
    input  wire [`LH_PORTS*`LH_WQ_W-1:0]       wr_voq_req,
    output wire [`LH_PORTS-1:0]                wr_voq_ready,
    input  wire [`LH_PORTS-1:0]                wr_data_valid,
    input  wire [`LH_PORTS*`LH_LINE_W-1:0]     wr_data,
    input  wire [`LH_PORTS*`LH_AXI_STRB_W-1:0] wr_strb,
    output wire                                ret_valid,
    output wire [1:0]                          ret_port,
    output wire [`LH_ROB_SLOT_W-1:0]           ret_slot,
    output wire [`LH_LINE_W-1:0]               ret_data,
    output wire                                ret_err,
    output wire                                wdone_valid,
    output wire [1:0]                          wdone_port,
    output wire [`LH_WTAG_W-1:0]               wdone_tag,
    output wire                                wdone_err,
    output wire [`LH_CMD_W-1:0]                m_phy_cmd0,
    output wire [`LH_CMD_W-1:0]                m_phy_cmd1,
    output wire                                m_phy_wdata_valid,
    output wire [`LH_BURST_W-1:0]              m_phy_wdata,
    input  wire                                m_phy_rdata_valid,
    input  wire [`LH_BURST_W-1:0]              m_phy_rdata,
    input  wire                                m_phy_init_done,
    output wire                                init_done,
    output wire                                idle,
    output wire                                ecc_ce_event,
    output wire                                ecc_ue_event,
    output wire                                phy_err_event,
    output wire                                rh_ev_to_heavy,
    output wire                                rh_ev_heavy_window,
    output wire                                rh_ev_to_light,
    output wire                                rh_ev_parity_err,
    output wire                                mit_ev_count,
    output wire                                mit_ev_sample,
    output wire                                mit_ev_stall,
    output wire                                mit_charge_valid,
    output wire [1:0]                          mit_charge_port,
    input  wire [`LH_RANKS-1:0]                ecc_mark_valid,
    input  wire [4*`LH_RANKS-1:0]              ecc_mark_device,
    output wire                                ecc_event_valid,
    output wire [`LH_EV_W-1:0]                 ecc_event,
    input  wire                                scrub_run,
    input  wire                                cfg_scrub_enable,
    input  wire [23:0]                         cfg_scrub_interval,
    input  wire                                cfg_map_two_ranks,
    output wire                                scrub_pass_event,
    output wire [2*`LH_RANKS-1:0]              rank_state,
    output wire                                ev_pd_entry,
    output wire                                ev_sr_entry,
    output wire [3:0]                          gate_enable
);

  localparam RANKS = `LH_RANKS;
  localparam BANKS = `LH_RANKS * `LH_BANKS;
  localparam BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2;

  // clock-gate groups
  localparam GROUP_QUEUE = 0;
  localparam GROUP_SCHED = 1;
  localparam GROUP_TRACKER = 2;
  localparam GROUP_ECC = 3;

  wire queue_clk;
  wire sched_clk;
  wire tracker_clk;
  wire ecc_clk;

  lh_clock_gate u_gate_queue (
      .clk(clk),
      .enable(gate_enable[GROUP_QUEUE]),
      .test_en(cg_test_en),
      .gclk(queue_clk)
  );

  lh_clock_gate u_gate_sched (
      .clk(clk),
      .enable(gate_enable[GROUP_SCHED]),
      .test_en(cg_test_en),
      .gclk(sched_clk)
  );

  lh_clock_gate u_gate_tracker (
      .clk(clk),
      .enable(gate_enable[GROUP_TRACKER]),
      .test_en(cg_test_en),
      .gclk(tracker_clk)
  );

  lh_clock_gate u_gate_ecc (
      .clk(clk),
      .enable(gate_enable[GROUP_ECC]),
      .test_en(cg_test_en),
      .gclk(ecc_clk)
  );

  // power manager outputs
  wire pm_valid;
  wire [`LH_CMD_W-1:0] pm_cmd;
  wire pm_take;
  wire [RANKS-1:0] rank_block;
  wire [RANKS-1:0] rank_cas_block;
  wire [RANKS-1:0] rank_close;
  wire [RANKS-1:0] ref_stop;
  wire scrub_pause;
  wire tracker_lost;

  // bank timing
  wire [`LH_CMD_W-1:0] cmd0;
  wire [`LH_CMD_W-1:0] cmd1;
  wire sched_idle;
  wire [BANKS-1:0] bank_open;
  wire [BANKS*`LH_ROW_W-1:0] bank_row;
  wire [BANKS-1:0] act_ok;
  wire [BANKS-1:0] pre_ok;
  wire [BANKS-1:0] rd_ok;
  wire [BANKS-1:0] wr_ok;
  wire [RANKS-1:0] preab_ok;
  wire [RANKS-1:0] refab_ok;
  wire [RANKS*4-1:0] refsb_ok;
  wire timers_running;

  lh_bank u_bank (
      .clk(sched_clk),
      .rst_n(rst_n),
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
      .cmd0(cmd0),
      .cmd1(cmd1),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .act_ok(act_ok),
      .pre_ok(pre_ok),
      .rd_ok(rd_ok),
      .wr_ok(wr_ok),
      .preab_ok(preab_ok),
      .refab_ok(refab_ok),
      .refsb_ok(refsb_ok),
      .timers_running(timers_running)
  );

  // refresh
  wire [RANKS-1:0] ref_due;
  wire [RANKS-1:0] ref_urgent;
  wire [RANKS-1:0] ref_pull_ok;
  wire [RANKS-1:0] ref_sb;
  wire [RANKS*2-1:0] ref_sb_bank;
  wire [RANKS-1:0] ref_issue;
  wire [RANKS-1:0] window_tick;

  lh_ref u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .run(init_done),
      .rate(rate),
      .cfg_t_refi(cfg_t_refi),
      .cfg_t_refi2(cfg_t_refi2),
      .cfg_ref_fgr(cfg_ref_fgr),
      .cfg_ref_sb_en(cfg_ref_sb_en),
      .cfg_ref_postpone(cfg_ref_postpone),
      .cfg_ref_pullin(cfg_ref_pullin),
      .cfg_timing_epoch(cfg_timing_epoch),
      .cfg_rh_window(cfg_rh_window),
      .ref_due(ref_due),
      .ref_urgent(ref_urgent),
      .ref_pull_ok(ref_pull_ok),
      .ref_sb(ref_sb),
      .ref_sb_bank(ref_sb_bank),
      .ref_issue(ref_issue),
      .ref_stop(ref_stop),
      .window_tick(window_tick)
  );

  // scheduler
  wire [`LH_RT_W-1:0] rd_tag;
  wire rd_block;
  wire wr_line_valid;
  wire [`LH_LINE_W-1:0] wr_line;
  wire merge_valid;
  wire [`LH_WQ_IDX_W-1:0] merge_slot;
  wire [`LH_LINE_W-1:0] merge_data;
  wire merge_err;
  wire [BANKS-1:0] act_allowed;
  wire [BANKS-1:0] bank_work;
  wire cmd0_mit;
  wire [1:0] cmd0_port;
  wire mit_valid;
  wire [`LH_CMD_W-1:0] mit_cmd;
  wire [1:0] mit_port;
  wire [BANKS-1:0] bank_hold;
  wire [BANKS-1:0] bank_busy;
  wire scrub_rd_valid;
  wire [`LH_A_W-1:0] scrub_rd_addr;
  wire scrub_rd_ready;
  wire scrub_wr_valid;
  wire [`LH_A_W-1:0] scrub_wr_addr;
  wire [`LH_LINE_W-1:0] scrub_wr_data;
  wire scrub_wr_ready;
  wire scrub_idle;

  lh_sched u_sched (
      .clk(sched_clk),
      .queue_clk(queue_clk),
      .rst_n(rst_n),
      .run(init_done),
      .cfg_wm_high(cfg_wm_high),
      .cfg_wm_low(cfg_wm_low),
      .cfg_age_cap(cfg_age_cap),
      .cfg_ins_age_cap(cfg_ins_age_cap),
      .cfg_rank_run(cfg_rank_run),
      .cfg_port_cap_rd(cfg_port_cap_rd),
      .cfg_port_cap_wr(cfg_port_cap_wr),
      .cfg_page_policy(cfg_page_policy),
      .cfg_page_idle_close(cfg_page_idle_close),
      .rd_voq_valid(rd_voq_valid),
      .rd_voq_req(rd_voq_req),
      .rd_voq_ready(rd_voq_ready),
      .wr_voq_valid(wr_voq_valid),
      .wr_voq_req(wr_voq_req),
      .wr_voq_ready(wr_voq_ready),
      .wr_data_valid(wr_data_valid),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .scrub_rd_valid(scrub_rd_valid),
      .scrub_rd_addr(scrub_rd_addr),
      .scrub_rd_ready(scrub_rd_ready),
      .scrub_wr_valid(scrub_wr_valid),
      .scrub_wr_addr(scrub_wr_addr),
      .scrub_wr_data(scrub_wr_data),
      .scrub_wr_ready(scrub_wr_ready),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .act_ok(act_ok),
      .pre_ok(pre_ok),
      .rd_ok(rd_ok),
      .wr_ok(wr_ok),
      .preab_ok(preab_ok),
      .refab_ok(refab_ok),
      .refsb_ok(refsb_ok),
      .ref_due(ref_due),
      .ref_urgent(ref_urgent),
      .ref_pull_ok(ref_pull_ok),
      .ref_sb(ref_sb),
      .ref_sb_bank(ref_sb_bank),
      .ref_issue(ref_issue),
      .rd_block(rd_block),
      .mit_valid(mit_valid),
      .mit_cmd(mit_cmd),
      .mit_port(mit_port),
      .bank_hold(bank_hold),
      .bank_busy(bank_busy),
      .pm_valid(pm_valid),
      .pm_cmd(pm_cmd),
      .pm_take(pm_take),
      .rank_block(rank_block),
      .rank_cas_block(rank_cas_block),
      .rank_close(rank_close),
      .act_allowed(act_allowed),
      .bank_work(bank_work),
      .cmd0(cmd0),
      .cmd0_mit(cmd0_mit),
      .cmd0_port(cmd0_port),
      .cmd1(cmd1),
      .rd_tag(rd_tag),
      .wr_line_valid(wr_line_valid),
      .wr_line(wr_line),
      .merge_valid(merge_valid),
      .merge_slot(merge_slot),
      .merge_data(merge_data),
      .merge_err(merge_err),
      .wdone_valid(wdone_valid),
      .wdone_port(wdone_port),
      .wdone_tag(wdone_tag),
      .wdone_err(wdone_err),
      .idle(sched_idle)
  );

  // The queues free an entry at its column command, so the subchannel counts as idle only once
  // every write burst has left the phy and every read has completed there, to keep an apply
  // from changing WL or RL under a command in flight.
  localparam FLIGHT_W = 7;

  wire wr_issue = (cmd1[`LH_C_OP+:4] == `LH_OP_WR) || (cmd1[`LH_C_OP+:4] == `LH_OP_WRA);
  wire rd_issue = (cmd1[`LH_C_OP+:4] == `LH_OP_RD) || (cmd1[`LH_C_OP+:4] == `LH_OP_RDA);
  wire rd_valid;
  reg [FLIGHT_W-1:0] wr_flight_reg;
  reg [FLIGHT_W-1:0] wr_flight_next;
  reg [FLIGHT_W-1:0] rd_flight_reg;
  reg [FLIGHT_W-1:0] rd_flight_next;

  always @* begin
    wr_flight_next = wr_flight_reg;
    if (wr_issue && !m_phy_wdata_valid) begin
      wr_flight_next = wr_flight_reg + 1'b1;
    end else if (!wr_issue && m_phy_wdata_valid) begin
      wr_flight_next = wr_flight_reg - 1'b1;
    end

    rd_flight_next = rd_flight_reg;
    if (rd_issue && !rd_valid) begin
      rd_flight_next = rd_flight_reg + 1'b1;
    end else if (!rd_issue && rd_valid) begin
      rd_flight_next = rd_flight_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_flight_reg <= {FLIGHT_W{1'b0}};
      rd_flight_reg <= {FLIGHT_W{1'b0}};
    end else begin
      wr_flight_reg <= wr_flight_next;
      rd_flight_reg <= rd_flight_next;
    end
  end

  // tracker input from the issue register, sub-bank from the top two bits of the configured row
  wire [`LH_ROW_W-1:0] act_row = cmd0[`LH_C_ROW+:`LH_ROW_W];
  reg [`LH_SB_W-1:0] act_sub_bank;
  reg [`LH_A_W-1:0] act_addr;

  always @(*) begin
    case (cfg_map_row_bits)
      5'd12: act_sub_bank = act_row[11:10];
      5'd13: act_sub_bank = act_row[12:11];
      5'd14: act_sub_bank = act_row[13:12];
      5'd15: act_sub_bank = act_row[14:13];
      5'd16: act_sub_bank = act_row[15:14];
      default: act_sub_bank = {`LH_SB_W{1'b0}};
    endcase
    act_addr = {`LH_A_W{1'b0}};
    act_addr[`LH_A_ROW+:`LH_ROW_W] = act_row;
    act_addr[`LH_A_SB+:`LH_SB_W] = act_sub_bank;
    act_addr[`LH_A_BANK+:`LH_BANK_W] = cmd0[`LH_C_BANK+:`LH_BANK_W];
    act_addr[`LH_A_BG+:`LH_BGF_W] = cmd0[`LH_C_BG+:`LH_BGF_W];
    act_addr[`LH_A_RANK] = cmd0[`LH_C_RANK];
  end

  // tracker and mitigation
  wire trig_valid;
  wire [BANK_IDX_W-1:0] trig_bank;
  wire [`LH_ROW_W-1:0] trig_row;
  wire trig_widen;
  wire trig_sample;
  wire [1:0] trig_port;
  wire rh_idle;
  wire mit_idle;

  lh_rh u_rh (
      .clk(tracker_clk),
      .rst_n(rst_n),
      .cfg_row_bits(cfg_map_row_bits),
      .cfg_rh_t(cfg_rh_t),
      .cfg_rh_l(cfg_rh_l),
      .cfg_rh_prob(cfg_rh_prob),
      .cfg_rh_seed(cfg_rh_seed),
      .lfsr_load(rh_lfsr_load),
      .fail_closed(rh_fail_closed),
      .clear_all(rh_clear_all | tracker_lost),
      .window_tick(window_tick),
      .inject_parity(rh_inject_parity),
      .act_valid(cmd0[`LH_C_OP+:4] == `LH_OP_ACT),
      .act_addr(act_addr),
      .act_mit(cmd0_mit),
      .act_port(cmd0_port),
      .trig_valid(trig_valid),
      .trig_bank(trig_bank),
      .trig_row(trig_row),
      .trig_widen(trig_widen),
      .trig_sample(trig_sample),
      .trig_port(trig_port),
      .ev_to_heavy(rh_ev_to_heavy),
      .ev_heavy_window(rh_ev_heavy_window),
      .ev_to_light(rh_ev_to_light),
      .ev_parity_err(rh_ev_parity_err),
      .idle(rh_idle)
  );

  lh_mit u_mit (
      .clk(sched_clk),
      .rst_n(rst_n),
      .cfg_row_bits(cfg_map_row_bits),
      .cfg_radius(cfg_rh_radius),
      .trig_valid(trig_valid),
      .trig_bank(trig_bank),
      .trig_row(trig_row),
      .trig_widen(trig_widen),
      .trig_sample(trig_sample),
      .trig_port(trig_port),
      .cmd0(cmd0),
      .cmd0_mit(cmd0_mit),
      .bank_open(bank_open),
      .act_allowed(act_allowed),
      .bank_work(bank_work),
      .mit_valid(mit_valid),
      .mit_cmd(mit_cmd),
      .mit_port(mit_port),
      .bank_hold(bank_hold),
      .bank_busy(bank_busy),
      .charge_valid(mit_charge_valid),
      .charge_port(mit_charge_port),
      .ev_mit_count(mit_ev_count),
      .ev_mit_sample(mit_ev_sample),
      .ev_stall(mit_ev_stall),
      .idle(mit_idle)
  );

  assign idle = sched_idle & rh_idle & mit_idle & scrub_idle & ~wr_issue & ~rd_issue &
      (wr_flight_reg == {FLIGHT_W{1'b0}}) & (rd_flight_reg == {FLIGHT_W{1'b0}});

  // phy interface and ecc
  wire enc_valid;
  wire [`LH_BURST_W-1:0] enc_burst;
  wire [`LH_BURST_W-1:0] rd_burst;
  wire [`LH_RT_W-1:0] rd_tag_out;
  wire rd_phy_err;
  wire rd_phy_err_late;
  wire scrub_ret_valid;
  wire [`LH_LINE_W-1:0] scrub_ret_data;
  wire [1:0] scrub_ret_outcome;

  lh_phy u_phy (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_lat_rl(cfg_lat_rl),
      .cfg_lat_wl(cfg_lat_wl),
      .cmd0(cmd0),
      .cmd1(cmd1),
      .rd_tag(rd_tag),
      .enc_valid(enc_valid),
      .enc_burst(enc_burst),
      .m_phy_wdata_valid(m_phy_wdata_valid),
      .m_phy_wdata(m_phy_wdata),
      .m_phy_rdata_valid(m_phy_rdata_valid),
      .m_phy_rdata(m_phy_rdata),
      .m_phy_init_done(m_phy_init_done),
      .init_done(init_done),
      .rd_valid(rd_valid),
      .rd_burst(rd_burst),
      .rd_tag_out(rd_tag_out),
      .rd_phy_err(rd_phy_err),
      .rd_phy_err_late(rd_phy_err_late),
      .rd_block(rd_block),
      .phy_err_event(phy_err_event)
  );

  lh_ecc u_ecc (
      .clk(ecc_clk),
      .rst_n(rst_n),
      .cfg_lat_rl(cfg_lat_rl),
      .cmd1(cmd1),
      .bank_row(bank_row),
      .mark_valid(ecc_mark_valid),
      .mark_device(ecc_mark_device),
      .wr_line_valid(wr_line_valid),
      .wr_line(wr_line),
      .enc_valid(enc_valid),
      .enc_burst(enc_burst),
      .rd_valid(rd_valid),
      .rd_burst(rd_burst),
      .rd_tag(rd_tag_out),
      .rd_phy_err(rd_phy_err),
      .rd_phy_err_late(rd_phy_err_late),
      .ret_valid(ret_valid),
      .ret_port(ret_port),
      .ret_slot(ret_slot),
      .ret_data(ret_data),
      .ret_err(ret_err),
      .merge_valid(merge_valid),
      .merge_slot(merge_slot),
      .merge_data(merge_data),
      .merge_err(merge_err),
      .scrub_valid(scrub_ret_valid),
      .scrub_data(scrub_ret_data),
      .scrub_outcome(scrub_ret_outcome),
      .ce_event(ecc_ce_event),
      .ue_event(ecc_ue_event),
      .event_valid(ecc_event_valid),
      .event_record(ecc_event)
  );

  // patrol scrub
  lh_scrub u_scrub (
      .clk(clk),
      .rst_n(rst_n),
      .run(scrub_run),
      .pause(scrub_pause),
      .cfg_scrub_enable(cfg_scrub_enable),
      .cfg_scrub_interval(cfg_scrub_interval),
      .cfg_map_row_bits(cfg_map_row_bits),
      .cfg_map_two_ranks(cfg_map_two_ranks),
      .cmd1(cmd1),
      .bank_row(bank_row),
      .scrub_rd_valid(scrub_rd_valid),
      .scrub_rd_addr(scrub_rd_addr),
      .scrub_rd_ready(scrub_rd_ready),
      .scrub_wr_valid(scrub_wr_valid),
      .scrub_wr_addr(scrub_wr_addr),
      .scrub_wr_data(scrub_wr_data),
      .scrub_wr_ready(scrub_wr_ready),
      .scrub_valid(scrub_ret_valid),
      .scrub_data(scrub_ret_data),
      .scrub_outcome(scrub_ret_outcome),
      .pass_event(scrub_pass_event),
      .idle(scrub_idle)
  );

  // power manager inputs
  wire [3:0] row_op = cmd0[`LH_C_OP+:4];
  wire [3:0] col_op = cmd1[`LH_C_OP+:4];
  wire row_act = (row_op == `LH_OP_ACT);
  wire col_read = (col_op == `LH_OP_RD) || (col_op == `LH_OP_RDA);
  wire [RANKS-1:0] act_rank;
  wire [RANKS-1:0] rank_work;
  wire [RANKS-1:0] mit_work;

  // an ACT is counted by the tracker for three cycles after the issue register, and its trigger
  // can still give the rank mitigation work
  localparam ACT_STAGES = 3;

  genvar gr;
  generate
    for (gr = 0; gr < RANKS; gr = gr + 1) begin : g_rank
      reg [ACT_STAGES-1:0] act_stage_reg;

      assign act_rank[gr] = row_act && (cmd0[`LH_C_RANK] == gr[0]);

      always @(posedge clk) begin
        if (!rst_n) begin
          act_stage_reg <= {ACT_STAGES{1'b0}};
        end else begin
          act_stage_reg <= {act_stage_reg[ACT_STAGES-2:0], act_rank[gr]};
        end
      end

      assign rank_work[gr] = |bank_work[gr*`LH_BANKS+:`LH_BANKS];
      assign mit_work[gr] = |bank_busy[gr*`LH_BANKS+:`LH_BANKS] | act_rank[gr] | |act_stage_reg;
    end
  endgenerate

  wire cmd_any = (row_op != `LH_OP_NOP) || (col_op != `LH_OP_NOP);

  // ecc settle time, a read until its data has been decoded, a write line until it is encoded
  localparam ECC_SETTLE_W = 7;
  localparam [ECC_SETTLE_W-1:0] ECC_TAIL = 7'd8;

  wire ecc_input = wr_line_valid | col_read | m_phy_rdata_valid | rd_valid;
  reg [ECC_SETTLE_W-1:0] ecc_settle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_settle_reg <= {ECC_SETTLE_W{1'b0}};
    end else if (col_read) begin
      ecc_settle_reg <= {1'b0, cfg_lat_rl} + ECC_TAIL;
    end else if (ecc_input && (ecc_settle_reg < ECC_TAIL)) begin
      ecc_settle_reg <= ECC_TAIL;
    end else if (ecc_settle_reg != {ECC_SETTLE_W{1'b0}}) begin
      ecc_settle_reg <= ecc_settle_reg - 1'b1;
    end
  end

  // group busy and input terms
  wire [3:0] group_busy;
  wire [3:0] group_input;
  wire [3:0] group_active = group_busy | group_input;

  assign group_busy[GROUP_QUEUE] = ~sched_idle;
  assign group_input[GROUP_QUEUE] = |rd_voq_valid | |wr_voq_valid | |wr_data_valid | scrub_rd_valid |
      scrub_wr_valid | merge_valid;

  assign group_busy[GROUP_SCHED] = cmd_any | |bank_open | timers_running | ~mit_idle | ~sched_idle;
  assign group_input[GROUP_SCHED] = trig_valid | |((ref_due | ref_pull_ok) & ~rank_block);

  assign group_busy[GROUP_TRACKER] = ~rh_idle;
  assign group_input[GROUP_TRACKER] = row_act | rh_clear_all | tracker_lost | rh_lfsr_load | |window_tick |
      rh_inject_parity;

  assign group_busy[GROUP_ECC] = (ecc_settle_reg != {ECC_SETTLE_W{1'b0}});
  assign group_input[GROUP_ECC] = ecc_input;

  // each group stays clocked for 8 cycles after its last work. This clears the registered pulses
  // at its outputs, the stage E copy of the tracker, the ACT stages of lh_mit and the readiness
  // registers of lh_bank, whose timers_running trails the counts by a cycle.
  localparam [3:0] TAIL = 4'd8;

  wire [3:0] group_hold;

  genvar gg;
  generate
    for (gg = 0; gg < 4; gg = gg + 1) begin : g_group
      reg [3:0] tail_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          tail_reg <= TAIL;
        end else if (group_active[gg]) begin
          tail_reg <= TAIL;
        end else if (tail_reg != 4'd0) begin
          tail_reg <= tail_reg - 1'b1;
        end
      end

      assign group_hold[gg] = (tail_reg != 4'd0);
    end
  endgenerate

  lh_pm u_pm (
      .clk(clk),
      .rst_n(rst_n),
      .run(init_done),
      .cfg_pd_en(cfg_pd_en),
      .cfg_sr_en(cfg_sr_en),
      .cfg_pd_idle(cfg_pd_idle),
      .cfg_sr_idle(cfg_sr_idle),
      .cfg_t_pd(cfg_t_pd),
      .cfg_t_xp(cfg_t_xp),
      .cfg_t_cpded(cfg_t_cpded),
      .cfg_t_csl(cfg_t_csl),
      .cfg_t_xs(cfg_t_xs),
      .cfg_t_xs_dll(cfg_t_xs_dll),
      .rank_work(rank_work),
      .mit_work(mit_work),
      .ref_due(ref_due),
      .rank_ready(refab_ok),
      .cmd0(cmd0),
      .cmd1(cmd1),
      .pm_take(pm_take),
      .group_busy(group_busy | group_hold),
      .group_input(group_input),
      .pm_valid(pm_valid),
      .pm_cmd(pm_cmd),
      .rank_block(rank_block),
      .rank_cas_block(rank_cas_block),
      .rank_close(rank_close),
      .ref_stop(ref_stop),
      .scrub_pause(scrub_pause),
      .tracker_lost(tracker_lost),
      .gate_enable(gate_enable),
      .rank_state(rank_state),
      .ev_pd_entry(ev_pd_entry),
      .ev_sr_entry(ev_sr_entry)
  );

  assign m_phy_cmd0 = cmd0;
  assign m_phy_cmd1 = cmd1;

endmodule
