`include "lh_defs.vh"

module lh_ecc_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   wr_line_valid,
    input logic                   enc_valid,
    input logic [`LH_BURST_W-1:0] enc_burst,
    input logic                   rd_valid,
    input logic [`LH_BURST_W-1:0] rd_burst,
    input logic [   `LH_RT_W-1:0] rd_tag,
    input logic                   rd_phy_err,
    input logic                   rd_phy_err_late,
    input logic                   ret_valid,
    input logic [            1:0] ret_port,
    input logic [            4:0] ret_slot,
    input logic [ `LH_LINE_W-1:0] ret_data,
    input logic                   ret_err,
    input logic                   merge_valid,
    input logic [            4:0] merge_slot,
    input logic [ `LH_LINE_W-1:0] merge_data,
    input logic                   merge_err,
    input logic                   ce_event,
    input logic                   ue_event,
    input logic [              5:0] cfg_lat_rl,
    input logic [    `LH_CMD_W-1:0] cmd1,
    input logic [`LH_RANKS*`LH_BANKS*`LH_ROW_W-1:0] bank_row,
    input logic [    `LH_RANKS-1:0] mark_valid,
    input logic [  4*`LH_RANKS-1:0] mark_device,
    input logic [      `LH_A_W-1:0] rd_addr,
    input logic                     event_valid,
    input logic [     `LH_EV_W-1:0] event_record
);

  localparam int AddrSlots = 128;

  logic [           1:0] reset_age;
  logic                  rd_valid_d1;
  logic                  rd_valid_d2;
  logic [  `LH_RT_W-1:0] rd_tag_d1;
  logic [  `LH_RT_W-1:0] rd_tag_d2;
  logic                  rd_phy_err_d1;
  logic                  rd_phy_err_d2;
  logic                  rd_phy_err_late_d1;
  logic                  phy_failed_d2;
  logic                  clean_d1;
  logic                  clean_d2;
  logic [`LH_LINE_W-1:0] data_d1;
  logic [`LH_LINE_W-1:0] data_d2;
  logic [`LH_BURST_W-1:0] burst_d1;
  logic [`LH_BURST_W-1:0] burst_d2;
  logic [`LH_A_W-1:0] rd_addr_d1;
  logic [`LH_A_W-1:0] rd_addr_d2;
  logic marked_d1;
  logic marked_d2;
  logic [3:0] mark_d1;
  logic [3:0] mark_d2;
  logic consistent_d1;
  logic consistent_d2;

  // read address model: the address of each RD, due RL + 1 cycles later
  logic [`LH_A_W-1:0] expected_addr[AddrSlots];
  logic expected_valid[AddrSlots];
  int unsigned cycle;
  logic rd_issue;
  logic [`LH_A_W-1:0] issue_addr;
  int unsigned bank_index;
  logic input_rank;
  logic [3:0] input_mark;
  logic input_marked;

  // horner form, independent of the xor networks in the encoder
  function automatic logic [7:0] gf_times_alpha(logic [7:0] a);
    return {a[6:0], 1'b0} ^ (a[7] ? 8'h1D : 8'h00);
  endfunction

  function automatic logic is_codeword(logic [`LH_BURST_W-1:0] burst);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < 8; k++) begin
      logic [7:0] s0;
      logic [7:0] s1;
      s0 = '0;
      s1 = '0;
      for (int d = 0; d < `LH_DEVICES; d++) begin
        logic [7:0] symbol;
        symbol = {burst[(2*k+1)*`LH_BEAT_W+4*d+:4], burst[(2*k)*`LH_BEAT_W+4*d+:4]};
        s0 = s0 ^ symbol;
        s1 = gf_times_alpha(s1) ^ symbol;
      end
      if (s0 != 8'h00 || s1 != 8'h00) ok = 1'b0;
    end
    return ok;
  endfunction

  // data symbols of a burst in line byte order
  function automatic logic [`LH_LINE_W-1:0] burst_data(logic [`LH_BURST_W-1:0] burst);
    logic [`LH_LINE_W-1:0] line;
    for (int j = 0; j < `LH_LINE_BYTES; j++) begin
      line[8*j+:8] = {
        burst[(2*(j/8)+1)*`LH_BEAT_W+4*(j%8)+:4], burst[(2*(j/8))*`LH_BEAT_W+4*(j%8)+:4]
      };
    end
    return line;
  endfunction

  // symbols of device p in a burst fit a single erasure at p in every codeword
  function automatic logic erasure_consistent(logic [`LH_BURST_W-1:0] burst, logic [3:0] p);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < 8; k++) begin
      logic [7:0] s0;
      logic [7:0] s1;
      logic [7:0] weighted;
      s0 = '0;
      s1 = '0;
      for (int d = 0; d < `LH_DEVICES; d++) begin
        logic [7:0] symbol;
        symbol = {burst[(2*k+1)*`LH_BEAT_W+4*d+:4], burst[(2*k)*`LH_BEAT_W+4*d+:4]};
        s0 = s0 ^ symbol;
        s1 = gf_times_alpha(s1) ^ symbol;
      end
      weighted = s0;
      for (int i = 0; i < `LH_DEVICES - 1 - int'(p); i++) weighted = gf_times_alpha(weighted);
      if (weighted != s1) ok = 1'b0;
    end
    return ok;
  endfunction

  // data symbols of the line differ from the burst only at device p (p above 7: nowhere)
  function automatic logic data_only_at(logic [`LH_LINE_W-1:0] line,
                                        logic [`LH_BURST_W-1:0] burst, logic [3:0] p);
    logic [`LH_LINE_W-1:0] received;
    received = burst_data(burst);
    for (int j = 0; j < `LH_LINE_BYTES; j++) begin
      if (j % 8 != int'(p) && line[8*j+:8] != received[8*j+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always_comb begin
    rd_issue = cmd1[`LH_C_OP+:4] == `LH_OP_RD || cmd1[`LH_C_OP+:4] == `LH_OP_RDA;
    bank_index = (`LH_RANKS > 1 ? int'(cmd1[`LH_C_RANK]) * `LH_BANKS : 0)
        + int'(cmd1[`LH_C_BG+:3]) * `LH_BANKS_PER_BG + int'(cmd1[`LH_C_BANK+:2]);
    issue_addr = '0;
    issue_addr[`LH_A_COL+:`LH_COL_W] = cmd1[`LH_C_COL+:`LH_COL_W];
    issue_addr[`LH_A_ROW+:`LH_ROW_W] = bank_row[bank_index*`LH_ROW_W+:`LH_ROW_W];
    issue_addr[`LH_A_BANK+:2] = cmd1[`LH_C_BANK+:2];
    issue_addr[`LH_A_BG+:3] = cmd1[`LH_C_BG+:3];
    issue_addr[`LH_A_RANK] = `LH_RANKS > 1 ? cmd1[`LH_C_RANK] : 1'b0;
    input_rank = `LH_RANKS > 1 ? rd_addr[`LH_A_RANK] : 1'b0;
    input_mark = mark_device[4*int'(input_rank)+:4];
    input_marked = mark_valid[input_rank] && input_mark <= 4'd9;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int i = 0; i < AddrSlots; i++) expected_valid[i] <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (rd_valid) expected_valid[cycle % AddrSlots] <= 1'b0;
      if (rd_issue) begin
        expected_addr[(cycle + cfg_lat_rl + 1) % AddrSlots]  <= issue_addr;
        expected_valid[(cycle + cfg_lat_rl + 1) % AddrSlots] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    burst_d1      <= rd_burst;
    burst_d2      <= burst_d1;
    rd_addr_d1    <= rd_addr;
    rd_addr_d2    <= rd_addr_d1;
    marked_d1     <= input_marked;
    marked_d2     <= marked_d1;
    mark_d1       <= input_mark;
    mark_d2       <= mark_d1;
    consistent_d1 <= erasure_consistent(rd_burst, input_mark);
    consistent_d2 <= consistent_d1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) reset_age <= '0;
    else if (reset_age != 2'd3) reset_age <= reset_age + 2'd1;
  end

  always_ff @(posedge clk) begin
    clean_d1      <= rd_valid && !rd_phy_err && is_codeword(rd_burst);
    clean_d2      <= clean_d1;
    data_d1       <= burst_data(rd_burst);
    data_d2       <= data_d1;
    rd_valid_d1   <= rst_n && rd_valid;
    rd_valid_d2   <= rst_n && rd_valid_d1;
    rd_tag_d1     <= rd_tag;
    rd_tag_d2     <= rd_tag_d1;
    rd_phy_err_d1 <= rd_phy_err;
    rd_phy_err_d2 <= rd_phy_err_d1;
    rd_phy_err_late_d1 <= rd_phy_err_late;
  end

  // a phy error in the cycle after a completion fails that read as well
  assign phy_failed_d2 = rd_phy_err_d2 || rd_phy_err_late_d1;

  // encoder
  a_enc_latency :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age == 2'd0) enc_valid == $past(
      wr_line_valid
  ));
  a_enc_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) enc_valid |-> is_codeword(enc_burst));

  // decoder: one output per read, two cycles later, routed by kind
  a_dec_demand :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   ret_valid == (rd_valid_d2 && rd_tag_d2[`LH_RT_KIND+:2] == `LH_RT_KIND_DEMAND));
  a_dec_merge :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   merge_valid == (rd_valid_d2 && rd_tag_d2[`LH_RT_KIND+:2] == `LH_RT_KIND_MERGE));
  a_ret_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ret_valid |-> ret_port == rd_tag_d2[`LH_RT_PORT+:2] &&
                   ret_slot == rd_tag_d2[`LH_RT_SLOT+:5]);
  a_merge_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
                   merge_valid |-> merge_slot == rd_tag_d2[`LH_RT_SLOT+:5]);

  // events
  a_event_source :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   ce_event || ue_event |-> rd_valid_d2);
  a_event_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(ce_event && ue_event));
  a_ce_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ce_event |-> !(ret_valid && ret_err) && !(merge_valid && merge_err));
  a_ue_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ue_event |-> (!ret_valid || ret_err) && (!merge_valid || merge_err));
  a_phy_err_forced :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   rd_valid_d2 && phy_failed_d2 |->
                   (!ret_valid || ret_err) && (!merge_valid || merge_err) && !ce_event && !ue_event);
  // a burst that is a codeword passes unchanged and raises nothing
  a_clean_pass :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   rd_valid_d2 && clean_d2 && !phy_failed_d2 |-> !ce_event && !ue_event &&
                   (!ret_valid || (!ret_err && ret_data == data_d2)) &&
                   (!merge_valid || (!merge_err && merge_data == data_d2)));

  // read address beside the burst, for every read issued since reset
  a_read_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_valid && expected_valid[cycle % AddrSlots] |->
                   rd_addr == expected_addr[cycle % AddrSlots]);

  // erasure decode: a burst that fits the erasure is never uncorrectable, any other burst is,
  // and a correction touches only the marked device
  a_erasure_fit :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   rd_valid_d2 && marked_d2 && !phy_failed_d2 |->
                   ue_event == !consistent_d2 &&
                   (!ret_valid || ret_err == !consistent_d2) &&
                   (!merge_valid || merge_err == !consistent_d2));
  a_erasure_only_marked :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   rd_valid_d2 && marked_d2 && consistent_d2 && !phy_failed_d2 |->
                   (!ret_valid || data_only_at(ret_data, burst_d2, mark_d2)) &&
                   (!merge_valid || data_only_at(merge_data, burst_d2, mark_d2)));
  a_erasure_no_ce :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   rd_valid_d2 && marked_d2 |-> !ce_event);

  // event records: one per ecc event, with the read's address and its kind
  a_event_source_read :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   event_valid |-> rd_valid_d2 && !phy_failed_d2 &&
                   event_record[`LH_EV_ADDR+:`LH_A_W] == rd_addr_d2 &&
                   event_record[`LH_EV_SOURCE+:2] == rd_tag_d2[`LH_RT_KIND+:2]);
  a_event_ce :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ce_event |-> event_valid && event_record[`LH_EV_TYPE+:2] == `LH_EV_TYPE_CE);
  a_event_ue :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ue_event |-> event_valid && event_record[`LH_EV_TYPE+:2] == `LH_EV_TYPE_UE);
  a_event_type :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   event_valid |-> event_record[`LH_EV_TYPE+:2] != `LH_EV_TYPE_NONE &&
                   (event_record[`LH_EV_TYPE+:2] == `LH_EV_TYPE_EC) == (marked_d2 && !ue_event));
  a_event_ec_device :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   event_valid && marked_d2 |-> event_record[`LH_EV_DEVICE+:4] == mark_d2);
  a_event_ce_device :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   ce_event |-> event_record[`LH_EV_DEVICE+:4] <= 4'd9 &&
                   (!ret_valid || data_only_at(ret_data, burst_d2, event_record[`LH_EV_DEVICE+:4])) &&
                   (!merge_valid ||
                    data_only_at(merge_data, burst_d2, event_record[`LH_EV_DEVICE+:4])));
  a_event_every :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   rd_valid_d2 && !phy_failed_d2 && !clean_d2 |-> event_valid);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {enc_valid, ret_valid, merge_valid, ce_event, ue_event, event_valid}
  ));

endmodule

bind lh_ecc lh_ecc_chk u_lh_ecc_chk (.*);
