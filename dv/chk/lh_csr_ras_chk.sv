`include "lh_defs.vh"

module lh_csr_ras_chk (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                apb_access,
    input logic                                apb_write,
    input logic [          `LH_APB_ADDR_W-1:0] apb_addr,
    input logic [                        31:0] apb_wdata,
    input logic                                apb_strb_all,
    input logic                                lock,
    input logic                                mapped,
    input logic                                write_error,
    input logic                                write_en,
    input logic [               `LH_SUBCH-1:0] ecc_event_valid,
    input logic [      `LH_SUBCH*`LH_EV_W-1:0] ecc_event,
    input logic [                         3:0] irq_set,
    input logic [     `LH_SUBCH*`LH_RANKS-1:0] mark_valid,
    input logic [   4*`LH_SUBCH*`LH_RANKS-1:0] mark_device,
    input logic [                         7:0] threshold_reg,
    input logic [                        31:0] first_info_reg,
    input logic [                        15:0] first_row_reg,
    input logic [                        31:0] latest_info_reg,
    input logic [                        15:0] latest_row_reg,
    input logic                                overflow_reg,
    input logic [                         1:0] log_count_reg,
    input logic                                log_clear
);

  localparam int Subch = `LH_SUBCH;
  localparam int Ranks = `LH_RANKS;

  logic past_ok;
  logic [Subch-1:0] mark_write;
  logic any_event;
  int unsigned events;
  logic [31:0] last_info;
  logic [15:0] last_row;

  always_ff @(posedge clk) past_ok <= rst_n;

  always_comb begin
    for (int s = 0; s < Subch; s++) begin
      mark_write[s] = write_en && apb_addr == `LH_REG_MARK0 + 12'(4 * s);
    end
    any_event = |ecc_event_valid;
    events = 0;
    last_info = '0;
    last_row = '0;
    for (int s = 0; s < Subch; s++) begin
      if (ecc_event_valid[s]) begin
        logic [`LH_EV_W-1:0] record;
        logic [`LH_A_W-1:0] addr;
        record = ecc_event[s*`LH_EV_W+:`LH_EV_W];
        addr = record[`LH_EV_ADDR+:`LH_A_W];
        events++;
        last_info = '0;
        last_info[1:0] = record[`LH_EV_TYPE+:2];
        last_info[3:2] = record[`LH_EV_SOURCE+:2];
        last_info[4] = s == 1;
        last_info[5] = addr[`LH_A_RANK];
        last_info[11:8] = record[`LH_EV_DEVICE+:4];
        last_info[14:12] = addr[`LH_A_BG+:3];
        last_info[17:16] = addr[`LH_A_BANK+:2];
        last_info[30:24] = addr[`LH_A_COL+:7];
        last_row = addr[`LH_A_ROW+:16];
      end
    end
  end

  // register access
  a_write_error_mapped :
  assert property (@(posedge clk) disable iff (!rst_n) write_error |-> mapped && apb_write);
  a_locked_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_access && apb_write && lock &&
                   (apb_addr == `LH_REG_MARK0 || apb_addr == `LH_REG_MARK1 ||
                    apb_addr == `LH_REG_MARK_CFG) |-> write_error);
  a_threshold_locked :
  assert property (@(posedge clk) rst_n && past_ok && $past(lock) |-> $stable(threshold_reg));

  // marks move only by a write or by an automatic mark of a rank without one in force
  for (genvar s = 0; s < Subch; s++) begin : g_sub
    for (genvar r = 0; r < Ranks; r++) begin : g_rank
      localparam int Index = s * Ranks + r;
      a_mark_write :
      assert property (@(posedge clk) disable iff (!rst_n)
                       mark_write[s] |=> mark_valid[Index] == $past(apb_wdata[8*r]) &&
                       mark_device[4*Index+:4] == $past(apb_wdata[8*r+4+:4]));
      a_mark_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !mark_write[s] && (mark_valid[Index] && mark_device[4*Index+:4] <= 4'd9 ||
                                          threshold_reg == '0) |=>
                       $stable({mark_valid[Index], mark_device[4*Index+:4]}));
      a_mark_auto_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !mark_write[s] ##1 !$stable({mark_valid[Index], mark_device[4*Index+:4]}) |->
                       mark_valid[Index] && mark_device[4*Index+:4] <= 4'd9 && $past(irq_set[1]));
    end
  end

  a_auto_needs_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) threshold_reg == '0 |-> !irq_set[1]);

  // error log
  a_first_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   first_info_reg[1:0] != 2'd0 && !log_clear |=>
                   $stable(first_info_reg) && $stable(first_row_reg));
  a_latest_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   any_event |=> latest_info_reg == $past(last_info) &&
                   latest_row_reg == $past(last_row));
  a_latest_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !any_event && !log_clear |=> $stable(latest_info_reg) && $stable(latest_row_reg));
  a_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
                   log_clear && !any_event |=> first_info_reg == '0 && latest_info_reg == '0 &&
                   !overflow_reg && log_count_reg == 2'd0);
  a_overflow_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
                   overflow_reg && !log_clear |=> overflow_reg);
  a_overflow_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !log_clear && int'(log_count_reg) + events > 2 |=> overflow_reg);
  a_overflow_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !overflow_reg ##1 overflow_reg |-> $past(irq_set[2]) && log_count_reg == 2'd2);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) log_count_reg <= 2'd2);
  a_first_empty_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (first_info_reg[1:0] == 2'd0) == (log_count_reg == 2'd0));
  a_events_typed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ecc_event_valid[0] |-> ecc_event[`LH_EV_TYPE+:2] != `LH_EV_TYPE_NONE);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({mapped, write_error, irq_set, mark_valid, overflow_reg}));

endmodule

bind lh_csr_ras lh_csr_ras_chk u_lh_csr_ras_chk (.*);
