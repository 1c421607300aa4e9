`include "lh_defs.vh"

module lh_phy_chk (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          5:0] cfg_lat_rl,
    input logic [          5:0] cfg_lat_wl,
    input logic [`LH_CMD_W-1:0] cmd0,
    input logic [`LH_CMD_W-1:0] cmd1,
    input logic [ `LH_RT_W-1:0] rd_tag,
    input logic                 enc_valid,
    input logic                 m_phy_wdata_valid,
    input logic                 m_phy_rdata_valid,
    input logic                 m_phy_init_done,
    input logic                 init_done,
    input logic                 rd_valid,
    input logic [ `LH_RT_W-1:0] rd_tag_out,
    input logic                 rd_phy_err,
    input logic                 rd_phy_err_late,
    input logic                 rd_block,
    input logic                 phy_err_event
);

  localparam int HISTORY = 66;

  logic [         3:0] cmd0_op;
  logic [         3:0] cmd1_op;
  logic                wr_now;
  logic                rd_now;
  logic [ HISTORY-1:0] wr_history;
  logic [ HISTORY-1:0] rd_history;
  logic [         5:0] wl_history   [HISTORY];
  logic [         5:0] rl_history   [HISTORY];
  logic [`LH_RT_W-1:0] tag_history  [HISTORY];
  logic                reset_done;
  int                  wr_due_count;
  int                  rd_due_count;
  logic                wr_due;
  logic                rd_done_due;
  logic [`LH_RT_W-1:0] rd_done_tag;
  logic                burst_due;
  logic                rd_window_open;

  assign cmd0_op = cmd0[`LH_C_OP+:4];
  assign cmd1_op = cmd1[`LH_C_OP+:4];
  assign wr_now = cmd1_op == `LH_OP_WR || cmd1_op == `LH_OP_WRA;
  assign rd_now = cmd1_op == `LH_OP_RD || cmd1_op == `LH_OP_RDA;

  // history bit i is the command issued i + 1 cycles ago, kept with the latencies in force then
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_history <= '0;
      rd_history <= '0;
      reset_done <= 1'b0;
    end else begin
      wr_history <= {wr_history[HISTORY-2:0], wr_now};
      rd_history <= {rd_history[HISTORY-2:0], rd_now};
      reset_done <= 1'b1;
    end
    wl_history[0]  <= cfg_lat_wl;
    rl_history[0]  <= cfg_lat_rl;
    tag_history[0] <= rd_tag;
    for (int i = 1; i < HISTORY; i++) begin
      wl_history[i]  <= wl_history[i-1];
      rl_history[i]  <= rl_history[i-1];
      tag_history[i] <= tag_history[i-1];
    end
  end

  // commands due now under their own latency
  always_comb begin
    wr_due_count = 0;
    rd_due_count = 0;
    rd_done_due = 1'b0;
    rd_done_tag = '0;
    burst_due = 1'b0;
    rd_window_open = 1'b0;
    for (int i = 0; i < HISTORY; i++) begin
      if (wr_history[i] && int'(wl_history[i]) == i + 1) wr_due_count++;
      if (rd_history[i] && int'(rl_history[i]) == i) begin
        rd_due_count++;
        rd_done_due = 1'b1;
        rd_done_tag = tag_history[i];
      end
      if (rd_history[i] && int'(rl_history[i]) == i + 1) burst_due = 1'b1;
      if (rd_history[i] && i <= int'(rl_history[i])) rd_window_open = 1'b1;
    end
    wr_due = wr_due_count != 0;
  end

  // configuration and slots
  a_lat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cfg_lat_wl >= 6'd4 && cfg_lat_wl <= 6'd16 && cfg_lat_rl >= 6'd2);
  a_slot_ops :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (cmd1_op == `LH_OP_NOP || cmd1_op >= `LH_OP_RD) && cmd0_op < `LH_OP_RD);
  a_no_cmd_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !m_phy_init_done |-> cmd0_op == `LH_OP_NOP && cmd1_op == `LH_OP_NOP);

  // write data: encoder at n+3, phy port at n+WL with the WL of cycle n
  a_enc_timing :
  assert property (@(posedge clk) disable iff (!rst_n) enc_valid == wr_history[2]);
  a_wdata_timing :
  assert property (@(posedge clk) disable iff (!rst_n) m_phy_wdata_valid == wr_due);
  a_wdata_one_due :
  assert property (@(posedge clk) disable iff (!rst_n) wr_due_count <= 1);

  // every read completes once, in the cycle after its burst is due under the RL of its RD
  a_rd_complete :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid == rd_done_due);
  a_rd_one_due :
  assert property (@(posedge clk) disable iff (!rst_n) rd_due_count <= 1);
  a_rd_tag :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_tag_out == rd_done_tag);
  a_rd_data_present :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done)
                   rd_valid && !rd_phy_err |-> $past(
      m_phy_rdata_valid
  ));

  // error recovery, one cycle behind the pins
  a_event_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) phy_err_event |-> rd_block);
  a_blocked_discards :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) rd_valid && $past(
      rd_block
  ) |-> rd_phy_err);
  a_event_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) phy_err_event |-> $past(
      !rd_block
  ) && $past(
      m_phy_rdata_valid != burst_due, 2
  ));
  a_completion_fails :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) phy_err_event && $past(
      rd_valid, 2
  ) |-> $past(
      rd_phy_err, 2
  ) || $past(
      rd_phy_err_late
  ));
  a_late_counted :
  assert property (@(posedge clk) disable iff (!rst_n) rd_phy_err_late |=> phy_err_event);
  a_unblock :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      rd_block
  ) |-> !rd_window_open);

  a_init_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) init_done == $past(
      m_phy_init_done
  ));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_phy_wdata_valid, rd_valid, rd_block, phy_err_event, init_done}
  ));

endmodule

bind lh_phy lh_phy_chk u_lh_phy_chk (.*);
