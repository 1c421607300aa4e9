`include "lh_defs.vh"

module lh_top (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         cg_test_en,
    input  wire [1:0]   temp_rate,
    output wire         irq,

    input  wire [7:0]    s_axi0_awid,
    input  wire [39:0]   s_axi0_awaddr,
    input  wire [7:0]    s_axi0_awlen,
    input  wire [2:0]    s_axi0_awsize,
    input  wire [1:0]    s_axi0_awburst,
    input  wire          s_axi0_awlock,
    input  wire [3:0]    s_axi0_awcache,
    input  wire [2:0]    s_axi0_awprot,
    input  wire [3:0]    s_axi0_awqos,
    input  wire          s_axi0_awvalid,
    output wire          s_axi0_awready,
    input  wire [511:0]  s_axi0_wdata,
    input  wire [63:0]   s_axi0_wstrb,
    input  wire          s_axi0_wlast,
    input  wire          s_axi0_wvalid,
    output wire          s_axi0_wready,
    output wire [7:0]    s_axi0_bid,
    output wire [1:0]    s_axi0_bresp,
    output wire          s_axi0_bvalid,
    input  wire          s_axi0_bready,
    input  wire [7:0]    s_axi0_arid,
    input  wire [39:0]   s_axi0_araddr,
    input  wire [7:0]    s_axi0_arlen,
    input  wire [2:0]    s_axi0_arsize,
    input  wire [1:0]    s_axi0_arburst,
    input  wire          s_axi0_arlock,
    input  wire [3:0]    s_axi0_arcache,
    input  wire [2:0]    s_axi0_arprot,
    input  wire [3:0]    s_axi0_arqos,
    input  wire          s_axi0_arvalid,
    output wire          s_axi0_arready,
    output wire [7:0]    s_axi0_rid,
    output wire [511:0]  s_axi0_rdata,
    output wire [1:0]    s_axi0_rresp,
    output wire          s_axi0_rlast,
    output wire          s_axi0_rvalid,
    input  wire          s_axi0_rready,
    input  wire [7:0]    s_axi1_awid,
    input  wire [39:0]   s_axi1_awaddr,
    input  wire [7:0]    s_axi1_awlen,
    input  wire [2:0]    s_axi1_awsize,
    input  wire [1:0]    s_axi1_awburst,
    input  wire          s_axi1_awlock,
    input  wire [3:0]    s_axi1_awcache,
    input  wire [2:0]    s_axi1_awprot,
    input  wire [3:0]    s_axi1_awqos,
    input  wire          s_axi1_awvalid,
    output wire          s_axi1_awready,
    input  wire [511:0]  s_axi1_wdata,
    input  wire [63:0]   s_axi1_wstrb,
    input  wire          s_axi1_wlast,
    input  wire          s_axi1_wvalid,
    output wire          s_axi1_wready,
    output wire [7:0]    s_axi1_bid,
    output wire [1:0]    s_axi1_bresp,
    output wire          s_axi1_bvalid,
    input  wire          s_axi1_bready,
    input  wire [7:0]    s_axi1_arid,
    input  wire [39:0]   s_axi1_araddr,
    input  wire [7:0]    s_axi1_arlen,
    input  wire [2:0]    s_axi1_arsize,
    input  wire [1:0]    s_axi1_arburst,
    input  wire          s_axi1_arlock,
    input  wire [3:0]    s_axi1_arcache,
    input  wire [2:0]    s_axi1_arprot,
    input  wire [3:0]    s_axi1_arqos,
    input  wire          s_axi1_arvalid,
    output wire          s_axi1_arready,
    output wire [7:0]    s_axi1_rid,
    output wire [511:0]  s_axi1_rdata,
    output wire [1:0]    s_axi1_rresp,
    output wire          s_axi1_rlast,
    output wire          s_axi1_rvalid,
    input  wire          s_axi1_rready,
    input  wire [7:0]    s_axi2_awid,
    input  wire [39:0]   s_axi2_awaddr,
    input  wire [7:0]    s_axi2_awlen,
    input  wire [2:0]    s_axi2_awsize,
    input  wire [1:0]    s_axi2_awburst,
    input  wire          s_axi2_awlock,
    input  wire [3:0]    s_axi2_awcache,
    input  wire [2:0]    s_axi2_awprot,
    input  wire [3:0]    s_axi2_awqos,
    input  wire          s_axi2_awvalid,
    output wire          s_axi2_awready,
    input  wire [511:0]  s_axi2_wdata,
    input  wire [63:0]   s_axi2_wstrb,
    input  wire          s_axi2_wlast,
    input  wire          s_axi2_wvalid,
    output wire          s_axi2_wready,
    output wire [7:0]    s_axi2_bid,
    output wire [1:0]    s_axi2_bresp,
    output wire          s_axi2_bvalid,
    input  wire          s_axi2_bready,
    input  wire [7:0]    s_axi2_arid,
    input  wire [39:0]   s_axi2_araddr,
    input  wire [7:0]    s_axi2_arlen,
    input  wire [2:0]    s_axi2_arsize,
    input  wire [1:0]    s_axi2_arburst,
    input  wire          s_axi2_arlock,
    input  wire [3:0]    s_axi2_arcache,
    input  wire [2:0]    s_axi2_arprot,
    input  wire [3:0]    s_axi2_arqos,
    input  wire          s_axi2_arvalid,
    output wire          s_axi2_arready,
    output wire [7:0]    s_axi2_rid,
    output wire [511:0]  s_axi2_rdata,
    output wire [1:0]    s_axi2_rresp,
    output wire          s_axi2_rlast,
    output wire          s_axi2_rvalid,
    input  wire          s_axi2_rready,
    input  wire [7:0]    s_axi3_awid,
    input  wire [39:0]   s_axi3_awaddr,
    input  wire [7:0]    s_axi3_awlen,
    input  wire [2:0]    s_axi3_awsize,
    input  wire [1:0]    s_axi3_awburst,
    input  wire          s_axi3_awlock,
    input  wire [3:0]    s_axi3_awcache,
    input  wire [2:0]    s_axi3_awprot,
    input  wire [3:0]    s_axi3_awqos,
    input  wire          s_axi3_awvalid,
    output wire          s_axi3_awready,
    input  wire [511:0]  s_axi3_wdata,
    input  wire [63:0]   s_axi3_wstrb,
    input  wire          s_axi3_wlast,
    input  wire          s_axi3_wvalid,
    output wire          s_axi3_wready,
    output wire [7:0]    s_axi3_bid,
    output wire [1:0]    s_axi3_bresp,
    output wire          s_axi3_bvalid,
    input  wire          s_axi3_bready,
    input  wire [7:0]    s_axi3_arid,
    input  wire [39:0]   s_axi3_araddr,
    input  wire [7:0]    s_axi3_arlen,
    input  wire [2:0]    s_axi3_arsize,
    input  wire [1:0]    s_axi3_arburst,
    input  wire          s_axi3_arlock,
    input  wire [3:0]    s_axi3_arcache,
    input  wire [2:0]    s_axi3_arprot,
    input  wire [3:0]    s_axi3_arqos,
    input  wire          s_axi3_arvalid,
    output wire          s_axi3_arready,
    output wire [7:0]    s_axi3_rid,
    output wire [511:0]  s_axi3_rdata,
    output wire [1:0]    s_axi3_rresp,
    output wire          s_axi3_rlast,
    output wire          s_axi3_rvalid,
    input  wire          s_axi3_rready,

    output wire [`LH_CMD_W-1:0]   m_phy0_cmd0,
    output wire [`LH_CMD_W-1:0]   m_phy0_cmd1,
    output wire                   m_phy0_wdata_valid,
    output wire [`LH_BURST_W-1:0] m_phy0_wdata,
    input  wire                   m_phy0_rdata_valid,
    input  wire [`LH_BURST_W-1:0] m_phy0_rdata,
    input  wire                   m_phy0_init_done,
`ifndef LH_REDUCED
    output wire [`LH_CMD_W-1:0]   m_phy1_cmd0,
    output wire [`LH_CMD_W-1:0]   m_phy1_cmd1,
    output wire                   m_phy1_wdata_valid,
    output wire [`LH_BURST_W-1:0] m_phy1_wdata,
    input  wire                   m_phy1_rdata_valid,
    input  wire [`LH_BURST_W-1:0] m_phy1_rdata,
    input  wire                   m_phy1_init_done,
`endif

    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [`LH_APB_ADDR_W-1:0]    s_apb_paddr,
    input  wire [31:0]                  s_apb_pwdata,
    input  wire [3:0]                   s_apb_pstrb,
    input  wire [2:0]                   s_apb_pprot,
    output wire [31:0]                  s_apb_prdata,
    output wire                         s_apb_pready,
    output wire                         s_apb_pslverr
);

  localparam SUBCH = `LH_SUBCH;
  localparam PORTS = `LH_PORTS;
  localparam RQ_W = `LH_RQ_W;
  localparam WQ_W = `LH_WQ_W;
  localparam LINE_W = `LH_LINE_W;
  localparam STRB_W = `LH_AXI_STRB_W;
  localparam SLOT_W = `LH_ROB_SLOT_W;
  localparam TAG_W = `LH_WTAG_W;

  // axi ports packed by port index
  wire [4*8-1:0] axi_awid;
  assign axi_awid = {s_axi3_awid, s_axi2_awid, s_axi1_awid, s_axi0_awid};
  wire [4*40-1:0] axi_awaddr;
  assign axi_awaddr = {s_axi3_awaddr, s_axi2_awaddr, s_axi1_awaddr, s_axi0_awaddr};
  wire [4*8-1:0] axi_awlen;
  assign axi_awlen = {s_axi3_awlen, s_axi2_awlen, s_axi1_awlen, s_axi0_awlen};
  wire [4*3-1:0] axi_awsize;
  assign axi_awsize = {s_axi3_awsize, s_axi2_awsize, s_axi1_awsize, s_axi0_awsize};
  wire [4*2-1:0] axi_awburst;
  assign axi_awburst = {s_axi3_awburst, s_axi2_awburst, s_axi1_awburst, s_axi0_awburst};
  wire [3:0] axi_awlock;
  assign axi_awlock = {s_axi3_awlock, s_axi2_awlock, s_axi1_awlock, s_axi0_awlock};
  wire [4*4-1:0] axi_awcache;
  assign axi_awcache = {s_axi3_awcache, s_axi2_awcache, s_axi1_awcache, s_axi0_awcache};
  wire [4*3-1:0] axi_awprot;
  assign axi_awprot = {s_axi3_awprot, s_axi2_awprot, s_axi1_awprot, s_axi0_awprot};
  wire [4*4-1:0] axi_awqos;
  assign axi_awqos = {s_axi3_awqos, s_axi2_awqos, s_axi1_awqos, s_axi0_awqos};
  wire [3:0] axi_awvalid;
  assign axi_awvalid = {s_axi3_awvalid, s_axi2_awvalid, s_axi1_awvalid, s_axi0_awvalid};
  wire [3:0] axi_awready;
  assign s_axi0_awready = axi_awready[0];
  assign s_axi1_awready = axi_awready[1];
  assign s_axi2_awready = axi_awready[2];
  assign s_axi3_awready = axi_awready[3];
  wire [4*512-1:0] axi_wdata;
  assign axi_wdata = {s_axi3_wdata, s_axi2_wdata, s_axi1_wdata, s_axi0_wdata};
  wire [4*64-1:0] axi_wstrb;
  assign axi_wstrb = {s_axi3_wstrb, s_axi2_wstrb, s_axi1_wstrb, s_axi0_wstrb};
  wire [3:0] axi_wlast;
  assign axi_wlast = {s_axi3_wlast, s_axi2_wlast, s_axi1_wlast, s_axi0_wlast};
  wire [3:0] axi_wvalid;
  assign axi_wvalid = {s_axi3_wvalid, s_axi2_wvalid, s_axi1_wvalid, s_axi0_wvalid};
  wire [3:0] axi_wready;
  assign s_axi0_wready = axi_wready[0];
  assign s_axi1_wready = axi_wready[1];
  assign s_axi2_wready = axi_wready[2];
  assign s_axi3_wready = axi_wready[3];
  wire [4*8-1:0] axi_bid;
  assign s_axi0_bid = axi_bid[0*8+:8];
  assign s_axi1_bid = axi_bid[1*8+:8];
  assign s_axi2_bid = axi_bid[2*8+:8];
  assign s_axi3_bid = axi_bid[3*8+:8];
  wire [4*2-1:0] axi_bresp;
  assign s_axi0_bresp = axi_bresp[0*2+:2];
  assign s_axi1_bresp = axi_bresp[1*2+:2];
  assign s_axi2_bresp = axi_bresp[2*2+:2];
  assign s_axi3_bresp = axi_bresp[3*2+:2];
  wire [3:0] axi_bvalid;
  assign s_axi0_bvalid = axi_bvalid[0];
  assign s_axi1_bvalid = axi_bvalid[1];
  assign s_axi2_bvalid = axi_bvalid[2];
  assign s_axi3_bvalid = axi_bvalid[3];
  wire [3:0] axi_bready;
  assign axi_bready = {s_axi3_bready, s_axi2_bready, s_axi1_bready, s_axi0_bready};
  wire [4*8-1:0] axi_arid;
  assign axi_arid = {s_axi3_arid, s_axi2_arid, s_axi1_arid, s_axi0_arid};
  wire [4*40-1:0] axi_araddr;
  assign axi_araddr = {s_axi3_araddr, s_axi2_araddr, s_axi1_araddr, s_axi0_araddr};
  wire [4*8-1:0] axi_arlen;
  assign axi_arlen = {s_axi3_arlen, s_axi2_arlen, s_axi1_arlen, s_axi0_arlen};
  wire [4*3-1:0] axi_arsize;
  assign axi_arsize = {s_axi3_arsize, s_axi2_arsize, s_axi1_arsize, s_axi0_arsize};
  wire [4*2-1:0] axi_arburst;
  assign axi_arburst = {s_axi3_arburst, s_axi2_arburst, s_axi1_arburst, s_axi0_arburst};
  wire [3:0] axi_arlock;
  assign axi_arlock = {s_axi3_arlock, s_axi2_arlock, s_axi1_arlock, s_axi0_arlock};
  wire [4*4-1:0] axi_arcache;
  assign axi_arcache = {s_axi3_arcache, s_axi2_arcache, s_axi1_arcache, s_axi0_arcache};
  wire [4*3-1:0] axi_arprot;
  assign axi_arprot = {s_axi3_arprot, s_axi2_arprot, s_axi1_arprot, s_axi0_arprot};
  wire [4*4-1:0] axi_arqos;
  assign axi_arqos = {s_axi3_arqos, s_axi2_arqos, s_axi1_arqos, s_axi0_arqos};
  wire [3:0] axi_arvalid;
  assign axi_arvalid = {s_axi3_arvalid, s_axi2_arvalid, s_axi1_arvalid, s_axi0_arvalid};
  wire [3:0] axi_arready;
  assign s_axi0_arready = axi_arready[0];
  assign s_axi1_arready = axi_arready[1];
  assign s_axi2_arready = axi_arready[2];
  assign s_axi3_arready = axi_arready[3];
  wire [4*8-1:0] axi_rid;
  assign s_axi0_rid = axi_rid[0*8+:8];
  assign s_axi1_rid = axi_rid[1*8+:8];
  assign s_axi2_rid = axi_rid[2*8+:8];
  assign s_axi3_rid = axi_rid[3*8+:8];
  wire [4*512-1:0] axi_rdata;
  assign s_axi0_rdata = axi_rdata[0*512+:512];
  assign s_axi1_rdata = axi_rdata[1*512+:512];
  assign s_axi2_rdata = axi_rdata[2*512+:512];
  assign s_axi3_rdata = axi_rdata[3*512+:512];
  wire [4*2-1:0] axi_rresp;
  assign s_axi0_rresp = axi_rresp[0*2+:2];
  assign s_axi1_rresp = axi_rresp[1*2+:2];
  assign s_axi2_rresp = axi_rresp[2*2+:2];
  assign s_axi3_rresp = axi_rresp[3*2+:2];
  wire [3:0] axi_rlast;
  assign s_axi0_rlast = axi_rlast[0];
  assign s_axi1_rlast = axi_rlast[1];
  assign s_axi2_rlast = axi_rlast[2];
  assign s_axi3_rlast = axi_rlast[3];
  wire [3:0] axi_rvalid;
  assign s_axi0_rvalid = axi_rvalid[0];
  assign s_axi1_rvalid = axi_rvalid[1];
  assign s_axi2_rvalid = axi_rvalid[2];
  assign s_axi3_rvalid = axi_rvalid[3];
  wire [3:0] axi_rready;
  assign axi_rready = {s_axi3_rready, s_axi2_rready, s_axi1_rready, s_axi0_rready};

  // register block outputs
  wire [4:0] cfg_map_row_bits;
  wire cfg_map_two_ranks;
  wire [`LH_COL_LOW_W-1:0] cfg_map_col_low;
  wire [111:0] cfg_map_xor;
  wire [7:0] cfg_t_rcd;
  wire [7:0] cfg_t_rp;
  wire [7:0] cfg_t_ras;
  wire [7:0] cfg_t_rc;
  wire [7:0] cfg_t_rrd_s;
  wire [7:0] cfg_t_rrd_l;
  wire [7:0] cfg_t_ccd_s;
  wire [7:0] cfg_t_ccd_l;
  wire [7:0] cfg_t_faw;
  wire [7:0] cfg_t_wtr_s;
  wire [7:0] cfg_t_wtr_l;
  wire [7:0] cfg_t_rtw;
  wire [7:0] cfg_t_rtp;
  wire [7:0] cfg_t_wr;
  wire [7:0] cfg_t_rank;
  wire [9:0] cfg_t_rfc1;
  wire [9:0] cfg_t_rfcsb;
  wire [15:0] cfg_t_refi;
  wire [15:0] cfg_t_refi2;
  wire cfg_ref_fgr;
  wire cfg_ref_sb_en;
  wire [3:0] cfg_ref_postpone;
  wire [3:0] cfg_ref_pullin;
  wire cfg_timing_epoch;
  wire [5:0] cfg_lat_rl;
  wire [5:0] cfg_lat_wl;
  wire [5:0] cfg_wm_high;
  wire [5:0] cfg_wm_low;
  wire [15:0] cfg_age_cap;
  wire [15:0] cfg_ins_age_cap;
  wire [7:0] cfg_rank_run;
  wire [6:0] cfg_port_cap_rd;
  wire [5:0] cfg_port_cap_wr;
  wire [1:0] cfg_page_policy;
  wire [15:0] cfg_page_idle_close;
  wire [31:0] cfg_qos_map;
  wire [15:0] cfg_throttle_interval;
  wire [3:0] cfg_throttle_force;
  wire [1:0] cfg_rh_radius;
  wire [12:0] cfg_rh_t;
  wire [12:0] cfg_rh_l;
  wire [15:0] cfg_rh_prob;
  wire [31:0] cfg_rh_seed;
  wire [15:0] cfg_rh_window;
  wire rh_lfsr_load;
  wire rh_fail_closed;
  wire rh_clear_all;
  wire [SUBCH-1:0] rh_inject_parity;
  wire [PORTS-1:0] rh_throttle;
  wire ctrl_enable;
  wire apply_pending;
  wire quiescent;
  wire port_enable;

  // per-port unit signals
  // map lanes, indexed port * 2 + lane (0 read, 1 write)
  wire [PORTS*2-1:0]                 map_valid;
  wire [PORTS*2*`LH_LINE_ADDR_W-1:0] map_line;
  wire [PORTS*2-1:0]                 map_rsp_valid;
  wire [PORTS*2-1:0]                 map_rsp_sub;
  wire [PORTS*2*`LH_A_W-1:0]         map_rsp_addr;
  wire [PORTS*2-1:0]                 map_rsp_decerr;
  wire [PORTS-1:0]          axi_idle;

  // port side, indexed port * SUBCH + subchannel
  wire [PORTS*SUBCH-1:0]        rd_voq_valid;
  wire [PORTS*SUBCH*RQ_W-1:0]   rd_voq_req;
  wire [PORTS*SUBCH-1:0]        rd_voq_ready;
  wire [PORTS*SUBCH-1:0]        wr_voq_valid;
  wire [PORTS*SUBCH*WQ_W-1:0]   wr_voq_req;
  wire [PORTS*SUBCH-1:0]        wr_voq_ready;
  wire [PORTS*SUBCH-1:0]        wr_data_valid;
  wire [PORTS*SUBCH*LINE_W-1:0] wr_data;
  wire [PORTS*SUBCH*STRB_W-1:0] wr_strb;

  // subchannel side, indexed subchannel * PORTS + port
  wire [SUBCH*PORTS-1:0]        sub_rd_voq_valid;
  wire [SUBCH*PORTS*RQ_W-1:0]   sub_rd_voq_req;
  wire [SUBCH*PORTS-1:0]        sub_rd_voq_ready;
  wire [SUBCH*PORTS-1:0]        sub_wr_voq_valid;
  wire [SUBCH*PORTS*WQ_W-1:0]   sub_wr_voq_req;
  wire [SUBCH*PORTS-1:0]        sub_wr_voq_ready;
  wire [SUBCH*PORTS-1:0]        sub_wr_data_valid;
  wire [SUBCH*PORTS*LINE_W-1:0] sub_wr_data;
  wire [SUBCH*PORTS*STRB_W-1:0] sub_wr_strb;

  // returns, broadcast to every port
  wire [SUBCH-1:0]         ret_valid;
  wire [SUBCH*2-1:0]       ret_port;
  wire [SUBCH*SLOT_W-1:0]  ret_slot;
  wire [SUBCH*LINE_W-1:0]  ret_data;
  wire [SUBCH-1:0]         ret_err;
  wire [SUBCH-1:0]         wdone_valid;
  wire [SUBCH*2-1:0]       wdone_port;
  wire [SUBCH*TAG_W-1:0]   wdone_tag;
  wire [SUBCH-1:0]         wdone_err;

  // subchannel status
  wire [SUBCH-1:0] init_done;
  wire [SUBCH-1:0] sub_idle;
  wire [SUBCH-1:0] ecc_ce_event;
  wire [SUBCH-1:0] ecc_ue_event;
  wire [SUBCH-1:0] phy_err_event;
  wire [SUBCH-1:0] rh_ev_to_heavy;
  wire [SUBCH-1:0] rh_ev_heavy_window;
  wire [SUBCH-1:0] rh_ev_to_light;
  wire [SUBCH-1:0] rh_ev_parity_err;
  wire [SUBCH-1:0] mit_ev_count;
  wire [SUBCH-1:0] mit_ev_sample;
  wire [SUBCH-1:0] mit_ev_stall;
  wire [SUBCH-1:0] mit_charge_valid;
  wire [SUBCH*2-1:0] mit_charge_port;

  // reliability: ecc events in, marks out
  wire [SUBCH-1:0]                ecc_event_valid;
  wire [SUBCH*`LH_EV_W-1:0]       ecc_event;
  wire [SUBCH*`LH_RANKS-1:0]      mark_valid;
  wire [4*SUBCH*`LH_RANKS-1:0]    mark_device;
  wire                            cfg_scrub_enable;
  wire [23:0]                     cfg_scrub_interval;
  wire [SUBCH-1:0]                scrub_run;
  wire [SUBCH-1:0]                scrub_pass_event;

  // power manager configuration and state
  wire                          cfg_pd_en;
  wire                          cfg_sr_en;
  wire [15:0]                   cfg_pd_idle;
  wire [23:0]                   cfg_sr_idle;
  wire [7:0]                    cfg_t_pd;
  wire [7:0]                    cfg_t_xp;
  wire [7:0]                    cfg_t_cpded;
  wire [7:0]                    cfg_t_csl;
  wire [9:0]                    cfg_t_xs;
  wire [11:0]                   cfg_t_xs_dll;
  wire [2*SUBCH*`LH_RANKS-1:0]  pm_state;
  wire [SUBCH-1:0]              pm_ev_pd_entry;
  wire [SUBCH-1:0]              pm_ev_sr_entry;
  wire [4*SUBCH-1:0]            pm_gate_enable;

  // phy ports packed by subchannel
  wire [SUBCH*`LH_CMD_W-1:0]   phy_cmd0;
  wire [SUBCH*`LH_CMD_W-1:0]   phy_cmd1;
  wire [SUBCH-1:0]             phy_wdata_valid;
  wire [SUBCH*`LH_BURST_W-1:0] phy_wdata;
  wire [SUBCH-1:0]             phy_rdata_valid;
  wire [SUBCH*`LH_BURST_W-1:0] phy_rdata;
  wire [SUBCH-1:0]             phy_init_done;

  wire [1:0] rate;

  assign m_phy0_cmd0 = phy_cmd0[0+:`LH_CMD_W];
  assign m_phy0_cmd1 = phy_cmd1[0+:`LH_CMD_W];
  assign m_phy0_wdata_valid = phy_wdata_valid[0];
  assign m_phy0_wdata = phy_wdata[0+:`LH_BURST_W];
`ifdef LH_REDUCED
  assign phy_rdata_valid = m_phy0_rdata_valid;
  assign phy_rdata = m_phy0_rdata;
  assign phy_init_done = m_phy0_init_done;
`else
  assign m_phy1_cmd0 = phy_cmd0[`LH_CMD_W+:`LH_CMD_W];
  assign m_phy1_cmd1 = phy_cmd1[`LH_CMD_W+:`LH_CMD_W];
  assign m_phy1_wdata_valid = phy_wdata_valid[1];
  assign m_phy1_wdata = phy_wdata[`LH_BURST_W+:`LH_BURST_W];
  assign phy_rdata_valid = {m_phy1_rdata_valid, m_phy0_rdata_valid};
  assign phy_rdata = {m_phy1_rdata, m_phy0_rdata};
  assign phy_init_done = {m_phy1_init_done, m_phy0_init_done};
`endif

  // admission and quiescence
  assign port_enable = ctrl_enable & (&init_done) & ~apply_pending;
  assign quiescent = (&axi_idle) & (&sub_idle);

  // each scrub runs on its own subchannel's init done
  assign scrub_run = {SUBCH{ctrl_enable & ~apply_pending}} & init_done;

  lh_sync #(
      .WIDTH(2)
  ) u_rate_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(temp_rate),
      .sync_out(rate)
  );

  // registered resets, one flop per unit instance
  // Every unit takes its reset from a flop of its own, so the release reaches
  // every unit in the same cycle over a timed path of one cycle. keep stops
  // synthesis merging the copies into one flop with the whole fanout.
  reg csr_rst_n_reg;

  (* keep *)
  always @(posedge clk) begin
    csr_rst_n_reg <= rst_n;
  end

  lh_csr u_csr (
      .clk              (clk),
      .rst_n            (csr_rst_n_reg),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .init_done        (init_done),
      .quiescent        (quiescent),
      .ecc_ce_event     (ecc_ce_event),
      .ecc_ue_event     (ecc_ue_event),
      .phy_err_event    (phy_err_event),
      .rh_ev_to_heavy   (rh_ev_to_heavy),
      .rh_ev_heavy_window(rh_ev_heavy_window),
      .rh_ev_to_light   (rh_ev_to_light),
      .rh_ev_parity_err (rh_ev_parity_err),
      .mit_ev_count     (mit_ev_count),
      .mit_ev_sample    (mit_ev_sample),
      .mit_ev_stall     (mit_ev_stall),
      .mit_charge_valid (mit_charge_valid),
      .mit_charge_port  (mit_charge_port),
      .ecc_event_valid  (ecc_event_valid),
      .ecc_event        (ecc_event),
      .scrub_pass_event (scrub_pass_event),
      .mark_valid       (mark_valid),
      .mark_device      (mark_device),
      .cfg_scrub_enable (cfg_scrub_enable),
      .cfg_scrub_interval(cfg_scrub_interval),
      .pm_state         (pm_state),
      .pm_ev_pd_entry   (pm_ev_pd_entry),
      .pm_ev_sr_entry   (pm_ev_sr_entry),
      .pm_gate_enable   (pm_gate_enable),
      .cfg_pd_en        (cfg_pd_en),
      .cfg_sr_en        (cfg_sr_en),
      .cfg_pd_idle      (cfg_pd_idle),
      .cfg_sr_idle      (cfg_sr_idle),
      .cfg_t_pd         (cfg_t_pd),
      .cfg_t_xp         (cfg_t_xp),
      .cfg_t_cpded      (cfg_t_cpded),
      .cfg_t_csl        (cfg_t_csl),
      .cfg_t_xs         (cfg_t_xs),
      .cfg_t_xs_dll     (cfg_t_xs_dll),
      .ctrl_enable      (ctrl_enable),
      .apply_pending    (apply_pending),
      .cfg_map_row_bits    (cfg_map_row_bits),
      .cfg_map_two_ranks   (cfg_map_two_ranks),
      .cfg_map_col_low     (cfg_map_col_low),
      .cfg_map_xor         (cfg_map_xor),
      .cfg_t_rcd           (cfg_t_rcd),
      .cfg_t_rp            (cfg_t_rp),
      .cfg_t_ras           (cfg_t_ras),
      .cfg_t_rc            (cfg_t_rc),
      .cfg_t_rrd_s         (cfg_t_rrd_s),
      .cfg_t_rrd_l         (cfg_t_rrd_l),
      .cfg_t_ccd_s         (cfg_t_ccd_s),
      .cfg_t_ccd_l         (cfg_t_ccd_l),
      .cfg_t_faw           (cfg_t_faw),
      .cfg_t_wtr_s         (cfg_t_wtr_s),
      .cfg_t_wtr_l         (cfg_t_wtr_l),
      .cfg_t_rtw           (cfg_t_rtw),
      .cfg_t_rtp           (cfg_t_rtp),
      .cfg_t_wr            (cfg_t_wr),
      .cfg_t_rank          (cfg_t_rank),
      .cfg_t_rfc1          (cfg_t_rfc1),
      .cfg_t_rfcsb         (cfg_t_rfcsb),
      .cfg_t_refi          (cfg_t_refi),
      .cfg_t_refi2         (cfg_t_refi2),
      .cfg_ref_fgr         (cfg_ref_fgr),
      .cfg_ref_sb_en       (cfg_ref_sb_en),
      .cfg_ref_postpone    (cfg_ref_postpone),
      .cfg_ref_pullin      (cfg_ref_pullin),
      .cfg_timing_epoch    (cfg_timing_epoch),
      .cfg_lat_rl          (cfg_lat_rl),
      .cfg_lat_wl          (cfg_lat_wl),
      .cfg_wm_high         (cfg_wm_high),
      .cfg_wm_low          (cfg_wm_low),
      .cfg_age_cap         (cfg_age_cap),
      .cfg_ins_age_cap     (cfg_ins_age_cap),
      .cfg_rank_run        (cfg_rank_run),
      .cfg_port_cap_rd     (cfg_port_cap_rd),
      .cfg_port_cap_wr     (cfg_port_cap_wr),
      .cfg_page_policy     (cfg_page_policy),
      .cfg_page_idle_close (cfg_page_idle_close),
      .cfg_qos_map         (cfg_qos_map),
      .cfg_throttle_interval(cfg_throttle_interval),
      .cfg_throttle_force  (cfg_throttle_force),
      .cfg_rh_radius       (cfg_rh_radius),
      .cfg_rh_t            (cfg_rh_t),
      .cfg_rh_l            (cfg_rh_l),
      .cfg_rh_prob         (cfg_rh_prob),
      .cfg_rh_seed         (cfg_rh_seed),
      .cfg_rh_window       (cfg_rh_window),
      .rh_lfsr_load        (rh_lfsr_load),
      .rh_fail_closed      (rh_fail_closed),
      .rh_clear_all        (rh_clear_all),
      .rh_inject_parity    (rh_inject_parity),
      .rh_throttle         (rh_throttle),
      .irq              (irq)
  );

  genvar port;
  genvar lane;
  genvar sub;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
        reg map_rst_n_reg;

        (* keep *)
        always @(posedge clk) begin
          map_rst_n_reg <= rst_n;
        end

        lh_map u_map (
            .clk          (clk),
            .rst_n        (map_rst_n_reg),
            .cfg_row_bits (cfg_map_row_bits),
            .cfg_two_ranks(cfg_map_two_ranks),
            .cfg_col_low  (cfg_map_col_low),
            .cfg_xor      (cfg_map_xor),
            .in_valid     (map_valid[port*2+lane]),
            .in_line      (map_line[(port*2+lane)*`LH_LINE_ADDR_W+:`LH_LINE_ADDR_W]),
            .out_valid    (map_rsp_valid[port*2+lane]),
            .out_sub      (map_rsp_sub[port*2+lane]),
            .out_addr     (map_rsp_addr[(port*2+lane)*`LH_A_W+:`LH_A_W]),
            .out_decerr   (map_rsp_decerr[port*2+lane])
        );
      end

      reg axi_rst_n_reg;

      (* keep *)
      always @(posedge clk) begin
        axi_rst_n_reg <= rst_n;
      end

      lh_axi #(
          .PORT(port)
      ) u_axi (
          .clk                  (clk),
          .rst_n                (axi_rst_n_reg),
        .s_axi_awid    (axi_awid[port*8+:8]),
        .s_axi_awaddr  (axi_awaddr[port*40+:40]),
        .s_axi_awlen   (axi_awlen[port*8+:8]),
        .s_axi_awsize  (axi_awsize[port*3+:3]),
        .s_axi_awburst (axi_awburst[port*2+:2]),
        .s_axi_awlock  (axi_awlock[port]),
        .s_axi_awcache (axi_awcache[port*4+:4]),
        .s_axi_awprot  (axi_awprot[port*3+:3]),
        .s_axi_awqos   (axi_awqos[port*4+:4]),
        .s_axi_awvalid (axi_awvalid[port]),
        .s_axi_awready (axi_awready[port]),
        .s_axi_wdata   (axi_wdata[port*512+:512]),
        .s_axi_wstrb   (axi_wstrb[port*64+:64]),
        .s_axi_wlast   (axi_wlast[port]),
        .s_axi_wvalid  (axi_wvalid[port]),
        .s_axi_wready  (axi_wready[port]),
        .s_axi_bid     (axi_bid[port*8+:8]),
        .s_axi_bresp   (axi_bresp[port*2+:2]),
        .s_axi_bvalid  (axi_bvalid[port]),
        .s_axi_bready  (axi_bready[port]),
        .s_axi_arid    (axi_arid[port*8+:8]),
        .s_axi_araddr  (axi_araddr[port*40+:40]),
        .s_axi_arlen   (axi_arlen[port*8+:8]),
        .s_axi_arsize  (axi_arsize[port*3+:3]),
        .s_axi_arburst (axi_arburst[port*2+:2]),
        .s_axi_arlock  (axi_arlock[port]),
        .s_axi_arcache (axi_arcache[port*4+:4]),
        .s_axi_arprot  (axi_arprot[port*3+:3]),
        .s_axi_arqos   (axi_arqos[port*4+:4]),
        .s_axi_arvalid (axi_arvalid[port]),
        .s_axi_arready (axi_arready[port]),
        .s_axi_rid     (axi_rid[port*8+:8]),
        .s_axi_rdata   (axi_rdata[port*512+:512]),
        .s_axi_rresp   (axi_rresp[port*2+:2]),
        .s_axi_rlast   (axi_rlast[port]),
        .s_axi_rvalid  (axi_rvalid[port]),
        .s_axi_rready  (axi_rready[port]),
        .port_enable          (port_enable),
          .cfg_qos_map          (cfg_qos_map),
          .throttle             (cfg_throttle_force[port] | rh_throttle[port]),
          .cfg_throttle_interval(cfg_throttle_interval),
          .map_valid            (map_valid[port*2+:2]),
          .map_line             (map_line[port*2*`LH_LINE_ADDR_W+:2*`LH_LINE_ADDR_W]),
          .map_rsp_valid        (map_rsp_valid[port*2+:2]),
          .map_rsp_sub          (map_rsp_sub[port*2+:2]),
          .map_rsp_addr         (map_rsp_addr[port*2*`LH_A_W+:2*`LH_A_W]),
          .map_rsp_decerr       (map_rsp_decerr[port*2+:2]),
          .rd_voq_valid         (rd_voq_valid[port*SUBCH+:SUBCH]),
          .rd_voq_req           (rd_voq_req[port*SUBCH*RQ_W+:SUBCH*RQ_W]),
          .rd_voq_ready         (rd_voq_ready[port*SUBCH+:SUBCH]),
          .wr_voq_valid         (wr_voq_valid[port*SUBCH+:SUBCH]),
          .wr_voq_req           (wr_voq_req[port*SUBCH*WQ_W+:SUBCH*WQ_W]),
          .wr_voq_ready         (wr_voq_ready[port*SUBCH+:SUBCH]),
          .wr_data_valid        (wr_data_valid[port*SUBCH+:SUBCH]),
          .wr_data              (wr_data[port*SUBCH*LINE_W+:SUBCH*LINE_W]),
          .wr_strb              (wr_strb[port*SUBCH*STRB_W+:SUBCH*STRB_W]),
          .ret_valid            (ret_valid),
          .ret_port             (ret_port),
          .ret_slot             (ret_slot),
          .ret_data             (ret_data),
          .ret_err              (ret_err),
          .wdone_valid          (wdone_valid),
          .wdone_port           (wdone_port),
          .wdone_tag            (wdone_tag),
          .wdone_err            (wdone_err),
          .idle                 (axi_idle[port])
      );

      // regroup port-major queues into subchannel-major
      for (sub = 0; sub < SUBCH; sub = sub + 1) begin : g_regroup
        assign sub_rd_voq_valid[sub*PORTS+port] = rd_voq_valid[port*SUBCH+sub];
        assign sub_rd_voq_req[(sub*PORTS+port)*RQ_W+:RQ_W] = rd_voq_req[(port*SUBCH+sub)*RQ_W+:RQ_W];
        assign rd_voq_ready[port*SUBCH+sub] = sub_rd_voq_ready[sub*PORTS+port];
        assign sub_wr_voq_valid[sub*PORTS+port] = wr_voq_valid[port*SUBCH+sub];
        assign sub_wr_voq_req[(sub*PORTS+port)*WQ_W+:WQ_W] = wr_voq_req[(port*SUBCH+sub)*WQ_W+:WQ_W];
        assign wr_voq_ready[port*SUBCH+sub] = sub_wr_voq_ready[sub*PORTS+port];
        assign sub_wr_data_valid[sub*PORTS+port] = wr_data_valid[port*SUBCH+sub];
        assign sub_wr_data[(sub*PORTS+port)*LINE_W+:LINE_W] = wr_data[(port*SUBCH+sub)*LINE_W+:LINE_W];
        assign sub_wr_strb[(sub*PORTS+port)*STRB_W+:STRB_W] = wr_strb[(port*SUBCH+sub)*STRB_W+:STRB_W];
      end
    end

    for (sub = 0; sub < SUBCH; sub = sub + 1) begin : g_sub
      // the second subchannel's lfsr starts from the seed rotated by half a word
      wire [31:0] rh_seed = (sub == 0) ? cfg_rh_seed : {cfg_rh_seed[15:0], cfg_rh_seed[31:16]};

      reg subch_rst_n_reg;

      (* keep *)
      always @(posedge clk) begin
        subch_rst_n_reg <= rst_n;
      end

      lh_subch u_subch (
          .clk              (clk),
          .rst_n            (subch_rst_n_reg),
          .cg_test_en       (cg_test_en),
          .cfg_t_rcd           (cfg_t_rcd),
          .cfg_t_rp            (cfg_t_rp),
          .cfg_t_ras           (cfg_t_ras),
          .cfg_t_rc            (cfg_t_rc),
          .cfg_t_rrd_s         (cfg_t_rrd_s),
          .cfg_t_rrd_l         (cfg_t_rrd_l),
          .cfg_t_ccd_s         (cfg_t_ccd_s),
          .cfg_t_ccd_l         (cfg_t_ccd_l),
          .cfg_t_faw           (cfg_t_faw),
          .cfg_t_wtr_s         (cfg_t_wtr_s),
          .cfg_t_wtr_l         (cfg_t_wtr_l),
          .cfg_t_rtw           (cfg_t_rtw),
          .cfg_t_rtp           (cfg_t_rtp),
          .cfg_t_wr            (cfg_t_wr),
          .cfg_t_rank          (cfg_t_rank),
          .cfg_t_rfc1          (cfg_t_rfc1),
          .cfg_t_rfcsb         (cfg_t_rfcsb),
          .cfg_t_refi          (cfg_t_refi),
          .cfg_t_refi2         (cfg_t_refi2),
          .cfg_ref_fgr         (cfg_ref_fgr),
          .cfg_ref_sb_en       (cfg_ref_sb_en),
          .cfg_ref_postpone    (cfg_ref_postpone),
          .cfg_ref_pullin      (cfg_ref_pullin),
          .cfg_timing_epoch    (cfg_timing_epoch),
          .cfg_lat_rl          (cfg_lat_rl),
          .cfg_lat_wl          (cfg_lat_wl),
          .cfg_wm_high         (cfg_wm_high),
          .cfg_wm_low          (cfg_wm_low),
          .cfg_age_cap         (cfg_age_cap),
          .cfg_ins_age_cap     (cfg_ins_age_cap),
          .cfg_rank_run        (cfg_rank_run),
          .cfg_port_cap_rd     (cfg_port_cap_rd),
          .cfg_port_cap_wr     (cfg_port_cap_wr),
          .cfg_page_policy     (cfg_page_policy),
          .cfg_page_idle_close (cfg_page_idle_close),
          .cfg_map_row_bits    (cfg_map_row_bits),
          .cfg_rh_radius       (cfg_rh_radius),
          .cfg_rh_t            (cfg_rh_t),
          .cfg_rh_l            (cfg_rh_l),
          .cfg_rh_prob         (cfg_rh_prob),
          .cfg_rh_seed         (rh_seed),
          .cfg_rh_window       (cfg_rh_window),
          .rh_lfsr_load        (rh_lfsr_load),
          .rh_fail_closed      (rh_fail_closed),
          .rh_clear_all        (rh_clear_all),
          .rh_inject_parity    (rh_inject_parity[sub]),
          .cfg_pd_en           (cfg_pd_en),
          .cfg_sr_en           (cfg_sr_en),
          .cfg_pd_idle         (cfg_pd_idle),
          .cfg_sr_idle         (cfg_sr_idle),
          .cfg_t_pd            (cfg_t_pd),
          .cfg_t_xp            (cfg_t_xp),
          .cfg_t_cpded         (cfg_t_cpded),
          .cfg_t_csl           (cfg_t_csl),
          .cfg_t_xs            (cfg_t_xs),
          .cfg_t_xs_dll        (cfg_t_xs_dll),
          .rate             (rate),
          .rd_voq_valid     (sub_rd_voq_valid[sub*PORTS+:PORTS]),
          .rd_voq_req       (sub_rd_voq_req[sub*PORTS*RQ_W+:PORTS*RQ_W]),
          .rd_voq_ready     (sub_rd_voq_ready[sub*PORTS+:PORTS]),
          .wr_voq_valid     (sub_wr_voq_valid[sub*PORTS+:PORTS]),
          .wr_voq_req       (sub_wr_voq_req[sub*PORTS*WQ_W+:PORTS*WQ_W]),
          .wr_voq_ready     (sub_wr_voq_ready[sub*PORTS+:PORTS]),
          .wr_data_valid    (sub_wr_data_valid[sub*PORTS+:PORTS]),
          .wr_data          (sub_wr_data[sub*PORTS*LINE_W+:PORTS*LINE_W]),
          .wr_strb          (sub_wr_strb[sub*PORTS*STRB_W+:PORTS*STRB_W]),
          .ret_valid        (ret_valid[sub]),
          .ret_port         (ret_port[sub*2+:2]),
          .ret_slot         (ret_slot[sub*SLOT_W+:SLOT_W]),
          .ret_data         (ret_data[sub*LINE_W+:LINE_W]),
          .ret_err          (ret_err[sub]),
          .wdone_valid      (wdone_valid[sub]),
          .wdone_port       (wdone_port[sub*2+:2]),
          .wdone_tag        (wdone_tag[sub*TAG_W+:TAG_W]),
          .wdone_err        (wdone_err[sub]),
          .m_phy_cmd0       (phy_cmd0[sub*`LH_CMD_W+:`LH_CMD_W]),
          .m_phy_cmd1       (phy_cmd1[sub*`LH_CMD_W+:`LH_CMD_W]),
          .m_phy_wdata_valid(phy_wdata_valid[sub]),
          .m_phy_wdata      (phy_wdata[sub*`LH_BURST_W+:`LH_BURST_W]),
          .m_phy_rdata_valid(phy_rdata_valid[sub]),
          .m_phy_rdata      (phy_rdata[sub*`LH_BURST_W+:`LH_BURST_W]),
          .m_phy_init_done  (phy_init_done[sub]),
          .init_done        (init_done[sub]),
          .idle             (sub_idle[sub]),
          .ecc_ce_event     (ecc_ce_event[sub]),
          .ecc_ue_event     (ecc_ue_event[sub]),
          .phy_err_event    (phy_err_event[sub]),
          .rh_ev_to_heavy   (rh_ev_to_heavy[sub]),
          .rh_ev_heavy_window(rh_ev_heavy_window[sub]),
          .rh_ev_to_light   (rh_ev_to_light[sub]),
          .rh_ev_parity_err (rh_ev_parity_err[sub]),
          .mit_ev_count     (mit_ev_count[sub]),
          .mit_ev_sample    (mit_ev_sample[sub]),
          .mit_ev_stall     (mit_ev_stall[sub]),
          .mit_charge_valid (mit_charge_valid[sub]),
          .mit_charge_port  (mit_charge_port[sub*2+:2]),
          .ecc_mark_valid   (mark_valid[sub*`LH_RANKS+:`LH_RANKS]),
          .ecc_mark_device  (mark_device[sub*4*`LH_RANKS+:4*`LH_RANKS]),
          .ecc_event_valid  (ecc_event_valid[sub]),
          .ecc_event        (ecc_event[sub*`LH_EV_W+:`LH_EV_W]),
          .scrub_run        (scrub_run[sub]),
          .cfg_scrub_enable (cfg_scrub_enable),
          .cfg_scrub_interval(cfg_scrub_interval),
          .cfg_map_two_ranks(cfg_map_two_ranks),
          .scrub_pass_event (scrub_pass_event[sub]),
          .rank_state       (pm_state[sub*2*`LH_RANKS+:2*`LH_RANKS]),
          .ev_pd_entry      (pm_ev_pd_entry[sub]),
          .ev_sr_entry      (pm_ev_sr_entry[sub]),
          .gate_enable      (pm_gate_enable[sub*4+:4])
      );
    end
  endgenerate

endmodule
