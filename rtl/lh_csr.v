`include "lh_defs.vh"

module lh_csr (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`LH_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [              31:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    input  wire [               2:0] s_apb_pprot,
    output wire [              31:0] s_apb_prdata,
    output wire                      s_apb_pready,
    output wire                      s_apb_pslverr,
    input  wire [     `LH_SUBCH-1:0] init_done,
    input  wire                      quiescent,
    input  wire [     `LH_SUBCH-1:0] ecc_ce_event,
    input  wire [     `LH_SUBCH-1:0] ecc_ue_event,
    input  wire [     `LH_SUBCH-1:0] phy_err_event,
    input  wire [     `LH_SUBCH-1:0] rh_ev_to_heavy,
    input  wire [     `LH_SUBCH-1:0] rh_ev_heavy_window,
    input  wire [     `LH_SUBCH-1:0] rh_ev_to_light,
    input  wire [     `LH_SUBCH-1:0] rh_ev_parity_err,
    input  wire [     `LH_SUBCH-1:0] mit_ev_count,
    input  wire [     `LH_SUBCH-1:0] mit_ev_sample,
    input  wire [     `LH_SUBCH-1:0] mit_ev_stall,
    input  wire [     `LH_SUBCH-1:0] mit_charge_valid,
    input  wire [   2*`LH_SUBCH-1:0] mit_charge_port,
    input  wire [     `LH_SUBCH-1:0] ecc_event_valid,
    input  wire [`LH_SUBCH*`LH_EV_W-1:0] ecc_event,
    input  wire [     `LH_SUBCH-1:0] scrub_pass_event,
    output wire                      ctrl_enable,
    output wire                      apply_pending,
    output wire                      irq,
    output wire [               4:0] cfg_map_row_bits,
    output wire                      cfg_map_two_ranks,
    output wire [  `LH_COL_LOW_W-1:0] cfg_map_col_low,
    output wire [ 7*`LH_ROW_W - 1:0] cfg_map_xor,
    output wire [               7:0] cfg_t_rcd,
    output wire [               7:0] cfg_t_rp,
    output wire [               7:0] cfg_t_ras,
    output wire [               7:0] cfg_t_rc,
    output wire [               7:0] cfg_t_rrd_s,
    output wire [               7:0] cfg_t_rrd_l,
    output wire [               7:0] cfg_t_ccd_s,
    output wire [               7:0] cfg_t_ccd_l,
    output wire [               7:0] cfg_t_faw,
    output wire [               7:0] cfg_t_wtr_s,
    output wire [               7:0] cfg_t_wtr_l,
    output wire [               7:0] cfg_t_rtw,
    output wire [               7:0] cfg_t_rtp,
    output wire [               7:0] cfg_t_wr,
    output wire [               7:0] cfg_t_rank,
    output wire [               9:0] cfg_t_rfc1,
    output wire [               9:0] cfg_t_rfcsb,
    output wire [              15:0] cfg_t_refi,
    output wire [              15:0] cfg_t_refi2,
    output wire                      cfg_ref_fgr,
    output wire                      cfg_ref_sb_en,
    output wire [               3:0] cfg_ref_postpone,
    output wire [               3:0] cfg_ref_pullin,
    output wire                      cfg_timing_epoch,
    output wire [               5:0] cfg_lat_rl,
    output wire [               5:0] cfg_lat_wl,
    output wire [               5:0] cfg_wm_high,
    output wire [               5:0] cfg_wm_low,
    output wire [              15:0] cfg_age_cap,
    output wire [              15:0] cfg_ins_age_cap,
    output wire [               7:0] cfg_rank_run,
    output wire [               6:0] cfg_port_cap_rd,
    output wire [               5:0] cfg_port_cap_wr,
    output wire [               1:0] cfg_page_policy,
    output wire [              15:0] cfg_page_idle_close,
    output wire [              31:0] cfg_qos_map,
    output wire [              15:0] cfg_throttle_interval,
    output wire [               3:0] cfg_throttle_force,
    output wire [               1:0] cfg_rh_radius,
    output wire [              12:0] cfg_rh_t,
    output wire [              12:0] cfg_rh_l,
    output wire [              15:0] cfg_rh_prob,
    output wire [              31:0] cfg_rh_seed,
    output wire [              15:0] cfg_rh_window,
    output wire                      rh_lfsr_load,
    output wire                      rh_fail_closed,
    output wire                      rh_clear_all,
    output wire [     `LH_SUBCH-1:0] rh_inject_parity,
    output wire [     `LH_PORTS-1:0] rh_throttle,
    output wire [`LH_SUBCH*`LH_RANKS-1:0] mark_valid,
    output wire [4*`LH_SUBCH*`LH_RANKS-1:0] mark_device,
    output wire                      cfg_scrub_enable,
    output wire [              23:0] cfg_scrub_interval,
    input  wire [2*`LH_SUBCH*`LH_RANKS-1:0] pm_state,
    input  wire [     `LH_SUBCH-1:0] pm_ev_pd_entry,
    input  wire [     `LH_SUBCH-1:0] pm_ev_sr_entry,
    input  wire [   4*`LH_SUBCH-1:0] pm_gate_enable,
    output wire                      cfg_pd_en,
    output wire                      cfg_sr_en,
    output wire [              15:0] cfg_pd_idle,
    output wire [              23:0] cfg_sr_idle,
    output wire [               7:0] cfg_t_pd,
    output wire [               7:0] cfg_t_xp,
    output wire [               7:0] cfg_t_cpded,
    output wire [               7:0] cfg_t_csl,
    output wire [               9:0] cfg_t_xs,
    output wire [              11:0] cfg_t_xs_dll
);

  localparam SUBCH = `LH_SUBCH;
  localparam MAP_XOR_W = 7 * `LH_ROW_W;

  // map group reset values
  localparam [4:0] RESET_ROW_BITS = 5'd16;
  localparam RESET_TWO_RANKS = (`LH_RANKS > 1) ? 1'b1 : 1'b0;
  localparam [`LH_COL_LOW_W-1:0] RESET_COL_LOW = `LH_COL_LOW_RESET;

  // timing group record, the 8-bit T_ registers first in offset order
  localparam TM_T8 = 0;
  localparam TM_T8_N = 15;
  localparam TM_RFC1 = TM_T8 + 8 * TM_T8_N;
  localparam TM_RFCSB = TM_RFC1 + 10;
  localparam TM_REFI = TM_RFCSB + 10;
  localparam TM_REFI2 = TM_REFI + 16;
  localparam TM_FGR = TM_REFI2 + 16;
  localparam TM_SB_EN = TM_FGR + 1;
  localparam TM_POSTPONE = TM_SB_EN + 1;
  localparam TM_PULLIN = TM_POSTPONE + 4;
  localparam TM_RL = TM_PULLIN + 4;
  localparam TM_WL = TM_RL + 6;
  localparam TM_W = TM_WL + 6;

  localparam T8_RCD = 0;
  localparam T8_RP = 1;
  localparam T8_RAS = 2;
  localparam T8_RC = 3;
  localparam T8_RRD_S = 4;
  localparam T8_RRD_L = 5;
  localparam T8_CCD_S = 6;
  localparam T8_CCD_L = 7;
  localparam T8_FAW = 8;
  localparam T8_WTR_S = 9;
  localparam T8_WTR_L = 10;
  localparam T8_RTW = 11;
  localparam T8_RTP = 12;
  localparam T8_WR = 13;
  localparam T8_RANK = 14;

  function [7:0] max8;
    input [7:0] a;
    input [7:0] b;
    max8 = (a > b) ? a : b;
  endfunction

  function [9:0] max10;
    input [9:0] a;
    input [9:0] b;
    max10 = (a > b) ? a : b;
  endfunction

  // timing reset values, the test configuration
  localparam [TM_W-1:0] TM_RESET = {
    6'd8,  // wl
    6'd10,  // rl
    4'd4,  // pullin
    4'd4,  // postpone
    1'b1,  // sb_en
    1'b1,  // fgr
    16'd624,  // refi2
    16'd1248,  // refi
    10'd42,  // rfcsb
    10'd95,  // rfc1
    8'd2,  // rank
    8'd17,  // wr
    8'd3,  // rtp
    8'd2,  // rtw
    8'd10,  // wtr_l
    8'd7,  // wtr_s
    8'd4,  // faw
    8'd2,  // ccd_l
    8'd1,  // ccd_s
    8'd2,  // rrd_l
    8'd1,  // rrd_s
    8'd16,  // rc
    8'd11,  // ras
    8'd6,  // rp
    8'd5  // rcd
  };

  // timing apply limits
  localparam [15:0] REFI_MIN = 16'd64;
  localparam [5:0] RL_MIN = 6'd2;
  localparam [5:0] WL_MIN = 6'd4;
  // the PHY write-data delay holds WL - 4 bursts, sized for WL up to 16
  localparam [5:0] WL_MAX = 6'd16;
  localparam [3:0] REF_BOUND_NORMAL = 4'd4;
  localparam [3:0] REF_BOUND_FGR = 4'd8;

  // irq bits
  localparam IRQ_ECC_CE = 0;
  localparam IRQ_ECC_UE = 1;
  localparam IRQ_PHY_ERR0 = 2;
  localparam IRQ_PHY_ERR1 = 3;
  localparam IRQ_APPLY_REFUSED = 4;
  localparam IRQ_RH = 8;
  localparam IRQ_RAS = 12;
  localparam IRQ_W = 16;
  localparam [IRQ_W-1:0] IRQ_USED = 16'hFF1F;

  // status bits
  localparam ST_INIT_DONE0 = 0;
  localparam ST_INIT_DONE1 = 1;
  localparam ST_MAP_PENDING = 2;
  localparam ST_TIMING_PENDING = 3;
  localparam ST_MAP_REFUSED = 4;
  localparam ST_TIMING_REFUSED = 5;
  localparam ST_QUIESCENT = 6;
  localparam ST_READY = 7;

  // event counters in offset order, ce and ue interleaved per subchannel, then phy
  localparam CNT_ECC_CE0 = 0;
  localparam CNT_ECC_UE0 = 1;
  localparam CNT_PHY_ERR0 = 4;
  localparam CNT_N = 6;
  localparam CNT_W = 32;

  localparam [7:0] BUILD_BANKS = `LH_BANKS;
  localparam [3:0] BUILD_RANKS = `LH_RANKS;
  localparam [3:0] BUILD_SUBCH = `LH_SUBCH;
  localparam [31:0] BUILD_VALUE = {16'd0, BUILD_BANKS, BUILD_RANKS, BUILD_SUBCH};

  wire [`LH_APB_ADDR_W-1:0] word_addr;
  wire                      apb_access;
  wire                      apb_write;
  wire                      write_error;
  wire                      write_en;
  wire [               3:0] t8_index;

  reg  [              31:0] read_data;
  reg                       reg_mapped;
  reg                       reg_read_only;
  reg                       reg_lockable;

  wire                      write_ctrl;
  wire                      write_apply;
  wire                      write_lock;
  wire                      write_irq_status;
  wire                      write_irq_mask;
  wire                      write_counter;
  wire                      write_map_cfg;
  wire                      write_map_xor0;
  wire                      write_map_xor1;
  wire                      write_map_xor2;
  wire                      write_map_xor3;
  wire                      write_t8;
  wire                      write_t_rfc1;
  wire                      write_t_rfcsb;
  wire                      write_t_refi;
  wire                      write_t_refi2;
  wire                      write_ref_ctrl;
  wire                      write_lat;
  wire                      write_sched_wm;
  wire                      write_age_cap;
  wire                      write_ins_age_cap;
  wire                      write_rank_run;
  wire                      write_port_cap;
  wire                      write_page;
  wire                      write_qos_map;
  wire                      write_throttle;

  reg                       ctrl_enable_reg;
  reg                       lock_reg;
  reg  [         IRQ_W-1:0] irq_status_reg;
  reg  [         IRQ_W-1:0] irq_status_next;
  reg  [         IRQ_W-1:0] irq_mask_reg;
  wire [         IRQ_W-1:0] irq_set;

  reg  [               4:0] map_row_bits_shadow_reg;
  reg  [               4:0] map_row_bits_shadow_next;
  reg                       map_two_ranks_shadow_reg;
  reg                       map_two_ranks_shadow_next;
  reg  [  `LH_COL_LOW_W-1:0] map_col_low_shadow_reg;
  reg  [  `LH_COL_LOW_W-1:0] map_col_low_shadow_next;
  reg  [     MAP_XOR_W-1:0] map_xor_shadow_reg;
  reg  [     MAP_XOR_W-1:0] map_xor_shadow_next;
  reg  [               4:0] map_row_bits_active_reg;
  reg                       map_two_ranks_active_reg;
  reg  [  `LH_COL_LOW_W-1:0] map_col_low_active_reg;
  reg  [     MAP_XOR_W-1:0] map_xor_active_reg;
  wire                      map_shadow_valid;

  reg  [          TM_W-1:0] timing_shadow_reg;
  reg  [          TM_W-1:0] timing_shadow_next;
  reg  [          TM_W-1:0] timing_active_reg;
  reg                       timing_epoch_reg;
  wire [       TM_T8_N-1:0] t8_nonzero;
  wire                      timing_shadow_valid;
  wire [               3:0] ref_bound_max;
  wire                      ref_bounds_valid;
  wire                      ref_interval_fits;
  wire [               8:0] power_exit_next;
  wire [               9:0] t_xs_next;

  reg                       map_pending_reg;
  reg                       map_apply_reg;
  reg                       map_refused_reg;
  reg                       timing_pending_reg;
  reg                       timing_apply_reg;
  reg                       timing_refused_reg;
  wire                      map_start;
  wire                      timing_start;
  wire                      map_refuse;
  wire                      timing_refuse;

  wire [               1:0] init_done_pair;
  wire [               1:0] phy_err_pair;
  wire [               7:0] status_value;
  wire                      ports_ready;

  wire [   CNT_N*CNT_W-1:0] count_value;
  wire [               2:0] count_index;

  reg  [               5:0] wm_high_reg;
  reg  [               5:0] wm_low_reg;
  reg  [              15:0] age_cap_reg;
  reg  [              15:0] ins_age_cap_reg;
  reg  [               7:0] rank_run_reg;
  reg  [               6:0] port_cap_rd_reg;
  reg  [               5:0] port_cap_wr_reg;
  reg  [               1:0] page_policy_reg;
  reg  [              15:0] page_idle_close_reg;
  reg  [              31:0] qos_map_reg;
  reg  [              15:0] throttle_interval_reg;
  reg  [               3:0] throttle_force_reg;

  wire                      unused_apb;
  wire                      apb_error;
  reg                       apb_ready_reg;
  reg                       apb_error_reg;
  reg  [              31:0] apb_rdata_reg;

  wire [              31:0] ras_read_data;
  wire                      ras_mapped;
  wire                      ras_write_error;
  wire [               3:0] ras_irq_set;

  assign unused_apb = ^{s_apb_pprot, s_apb_paddr[1:0]};

  // apb access cycle, the first of the access phase
  assign word_addr = {s_apb_paddr[`LH_APB_ADDR_W-1:2], 2'b00};
  assign apb_access = s_apb_psel && s_apb_penable && !apb_ready_reg;
  assign apb_write = apb_access && s_apb_pwrite;
  assign write_error = !reg_mapped || reg_read_only || (lock_reg && reg_lockable) || ras_write_error;
  assign write_en = apb_write && !write_error && (&s_apb_pstrb);
  assign apb_error = !reg_mapped || (s_apb_pwrite && write_error);

  // registered response, one wait state
  always @(posedge clk) begin
    if (!rst_n) begin
      apb_ready_reg <= 1'b0;
      apb_error_reg <= 1'b0;
      apb_rdata_reg <= 32'd0;
    end else begin
      apb_ready_reg <= apb_access;
      apb_error_reg <= apb_access && apb_error;
      apb_rdata_reg <= (apb_access && !s_apb_pwrite) ? (read_data | ras_read_data) : 32'd0;
    end
  end

  assign s_apb_pready = apb_ready_reg;
  assign s_apb_pslverr = apb_error_reg;
  assign s_apb_prdata = apb_rdata_reg;

  // T_RCD to T_RANK are consecutive words of one 64-byte block
  assign t8_index = s_apb_paddr[5:2];

  // per-register write strobes
  assign write_ctrl = write_en && (word_addr == `LH_REG_CTRL);
  assign write_apply = write_en && (word_addr == `LH_REG_APPLY);
  assign write_lock = write_en && (word_addr == `LH_REG_LOCK);
  assign write_irq_status = write_en && (word_addr == `LH_REG_IRQ_STATUS);
  assign write_irq_mask = write_en && (word_addr == `LH_REG_IRQ_MASK);
  assign write_counter = write_en && (word_addr >= `LH_REG_ECC_CE0) && (word_addr <= `LH_REG_PHY_ERR1);
  assign write_map_cfg = write_en && (word_addr == `LH_REG_MAP_CFG);
  assign write_map_xor0 = write_en && (word_addr == `LH_REG_MAP_XOR0);
  assign write_map_xor1 = write_en && (word_addr == `LH_REG_MAP_XOR1);
  assign write_map_xor2 = write_en && (word_addr == `LH_REG_MAP_XOR2);
  assign write_map_xor3 = write_en && (word_addr == `LH_REG_MAP_XOR3);
  assign write_t8 = write_en && (word_addr >= `LH_REG_T_RCD) && (word_addr <= `LH_REG_T_RANK);
  assign write_t_rfc1 = write_en && (word_addr == `LH_REG_T_RFC1);
  assign write_t_rfcsb = write_en && (word_addr == `LH_REG_T_RFCSB);
  assign write_t_refi = write_en && (word_addr == `LH_REG_T_REFI);
  assign write_t_refi2 = write_en && (word_addr == `LH_REG_T_REFI2);
  assign write_ref_ctrl = write_en && (word_addr == `LH_REG_REF_CTRL);
  assign write_lat = write_en && (word_addr == `LH_REG_LAT);
  assign write_sched_wm = write_en && (word_addr == `LH_REG_SCHED_WM);
  assign write_age_cap = write_en && (word_addr == `LH_REG_AGE_CAP);
  assign write_ins_age_cap = write_en && (word_addr == `LH_REG_INS_AGE_CAP);
  assign write_rank_run = write_en && (word_addr == `LH_REG_RANK_RUN);
  assign write_port_cap = write_en && (word_addr == `LH_REG_PORT_CAP);
  assign write_page = write_en && (word_addr == `LH_REG_PAGE);
  assign write_qos_map = write_en && (word_addr == `LH_REG_QOS_MAP);
  assign write_throttle = write_en && (word_addr == `LH_REG_THROTTLE);

  // tracker, mitigation and metering registers
  wire rh_hit;
  wire rh_read_only;
  wire rh_lockable;
  wire [31:0] rh_rdata;
  wire rh_apply_refused;
  wire [3:0] rh_irq_set;
  // only a new row width or rank count moves rows between sub-banks
  wire map_geometry_changed = map_apply_reg && map_shadow_valid &&
      ((map_row_bits_shadow_next != map_row_bits_active_reg) ||
      (map_two_ranks_shadow_next != map_two_ranks_active_reg));
  wire fgr_changed = timing_apply_reg && timing_shadow_valid &&
      (timing_shadow_next[TM_FGR] != timing_active_reg[TM_FGR]);

  lh_csr_rh u_rh (
      .clk(clk),
      .rst_n(rst_n),
      .reg_addr(word_addr),
      .reg_write(write_en),
      .reg_wdata(s_apb_pwdata),
      .reg_hit(rh_hit),
      .reg_read_only(rh_read_only),
      .reg_lockable(rh_lockable),
      .reg_rdata(rh_rdata),
      .apply(write_apply && s_apb_pwdata[2]),
      .map_geometry_changed(map_geometry_changed),
      .fgr_changed(fgr_changed),
      .ev_to_heavy(rh_ev_to_heavy),
      .ev_heavy_window(rh_ev_heavy_window),
      .ev_to_light(rh_ev_to_light),
      .ev_parity_err(rh_ev_parity_err),
      .ev_mit_count(mit_ev_count),
      .ev_mit_sample(mit_ev_sample),
      .ev_stall(mit_ev_stall),
      .charge_valid(mit_charge_valid),
      .charge_port(mit_charge_port),
      .cfg_radius(cfg_rh_radius),
      .cfg_t(cfg_rh_t),
      .cfg_l(cfg_rh_l),
      .cfg_prob(cfg_rh_prob),
      .cfg_seed(cfg_rh_seed),
      .cfg_window(cfg_rh_window),
      .lfsr_load(rh_lfsr_load),
      .fail_closed(rh_fail_closed),
      .clear_all(rh_clear_all),
      .inject_parity(rh_inject_parity),
      .throttle(rh_throttle),
      .apply_refused(rh_apply_refused),
      .irq_set(rh_irq_set)
  );

  // power registers
  wire pm_hit;
  wire pm_read_only;
  wire pm_lockable;
  wire [31:0] pm_rdata;

  lh_csr_pm u_pm (
      .clk(clk),
      .rst_n(rst_n),
      .reg_addr(word_addr),
      .reg_write(write_en),
      .reg_wdata(s_apb_pwdata),
      .reg_hit(pm_hit),
      .reg_read_only(pm_read_only),
      .reg_lockable(pm_lockable),
      .reg_rdata(pm_rdata),
      .pm_state(pm_state),
      .ev_pd_entry(pm_ev_pd_entry),
      .ev_sr_entry(pm_ev_sr_entry),
      .gate_enable(pm_gate_enable),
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
      .power_exit_next(power_exit_next),
      .t_xs_next(t_xs_next)
  );

  // address decode and read data
  always @(*) begin
    read_data = 32'd0;
    reg_mapped = 1'b1;
    reg_read_only = 1'b0;
    reg_lockable = 1'b0;
    case (word_addr)
      `LH_REG_CTRL: read_data[0] = ctrl_enable_reg;
      `LH_REG_APPLY: reg_lockable = 1'b1;
      `LH_REG_LOCK: begin
        read_data[0] = lock_reg;
        reg_lockable = 1'b1;
      end
      `LH_REG_STATUS: begin
        read_data[7:0] = status_value;
        reg_read_only  = 1'b1;
      end
      `LH_REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_reg;
      `LH_REG_IRQ_MASK: read_data[IRQ_W-1:0] = irq_mask_reg;
      `LH_REG_VERSION: begin
        read_data = `LH_VERSION;
        reg_read_only = 1'b1;
      end
      `LH_REG_BUILD: begin
        read_data = BUILD_VALUE;
        reg_read_only = 1'b1;
      end
      `LH_REG_ECC_CE0, `LH_REG_ECC_UE0, `LH_REG_ECC_CE1, `LH_REG_ECC_UE1, `LH_REG_PHY_ERR0,
      `LH_REG_PHY_ERR1:
      read_data = count_value[count_index*CNT_W+:CNT_W];
      `LH_REG_MAP_CFG: begin
        read_data[4:0] = map_row_bits_shadow_reg;
        read_data[8] = map_two_ranks_shadow_reg;
        read_data[`LH_MAP_CFG_COL_LOW+:`LH_COL_LOW_W] = map_col_low_shadow_reg;
        reg_lockable = 1'b1;
      end
      `LH_REG_MAP_XOR0: begin
        read_data = map_xor_shadow_reg[31:0];
        reg_lockable = 1'b1;
      end
      `LH_REG_MAP_XOR1: begin
        read_data = map_xor_shadow_reg[63:32];
        reg_lockable = 1'b1;
      end
      `LH_REG_MAP_XOR2: begin
        read_data = map_xor_shadow_reg[95:64];
        reg_lockable = 1'b1;
      end
      `LH_REG_MAP_XOR3: begin
        read_data[15:0] = map_xor_shadow_reg[111:96];
        reg_lockable = 1'b1;
      end
      `LH_REG_T_RCD, `LH_REG_T_RP, `LH_REG_T_RAS, `LH_REG_T_RC, `LH_REG_T_RRD_S, `LH_REG_T_RRD_L,
      `LH_REG_T_CCD_S, `LH_REG_T_CCD_L, `LH_REG_T_FAW, `LH_REG_T_WTR_S, `LH_REG_T_WTR_L,
      `LH_REG_T_RTW, `LH_REG_T_RTP, `LH_REG_T_WR, `LH_REG_T_RANK: begin
        read_data[7:0] = timing_shadow_reg[TM_T8+t8_index*8+:8];
        reg_lockable   = 1'b1;
      end
      `LH_REG_T_RFC1: begin
        read_data[9:0] = timing_shadow_reg[TM_RFC1+:10];
        reg_lockable   = 1'b1;
      end
      `LH_REG_T_RFCSB: begin
        read_data[9:0] = timing_shadow_reg[TM_RFCSB+:10];
        reg_lockable   = 1'b1;
      end
      `LH_REG_T_REFI: begin
        read_data[15:0] = timing_shadow_reg[TM_REFI+:16];
        reg_lockable = 1'b1;
      end
      `LH_REG_T_REFI2: begin
        read_data[15:0] = timing_shadow_reg[TM_REFI2+:16];
        reg_lockable = 1'b1;
      end
      `LH_REG_REF_CTRL: begin
        read_data[0] = timing_shadow_reg[TM_FGR];
        read_data[1] = timing_shadow_reg[TM_SB_EN];
        read_data[7:4] = timing_shadow_reg[TM_POSTPONE+:4];
        read_data[11:8] = timing_shadow_reg[TM_PULLIN+:4];
        reg_lockable = 1'b1;
      end
      `LH_REG_LAT: begin
        read_data[5:0] = timing_shadow_reg[TM_RL+:6];
        read_data[13:8] = timing_shadow_reg[TM_WL+:6];
        reg_lockable = 1'b1;
      end
      `LH_REG_SCHED_WM: begin
        read_data[5:0]  = wm_high_reg;
        read_data[13:8] = wm_low_reg;
      end
      `LH_REG_AGE_CAP: read_data[15:0] = age_cap_reg;
      `LH_REG_INS_AGE_CAP: read_data[15:0] = ins_age_cap_reg;
      `LH_REG_RANK_RUN: read_data[7:0] = rank_run_reg;
      `LH_REG_PORT_CAP: begin
        read_data[6:0]  = port_cap_rd_reg;
        read_data[13:8] = port_cap_wr_reg;
      end
      `LH_REG_PAGE: begin
        read_data[1:0]   = page_policy_reg;
        read_data[31:16] = page_idle_close_reg;
      end
      `LH_REG_QOS_MAP: read_data = qos_map_reg;
      `LH_REG_THROTTLE: begin
        read_data[15:0]  = throttle_interval_reg;
        read_data[19:16] = throttle_force_reg;
      end
      default: begin
        reg_mapped = rh_hit | pm_hit;
        reg_read_only = (rh_hit & rh_read_only) | (pm_hit & pm_read_only);
        reg_lockable = (rh_hit & rh_lockable) | (pm_hit & pm_lockable);
        read_data = (rh_hit ? rh_rdata : 32'd0) | (pm_hit ? pm_rdata : 32'd0);
      end
    endcase
    reg_mapped = reg_mapped || ras_mapped;
  end

  // control, lock and irq mask
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_enable_reg <= 1'b0;
      lock_reg <= 1'b0;
      irq_mask_reg <= IRQ_USED;
    end else begin
      if (write_ctrl) begin
        ctrl_enable_reg <= s_apb_pwdata[0];
      end
      if (write_lock && s_apb_pwdata[0]) begin
        lock_reg <= 1'b1;
      end
      if (write_irq_mask) begin
        irq_mask_reg <= s_apb_pwdata[IRQ_W-1:0] & IRQ_USED;
      end
    end
  end

  // map shadow, with this cycle's write visible to an apply
  always @(*) begin
    map_row_bits_shadow_next = map_row_bits_shadow_reg;
    map_two_ranks_shadow_next = map_two_ranks_shadow_reg;
    map_col_low_shadow_next = map_col_low_shadow_reg;
    map_xor_shadow_next = map_xor_shadow_reg;
    if (write_map_cfg) begin
      map_row_bits_shadow_next  = s_apb_pwdata[4:0];
      map_two_ranks_shadow_next = s_apb_pwdata[8];
      map_col_low_shadow_next   = s_apb_pwdata[`LH_MAP_CFG_COL_LOW+:`LH_COL_LOW_W];
    end
    if (write_map_xor0) begin
      map_xor_shadow_next[31:0] = s_apb_pwdata;
    end
    if (write_map_xor1) begin
      map_xor_shadow_next[63:32] = s_apb_pwdata;
    end
    if (write_map_xor2) begin
      map_xor_shadow_next[95:64] = s_apb_pwdata;
    end
    if (write_map_xor3) begin
      map_xor_shadow_next[111:96] = s_apb_pwdata[15:0];
    end
  end

  // timing shadow
  always @(*) begin
    timing_shadow_next = timing_shadow_reg;
    if (write_t8) begin
      timing_shadow_next[TM_T8+t8_index*8+:8] = s_apb_pwdata[7:0];
    end
    if (write_t_rfc1) begin
      timing_shadow_next[TM_RFC1+:10] = s_apb_pwdata[9:0];
    end
    if (write_t_rfcsb) begin
      timing_shadow_next[TM_RFCSB+:10] = s_apb_pwdata[9:0];
    end
    if (write_t_refi) begin
      timing_shadow_next[TM_REFI+:16] = s_apb_pwdata[15:0];
    end
    if (write_t_refi2) begin
      timing_shadow_next[TM_REFI2+:16] = s_apb_pwdata[15:0];
    end
    if (write_ref_ctrl) begin
      timing_shadow_next[TM_FGR] = s_apb_pwdata[0];
      timing_shadow_next[TM_SB_EN] = s_apb_pwdata[1];
      timing_shadow_next[TM_POSTPONE+:4] = s_apb_pwdata[7:4];
      timing_shadow_next[TM_PULLIN+:4] = s_apb_pwdata[11:8];
    end
    if (write_lat) begin
      timing_shadow_next[TM_RL+:6] = s_apb_pwdata[5:0];
      timing_shadow_next[TM_WL+:6] = s_apb_pwdata[13:8];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      map_row_bits_shadow_reg <= RESET_ROW_BITS;
      map_two_ranks_shadow_reg <= RESET_TWO_RANKS;
      map_col_low_shadow_reg <= RESET_COL_LOW;
      map_xor_shadow_reg <= {MAP_XOR_W{1'b0}};
      timing_shadow_reg <= TM_RESET;
    end else begin
      map_row_bits_shadow_reg <= map_row_bits_shadow_next;
      map_two_ranks_shadow_reg <= map_two_ranks_shadow_next;
      map_col_low_shadow_reg <= map_col_low_shadow_next;
      map_xor_shadow_reg <= map_xor_shadow_next;
      timing_shadow_reg <= timing_shadow_next;
    end
  end

  // validity of the values an apply would load
  lh_map_check u_map_check (
      .cfg_row_bits (map_row_bits_shadow_next),
      .cfg_two_ranks(map_two_ranks_shadow_next),
      .cfg_col_low  (map_col_low_shadow_next),
      .cfg_xor      (map_xor_shadow_next),
      .valid        (map_shadow_valid)
  );

  genvar t;
  generate
    for (t = 0; t < TM_T8_N; t = t + 1) begin : g_t8_check
      assign t8_nonzero[t] = |timing_shadow_next[TM_T8+t*8+:8];
    end
  endgenerate

  assign timing_shadow_valid = (&t8_nonzero)
      && (|timing_shadow_next[TM_RFC1+:10])
      && (|timing_shadow_next[TM_RFCSB+:10])
      && (timing_shadow_next[TM_REFI+:16] >= REFI_MIN)
      && (timing_shadow_next[TM_REFI2+:16] >= REFI_MIN)
      && (timing_shadow_next[TM_RL+:6] >= RL_MIN)
      && (timing_shadow_next[TM_WL+:6] >= WL_MIN)
      && (timing_shadow_next[TM_WL+:6] <= WL_MAX)
      && ref_bounds_valid
      && ref_interval_fits;

  // postpone and pull-in bounds
  assign ref_bound_max = timing_shadow_next[TM_FGR] ? REF_BOUND_FGR : REF_BOUND_NORMAL;
  assign ref_bounds_valid = (|timing_shadow_next[TM_POSTPONE+:4])
      && (timing_shadow_next[TM_POSTPONE+:4] <= ref_bound_max)
      && (|timing_shadow_next[TM_PULLIN+:4])
      && (timing_shadow_next[TM_PULLIN+:4] <= ref_bound_max);

  // an interval must hold one refresh with the closes of the banks it refreshes
  // The terms are registered a cycle ahead of the check, from the shadow as it stands after a
  // write in its setup or access phase, because a write whose access cycle is the check cycle is
  // taken by the apply. APB keeps the address and data stable from setup to access. Every timing
  // register is mapped and lockable, so the lock alone decides whether such a write is refused.
  wire write_ahead = s_apb_psel && s_apb_pwrite && !apb_ready_reg && !lock_reg && (&s_apb_pstrb);
  reg [TM_W-1:0] timing_ahead;

  always @(*) begin
    timing_ahead = timing_shadow_reg;
    if (write_ahead && (word_addr >= `LH_REG_T_RCD) && (word_addr <= `LH_REG_T_RANK)) begin
      timing_ahead[TM_T8+t8_index*8+:8] = s_apb_pwdata[7:0];
    end
    if (write_ahead && (word_addr == `LH_REG_T_RFC1)) begin
      timing_ahead[TM_RFC1+:10] = s_apb_pwdata[9:0];
    end
    if (write_ahead && (word_addr == `LH_REG_T_RFCSB)) begin
      timing_ahead[TM_RFCSB+:10] = s_apb_pwdata[9:0];
    end
    if (write_ahead && (word_addr == `LH_REG_T_REFI)) begin
      timing_ahead[TM_REFI+:16] = s_apb_pwdata[15:0];
    end
    if (write_ahead && (word_addr == `LH_REG_T_REFI2)) begin
      timing_ahead[TM_REFI2+:16] = s_apb_pwdata[15:0];
    end
    if (write_ahead && (word_addr == `LH_REG_REF_CTRL)) begin
      timing_ahead[TM_FGR] = s_apb_pwdata[0];
      timing_ahead[TM_SB_EN] = s_apb_pwdata[1];
    end
  end

  // terms of the rule, each the larger of its active and new value, registered a cycle ahead
  reg [7:0] ras_max_reg;
  reg [7:0] wr_max_reg;
  reg [7:0] rtp_max_reg;
  reg [7:0] rp_max_reg;
  reg [9:0] rfc1_max_reg;
  reg [9:0] rfcsb_max_reg;
  reg [15:0] refi_new_reg;
  reg [15:0] refi2_new_reg;
  reg fgr_new_reg;
  reg sb_new_reg;
  reg sb_active_reg;
  reg [8:0] power_exit_reg;
  reg [9:0] t_xs_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ras_max_reg <= 8'd0;
      wr_max_reg <= 8'd0;
      rtp_max_reg <= 8'd0;
      rp_max_reg <= 8'd0;
      rfc1_max_reg <= 10'd0;
      rfcsb_max_reg <= 10'd0;
      refi_new_reg <= 16'd0;
      refi2_new_reg <= 16'd0;
      fgr_new_reg <= 1'b0;
      sb_new_reg <= 1'b0;
      sb_active_reg <= 1'b0;
      power_exit_reg <= 9'd0;
      t_xs_reg <= 10'd0;
    end else begin
      ras_max_reg <= max8(timing_ahead[TM_T8+T8_RAS*8+:8], timing_active_reg[TM_T8+T8_RAS*8+:8]);
      wr_max_reg <= max8(timing_ahead[TM_T8+T8_WR*8+:8], timing_active_reg[TM_T8+T8_WR*8+:8]);
      rtp_max_reg <= max8(timing_ahead[TM_T8+T8_RTP*8+:8], timing_active_reg[TM_T8+T8_RTP*8+:8]);
      rp_max_reg <= max8(timing_ahead[TM_T8+T8_RP*8+:8], timing_active_reg[TM_T8+T8_RP*8+:8]);
      rfc1_max_reg <= max10(timing_ahead[TM_RFC1+:10], timing_active_reg[TM_RFC1+:10]);
      rfcsb_max_reg <= max10(timing_ahead[TM_RFCSB+:10], timing_active_reg[TM_RFCSB+:10]);
      refi_new_reg <= timing_ahead[TM_REFI+:16];
      refi2_new_reg <= timing_ahead[TM_REFI2+:16];
      fgr_new_reg <= timing_ahead[TM_FGR];
      sb_new_reg <= timing_ahead[TM_FGR] && timing_ahead[TM_SB_EN];
      sb_active_reg <= timing_active_reg[TM_FGR] && timing_active_reg[TM_SB_EN];
      power_exit_reg <= power_exit_next;
      t_xs_reg <= t_xs_next;
    end
  end

  // refresh time of the new mode with the closes it holds, where an apply that enters same-bank
  // refresh starts its first set after the last REFAB
  wire [ 7:0] row_close = max8(max8(ras_max_reg, wr_max_reg), rtp_max_reg);
  wire [ 8:0] bank_close = {1'b0, row_close} + {1'b0, rp_max_reg};
  wire [ 9:0] set_step = max10(rfcsb_max_reg, {1'b0, bank_close});
  wire [ 9:0] set_first = sb_active_reg ? set_step : max10(rfc1_max_reg, set_step);
  wire [15:0] set_time = {6'd0, set_first} + {5'd0, set_step, 1'b0} + {6'd0, set_step}
      + {7'd0, power_exit_reg} + 16'd128;
  wire [15:0] close_time = {7'd0, bank_close} + {7'd0, power_exit_reg} + 16'd16;
  wire [15:0] refresh_time = sb_new_reg ? set_time : ({6'd0, rfc1_max_reg} + close_time);
  wire [15:0] interval_new = fgr_new_reg ? refi2_new_reg : refi_new_reg;
  wire refresh_fits = interval_new >= refresh_time;
  wire self_refresh_fits = interval_new >= ({6'd0, t_xs_reg} + 16'd16);

  // an apply that leaves same-bank refresh completes a set in progress at the new T_REFI2
  wire [15:0] set_kept_time = {4'd0, set_step, 2'b00} + {7'd0, power_exit_reg} + 16'd128;
  wire set_kept_fits = !sb_active_reg || sb_new_reg || (refi2_new_reg >= set_kept_time);

  assign ref_interval_fits = refresh_fits && self_refresh_fits && set_kept_fits;

  // apply: pending until quiescent is seen, then check and copy in the next cycle
  assign map_start = map_pending_reg && quiescent;
  assign timing_start = timing_pending_reg && quiescent;
  assign map_refuse = map_apply_reg && !map_shadow_valid;
  assign timing_refuse = timing_apply_reg && !timing_shadow_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      map_pending_reg <= 1'b0;
      map_apply_reg <= 1'b0;
      map_refused_reg <= 1'b0;
      timing_pending_reg <= 1'b0;
      timing_apply_reg <= 1'b0;
      timing_refused_reg <= 1'b0;
    end else begin
      map_pending_reg <= (map_pending_reg && !map_start) || (write_apply && s_apb_pwdata[0]);
      map_apply_reg <= map_start;
      timing_pending_reg <= (timing_pending_reg && !timing_start)
          || (write_apply && s_apb_pwdata[1]);
      timing_apply_reg <= timing_start;
      if (map_apply_reg) begin
        map_refused_reg <= !map_shadow_valid;
      end
      if (timing_apply_reg) begin
        timing_refused_reg <= !timing_shadow_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      map_row_bits_active_reg <= RESET_ROW_BITS;
      map_two_ranks_active_reg <= RESET_TWO_RANKS;
      map_col_low_active_reg <= RESET_COL_LOW;
      map_xor_active_reg <= {MAP_XOR_W{1'b0}};
      timing_active_reg <= TM_RESET;
      timing_epoch_reg <= 1'b0;
    end else begin
      if (map_apply_reg && map_shadow_valid) begin
        map_row_bits_active_reg <= map_row_bits_shadow_next;
        map_two_ranks_active_reg <= map_two_ranks_shadow_next;
        map_col_low_active_reg <= map_col_low_shadow_next;
        map_xor_active_reg <= map_xor_shadow_next;
      end
      // a valid copy toggles the epoch, so that a unit sees even an apply of unchanged values
      if (timing_apply_reg && timing_shadow_valid) begin
        timing_active_reg <= timing_shadow_next;
        timing_epoch_reg <= !timing_epoch_reg;
      end
    end
  end

  assign apply_pending = map_pending_reg || map_apply_reg || timing_pending_reg || timing_apply_reg;

  // status, subchannel 1 reads as done in the reduced build
  generate
    if (SUBCH > 1) begin : g_pair
      assign init_done_pair = init_done[1:0];
      assign phy_err_pair   = phy_err_event[1:0];
    end else begin : g_single
      assign init_done_pair = {1'b1, init_done[0]};
      assign phy_err_pair   = {1'b0, phy_err_event[0]};
    end
  endgenerate

  assign ports_ready = ctrl_enable_reg && (&init_done) && !apply_pending;

  assign status_value[ST_INIT_DONE0] = init_done_pair[0];
  assign status_value[ST_INIT_DONE1] = init_done_pair[1];
  assign status_value[ST_MAP_PENDING] = map_pending_reg || map_apply_reg;
  assign status_value[ST_TIMING_PENDING] = timing_pending_reg || timing_apply_reg;
  assign status_value[ST_MAP_REFUSED] = map_refused_reg;
  assign status_value[ST_TIMING_REFUSED] = timing_refused_reg;
  assign status_value[ST_QUIESCENT] = quiescent;
  assign status_value[ST_READY] = ports_ready;

  // interrupt status, a new event wins over a clear in the same cycle
  assign irq_set[IRQ_ECC_CE] = |ecc_ce_event;
  assign irq_set[IRQ_ECC_UE] = |ecc_ue_event;
  assign irq_set[IRQ_PHY_ERR0] = phy_err_pair[0];
  assign irq_set[IRQ_PHY_ERR1] = phy_err_pair[1];
  assign irq_set[IRQ_APPLY_REFUSED] = map_refuse || timing_refuse || rh_apply_refused;
  assign irq_set[IRQ_RH-1:IRQ_APPLY_REFUSED+1] = {(IRQ_RH - IRQ_APPLY_REFUSED - 1) {1'b0}};
  assign irq_set[IRQ_RH+:4] = rh_irq_set;
  assign irq_set[IRQ_RAS+:4] = ras_irq_set;

  always @(*) begin
    irq_status_next = irq_status_reg;
    if (write_irq_status) begin
      irq_status_next = irq_status_next & ~s_apb_pwdata[IRQ_W-1:0];
    end
    irq_status_next = irq_status_next | irq_set;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
    end else begin
      irq_status_reg <= irq_status_next;
    end
  end

  assign irq = |(irq_status_reg & ~irq_mask_reg);

  // reliability registers at 0x200 to 0x27F
  lh_csr_ras u_ras (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_access        (apb_access),
      .apb_write         (s_apb_pwrite),
      .apb_addr          (word_addr),
      .apb_wdata         (s_apb_pwdata),
      .apb_strb_all      (&s_apb_pstrb),
      .lock              (lock_reg),
      .read_data         (ras_read_data),
      .mapped            (ras_mapped),
      .write_error       (ras_write_error),
      .ecc_event_valid   (ecc_event_valid),
      .ecc_event         (ecc_event),
      .scrub_pass_event  (scrub_pass_event),
      .irq_set           (ras_irq_set),
      .mark_valid        (mark_valid),
      .mark_device       (mark_device),
      .cfg_scrub_enable  (cfg_scrub_enable),
      .cfg_scrub_interval(cfg_scrub_interval)
  );

  // event counters, saturating, cleared by a write
  assign count_index = s_apb_paddr[4:2];

  genvar sub;
  genvar kind;
  generate
    for (sub = 0; sub < 2; sub = sub + 1) begin : g_counter_sub
      for (kind = 0; kind < 3; kind = kind + 1) begin : g_counter_kind
        localparam INDEX = (kind == 0) ? CNT_ECC_CE0 + 2 * sub :
            (kind == 1) ? CNT_ECC_UE0 + 2 * sub : CNT_PHY_ERR0 + sub;

        if (sub < SUBCH) begin : g_present
          reg  [CNT_W-1:0] count_reg;
          wire             count_event;
          wire             count_clear;
          wire             count_full;

          assign count_event = (kind == 0) ? ecc_ce_event[sub] :
              (kind == 1) ? ecc_ue_event[sub] : phy_err_event[sub];
          assign count_clear = write_counter && (count_index == INDEX);
          assign count_full = &count_reg;

          // a clear and an event in one cycle leave a count of one
          always @(posedge clk) begin
            if (!rst_n) begin
              count_reg <= {CNT_W{1'b0}};
            end else if (count_clear) begin
              count_reg <= {{(CNT_W - 1) {1'b0}}, count_event};
            end else if (count_event && !count_full) begin
              count_reg <= count_reg + 1'b1;
            end
          end

          assign count_value[INDEX*CNT_W+:CNT_W] = count_reg;
        end else begin : g_absent
          assign count_value[INDEX*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        end
      end
    end
  endgenerate

  // direct registers
  always @(posedge clk) begin
    if (!rst_n) begin
      wm_high_reg <= 6'd24;
      wm_low_reg <= 6'd8;
      age_cap_reg <= 16'd256;
      ins_age_cap_reg <= 16'd128;
      rank_run_reg <= 8'd16;
      port_cap_rd_reg <= 7'd32;
      port_cap_wr_reg <= 6'd16;
      page_policy_reg <= 2'd0;
      page_idle_close_reg <= 16'd64;
      qos_map_reg <= 32'hFFAA_5500;
      throttle_interval_reg <= 16'd16;
      throttle_force_reg <= 4'd0;
    end else begin
      if (write_sched_wm) begin
        wm_high_reg <= s_apb_pwdata[5:0];
        wm_low_reg  <= s_apb_pwdata[13:8];
      end
      if (write_age_cap) begin
        age_cap_reg <= s_apb_pwdata[15:0];
      end
      if (write_ins_age_cap) begin
        ins_age_cap_reg <= s_apb_pwdata[15:0];
      end
      if (write_rank_run) begin
        rank_run_reg <= s_apb_pwdata[7:0];
      end
      if (write_port_cap) begin
        port_cap_rd_reg <= s_apb_pwdata[6:0];
        port_cap_wr_reg <= s_apb_pwdata[13:8];
      end
      if (write_page) begin
        page_policy_reg <= s_apb_pwdata[1:0];
        page_idle_close_reg <= s_apb_pwdata[31:16];
      end
      if (write_qos_map) begin
        qos_map_reg <= s_apb_pwdata;
      end
      if (write_throttle) begin
        throttle_interval_reg <= s_apb_pwdata[15:0];
        throttle_force_reg <= s_apb_pwdata[19:16];
      end
    end
  end

  // active configuration outputs
  assign ctrl_enable = ctrl_enable_reg;

  assign cfg_map_row_bits = map_row_bits_active_reg;
  assign cfg_map_two_ranks = map_two_ranks_active_reg;
  assign cfg_map_col_low = map_col_low_active_reg;
  assign cfg_map_xor = map_xor_active_reg;

  assign cfg_t_rcd = timing_active_reg[TM_T8+T8_RCD*8+:8];
  assign cfg_t_rp = timing_active_reg[TM_T8+T8_RP*8+:8];
  assign cfg_t_ras = timing_active_reg[TM_T8+T8_RAS*8+:8];
  assign cfg_t_rc = timing_active_reg[TM_T8+T8_RC*8+:8];
  assign cfg_t_rrd_s = timing_active_reg[TM_T8+T8_RRD_S*8+:8];
  assign cfg_t_rrd_l = timing_active_reg[TM_T8+T8_RRD_L*8+:8];
  assign cfg_t_ccd_s = timing_active_reg[TM_T8+T8_CCD_S*8+:8];
  assign cfg_t_ccd_l = timing_active_reg[TM_T8+T8_CCD_L*8+:8];
  assign cfg_t_faw = timing_active_reg[TM_T8+T8_FAW*8+:8];
  assign cfg_t_wtr_s = timing_active_reg[TM_T8+T8_WTR_S*8+:8];
  assign cfg_t_wtr_l = timing_active_reg[TM_T8+T8_WTR_L*8+:8];
  assign cfg_t_rtw = timing_active_reg[TM_T8+T8_RTW*8+:8];
  assign cfg_t_rtp = timing_active_reg[TM_T8+T8_RTP*8+:8];
  assign cfg_t_wr = timing_active_reg[TM_T8+T8_WR*8+:8];
  assign cfg_t_rank = timing_active_reg[TM_T8+T8_RANK*8+:8];
  assign cfg_t_rfc1 = timing_active_reg[TM_RFC1+:10];
  assign cfg_t_rfcsb = timing_active_reg[TM_RFCSB+:10];
  assign cfg_t_refi = timing_active_reg[TM_REFI+:16];
  assign cfg_t_refi2 = timing_active_reg[TM_REFI2+:16];
  assign cfg_ref_fgr = timing_active_reg[TM_FGR];
  assign cfg_ref_sb_en = timing_active_reg[TM_SB_EN];
  assign cfg_ref_postpone = timing_active_reg[TM_POSTPONE+:4];
  assign cfg_ref_pullin = timing_active_reg[TM_PULLIN+:4];
  assign cfg_timing_epoch = timing_epoch_reg;
  assign cfg_lat_rl = timing_active_reg[TM_RL+:6];
  assign cfg_lat_wl = timing_active_reg[TM_WL+:6];

  assign cfg_wm_high = wm_high_reg;
  assign cfg_wm_low = wm_low_reg;
  assign cfg_age_cap = age_cap_reg;
  assign cfg_ins_age_cap = ins_age_cap_reg;
  assign cfg_rank_run = rank_run_reg;
  assign cfg_port_cap_rd = port_cap_rd_reg;
  assign cfg_port_cap_wr = port_cap_wr_reg;
  assign cfg_page_policy = page_policy_reg;
  assign cfg_page_idle_close = page_idle_close_reg;
  assign cfg_qos_map = qos_map_reg;
  assign cfg_throttle_interval = throttle_interval_reg;
  assign cfg_throttle_force = throttle_force_reg;

endmodule
