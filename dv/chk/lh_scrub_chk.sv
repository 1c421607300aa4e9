`include "lh_defs.vh"

module lh_scrub_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     run,
    input logic                                     pause,
    input logic                                     cfg_scrub_enable,
    input logic [                             23:0] cfg_scrub_interval,
    input logic [                              4:0] cfg_map_row_bits,
    input logic                                     cfg_map_two_ranks,
    input logic [                    `LH_CMD_W-1:0] cmd1,
    input logic [`LH_RANKS*`LH_BANKS*`LH_ROW_W-1:0] bank_row,
    input logic                                     scrub_rd_valid,
    input logic [                      `LH_A_W-1:0] scrub_rd_addr,
    input logic                                     scrub_rd_ready,
    input logic                                     scrub_wr_valid,
    input logic [                      `LH_A_W-1:0] scrub_wr_addr,
    input logic [                   `LH_LINE_W-1:0] scrub_wr_data,
    input logic                                     scrub_wr_ready,
    input logic                                     scrub_valid,
    input logic [                   `LH_LINE_W-1:0] scrub_data,
    input logic [                              1:0] scrub_outcome,
    input logic                                     pass_event
);

  localparam int LowBits = `LH_COL_W + `LH_BANK_W + `LH_BG_BITS;

  logic past_ok;
  logic outstanding;
  logic read_issued;
  logic dirty;
  logic wr_hit;
  logic [`LH_A_W-1:0] line;
  logic [`LH_LINE_W-1:0] returned;
  longint unsigned since_request;
  longint unsigned line_index;
  longint unsigned prev_index;
  longint unsigned last_index;
  logic have_prev;
  logic config_moved;
  logic request;
  int unsigned bank_index;

  always_ff @(posedge clk) past_ok <= rst_n;

  // index of a decoded address under the pass order of the interface specification
  function automatic longint unsigned index_of(logic [`LH_A_W-1:0] addr, logic two_ranks);
    longint unsigned value;
    value = longint'(addr[`LH_A_COL+:`LH_COL_W]);
    value |= longint'(addr[`LH_A_BANK+:`LH_BANK_W]) << `LH_COL_W;
    value |= longint'(addr[`LH_A_BG+:`LH_BG_BITS]) << (`LH_COL_W + `LH_BANK_W);
    if (`LH_RANKS > 1 && two_ranks) begin
      value |= longint'(addr[`LH_A_RANK]) << LowBits;
      value |= longint'(addr[`LH_A_ROW+:`LH_ROW_W]) << (LowBits + 1);
    end else begin
      value |= longint'(addr[`LH_A_ROW+:`LH_ROW_W]) << LowBits;
    end
    return value;
  endfunction

  always_comb begin
    request = scrub_rd_valid && !outstanding;
    last_index = (64'd1 << (LowBits + ((`LH_RANKS > 1 && cfg_map_two_ranks) ? 1 : 0) +
                            int'(cfg_map_row_bits))) - 1;
    line_index = index_of(scrub_rd_addr, cfg_map_two_ranks);
    bank_index = (`LH_RANKS > 1 ? int'(cmd1[`LH_C_RANK]) * `LH_BANKS : 0)
        + int'(cmd1[`LH_C_BG+:3]) * `LH_BANKS_PER_BG + int'(cmd1[`LH_C_BANK+:2]);
    wr_hit = (cmd1[`LH_C_OP+:4] == `LH_OP_WR || cmd1[`LH_C_OP+:4] == `LH_OP_WRA)
        && cmd1[`LH_C_RANK] == line[`LH_A_RANK]
        && cmd1[`LH_C_BG+:3] == line[`LH_A_BG+:3]
        && cmd1[`LH_C_BANK+:2] == line[`LH_A_BANK+:2]
        && cmd1[`LH_C_COL+:`LH_COL_W] == line[`LH_A_COL+:`LH_COL_W]
        && bank_row[bank_index*`LH_ROW_W+:`LH_ROW_W] == line[`LH_A_ROW+:`LH_ROW_W];
  end

  // line tracking: from the read request to the return, and to the write-back if any
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      read_issued <= 1'b0;
      dirty <= 1'b0;
      since_request <= 0;
      have_prev <= 1'b0;
      config_moved <= 1'b0;
    end else begin
      since_request <= since_request + 1;
      if ($past(cfg_map_row_bits) != cfg_map_row_bits || $past(cfg_map_two_ranks) != cfg_map_two_ranks ||
          (cfg_scrub_enable && !$past(cfg_scrub_enable))) begin
        config_moved <= 1'b1;
      end
      if (outstanding && wr_hit) dirty <= 1'b1;
      if (request) begin
        outstanding <= 1'b1;
        dirty <= 1'b0;
        line <= scrub_rd_addr;
        since_request <= 1;
        prev_index <= line_index;
        have_prev <= 1'b1;
        config_moved <= 1'b0;
      end
      if (scrub_rd_valid && scrub_rd_ready) read_issued <= 1'b1;
      if (scrub_valid && read_issued) begin
        read_issued <= 1'b0;
        returned <= scrub_data;
        if (!(scrub_outcome == `LH_EV_TYPE_CE || scrub_outcome == `LH_EV_TYPE_EC) || dirty || wr_hit) begin
          outstanding <= 1'b0;
        end
      end
      if (scrub_wr_valid && scrub_wr_ready) outstanding <= 1'b0;
      if (outstanding && !read_issued && !scrub_rd_valid && !scrub_wr_valid && $past(scrub_wr_valid)
          && !$past(scrub_wr_ready)) begin
        outstanding <= 1'b0;
      end
    end
  end

  // one line at a time, requests held until taken
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(scrub_rd_valid && scrub_wr_valid));
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scrub_rd_valid && !scrub_rd_ready |=> scrub_rd_valid && $stable(scrub_rd_addr));
  a_write_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scrub_wr_valid |-> scrub_wr_addr == line && scrub_wr_data == returned);

  // a withdrawn write-back follows a port write to the line
  a_write_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scrub_wr_valid && !scrub_wr_ready ##1 !scrub_wr_valid |-> $past(wr_hit));

  // never a write-back over a port write issued since the read request
  a_no_stale_write :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_wr_valid |-> !dirty);

  // a write-back only for a corrected line
  a_write_needs_correction :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scrub_valid && read_issued &&
                   !(scrub_outcome == `LH_EV_TYPE_CE || scrub_outcome == `LH_EV_TYPE_EC) |=>
                   !scrub_wr_valid);

  // requests only while running, enabled and not paused, no sooner than the interval
  a_request_active :
  assert property (@(posedge clk) disable iff (!rst_n)
                   request |-> $past(run) && $past(cfg_scrub_enable) && $past(!pause));
  a_request_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
                   request && have_prev && past_ok && $stable(cfg_scrub_interval) |->
                   since_request >= longint'(cfg_scrub_interval == 0 ? 24'd1 : cfg_scrub_interval));

  // the walk: in range, next index or line 0 after a wrap or a restart
  a_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   request |-> line_index <= last_index &&
                   (`LH_RANKS > 1 && cfg_map_two_ranks || !scrub_rd_addr[`LH_A_RANK]));
  a_next_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   request && have_prev && !config_moved |->
                   line_index == (prev_index == last_index ? 0 : prev_index + 1));
  a_pass_event :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_event |-> have_prev && prev_index == last_index);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({scrub_rd_valid, scrub_wr_valid, pass_event}));

endmodule

bind lh_scrub lh_scrub_chk u_lh_scrub_chk (.*);
