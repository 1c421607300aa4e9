module lh_subch_chk #(
    parameter FLIGHT_W = 7
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         5:0] cfg_lat_rl,
    input logic [         5:0] cfg_lat_wl,
    input logic                wr_issue,
    input logic                rd_issue,
    input logic                m_phy_wdata_valid,
    input logic                rd_valid,
    input logic [FLIGHT_W-1:0] wr_flight_reg,
    input logic [FLIGHT_W-1:0] rd_flight_reg,
    input logic                idle
);

  localparam int HISTORY = 66;

  logic [HISTORY-1:0] wr_history;
  logic [HISTORY-1:0] rd_history;
  logic [        5:0] wl_history [HISTORY];
  logic [        5:0] rl_history [HISTORY];
  int                 flight_expected;
  int                 rd_flight_expected;
  logic               burst_due;

  // history bit i is the command issued i + 1 cycles ago, with the latencies in force then
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_history <= '0;
      rd_history <= '0;
    end else begin
      wr_history <= {wr_history[HISTORY-2:0], wr_issue};
      rd_history <= {rd_history[HISTORY-2:0], rd_issue};
    end
    wl_history[0] <= cfg_lat_wl;
    rl_history[0] <= cfg_lat_rl;
    for (int i = 1; i < HISTORY; i++) begin
      wl_history[i] <= wl_history[i-1];
      rl_history[i] <= rl_history[i-1];
    end
  end

  // a WR is in flight until its burst has left, a read until the phy completes it at n+RL+1
  always_comb begin
    flight_expected = 0;
    rd_flight_expected = 0;
    burst_due = 1'b0;
    for (int i = 0; i < HISTORY; i++) begin
      if (wr_history[i] && int'(wl_history[i]) > i) flight_expected++;
      if (wr_history[i] && int'(wl_history[i]) == i + 1) burst_due = 1'b1;
      if (rd_history[i] && int'(rl_history[i]) >= i) rd_flight_expected++;
    end
  end

  // write flight count
  a_burst_has_wr :
  assert property (@(posedge clk) disable iff (!rst_n) m_phy_wdata_valid |-> (wr_flight_reg != '0))
  else $error("write burst on the phy without a WR in flight");

  a_burst_for_wr :
  assert property (@(posedge clk) disable iff (!rst_n) m_phy_wdata_valid == burst_due)
  else $error("write burst not WL cycles after a WR under the WL in force at that WR");

  a_flight_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_phy_wdata_valid && !wr_issue |-> (wr_flight_reg != '0))
  else $error("write flight count goes below zero");

  a_flight_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) wr_issue |-> (wr_flight_reg != '1))
  else $error("write flight count wraps");

  a_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wr_flight_reg) == flight_expected)
  else $error("write flight count %0d with %0d WRs in flight", wr_flight_reg, flight_expected);

  a_idle_no_flight :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> (wr_flight_reg == '0) && !wr_issue)
  else $error("subchannel idle with a write burst in flight");

  // read flight count
  a_rd_flight_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_valid && !rd_issue |-> (rd_flight_reg != '0))
  else $error("read flight count goes below zero");

  a_rd_flight_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> (rd_flight_reg != '1))
  else $error("read flight count wraps");

  a_rd_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rd_flight_reg) == rd_flight_expected)
  else $error("read flight count %0d with %0d reads in flight", rd_flight_reg, rd_flight_expected);

  a_idle_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> (rd_flight_reg == '0) && !rd_issue)
  else $error("subchannel idle with a read in flight");

endmodule

bind lh_subch lh_subch_chk #(
    .FLIGHT_W(FLIGHT_W)
) u_lh_subch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_lat_rl(cfg_lat_rl),
    .cfg_lat_wl(cfg_lat_wl),
    .wr_issue(wr_issue),
    .rd_issue(rd_issue),
    .m_phy_wdata_valid(m_phy_wdata_valid),
    .rd_valid(rd_valid),
    .wr_flight_reg(wr_flight_reg),
    .rd_flight_reg(rd_flight_reg),
    .idle(idle)
);
