`include "lh_defs.vh"

module lh_phy (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [            5:0] cfg_lat_rl,
    input  wire [            5:0] cfg_lat_wl,
    input  wire [  `LH_CMD_W-1:0] cmd0,
    input  wire [  `LH_CMD_W-1:0] cmd1,
    input  wire [   `LH_RT_W-1:0] rd_tag,
    input  wire                   enc_valid,
    input  wire [`LH_BURST_W-1:0] enc_burst,
    output wire                   m_phy_wdata_valid,
    output wire [`LH_BURST_W-1:0] m_phy_wdata,
    input  wire                   m_phy_rdata_valid,
    input  wire [`LH_BURST_W-1:0] m_phy_rdata,
    input  wire                   m_phy_init_done,
    output wire                   init_done,
    output wire                   rd_valid,
    output wire [`LH_BURST_W-1:0] rd_burst,
    output wire [   `LH_RT_W-1:0] rd_tag_out,
    output wire                   rd_phy_err,
    output wire                   rd_phy_err_late,
    output wire                   rd_block,
    output wire                   phy_err_event
);

  localparam LAT_W = 6;
  localparam SLOTS = 64;
  localparam OP_W = 4;

  // the encoder delivers a write burst three cycles after its WR, and LAT.WL is 4 to 16
  // (the apply check refuses more), so a burst waits at most MAX_WL - MIN_WL cycles
  localparam [LAT_W-1:0] MIN_WL = 6'd4;
  localparam [LAT_W-1:0] MAX_WL = 6'd16;
  localparam PEND = MAX_WL - MIN_WL;
  // a burst is written 1 to PEND - 1 slots ahead of the slot read in the same cycle, so the
  // two never share a word
  localparam DLY_W = 4;
  localparam DLY_SLOTS = 1 << DLY_W;

  // write data delay
  reg  [         DLY_W-1:0] time_reg;
  reg  [          PEND-1:0] wr_pending_reg;
  reg  [          PEND-1:0] wr_pending_next;
  wire [          PEND-1:0] wr_insert;
  wire                      wr_delay_unused;
  reg                       wdata_valid_reg;
  reg                       wdata_valid_next;
  reg  [   `LH_BURST_W-1:0] wdata_reg;
  reg  [   `LH_BURST_W-1:0] wdata_next;
  reg  [   `LH_BURST_W-1:0] hold_burst_reg;
  reg                       hold_valid_reg;
  wire                      wr_busy;
  wire [         LAT_W-1:0] wr_delay;
  wire [         DLY_W-1:0] wr_delay_short;
  wire                      wl_minimum;
  wire                      wl_five;
  wire [         DLY_W-1:0] delay_wr_addr;
  wire                      delay_rd_en;
  wire [   `LH_BURST_W-1:0] delay_rd_data;

  // phy inputs and the read commands, one cycle late
  reg                       rdata_valid_reg;
  reg  [   `LH_BURST_W-1:0] rdata_reg;
  reg                       rd_issue_reg;
  reg  [      `LH_RT_W-1:0] rd_tag_reg;
  reg  [         LAT_W-1:0] rd_lat_reg;

  // read tag pipe
  reg  [         SLOTS-1:0] tag_valid_reg;
  reg  [         SLOTS-1:0] tag_valid_next;
  reg  [SLOTS*`LH_RT_W-1:0] tag_reg;
  wire [         LAT_W-1:0] rd_slot;
  wire [         SLOTS-1:0] rd_insert;
  wire [          OP_W-1:0] cmd1_op;
  wire                      rd_issue;
  wire                      pipe_busy;
  wire                      head_valid;
  wire                      burst_missing;
  wire                      burst_unexpected;
  wire                      error_now;

  // read error recovery
  reg                       err_mode_reg;
  reg                       err_mode_next;
  reg  [         LAT_W-1:0] quiet_reg;
  reg  [         LAT_W-1:0] quiet_next;
  wire [         LAT_W-1:0] quiet_left;
  wire [         LAT_W-1:0] quiet_load;

  // read return
  reg                       phy_err_event_reg;
  reg                       init_done_reg;

  wire                      cmd_unused;

  // only the column slot matters here
  assign cmd1_op = cmd1[`LH_C_OP+:OP_W];
  assign cmd_unused = ^{cmd0, cmd1[`LH_CMD_W-1:OP_W]};
  assign rd_issue = (cmd1_op == `LH_OP_RD) || (cmd1_op == `LH_OP_RDA);

  always @(posedge clk) begin
    if (!rst_n) begin
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= m_phy_init_done;
    end
  end

  // A burst takes the WL in force when the encoder delivers it at n+3. Its bit enters the
  // pending pipe at slot WL-5 and moves down to slot 0, and its word goes to the delay slot
  // that the time reaches at n+WL-2, so nothing of the burst is left once it has been sent.
  // WL of 4 registers the encoder's burst directly and WL of 5 goes through the hold
  // register, because the ram cannot return a slot in the cycle after its write.
  assign wr_delay = cfg_lat_wl - MIN_WL;
  assign wr_delay_short = wr_delay[DLY_W-1:0];
  assign wr_delay_unused = ^wr_delay[LAT_W-1:DLY_W];
  assign wl_minimum = (cfg_lat_wl <= MIN_WL);
  assign wl_five = (cfg_lat_wl == MIN_WL + 1'b1);
  assign wr_insert = (enc_valid && !wl_minimum) ?
      ({{(PEND - 1) {1'b0}}, 1'b1} << (wr_delay_short - 1'b1)) : {PEND{1'b0}};
  assign delay_wr_addr = time_reg + wr_delay_short - 1'b1;
  assign delay_rd_en = wr_pending_reg[1];

  always @(*) begin
    wr_pending_next  = {1'b0, wr_pending_reg[PEND-1:1]} | wr_insert;
    wdata_valid_next = (wl_minimum && enc_valid) || wr_pending_reg[0];

    wdata_next = delay_rd_data;
    if (wl_minimum && enc_valid) begin
      wdata_next = enc_burst;
    end else if (hold_valid_reg) begin
      wdata_next = hold_burst_reg;
    end
  end

  // time only has to advance while a burst waits in the delay line
  assign wr_busy = enc_valid || (|wr_pending_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      time_reg       <= {DLY_W{1'b0}};
      wr_pending_reg <= {PEND{1'b0}};
    end else if (wr_busy) begin
      time_reg       <= time_reg + 1'b1;
      wr_pending_reg <= wr_pending_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wdata_valid_reg <= 1'b0;
    end else begin
      wdata_valid_reg <= wdata_valid_next;
    end
  end

  // the burst word is zero in every cycle without a burst
  always @(posedge clk) begin
    if (!rst_n || !wdata_valid_next) begin
      wdata_reg <= {`LH_BURST_W{1'b0}};
    end else begin
      wdata_reg <= wdata_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= enc_valid && wl_five;
    end
  end

  always @(posedge clk) begin
    if (enc_valid && wl_five) begin
      hold_burst_reg <= enc_burst;
    end
  end

  lh_ram_1r1w #(
      .WIDTH    (`LH_BURST_W),
      .DEPTH    (DLY_SLOTS),
      .ADDR_W   (DLY_W),
      .MASK_GRAN(`LH_BURST_W)
  ) u_wdata_delay (
      .clk    (clk),
      .wr_en  (enc_valid && !wl_minimum && !wl_five),
      .wr_addr(delay_wr_addr),
      .wr_data(enc_burst),
      .wr_mask(1'b1),
      .rd_en  (delay_rd_en),
      .rd_addr(time_reg),
      .rd_data(delay_rd_data)
  );

  assign m_phy_wdata_valid = wdata_valid_reg;
  assign m_phy_wdata = wdata_reg;

  // The read side works on the phy inputs and the read commands registered once, so it
  // runs one cycle behind the pins. Read tags enter at slot RL-1, with the RL of the RD's own
  // cycle, and reach slot 0 in the cycle the registered burst is due.
  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_valid_reg <= 1'b0;
      rd_issue_reg    <= 1'b0;
    end else begin
      rdata_valid_reg <= m_phy_rdata_valid;
      rd_issue_reg    <= rd_issue;
    end
  end

  always @(posedge clk) begin
    rdata_reg  <= m_phy_rdata;
    rd_tag_reg <= rd_tag;
    rd_lat_reg <= cfg_lat_rl;
  end

  assign rd_slot = rd_lat_reg - 1'b1;
  assign pipe_busy = rd_issue_reg || (|tag_valid_reg);

  assign rd_insert = {{(SLOTS - 1) {1'b0}}, rd_issue_reg} << rd_slot;

  always @(*) begin
    tag_valid_next = {1'b0, tag_valid_reg[SLOTS-1:1]} | rd_insert;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_reg <= {SLOTS{1'b0}};
    end else if (pipe_busy) begin
      tag_valid_reg <= tag_valid_next;
    end
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_tag
      if (g < SLOTS - 1) begin : g_shift
        always @(posedge clk) begin
          if (pipe_busy) begin
            tag_reg[g*`LH_RT_W+:`LH_RT_W] <= rd_insert[g] ?
                rd_tag_reg : tag_reg[(g+1)*`LH_RT_W+:`LH_RT_W];
          end
        end
      end else begin : g_last
        always @(posedge clk) begin
          if (pipe_busy && rd_insert[g]) begin
            tag_reg[g*`LH_RT_W+:`LH_RT_W] <= rd_tag_reg;
          end
        end
      end
    end
  endgenerate

  // read error detection
  assign head_valid = tag_valid_reg[0];
  assign burst_missing = head_valid && !rdata_valid_reg;
  assign burst_unexpected = rdata_valid_reg && !head_valid;
  assign error_now = !err_mode_reg && (burst_missing || burst_unexpected);

  // Returns are discarded until RL cycles pass after the error and after the last read. The
  // count runs down from the RL in force at each of them, and the longer wait is kept.
  assign quiet_left = (quiet_reg != {LAT_W{1'b0}}) ? quiet_reg - 1'b1 : {LAT_W{1'b0}};
  assign quiet_load = rd_issue_reg ? rd_lat_reg : cfg_lat_rl;

  always @(*) begin
    quiet_next = quiet_left;
    if ((error_now || rd_issue_reg) && (quiet_load > quiet_left)) begin
      quiet_next = quiet_load;
    end

    err_mode_next = err_mode_reg;
    if (error_now) begin
      err_mode_next = 1'b1;
    end else if (!rd_issue_reg && (quiet_reg == {LAT_W{1'b0}})) begin
      err_mode_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      err_mode_reg      <= 1'b0;
      quiet_reg         <= {LAT_W{1'b0}};
      phy_err_event_reg <= 1'b0;
    end else begin
      err_mode_reg      <= err_mode_next;
      quiet_reg         <= quiet_next;
      phy_err_event_reg <= error_now;
    end
  end

  // the read completes in the cycle of its registered burst
  assign init_done = init_done_reg;
  assign rd_valid = head_valid;
  assign rd_burst = rdata_reg;
  assign rd_tag_out = tag_reg[0+:`LH_RT_W];
  assign rd_phy_err = err_mode_reg || !rdata_valid_reg;
  // An early burst that lands in the slot of the read before it is only seen as missing one
  // cycle later, so an error in the cycle after a completion fails that read too. The
  // decoder takes it in its second stage.
  assign rd_phy_err_late = error_now;
  assign rd_block = err_mode_reg;
  assign phy_err_event = phy_err_event_reg;

endmodule
