`include "lh_defs.vh"

module lh_subch (
    input  wire                                clk,
    input  wire                                rst_n,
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
    output wire                                phy_err_event
);

  localparam RANKS = `LH_RANKS;
  localparam BANKS = `LH_RANKS * `LH_BANKS;

  // bank timing
  wire [`LH_CMD_W-1:0] cmd0;
  wire [`LH_CMD_W-1:0] cmd1;
  wire [BANKS-1:0] bank_open;
  wire [BANKS*`LH_ROW_W-1:0] bank_row;
  wire [BANKS-1:0] act_ok;
  wire [BANKS-1:0] pre_ok;
  wire [BANKS-1:0] rd_ok;
  wire [BANKS-1:0] wr_ok;
  wire [RANKS-1:0] preab_ok;
  wire [RANKS-1:0] refab_ok;
  wire [RANKS*4-1:0] refsb_ok;

  lh_bank u_bank (
      .clk(clk),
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
      .refsb_ok(refsb_ok)
  );

  // refresh
  wire [RANKS-1:0] ref_due;
  wire [RANKS-1:0] ref_urgent;
  wire [RANKS-1:0] ref_pull_ok;
  wire [RANKS-1:0] ref_sb;
  wire [RANKS*2-1:0] ref_sb_bank;
  wire [RANKS-1:0] ref_issue;
  wire [RANKS-1:0] window_tick_unused;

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
      .ref_due(ref_due),
      .ref_urgent(ref_urgent),
      .ref_pull_ok(ref_pull_ok),
      .ref_sb(ref_sb),
      .ref_sb_bank(ref_sb_bank),
      .ref_issue(ref_issue),
      .window_tick(window_tick_unused)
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
  wire mit_unused = ^{act_allowed, bank_work, cmd0_mit, cmd0_port};

  lh_sched u_sched (
      .clk(clk),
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
      .mit_valid(1'b0),
      .mit_cmd({`LH_CMD_W{1'b0}}),
      .mit_port(2'd0),
      .bank_hold({BANKS{1'b0}}),
      .bank_busy({BANKS{1'b0}}),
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
      .idle(idle)
  );

  // phy interface and ecc
  wire enc_valid;
  wire [`LH_BURST_W-1:0] enc_burst;
  wire rd_valid;
  wire [`LH_BURST_W-1:0] rd_burst;
  wire [`LH_RT_W-1:0] rd_tag_out;
  wire rd_phy_err;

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
      .rd_block(rd_block),
      .phy_err_event(phy_err_event)
  );

  lh_ecc u_ecc (
      .clk(clk),
      .rst_n(rst_n),
      .wr_line_valid(wr_line_valid),
      .wr_line(wr_line),
      .enc_valid(enc_valid),
      .enc_burst(enc_burst),
      .rd_valid(rd_valid),
      .rd_burst(rd_burst),
      .rd_tag(rd_tag_out),
      .rd_phy_err(rd_phy_err),
      .ret_valid(ret_valid),
      .ret_port(ret_port),
      .ret_slot(ret_slot),
      .ret_data(ret_data),
      .ret_err(ret_err),
      .merge_valid(merge_valid),
      .merge_slot(merge_slot),
      .merge_data(merge_data),
      .merge_err(merge_err),
      .ce_event(ecc_ce_event),
      .ue_event(ecc_ue_event)
  );

  assign m_phy_cmd0 = cmd0;
  assign m_phy_cmd1 = cmd1;

endmodule
