module lh_subch_chk #(
    parameter FLIGHT_W = 7
) (
    input logic                clk,
    input logic                rst_n,
    input logic                wr_issue,
    input logic                m_phy_wdata_valid,
    input logic [FLIGHT_W-1:0] wr_flight_reg,
    input logic                idle
);

  // write flight count
  a_burst_has_wr :
  assert property (@(posedge clk) disable iff (!rst_n) m_phy_wdata_valid |-> (wr_flight_reg != '0))
  else $error("write burst on the phy without a WR in flight");

  a_flight_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) wr_issue |-> (wr_flight_reg != '1))
  else $error("write flight count wraps");

  a_idle_no_flight :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> (wr_flight_reg == '0) && !wr_issue)
  else $error("subchannel idle with a write burst in flight");

endmodule

bind lh_subch lh_subch_chk #(
    .FLIGHT_W(FLIGHT_W)
) u_lh_subch_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wr_issue(wr_issue),
    .m_phy_wdata_valid(m_phy_wdata_valid),
    .wr_flight_reg(wr_flight_reg),
    .idle(idle)
);
