`include "lh_defs.vh"

module tb_lh_top;
  import lh_ddr5_pkg::*;
  import tb_lh_top_pkg::*;

  localparam int SUBCH = `LH_SUBCH;
  localparam int INIT_CYCLES = 100;
  // the block acts on rst_n one cycle after it samples it
  localparam int RESET_LATENCY = 1;
  localparam int T_REFI_RESET = 1248;
  localparam int T_REFI2_RESET = 624;
  localparam int T_RFCSB_RESET = 42;
`ifdef LH_REDUCED
  localparam bit REDUCED = 1'b1;
`else
  localparam bit REDUCED = 1'b0;
`endif

  logic clk;
  logic rst_n;
  longint cycle;
  bit checking;
  int reset_cycles;
  string mode;
  int errors;
  longint watchdog;
  string waiting_for = "bring-up";

  tb_lh_top_axi_if axi0 ();
  tb_lh_top_axi_if axi1 ();
  tb_lh_top_axi_if axi2 ();
  tb_lh_top_axi_if axi3 ();
  axi_agent agents[4];

  logic irq;
  logic [1:0] temp_rate = 2'b00;
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [`LH_APB_ADDR_W-1:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;

  logic [`LH_CMD_W-1:0] phy_cmd0[2];
  logic [`LH_CMD_W-1:0] phy_cmd1[2];
  logic phy_wdata_valid[2];
  logic [`LH_BURST_W-1:0] phy_wdata[2];
  logic phy_rdata_valid[2];
  logic [`LH_BURST_W-1:0] phy_rdata[2];
  logic phy_init_done[2];

  lh_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .cg_test_en(1'b0),
      .temp_rate(temp_rate),
      .irq(irq),
      .s_axi0_awid(axi0.awid),
      .s_axi0_awaddr(axi0.awaddr),
      .s_axi0_awlen(axi0.awlen),
      .s_axi0_awsize(axi0.awsize),
      .s_axi0_awburst(axi0.awburst),
      .s_axi0_awlock(axi0.awlock),
      .s_axi0_awcache(axi0.awcache),
      .s_axi0_awprot(axi0.awprot),
      .s_axi0_awqos(axi0.awqos),
      .s_axi0_awvalid(axi0.awvalid),
      .s_axi0_awready(axi0.awready),
      .s_axi0_wdata(axi0.wdata),
      .s_axi0_wstrb(axi0.wstrb),
      .s_axi0_wlast(axi0.wlast),
      .s_axi0_wvalid(axi0.wvalid),
      .s_axi0_wready(axi0.wready),
      .s_axi0_bid(axi0.bid),
      .s_axi0_bresp(axi0.bresp),
      .s_axi0_bvalid(axi0.bvalid),
      .s_axi0_bready(axi0.bready),
      .s_axi0_arid(axi0.arid),
      .s_axi0_araddr(axi0.araddr),
      .s_axi0_arlen(axi0.arlen),
      .s_axi0_arsize(axi0.arsize),
      .s_axi0_arburst(axi0.arburst),
      .s_axi0_arlock(axi0.arlock),
      .s_axi0_arcache(axi0.arcache),
      .s_axi0_arprot(axi0.arprot),
      .s_axi0_arqos(axi0.arqos),
      .s_axi0_arvalid(axi0.arvalid),
      .s_axi0_arready(axi0.arready),
      .s_axi0_rid(axi0.rid),
      .s_axi0_rdata(axi0.rdata),
      .s_axi0_rresp(axi0.rresp),
      .s_axi0_rlast(axi0.rlast),
      .s_axi0_rvalid(axi0.rvalid),
      .s_axi0_rready(axi0.rready),
      .s_axi1_awid(axi1.awid),
      .s_axi1_awaddr(axi1.awaddr),
      .s_axi1_awlen(axi1.awlen),
      .s_axi1_awsize(axi1.awsize),
      .s_axi1_awburst(axi1.awburst),
      .s_axi1_awlock(axi1.awlock),
      .s_axi1_awcache(axi1.awcache),
      .s_axi1_awprot(axi1.awprot),
      .s_axi1_awqos(axi1.awqos),
      .s_axi1_awvalid(axi1.awvalid),
      .s_axi1_awready(axi1.awready),
      .s_axi1_wdata(axi1.wdata),
      .s_axi1_wstrb(axi1.wstrb),
      .s_axi1_wlast(axi1.wlast),
      .s_axi1_wvalid(axi1.wvalid),
      .s_axi1_wready(axi1.wready),
      .s_axi1_bid(axi1.bid),
      .s_axi1_bresp(axi1.bresp),
      .s_axi1_bvalid(axi1.bvalid),
      .s_axi1_bready(axi1.bready),
      .s_axi1_arid(axi1.arid),
      .s_axi1_araddr(axi1.araddr),
      .s_axi1_arlen(axi1.arlen),
      .s_axi1_arsize(axi1.arsize),
      .s_axi1_arburst(axi1.arburst),
      .s_axi1_arlock(axi1.arlock),
      .s_axi1_arcache(axi1.arcache),
      .s_axi1_arprot(axi1.arprot),
      .s_axi1_arqos(axi1.arqos),
      .s_axi1_arvalid(axi1.arvalid),
      .s_axi1_arready(axi1.arready),
      .s_axi1_rid(axi1.rid),
      .s_axi1_rdata(axi1.rdata),
      .s_axi1_rresp(axi1.rresp),
      .s_axi1_rlast(axi1.rlast),
      .s_axi1_rvalid(axi1.rvalid),
      .s_axi1_rready(axi1.rready),
      .s_axi2_awid(axi2.awid),
      .s_axi2_awaddr(axi2.awaddr),
      .s_axi2_awlen(axi2.awlen),
      .s_axi2_awsize(axi2.awsize),
      .s_axi2_awburst(axi2.awburst),
      .s_axi2_awlock(axi2.awlock),
      .s_axi2_awcache(axi2.awcache),
      .s_axi2_awprot(axi2.awprot),
      .s_axi2_awqos(axi2.awqos),
      .s_axi2_awvalid(axi2.awvalid),
      .s_axi2_awready(axi2.awready),
      .s_axi2_wdata(axi2.wdata),
      .s_axi2_wstrb(axi2.wstrb),
      .s_axi2_wlast(axi2.wlast),
      .s_axi2_wvalid(axi2.wvalid),
      .s_axi2_wready(axi2.wready),
      .s_axi2_bid(axi2.bid),
      .s_axi2_bresp(axi2.bresp),
      .s_axi2_bvalid(axi2.bvalid),
      .s_axi2_bready(axi2.bready),
      .s_axi2_arid(axi2.arid),
      .s_axi2_araddr(axi2.araddr),
      .s_axi2_arlen(axi2.arlen),
      .s_axi2_arsize(axi2.arsize),
      .s_axi2_arburst(axi2.arburst),
      .s_axi2_arlock(axi2.arlock),
      .s_axi2_arcache(axi2.arcache),
      .s_axi2_arprot(axi2.arprot),
      .s_axi2_arqos(axi2.arqos),
      .s_axi2_arvalid(axi2.arvalid),
      .s_axi2_arready(axi2.arready),
      .s_axi2_rid(axi2.rid),
      .s_axi2_rdata(axi2.rdata),
      .s_axi2_rresp(axi2.rresp),
      .s_axi2_rlast(axi2.rlast),
      .s_axi2_rvalid(axi2.rvalid),
      .s_axi2_rready(axi2.rready),
      .s_axi3_awid(axi3.awid),
      .s_axi3_awaddr(axi3.awaddr),
      .s_axi3_awlen(axi3.awlen),
      .s_axi3_awsize(axi3.awsize),
      .s_axi3_awburst(axi3.awburst),
      .s_axi3_awlock(axi3.awlock),
      .s_axi3_awcache(axi3.awcache),
      .s_axi3_awprot(axi3.awprot),
      .s_axi3_awqos(axi3.awqos),
      .s_axi3_awvalid(axi3.awvalid),
      .s_axi3_awready(axi3.awready),
      .s_axi3_wdata(axi3.wdata),
      .s_axi3_wstrb(axi3.wstrb),
      .s_axi3_wlast(axi3.wlast),
      .s_axi3_wvalid(axi3.wvalid),
      .s_axi3_wready(axi3.wready),
      .s_axi3_bid(axi3.bid),
      .s_axi3_bresp(axi3.bresp),
      .s_axi3_bvalid(axi3.bvalid),
      .s_axi3_bready(axi3.bready),
      .s_axi3_arid(axi3.arid),
      .s_axi3_araddr(axi3.araddr),
      .s_axi3_arlen(axi3.arlen),
      .s_axi3_arsize(axi3.arsize),
      .s_axi3_arburst(axi3.arburst),
      .s_axi3_arlock(axi3.arlock),
      .s_axi3_arcache(axi3.arcache),
      .s_axi3_arprot(axi3.arprot),
      .s_axi3_arqos(axi3.arqos),
      .s_axi3_arvalid(axi3.arvalid),
      .s_axi3_arready(axi3.arready),
      .s_axi3_rid(axi3.rid),
      .s_axi3_rdata(axi3.rdata),
      .s_axi3_rresp(axi3.rresp),
      .s_axi3_rlast(axi3.rlast),
      .s_axi3_rvalid(axi3.rvalid),
      .s_axi3_rready(axi3.rready),
      .m_phy0_cmd0(phy_cmd0[0]),
      .m_phy0_cmd1(phy_cmd1[0]),
      .m_phy0_wdata_valid(phy_wdata_valid[0]),
      .m_phy0_wdata(phy_wdata[0]),
      .m_phy0_rdata_valid(phy_rdata_valid[0]),
      .m_phy0_rdata(phy_rdata[0]),
      .m_phy0_init_done(phy_init_done[0]),
`ifndef LH_REDUCED
      .m_phy1_cmd0(phy_cmd0[1]),
      .m_phy1_cmd1(phy_cmd1[1]),
      .m_phy1_wdata_valid(phy_wdata_valid[1]),
      .m_phy1_wdata(phy_wdata[1]),
      .m_phy1_rdata_valid(phy_rdata_valid[1]),
      .m_phy1_rdata(phy_rdata[1]),
      .m_phy1_init_done(phy_init_done[1]),
`endif
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(3'b000),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr)
  );

  lh_ddr5_model #(
      .RANKS(`LH_RANKS),
      .BGS(`LH_BGS),
      .INIT_CYCLES(INIT_CYCLES),
      .RESET_LATENCY(RESET_LATENCY)
  ) dram0 (
      .clk(clk),
      .rst_n(rst_n),
      .cmd0(phy_cmd0[0]),
      .cmd1(phy_cmd1[0]),
      .wdata_valid(phy_wdata_valid[0]),
      .wdata(phy_wdata[0]),
      .rdata_valid(phy_rdata_valid[0]),
      .rdata(phy_rdata[0]),
      .init_done(phy_init_done[0])
  );

`ifndef LH_REDUCED
  lh_ddr5_model #(
      .RANKS(`LH_RANKS),
      .BGS(`LH_BGS),
      .INIT_CYCLES(INIT_CYCLES),
      .RESET_LATENCY(RESET_LATENCY)
  ) dram1 (
      .clk(clk),
      .rst_n(rst_n),
      .cmd0(phy_cmd0[1]),
      .cmd1(phy_cmd1[1]),
      .wdata_valid(phy_wdata_valid[1]),
      .wdata(phy_wdata[1]),
      .rdata_valid(phy_rdata_valid[1]),
      .rdata(phy_rdata[1]),
      .init_done(phy_init_done[1])
  );
`else
  assign phy_init_done[1] = 1'b1;
  assign phy_rdata_valid[1] = 1'b0;
  assign phy_rdata[1] = '0;
  assign phy_cmd0[1] = '0;
  assign phy_cmd1[1] = '0;
`endif

  // timing shadows as the APB port wrote them, so that the device models follow each timing apply
  localparam int TIMING_FIRST = `LH_REG_T_RCD / 4;
  localparam int TIMING_LAST = `LH_REG_LAT / 4;
  int timing_shadow[TIMING_FIRST:TIMING_LAST];
  int timing_active[TIMING_FIRST:TIMING_LAST];

  function automatic int timing_reset_value(int word);
    case (word * 4)
      `LH_REG_T_RCD: return 5;
      `LH_REG_T_RP: return 6;
      `LH_REG_T_RAS: return 11;
      `LH_REG_T_RC: return 16;
      `LH_REG_T_RRD_S: return 1;
      `LH_REG_T_RRD_L: return 2;
      `LH_REG_T_CCD_S: return 1;
      `LH_REG_T_CCD_L: return 2;
      `LH_REG_T_FAW: return 4;
      `LH_REG_T_WTR_S: return 7;
      `LH_REG_T_WTR_L: return 10;
      `LH_REG_T_RTW: return 2;
      `LH_REG_T_RTP: return 3;
      `LH_REG_T_WR: return 17;
      `LH_REG_T_RANK: return 2;
      `LH_REG_T_RFC1: return 95;
      `LH_REG_T_RFCSB: return T_RFCSB_RESET;
      `LH_REG_T_REFI: return T_REFI_RESET;
      `LH_REG_T_REFI2: return T_REFI2_RESET;
      `LH_REG_REF_CTRL: return 'h443;
      default: return 'h80A;
    endcase
  endfunction

  function automatic int timing_field_mask(int word);
    case (word * 4)
      `LH_REG_T_RFC1, `LH_REG_T_RFCSB: return 'h3ff;
      `LH_REG_T_REFI, `LH_REG_T_REFI2: return 'hffff;
      `LH_REG_REF_CTRL: return 'hff3;
      `LH_REG_LAT: return 'h3f3f;
      default: return 'hff;
    endcase
  endfunction

  // power timing registers as written, in force from their access cycle
  localparam int REG_T_PD = 'h290;
  localparam int REG_T_XP = 'h294;
  localparam int REG_T_CPDED = 'h298;
  int power_timing[REG_T_PD/4:REG_T_CPDED/4];

  function automatic int max_of(int a, int b);
    return a > b ? a : b;
  endfunction

  // self-refresh exit time as written
  localparam int REG_T_XS = 'h2A0;
  int power_t_xs;

  // a timing term of the interval rule: the larger of the active and the shadow value
  function automatic int larger_active(int word);
    return max_of(timing_shadow[word], timing_active[word]);
  endfunction

  // power-down exit, from the power timing in force
  function automatic int timing_pdx();
    return max_of(power_timing[REG_T_PD/4], power_timing[REG_T_CPDED/4]) + power_timing[REG_T_XP/4];
  endfunction

  // the close of a bank after its last access, from the larger of the active and shadow values
  function automatic int timing_row_close();
    return max_of(larger_active(`LH_REG_T_RAS/4), max_of(larger_active(`LH_REG_T_WR/4), larger_active(`LH_REG_T_RTP/4))) +
        larger_active(`LH_REG_T_RP/4);
  endfunction

  // cycles that a refresh interval keeps for closing the banks of the rank
  function automatic int timing_close();
    return timing_pdx() + timing_row_close() + 16;
  endfunction

  // cycles that a same-bank interval keeps for each REFSB of a set
  function automatic int timing_sb();
    return max_of(larger_active(`LH_REG_T_RFCSB/4), timing_row_close()) + 32;
  endfunction

  function automatic bit same_bank_active();
    return timing_active[`LH_REG_REF_CTRL/4][0] && timing_active[`LH_REG_REF_CTRL/4][1];
  endfunction

  // shortest refresh interval that the shadows allow in their refresh mode
  function automatic int interval_needed();
    int ref_ctrl;
    int refresh;
    ref_ctrl = timing_shadow[`LH_REG_REF_CTRL/4];
    if (!(ref_ctrl[0] && ref_ctrl[1])) refresh = larger_active(`LH_REG_T_RFC1/4) + timing_close();
    else if (same_bank_active()) refresh = timing_pdx() + 4 * timing_sb();
    else refresh = timing_pdx() + max_of(larger_active(`LH_REG_T_RFC1/4) + 32, timing_sb()) + 3 * timing_sb();
    return max_of(refresh, power_t_xs + 16);
  endfunction

  // shortest T_REFI2 at which an apply that leaves same-bank refresh completes a set in progress
  function automatic int kept_set_needed();
    int ref_ctrl;
    ref_ctrl = timing_shadow[`LH_REG_REF_CTRL/4];
    if (!same_bank_active() || (ref_ctrl[0] && ref_ctrl[1])) return 0;
    return timing_pdx() + 4 * timing_sb();
  endfunction

  // the validity rule of the Apply section
  function automatic bit timing_shadow_valid();
    int ref_ctrl;
    int limit;
    int rl;
    int wl;
    for (int w = TIMING_FIRST; w < `LH_REG_REF_CTRL / 4; w++) if (timing_shadow[w] < 1) return 1'b0;
    ref_ctrl = timing_shadow[`LH_REG_REF_CTRL/4];
    rl = timing_shadow[`LH_REG_LAT/4] & 'h3f;
    wl = (timing_shadow[`LH_REG_LAT/4] >> 8) & 'h3f;
    if (wl < 4 || wl > 16 || rl < 2) return 1'b0;
    if (timing_shadow[`LH_REG_T_REFI/4] < 64 || timing_shadow[`LH_REG_T_REFI2/4] < 64) return 1'b0;
    limit = ref_ctrl[0] ? 8 : 4;
    if (ref_ctrl[7:4] < 1 || ref_ctrl[7:4] > limit || ref_ctrl[11:8] < 1 || ref_ctrl[11:8] > limit) return 1'b0;
    if (timing_shadow[ref_ctrl[0] ? `LH_REG_T_REFI2/4 : `LH_REG_T_REFI/4] < interval_needed()) return 1'b0;
    if (timing_shadow[`LH_REG_T_REFI2/4] < kept_set_needed()) return 1'b0;
    return 1'b1;
  endfunction

  // An access is seen in the cycle of PREADY, one after its access cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int w = TIMING_FIRST; w <= TIMING_LAST; w++) timing_shadow[w] = timing_reset_value(w);
      power_timing = '{3, 3, 2};
      power_t_xs = 98;
      for (int w = TIMING_FIRST; w <= TIMING_LAST; w++) timing_active[w] = timing_reset_value(w);
    end else if (s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pslverr) begin
      int word;
      word = int'(s_apb_paddr) / 4;
      if (s_apb_pwrite && word >= TIMING_FIRST && word <= TIMING_LAST)
        timing_shadow[word] = s_apb_pwdata & timing_field_mask(word);
      if (s_apb_pwrite && word >= REG_T_PD / 4 && word <= REG_T_CPDED / 4)
        power_timing[word] = s_apb_pwdata & 'hff;
      if (s_apb_pwrite && word == REG_T_XS / 4) power_t_xs = s_apb_pwdata & 'h3ff;
      if (s_apb_pwrite && s_apb_paddr == `LH_APB_ADDR_W'(`LH_REG_APPLY) && s_apb_pwdata[1] && timing_shadow_valid())
        models_timing_apply(cycle - 1);
      if (!s_apb_pwrite && s_apb_paddr == `LH_APB_ADDR_W'(`LH_REG_STATUS)) begin
        dram0.timing_status(cycle - 1, s_apb_prdata[3]);
`ifndef LH_REDUCED
        dram1.timing_status(cycle - 1, s_apb_prdata[3]);
`endif
      end
    end
  end

  function automatic void models_timing_apply(longint access);
    int ref_ctrl;
    int refi;
    int refi2;
    ref_ctrl = timing_shadow[`LH_REG_REF_CTRL/4];
    refi = timing_shadow[`LH_REG_T_REFI/4] * 8;
    refi2 = timing_shadow[`LH_REG_T_REFI2/4] * 8;
    for (int w = TIMING_FIRST; w <= TIMING_LAST; w++) timing_active[w] = timing_shadow[w];
    dram0.timing_apply(access, ref_ctrl[0], ref_ctrl[1], ref_ctrl[7:4], ref_ctrl[11:8], refi, refi2);
`ifndef LH_REDUCED
    dram1.timing_apply(access, ref_ctrl[0], ref_ctrl[1], ref_ctrl[7:4], ref_ctrl[11:8], refi, refi2);
`endif
  endfunction

  // configuration sequences in C queue their writes here
  import "DPI-C" context function void tb_lh_top_configure(input int fgr, input int sb_en, input int refi,
                                                   input int refi2, input int enable);
  import "DPI-C" context function void tb_lh_top_enable();
  export "DPI-C" function apb_write;

  int apb_address_queue[$];
  int apb_data_queue[$];

  function automatic void apb_write(int addr, int data);
    apb_address_queue.push_back(addr);
    apb_data_queue.push_back(data);
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

`ifndef LH_GATE
  // The reset flops of lh_top hold a random value until the first edge, and
  // the bound checkers take their output as the unit's reset, so they start
  // low as they would be after one edge with rst_n low. The netlist's own
  // start from X is the gate-level reset test's job.
  for (genvar p = 0; p < 4; p++) begin : g_reset_port
    initial dut.g_port[p].axi_rst_n_reg = 1'b0;
    for (genvar l = 0; l < 2; l++) begin : g_reset_lane
      initial dut.g_port[p].g_lane[l].map_rst_n_reg = 1'b0;
    end
  end
  for (genvar s = 0; s < SUBCH; s++) begin : g_reset_sub
    initial dut.g_sub[s].subch_rst_n_reg = 1'b0;
  end
  initial dut.csr_rst_n_reg = 1'b0;
`endif

  // watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d in mode %s, waiting for %s", cycle, mode, waiting_for);
      report_state();
      $fatal(1, "watchdog");
    end
  end

  // agents sample at the rising edge and drive at the falling edge
  // The block registers rst_n, so its outputs may still change at the first
  // edge that samples rst_n low and are in reset from the edge after it.
  always @(posedge clk) begin
    if (checking)
      foreach (agents[p]) begin
        agents[p].now = cycle;
        if (rst_n) agents[p].sample();
        else if (reset_cycles > RESET_LATENCY && axi_ready_or_valid(p)) agents[p].fail("ready or valid during reset");
      end
    if (!rst_n) begin
      checking <= 1'b1;
      reset_cycles <= reset_cycles + 1;
    end else begin
      reset_cycles <= 0;
    end
  end

  always @(negedge clk) begin
    foreach (agents[p]) if (agents[p] != null && rst_n) agents[p].drive();
  end

  function automatic bit axi_ready_or_valid(int p);
    case (p)
      0: return axi0.awready | axi0.wready | axi0.arready | axi0.bvalid | axi0.rvalid;
      1: return axi1.awready | axi1.wready | axi1.arready | axi1.bvalid | axi1.rvalid;
      2: return axi2.awready | axi2.wready | axi2.arready | axi2.bvalid | axi2.rvalid;
      default: return axi3.awready | axi3.wready | axi3.arready | axi3.bvalid | axi3.rvalid;
    endcase
  endfunction

  // apb master, one transfer at a time from the falling edge
  task automatic apb_access(bit write, int addr, int data, output int read_data, output bit error);
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr[`LH_APB_ADDR_W-1:0];
    s_apb_pwdata = data;
    s_apb_pstrb = 4'hf;
    @(negedge clk);
    s_apb_penable = 1'b1;
    waiting_for = $sformatf("PREADY of the APB access to %h", addr);
    do @(posedge clk); while (!s_apb_pready);
    read_data = s_apb_prdata;
    error = s_apb_pslverr;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  // A reset of 16 cycles with an APB read in its access phase at the first edge
  // that samples rst_n high, and an AR queued in the same cycle. The block takes
  // the read one edge later than an access outside reset, so PREADY is first
  // sampled high at the third edge from release.
  task automatic reset_with_read(int addr, int port, axi_burst first_read, output int read_data,
                                 output bit error);
    int edges;
    rst_n = 1'b0;
    repeat (15) @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = addr[`LH_APB_ADDR_W-1:0];
    s_apb_pstrb = 4'h0;
    @(negedge clk);
    rst_n = 1'b1;
    s_apb_penable = 1'b1;
    agents[port].queue_burst(first_read);
    waiting_for = $sformatf("PREADY of the APB read of %h at the release of reset", addr);
    edges = 0;
    do begin
      @(posedge clk);
      edges++;
    end while (!s_apb_pready);
    read_data = s_apb_prdata;
    error = s_apb_pslverr;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    if (edges != RESET_LATENCY + 2) begin
      errors++;
      $display("ERROR APB read at the release of reset: PREADY at edge %0d, expected %0d", edges,
               RESET_LATENCY + 2);
    end
  endtask

  task automatic apb_run_queue();
    int read_data;
    bit error;
    while (apb_address_queue.size() > 0) begin
      int addr;
      int data;
      addr = apb_address_queue.pop_front();
      data = apb_data_queue.pop_front();
      apb_access(1'b1, addr, data, read_data, error);
      if (error) begin
        errors++;
        $display("ERROR APB write %h = %h: PSLVERR", addr, data);
      end
    end
  endtask

  task automatic apb_read(int addr, output int data);
    bit error;
    apb_access(1'b0, addr, 0, data, error);
  endtask

  function automatic void models_config(bit fgr, bit sb_en, int refi_cycles, int refi2_cycles);
    dram0.set_refresh(fgr, sb_en, 4, 4, refi_cycles * 8, refi2_cycles * 8);
    dram0.set_unwritten(UNWRITTEN_ZERO);
`ifndef LH_REDUCED
    dram1.set_refresh(fgr, sb_en, 4, 4, refi_cycles * 8, refi2_cycles * 8);
    dram1.set_unwritten(UNWRITTEN_ZERO);
`endif
  endfunction

  function automatic int model_violations();
    int total;
    total = dram0.violation_total();
`ifndef LH_REDUCED
    total += dram1.violation_total();
`endif
    return total;
  endfunction

  function automatic void report_state();
    foreach (agents[p]) begin
      $display("port %0d: %0d reads and %0d writes done, idle %0d, %0d errors", p,
               agents[p].reads_done, agents[p].writes_done, agents[p].idle(), agents[p].errors);
      $display("port %0d: AW %0d queued %0d presented, W %0d bursts, B %0d, AR %0d queued %0d presented, R %0d",
               p, agents[p].write_queue.size(), agents[p].aw_current != null,
               agents[p].write_data_queue.size(), agents[p].write_response_queue.size(),
               agents[p].read_queue.size(), agents[p].ar_current != null,
               agents[p].reads_outstanding);
      foreach (agents[p].reads_out[id])
        if (agents[p].reads_out[id].size() > 0)
          $display("port %0d: id %0d oldest read %h len %0d size %0d kind %0d, %0d beats back, AR at %0d",
                   p, id, agents[p].reads_out[id][0].address, agents[p].reads_out[id][0].length,
                   agents[p].reads_out[id][0].size, agents[p].reads_out[id][0].kind,
                   agents[p].reads_out[id][0].beats_done, agents[p].reads_out[id][0].start_time);
      if (agents[p].write_response_queue.size() > 0)
        $display("port %0d: oldest write %h len %0d size %0d kind %0d, %0d beats sent, AW at %0d", p,
                 agents[p].write_response_queue[0].address, agents[p].write_response_queue[0].length,
                 agents[p].write_response_queue[0].size, agents[p].write_response_queue[0].kind,
                 agents[p].write_response_queue[0].beats_done,
                 agents[p].write_response_queue[0].start_time);
    end
    dram0.report();
`ifndef LH_REDUCED
    dram1.report();
`endif
  endfunction

  // +map_col_low=N runs a mode at another COL_LOW, programmed before the ports open
  task automatic map_col_low();
    int col_low;
    int map_cfg;
    int status;
    if (!$value$plusargs("map_col_low=%d", col_low)) return;
    map_cfg = (REDUCED ? 16 : 16 | MAP_CFG_TWO_RANKS) | (col_low << MAP_CFG_COL_LOW_SHIFT);
    apb_write(`LH_REG_MAP_CFG, map_cfg);
    apb_write(`LH_REG_APPLY, 1);
    apb_run_queue();
    do apb_read(`LH_REG_STATUS, status); while (status[2]);
    if (status[4]) begin
      errors++;
      $display("ERROR map apply of COL_LOW %0d refused", col_low);
    end
    lh_map_dpi_set_cfg(REDUCED, map_cfg, 0, 0, 0, 0);
    $display("map: COL_LOW %0d", col_low);
  endtask

  // reset, configure and open the ports
  task automatic bring_up(bit fgr, bit sb_en, int refi, int refi2);
    models_config(fgr, sb_en, refi, refi2);
    foreach (agents[p]) begin
      agents[p].reset_port();
      agents[p].ports_open = 1'b0;
    end
    lh_mem_reset();
    rst_n = 1'b0;
    repeat (20) @(negedge clk);
    rst_n = 1'b1;
    tb_lh_top_configure(fgr, sb_en, refi, refi2, 0);
    apb_run_queue();
    waiting_for = "PHY init done";
    while (!(phy_init_done[0] && phy_init_done[1])) @(negedge clk);
    map_col_low();
    tb_lh_top_enable();
    // ENABLE takes effect in the access cycle, a cycle before PREADY, so the ports open first
    foreach (agents[p]) agents[p].ports_open = 1'b1;
    apb_run_queue();
  endtask

  task automatic wait_idle(longint limit);
    longint start;
    start = cycle;
    waiting_for = $sformatf("every port idle, from cycle %0d", start);
    while (!(agents[0].idle() && agents[1].idle() && agents[2].idle() && agents[3].idle())) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        errors++;
        $display("ERROR traffic did not drain within %0d cycles", limit);
        report_state();
        return;
      end
    end
  endtask

  // capacity of the model's map, which follows the map that a test applies
  function automatic longint capacity_lines();
    return lh_map_dpi_capacity();
  endfunction

  function automatic axi_burst make_burst(bit is_write, int id, longint address, int length,
                                          int size, int kind, int qos);
    axi_burst burst;
    burst = new();
    burst.is_write = is_write;
    burst.id = id;
    burst.address = address;
    burst.length = length;
    burst.size = size;
    burst.kind = kind;
    burst.qos = qos;
    burst.beats_done = 0;
    burst.start_time = -1;
    burst.done = 1'b0;
    return burst;
  endfunction

  // a random burst inside lines [base, base + span)
  function automatic axi_burst random_burst(bit is_write, longint base, longint span, int qos);
    int size;
    int length;
    int kind;
    longint address;
    axi_burst burst;
    size = ($urandom % 4 == 0) ? $urandom % 7 : 6;
    kind = $urandom % 3;
    length = (kind == `LH_BURST_WRAP) ? (2 << ($urandom % 4)) : 1 + $urandom % 8;
    if (kind == `LH_BURST_INCR && $urandom % 16 == 0) length = 1 + $urandom % 64;
    address = (base + $urandom % span) * 64 + ($urandom % 64);
    burst = make_burst(is_write, $urandom % 4, address, length, size, kind, qos);
    return burst;
  endfunction

  function automatic void queue(int port, axi_burst burst);
    agents[port].queue_burst(burst);
    if (burst.is_write && $urandom % 4 == 0) begin
      // partial strobes over some beats
      foreach (burst.beat_strb[n]) burst.beat_strb[n] &= {$urandom, $urandom};
      burst.build_lines(agents[port].capacity);
    end
  endfunction

  function automatic void set_backpressure(int gap, int ready);
    foreach (agents[p]) begin
      agents[p].aw_gap_percent = gap;
      agents[p].w_gap_percent = gap;
      agents[p].ar_gap_percent = gap;
      agents[p].b_ready_percent = ready;
      agents[p].r_ready_percent = ready;
    end
  endfunction

  // a failed device on the whole row of a line: one bad symbol per codeword, so reads are corrected
  function automatic void fail_device_row(longint line, int device);
    int sub;
    int addr;
    int decerr;
    int row;
    lh_map_dpi_decode(line, sub, addr, decerr);
    row = (addr >> 7) & 16'hffff;
    if (sub == 0)
      dram0.fail_device(device, 1'b1, 4'h0, addr >> 30, (addr >> 27) & 7, (addr >> 25) & 3, row, row);
`ifndef LH_REDUCED
    else
      dram1.fail_device(device, 1'b1, 4'h0, addr >> 30, (addr >> 27) & 7, (addr >> 25) & 3, row, row);
`endif
  endfunction

  // stored bit errors in two devices of one codeword through the default map
  function automatic void poison_line(longint line, int first_device, int second_device);
    int sub;
    int addr;
    int decerr;
    bit [639:0] mask;
    lh_map_dpi_decode(line, sub, addr, decerr);
    mask = '0;
    for (int k = 0; k < 8; k++) begin
      mask[2*k*40+first_device*4] = 1'b1;
      mask[2*k*40+second_device*4+1] = 1'b1;
    end
    if (first_device != second_device && lh_ecc_check(mask) != 2)
      $display("note: error pattern is not detected as uncorrectable");
    if (sub == 0)
      dram0.flip_bits(addr >> 30, (addr >> 27) & 7, (addr >> 25) & 3, (addr >> 7) & 16'hffff,
                      addr & 7'h7f, mask);
`ifndef LH_REDUCED
    else
      dram1.flip_bits(addr >> 30, (addr >> 27) & 7, (addr >> 25) & 3, (addr >> 7) & 16'hffff,
                      addr & 7'h7f, mask);
`endif
    lh_mem_poison(line, 1);
  endfunction


  // make target of a mode in this build
  function automatic string test_name(string name);
    return {REDUCED ? "top_reduced_" : "top_", name};
  endfunction

  // direct register write from a test
  task automatic apb_set(int addr, int data);
    apb_write(addr, data);
    apb_run_queue();
  endtask

  // every queue and port empty, so every WR has reached the DRAM
  task automatic wait_quiescent(longint limit);
    int status;
    longint start;
    start = cycle;
    do begin
      apb_read(`LH_REG_STATUS, status);
      waiting_for = $sformatf("STATUS.QUIESCENT, from cycle %0d", start);
      if (cycle - start > limit) begin
        errors++;
        $display("ERROR STATUS.QUIESCENT not seen within %0d cycles", limit);
        return;
      end
    end while (!status[6]);
  endtask

  // the DRAM model holds the coded line at the location that the default map gives
  task automatic wait_stored(longint line, bit [511:0] data, longint limit);
    int sub;
    int addr;
    int decerr;
    bit found;
    bit [639:0] coded;
    burst_t stored;
    longint start;
    lh_map_dpi_decode(line, sub, addr, decerr);
    lh_ecc_encode(data, coded);
    start = cycle;
    forever begin
      if (sub == 0)
        found = dram0.peek(addr >> 30, (addr >> 27) & 7, (addr >> 25) & 3, (addr >> 7) & 16'hffff,
                           addr & 7'h7f, stored);
`ifndef LH_REDUCED
      else
        found = dram1.peek(addr >> 30, (addr >> 27) & 7, (addr >> 25) & 3, (addr >> 7) & 16'hffff,
                           addr & 7'h7f, stored);
`endif
      if (found && stored == coded) return;
      if (cycle - start > limit) begin
        errors++;
        $display("ERROR line %h: its WR is not in the DRAM model at subchannel %0d address %h", line,
                 sub, addr);
        return;
      end
      @(negedge clk);
    end
  endtask

  // line address of a DRAM location in rank 0, through the model's map
  function automatic longint line_at(int sub, int bg, int bank, int row, int col);
    return lh_map_dpi_encode(REDUCED ? 0 : sub, ((REDUCED ? bg & 1 : bg & 7) << 27) | ((bank & 3) << 25) |
                                                    ((row & 16'hffff) << 7) | (col & 7'h7f));
  endfunction

  function automatic axi_burst line_burst(bit is_write, int id, longint line, int qos);
    return make_burst(is_write, id, line * 64, 1, 6, `LH_BURST_INCR, qos);
  endfunction

  task automatic wait_done(axi_burst burst, longint limit, string what);
    longint start;
    start = cycle;
    waiting_for = $sformatf("%s, from cycle %0d", what, start);
    while (!burst.done) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        errors++;
        $display("ERROR %s not complete within %0d cycles", what, limit);
        report_state();
        return;
      end
    end
  endtask

  // full-line write of fresh data, returned once its B is in
  task automatic write_line(int port, int id, longint line, output bit [511:0] data);
    axi_burst burst;
    burst = line_burst(1'b1, id, line, 0);
    agents[port].queue_burst(burst);
    data = burst.line_data[0];
    wait_done(burst, 5000, "line write");
  endtask

  // background streams that keep a port's queue topped up until background_on falls
  bit background_on;

  task automatic stream(int port, bit is_write, int bg_low, int bg_count, int depth, int qos);
    int n;
    n = 0;
    while (background_on) begin
      while (agents[port].read_queue.size() + agents[port].write_queue.size() < depth) begin
        longint line;
        int bg;
        bg = REDUCED ? 1 : bg_low + n % bg_count;
        line = line_at(n % 2, bg, (n / 2) % 4, 200 + port * 64 + (n / 64) % 64, n % 128);
        queue_demand(port, line_burst(is_write, port + 8, line, qos));
        n++;
      end
      @(negedge clk);
    end
  endtask

  task automatic stop_background(longint limit);
    background_on = 1'b0;
    @(negedge clk);
    foreach (agents[p]) begin
      agents[p].write_queue.delete();
      agents[p].read_queue.delete();
    end
    wait_idle(limit);
  endtask

`include "tb_lh_top_rh.sv"
`include "tb_lh_top_ecc.sv"
`include "tb_lh_top_pm.sv"
  // LH_GATE drops the modes that read internal rtl signals, which a netlist does not have
`ifndef LH_GATE
`include "tb_lh_top_idle.sv"
`include "tb_lh_top_attack.sv"
`endif
`include "tb_lh_top_benign.sv"
`include "tb_lh_top_apply.sv"
`include "tb_lh_top_refset.sv"
`include "tb_lh_top_refbound.sv"
`include "tb_lh_top_sbmit.sv"

  // random traffic, also the lead-in of the reset and idle modes
  task automatic run_random(int bursts);
    set_backpressure(20, 70);
    for (int i = 0; i < bursts; i++) begin
      for (int p = 0; p < 4; p++) begin
        bit is_write;
        is_write = ($urandom % 2 == 0);
        // a small shared region gives same-line traffic from every port
        if ($urandom % 2 == 0) queue(p, random_burst(is_write, 0, 32, $urandom % 16));
        else queue(p, random_burst(is_write, 4096 + p * 1024, 1024, $urandom % 16));
      end
      if (i % 16 == 15) wait_idle(20000);
    end
    wait_idle(20000);
    set_backpressure(0, 100);
  endtask

  // refresh commands on either subchannel while the bandwidth window is open
  bit refresh_counting;
  longint refresh_count;

  always @(posedge clk)
    if (refresh_counting && rst_n)
      for (int s = 0; s < SUBCH; s++)
        if (phy_cmd0[s][3:0] == `LH_OP_REFAB || phy_cmd0[s][3:0] == `LH_OP_REFSB) refresh_count++;

  // ACT and column commands in the same window, from both command slots
  longint act_count;
  longint cas_count;

  function automatic bit is_column_op(logic [3:0] op);
    return op == `LH_OP_RD || op == `LH_OP_RDA || op == `LH_OP_WR || op == `LH_OP_WRA;
  endfunction

  always @(posedge clk)
    if (refresh_counting && rst_n)
      for (int s = 0; s < SUBCH; s++) begin
        if (phy_cmd0[s][3:0] == `LH_OP_ACT) act_count++;
        if (phy_cmd1[s][3:0] == `LH_OP_ACT) act_count++;
        if (is_column_op(phy_cmd0[s][3:0])) cas_count++;
        if (is_column_op(phy_cmd1[s][3:0])) cas_count++;
      end

  // one port reading its own region in 1 KiB bursts
  task automatic sequential_stream(int port);
    int n;
    n = 0;
    while (background_on) begin
      while (agents[port].read_queue.size() < 8) begin
        queue_demand(port, make_burst(1'b0, n % 8, (longint'(port) << 24) + longint'(n % 16384) * 1024, 16, 6,
                                      `LH_BURST_INCR, 0));
        n++;
      end
      @(negedge clk);
    end
  endtask

  // one port issuing random 64-byte reads and full-line writes 2:1 over the whole capacity. A
  // full queue of either kind stops the generator, so neither kind runs ahead of the other.
  task automatic random_stream(int port);
    int n;
    n = 0;
    while (background_on) begin
      while (agents[port].read_queue.size() < 16 && agents[port].write_queue.size() < 8) begin
        longint line;
        line = {$urandom, $urandom} % capacity_lines();
        queue_demand(port, make_burst((n % 3) == 2, n % 8, line * 64, 1, 6, `LH_BURST_INCR, 0));
        n++;
      end
      @(negedge clk);
    end
  endtask


`include "tb_lh_top_traffic.sv"
`include "tb_lh_top_rate.sv"

  // every mode runs as a method of its family's class, so that each is compiled on its own
  initial begin
    int refi;
    int refi2;
    traffic_modes traffic;
    rate_modes rate;
    ecc_modes ecc;
    pm_modes pm;
    benign_modes benign;
    apply_modes apply;
    refset_modes refset;
    refbound_modes refbound;
    sbmit_modes sbmit;
`ifndef LH_GATE
    rh_modes rh;
    rh_fault_modes rh_fault;
    idle_modes idle;
    attack_modes attack;
`endif
    errors = 0;
    cycle = 0;
    checking = 1'b0;
    reset_cycles = 0;
    watchdog = 400000;
    rst_n = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    if (!$value$plusargs("mode=%s", mode)) mode = "smoke";
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($urandom(17));
    lh_map_dpi_set_cfg(REDUCED, (REDUCED ? 16 : 16 | MAP_CFG_TWO_RANKS) | (MAP_COL_LOW_RESET << MAP_CFG_COL_LOW_SHIFT),
                       0, 0, 0, 0);
    agents[0] = new(axi0, 0);
    agents[1] = new(axi1, 1);
    agents[2] = new(axi2, 2);
    agents[3] = new(axi3, 3);
    foreach (agents[p]) begin
      agents[p].capacity = capacity_lines();
      agents[p].reset_port();
    end
    traffic = new();
    rate = new();
    ecc = new();
    pm = new();
    benign = new();
    apply = new();
    refset = new();
    refbound = new();
    sbmit = new();
`ifndef LH_GATE
    rh = new();
    rh_fault = new();
    idle = new();
    attack = new();
`endif

    refi = T_REFI_RESET;
    refi2 = T_REFI2_RESET;
    // short same-bank intervals, just above the 302 cycles (T_PDX + 4 T_SB) that the interval rule
    // takes at the reset timing
    if (mode == "refresh" || mode == "pm_refresh") refi2 = 320;
    bring_up(1, 1, refi, refi2);

    case (mode)
      "smoke": traffic.run_smoke();
      "random": run_random(64);
      "decerr": traffic.run_decerr();
      "ue": traffic.run_ue();
      "reset": traffic.run_reset();
`ifndef LH_GATE
      "gated_insert": traffic.run_gated_insert(16);
`endif
      "phy_err": traffic.run_phy_err();
      "scrub": traffic.run_scrub();
      "seq_bw": traffic.run_bandwidth_target(1'b1, "seq_bw", 90.0);
      // the requirements set no bandwidth target for the reduced build
      "rand_bw": traffic.run_bandwidth_target(1'b0, "rand_bw", REDUCED ? -1.0 : 65.0);
      "refresh": traffic.run_refresh();
      "qos_starve": traffic.run_qos_starve(2000);
      "same_id_line": traffic.run_same_id_line();
      "partial_urgent": traffic.run_partial_urgent(600, 4096);
      // floor from the age cap: PORT_CAP.WR lines per subchannel every AGE_CAP + 200 cycles
      "single_writer":
      traffic.run_single_writer(20000, 100.0 * 16 * SUBCH * 64 / ((256 + 200) * (REDUCED ? 64 : 128)));
      "merge_chain": traffic.run_merge_chain(500);
      "merge_ue": traffic.run_merge_ue(3000);
      "one_port_rate": rate.run_one_port_rate(8 * T_REFI_RESET);
`ifndef LH_GATE
      "rh_single": rh.run_rh_single();
      "rh_double": rh.run_rh_double();
      "rh_many": rh.run_rh_many();
      "rh_rotate": rh.run_rh_rotate();
      "rh_heavy_exit": rh.run_rh_heavy_exit();
      "rh_back_to_back": rh.run_rh_back_to_back(4);
      "rh_back_to_back_trc3": rh.run_rh_back_to_back(3);
      "rh_map_apply": rh.run_rh_map_apply();
      "rh_thresholds": rh.run_rh_thresholds();
      "rh_refresh_bound": rh.run_rh_refresh_bound();
      "rh_radius2": rh.run_rh_radius2();
      "rh_benign": benign.run_rh_benign();
      "rh_benign_bw": rh.run_rh_benign_bandwidth(1'b0, 80.0);
      "rh_benign_bw_seq": attack.run_rh_attack_bandwidth(mode, 1'b1, 1'b0, 80.0, 1'b1, 64);
      "rh_escape": rh.run_rh_escape();
      "rh_attack_bw": attack.run_rh_attack_bandwidth(mode, 1'b0, 1'b0, 80.0);
      "rh_attack_bw_seq": attack.run_rh_attack_bandwidth(mode, 1'b1, 1'b0, 80.0);
      "rh_attack_bw_write": attack.run_rh_attack_bandwidth(mode, 1'b0, 1'b1, 80.0);
`endif
      "rh_benign_acts_seq", "rh_benign_acts_random", "rh_benign_acts_zipf", "rh_benign_acts_seqbw":
      benign.run_rh_benign_acts(mode.substr(15, mode.len() - 1));
      "ecc_fail_stuck": ecc.run_ecc_fail(FAULT_STUCK);
      "ecc_fail_random": ecc.run_ecc_fail(FAULT_RANDOM);
      "ecc_fail_bits": ecc.run_ecc_fail(FAULT_BIT);
      "ecc_mark_register": ecc.run_ecc_mark_register();
      "ecc_mark_traffic": ecc.run_ecc_mark_traffic();
      "ecc_mark_auto": ecc.run_ecc_mark_auto();
      "ecc_erasure_plus": ecc.run_ecc_erasure_plus();
      "ecc_counters": ecc.run_ecc_counters();
      "ecc_log": ecc.run_ecc_log();
      "ecc_scrub_repair": ecc.run_ecc_scrub_repair();
      "ecc_scrub_race": ecc.run_ecc_scrub_race();
      "ecc_scrub_drop": ecc.run_ecc_scrub_drop();
      "ecc_scrub_reset": ecc.run_ecc_scrub_reset();
`ifndef LH_GATE
      "rh_fail_closed": rh_fault.run_rh_fail_closed();
      "rh_cfg_parity": rh_fault.run_rh_cfg_parity();
      "rh_word_parity": rh_fault.run_rh_word_parity();
      "rh_meter": rh_fault.run_rh_meter();
      "rh_telemetry": rh_fault.run_rh_telemetry();
`endif
      "pm_pd_traffic": pm.run_pm_pd_traffic();
      "pm_sr_traffic": pm.run_pm_sr_traffic();
      "pm_refresh": pm.run_pm_refresh();
      "pm_tracker": pm.run_pm_tracker();
      "pm_attack": pm.run_pm_attack();
      "pm_reset": pm.run_pm_reset();
      "pm_counters": pm.run_pm_counters();
      "pm_idle_regs": pm.run_pm_idle_regs(200000, 95.0);
      "livelock_idle": apply.run_livelock_idle();
      "livelock_timing": apply.run_livelock_timing();
      "wl_apply": apply.run_wl_apply();
      "ref_apply_mode": apply.run_ref_apply_mode();
      "ref_apply_balance": apply.run_ref_apply_balance();
      "temp_rate_skew": apply.run_temp_rate_skew();
      "ref_set_short": refset.run_ref_set_short();
      "ref_set_reset": refset.run_ref_set_reset();
      "ref_set_leave": refset.run_ref_set_leave();
      "ref_bound_ab": refbound.run_ref_bound_ab();
      "ref_bound_sb": refbound.run_ref_bound_sb();
      "sbmit": sbmit.run_sbmit();
`ifndef LH_GATE
      "pm_idle": idle.run_pm_idle();
`endif
      default: begin
        errors++;
        $display("ERROR unknown mode %s", mode);
      end
    endcase

    repeat (50) @(negedge clk);
    dram0.refresh_finish();
`ifndef LH_REDUCED
    dram1.refresh_finish();
`endif
    foreach (agents[p]) begin
      errors += agents[p].errors;
      if (!agents[p].idle()) begin
        errors++;
        $display("ERROR port %0d not idle at the end", p);
      end
    end
    if (model_violations() != 0) begin
      errors += model_violations();
      report_state();
    end
    foreach (agents[p])
      $display("port %0d: %0d reads, %0d writes, %0d SLVERR, %0d DECERR", p, agents[p].reads_done,
               agents[p].writes_done, agents[p].slverr_count, agents[p].decerr_count);
    $display("mode %s: %0d cycles, %0d errors", mode, cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
