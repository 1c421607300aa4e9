`timescale 1ns / 1ps
`include "lh_defs.vh"

module tb_lh_gate_reset;

  localparam RESET_CYCLES = 32;
  localparam CHECK_CYCLES = 256;
  localparam PORTS = 4;
`ifdef LH_REDUCED
  localparam SUBCH = 1;
`else
  localparam SUBCH = 2;
`endif

  reg                    clk;
  reg                    rst_n;

  // inputs idle and known from time zero
  wire [            7:0] zero_id = 8'd0;
  wire [           39:0] zero_addr = 40'd0;
  wire [          511:0] zero_line = 512'd0;
  wire [           63:0] zero_strb = 64'd0;
  wire [`LH_BURST_W-1:0] zero_burst = {`LH_BURST_W{1'b0}};

  wire                   irq;
  wire [      PORTS-1:0] awready;
  wire [      PORTS-1:0] wready;
  wire [      PORTS-1:0] bvalid;
  wire [      PORTS-1:0] arready;
  wire [      PORTS-1:0] rvalid;
  wire [  `LH_CMD_W-1:0] phy0_cmd0;
  wire [  `LH_CMD_W-1:0] phy0_cmd1;
`ifdef LH_REDUCED
  wire [`LH_CMD_W-1:0] phy1_cmd0 = {`LH_CMD_W{1'b0}};
  wire [`LH_CMD_W-1:0] phy1_cmd1 = {`LH_CMD_W{1'b0}};
`else
  wire [`LH_CMD_W-1:0] phy1_cmd0;
  wire [`LH_CMD_W-1:0] phy1_cmd1;
`endif
  wire [SUBCH-1:0] wdata_valid;
  wire             pready;
  wire             pslverr;

  lh_top dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cg_test_en        (1'b0),
      .temp_rate         (2'd0),
      .irq               (irq),
      .s_axi0_awid       (zero_id),
      .s_axi0_awaddr     (zero_addr),
      .s_axi0_awlen      (8'd0),
      .s_axi0_awsize     (3'd6),
      .s_axi0_awburst    (2'd1),
      .s_axi0_awlock     (1'b0),
      .s_axi0_awcache    (4'd0),
      .s_axi0_awprot     (3'd0),
      .s_axi0_awqos      (4'd0),
      .s_axi0_awvalid    (1'b0),
      .s_axi0_awready    (awready[0]),
      .s_axi0_wdata      (zero_line),
      .s_axi0_wstrb      (zero_strb),
      .s_axi0_wlast      (1'b0),
      .s_axi0_wvalid     (1'b0),
      .s_axi0_wready     (wready[0]),
      .s_axi0_bid        (),
      .s_axi0_bresp      (),
      .s_axi0_bvalid     (bvalid[0]),
      .s_axi0_bready     (1'b1),
      .s_axi0_arid       (zero_id),
      .s_axi0_araddr     (zero_addr),
      .s_axi0_arlen      (8'd0),
      .s_axi0_arsize     (3'd6),
      .s_axi0_arburst    (2'd1),
      .s_axi0_arlock     (1'b0),
      .s_axi0_arcache    (4'd0),
      .s_axi0_arprot     (3'd0),
      .s_axi0_arqos      (4'd0),
      .s_axi0_arvalid    (1'b0),
      .s_axi0_arready    (arready[0]),
      .s_axi0_rid        (),
      .s_axi0_rdata      (),
      .s_axi0_rresp      (),
      .s_axi0_rlast      (),
      .s_axi0_rvalid     (rvalid[0]),
      .s_axi0_rready     (1'b1),
      .s_axi1_awid       (zero_id),
      .s_axi1_awaddr     (zero_addr),
      .s_axi1_awlen      (8'd0),
      .s_axi1_awsize     (3'd6),
      .s_axi1_awburst    (2'd1),
      .s_axi1_awlock     (1'b0),
      .s_axi1_awcache    (4'd0),
      .s_axi1_awprot     (3'd0),
      .s_axi1_awqos      (4'd0),
      .s_axi1_awvalid    (1'b0),
      .s_axi1_awready    (awready[1]),
      .s_axi1_wdata      (zero_line),
      .s_axi1_wstrb      (zero_strb),
      .s_axi1_wlast      (1'b0),
      .s_axi1_wvalid     (1'b0),
      .s_axi1_wready     (wready[1]),
      .s_axi1_bid        (),
      .s_axi1_bresp      (),
      .s_axi1_bvalid     (bvalid[1]),
      .s_axi1_bready     (1'b1),
      .s_axi1_arid       (zero_id),
      .s_axi1_araddr     (zero_addr),
      .s_axi1_arlen      (8'd0),
      .s_axi1_arsize     (3'd6),
      .s_axi1_arburst    (2'd1),
      .s_axi1_arlock     (1'b0),
      .s_axi1_arcache    (4'd0),
      .s_axi1_arprot     (3'd0),
      .s_axi1_arqos      (4'd0),
      .s_axi1_arvalid    (1'b0),
      .s_axi1_arready    (arready[1]),
      .s_axi1_rid        (),
      .s_axi1_rdata      (),
      .s_axi1_rresp      (),
      .s_axi1_rlast      (),
      .s_axi1_rvalid     (rvalid[1]),
      .s_axi1_rready     (1'b1),
      .s_axi2_awid       (zero_id),
      .s_axi2_awaddr     (zero_addr),
      .s_axi2_awlen      (8'd0),
      .s_axi2_awsize     (3'd6),
      .s_axi2_awburst    (2'd1),
      .s_axi2_awlock     (1'b0),
      .s_axi2_awcache    (4'd0),
      .s_axi2_awprot     (3'd0),
      .s_axi2_awqos      (4'd0),
      .s_axi2_awvalid    (1'b0),
      .s_axi2_awready    (awready[2]),
      .s_axi2_wdata      (zero_line),
      .s_axi2_wstrb      (zero_strb),
      .s_axi2_wlast      (1'b0),
      .s_axi2_wvalid     (1'b0),
      .s_axi2_wready     (wready[2]),
      .s_axi2_bid        (),
      .s_axi2_bresp      (),
      .s_axi2_bvalid     (bvalid[2]),
      .s_axi2_bready     (1'b1),
      .s_axi2_arid       (zero_id),
      .s_axi2_araddr     (zero_addr),
      .s_axi2_arlen      (8'd0),
      .s_axi2_arsize     (3'd6),
      .s_axi2_arburst    (2'd1),
      .s_axi2_arlock     (1'b0),
      .s_axi2_arcache    (4'd0),
      .s_axi2_arprot     (3'd0),
      .s_axi2_arqos      (4'd0),
      .s_axi2_arvalid    (1'b0),
      .s_axi2_arready    (arready[2]),
      .s_axi2_rid        (),
      .s_axi2_rdata      (),
      .s_axi2_rresp      (),
      .s_axi2_rlast      (),
      .s_axi2_rvalid     (rvalid[2]),
      .s_axi2_rready     (1'b1),
      .s_axi3_awid       (zero_id),
      .s_axi3_awaddr     (zero_addr),
      .s_axi3_awlen      (8'd0),
      .s_axi3_awsize     (3'd6),
      .s_axi3_awburst    (2'd1),
      .s_axi3_awlock     (1'b0),
      .s_axi3_awcache    (4'd0),
      .s_axi3_awprot     (3'd0),
      .s_axi3_awqos      (4'd0),
      .s_axi3_awvalid    (1'b0),
      .s_axi3_awready    (awready[3]),
      .s_axi3_wdata      (zero_line),
      .s_axi3_wstrb      (zero_strb),
      .s_axi3_wlast      (1'b0),
      .s_axi3_wvalid     (1'b0),
      .s_axi3_wready     (wready[3]),
      .s_axi3_bid        (),
      .s_axi3_bresp      (),
      .s_axi3_bvalid     (bvalid[3]),
      .s_axi3_bready     (1'b1),
      .s_axi3_arid       (zero_id),
      .s_axi3_araddr     (zero_addr),
      .s_axi3_arlen      (8'd0),
      .s_axi3_arsize     (3'd6),
      .s_axi3_arburst    (2'd1),
      .s_axi3_arlock     (1'b0),
      .s_axi3_arcache    (4'd0),
      .s_axi3_arprot     (3'd0),
      .s_axi3_arqos      (4'd0),
      .s_axi3_arvalid    (1'b0),
      .s_axi3_arready    (arready[3]),
      .s_axi3_rid        (),
      .s_axi3_rdata      (),
      .s_axi3_rresp      (),
      .s_axi3_rlast      (),
      .s_axi3_rvalid     (rvalid[3]),
      .s_axi3_rready     (1'b1),
      .m_phy0_cmd0       (phy0_cmd0),
      .m_phy0_cmd1       (phy0_cmd1),
      .m_phy0_wdata_valid(wdata_valid[0]),
      .m_phy0_wdata      (),
      .m_phy0_rdata_valid(1'b0),
      .m_phy0_rdata      (zero_burst),
      .m_phy0_init_done  (1'b1),
`ifndef LH_REDUCED
      .m_phy1_cmd0       (phy1_cmd0),
      .m_phy1_cmd1       (phy1_cmd1),
      .m_phy1_wdata_valid(wdata_valid[1]),
      .m_phy1_wdata      (),
      .m_phy1_rdata_valid(1'b0),
      .m_phy1_rdata      (zero_burst),
      .m_phy1_init_done  (1'b1),
`endif
      .s_apb_psel        (1'b0),
      .s_apb_penable     (1'b0),
      .s_apb_pwrite      (1'b0),
      .s_apb_paddr       ({`LH_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata      (32'd0),
      .s_apb_pstrb       (4'd0),
      .s_apb_pprot       (3'd0),
      .s_apb_prdata      (),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr)
  );

  // control outputs: every valid, ready, command word and the interrupt
  wire [PORTS*5+SUBCH+4*`LH_CMD_W+3-1:0] control = {
    irq,
    pready,
    pslverr,
    awready,
    wready,
    bvalid,
    arready,
    rvalid,
    wdata_valid,
    phy0_cmd0,
    phy0_cmd1,
    phy1_cmd0,
    phy1_cmd1
  };

  task report_unknown;
    integer bit_index;
    begin
      if (^irq === 1'bx) $display("unknown irq");
      if (^pready === 1'bx) $display("unknown s_apb_pready");
      if (^pslverr === 1'bx) $display("unknown s_apb_pslverr");
      for (bit_index = 0; bit_index < PORTS; bit_index = bit_index + 1) begin
        if (^awready[bit_index] === 1'bx) $display("unknown s_axi%0d_awready", bit_index);
        if (^wready[bit_index] === 1'bx) $display("unknown s_axi%0d_wready", bit_index);
        if (^bvalid[bit_index] === 1'bx) $display("unknown s_axi%0d_bvalid", bit_index);
        if (^arready[bit_index] === 1'bx) $display("unknown s_axi%0d_arready", bit_index);
        if (^rvalid[bit_index] === 1'bx) $display("unknown s_axi%0d_rvalid", bit_index);
      end
      if (^wdata_valid[0] === 1'bx) $display("unknown m_phy0_wdata_valid");
      if (SUBCH > 1 && ^wdata_valid[SUBCH-1] === 1'bx) $display("unknown m_phy1_wdata_valid");
      if (^phy0_cmd0 === 1'bx) $display("unknown m_phy0_cmd0 %b", phy0_cmd0);
      if (^phy0_cmd1 === 1'bx) $display("unknown m_phy0_cmd1 %b", phy0_cmd1);
      if (^phy1_cmd0 === 1'bx) $display("unknown m_phy1_cmd0 %b", phy1_cmd0);
      if (^phy1_cmd1 === 1'bx) $display("unknown m_phy1_cmd1 %b", phy1_cmd1);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1.5625 clk = ~clk;
  end

  wire control_active = irq | pready | pslverr | (|awready) | (|wready) | (|bvalid) | (|arready) |
      (|rvalid) | (|wdata_valid) | (|phy0_cmd0[3:0]) | (|phy0_cmd1[3:0]) | (|phy1_cmd0[3:0]) |
      (|phy1_cmd1[3:0]);

  integer cycle;
  integer unknown_cycles;
  integer commands;
  integer reset_errors;

  initial begin
    rst_n = 1'b0;
    unknown_cycles = 0;
    commands = 0;
    reset_errors = 0;

    // The reset register of each unit is known after the first edge and the
    // units are in reset after the second, so from then on every control
    // output must be known and idle.
    repeat (2) @(posedge clk);
    for (cycle = 2; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx || control_active !== 1'b0) begin
        if (reset_errors == 0) begin
          $display("reset cycle %0d: control output unknown or active", cycle);
          report_unknown;
        end
        reset_errors = reset_errors + 1;
      end
      @(posedge clk);
    end
    #0.5 rst_n = 1'b1;

    // sampled mid-cycle, after every output has settled
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        if (unknown_cycles == 0) begin
          $display("cycle %0d after reset: control output unknown", cycle);
          report_unknown;
        end
        unknown_cycles = unknown_cycles + 1;
      end
      if (phy0_cmd0[3:0] != 4'd0 || phy0_cmd1[3:0] != 4'd0) commands = commands + 1;
    end

    $display(
        "%0d reset cycles, %0d of them not idle, %0d cycles checked, %0d with an unknown control output, %0d with a command",
        RESET_CYCLES, reset_errors, CHECK_CYCLES, unknown_cycles, commands);
    if (unknown_cycles == 0 && reset_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
