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
    input logic                   ue_event
);

  logic [           1:0] reset_age;
  logic                  rd_valid_d1;
  logic                  rd_valid_d2;
  logic [  `LH_RT_W-1:0] rd_tag_d1;
  logic [  `LH_RT_W-1:0] rd_tag_d2;
  logic                  rd_phy_err_d1;
  logic                  rd_phy_err_d2;
  logic                  clean_d1;
  logic                  clean_d2;
  logic [`LH_LINE_W-1:0] data_d1;
  logic [`LH_LINE_W-1:0] data_d2;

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
  end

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
                   rd_valid_d2 && rd_phy_err_d2 |->
                   (!ret_valid || ret_err) && (!merge_valid || merge_err) && !ce_event && !ue_event);
  // a burst that is a codeword passes unchanged and raises nothing
  a_clean_pass :
  assert property (@(posedge clk) disable iff (!rst_n || reset_age < 2'd2)
                   rd_valid_d2 && clean_d2 |-> !ce_event && !ue_event &&
                   (!ret_valid || (!ret_err && ret_data == data_d2)) &&
                   (!merge_valid || (!merge_err && merge_data == data_d2)));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {enc_valid, ret_valid, merge_valid, ce_event, ue_event}
  ));

endmodule

bind lh_ecc lh_ecc_chk u_lh_ecc_chk (.*);
