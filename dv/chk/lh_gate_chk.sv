`include "lh_defs.vh"

module lh_gate_chk #(
    parameter int RANKS = `LH_RANKS,
    parameter int BANKS = `LH_RANKS * `LH_BANKS
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          3:0] gate_enable,
    input logic [`LH_PORTS-1:0] rd_voq_valid,
    input logic [`LH_PORTS-1:0] wr_voq_valid,
    input logic [`LH_PORTS-1:0] wr_data_valid,
    input logic                 scrub_rd_valid,
    input logic                 scrub_wr_valid,
    input logic                 merge_valid,
    input logic                 sched_idle,
    input logic                 trig_valid,
    input logic [    RANKS-1:0] ref_due,
    input logic [    RANKS-1:0] ref_pull_ok,
    input logic [    RANKS-1:0] rank_block,
    input logic                 pm_valid,
    input logic [`LH_CMD_W-1:0] cmd0,
    input logic [`LH_CMD_W-1:0] cmd1,
    input logic [    BANKS-1:0] bank_open,
    input logic                 timers_running,
    input logic                 mit_idle,
    input logic                 rh_clear_all,
    input logic                 tracker_lost,
    input logic                 rh_lfsr_load,
    input logic [    RANKS-1:0] window_tick,
    input logic                 rh_inject_parity,
    input logic                 rh_idle,
    input logic                 wr_line_valid,
    input logic                 rd_valid,
    input logic                 m_phy_rdata_valid
);

  localparam int Queue = 0;
  localparam int Sched = 1;
  localparam int Tracker = 2;
  localparam int Ecc = 3;

  wire [3:0] row_op = cmd0[`LH_C_OP+:4];
  wire [3:0] col_op = cmd1[`LH_C_OP+:4];
  wire col_read = col_op == `LH_OP_RD || col_op == `LH_OP_RDA;

  // reset opens every gate
  a_reset_open :
  assert property (@(posedge clk) !rst_n |-> gate_enable == 4'hf)
  else $error("lh_gate_chk: gate enable %b in reset", gate_enable);

  // no transfer reaches a gated group
  a_queue_input :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !gate_enable[Queue] |-> !(|rd_voq_valid || |wr_voq_valid || |wr_data_valid ||
                                             scrub_rd_valid || scrub_wr_valid || merge_valid))
  else $error("lh_gate_chk: a transfer reached the gated queue group");

  a_sched_input :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !gate_enable[Sched] |-> !(trig_valid || pm_valid || |((ref_due | ref_pull_ok) & ~rank_block)))
  else $error("lh_gate_chk: a request reached the gated scheduler group");

  a_tracker_input :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !gate_enable[Tracker] |-> !(row_op == `LH_OP_ACT || rh_clear_all || tracker_lost ||
                                               rh_lfsr_load || |window_tick || rh_inject_parity))
  else $error("lh_gate_chk: an input reached the gated tracker group");

  a_ecc_input :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !gate_enable[Ecc] |-> !(wr_line_valid || col_read || rd_valid || m_phy_rdata_valid))
  else $error("lh_gate_chk: a burst reached the gated ECC group");

  // a group is only gated with nothing left in it
  a_queue_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[Queue] |-> sched_idle)
  else $error("lh_gate_chk: queue group gated with entries");

  a_sched_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !gate_enable[Sched] |-> row_op == `LH_OP_NOP && col_op == `LH_OP_NOP && bank_open == '0 &&
                                           !timers_running && mit_idle && sched_idle)
  else $error("lh_gate_chk: scheduler group gated with work");

  a_tracker_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_enable[Tracker] |-> rh_idle)
  else $error("lh_gate_chk: tracker group gated with an ACT in flight");

  c_queue_gated :
  cover property (@(posedge clk) disable iff (!rst_n) !gate_enable[Queue]);
  c_sched_gated :
  cover property (@(posedge clk) disable iff (!rst_n) !gate_enable[Sched]);
  c_tracker_gated :
  cover property (@(posedge clk) disable iff (!rst_n) !gate_enable[Tracker]);
  c_ecc_gated :
  cover property (@(posedge clk) disable iff (!rst_n) !gate_enable[Ecc]);

endmodule

bind lh_subch lh_gate_chk u_lh_gate_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gate_enable(gate_enable),
    .rd_voq_valid(rd_voq_valid),
    .wr_voq_valid(wr_voq_valid),
    .wr_data_valid(wr_data_valid),
    .scrub_rd_valid(scrub_rd_valid),
    .scrub_wr_valid(scrub_wr_valid),
    .merge_valid(merge_valid),
    .sched_idle(sched_idle),
    .trig_valid(trig_valid),
    .ref_due(ref_due),
    .ref_pull_ok(ref_pull_ok),
    .rank_block(rank_block),
    .pm_valid(pm_valid),
    .cmd0(cmd0),
    .cmd1(cmd1),
    .bank_open(bank_open),
    .timers_running(timers_running),
    .mit_idle(mit_idle),
    .rh_clear_all(rh_clear_all),
    .tracker_lost(tracker_lost),
    .rh_lfsr_load(rh_lfsr_load),
    .window_tick(window_tick),
    .rh_inject_parity(rh_inject_parity),
    .rh_idle(rh_idle),
    .wr_line_valid(wr_line_valid),
    .rd_valid(rd_valid),
    .m_phy_rdata_valid(m_phy_rdata_valid)
);
