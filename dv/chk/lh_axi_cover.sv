`include "lh_defs.vh"

module lh_axi_cover (
    input logic                      clk,
    input logic                      rst_n,
    input logic [`LH_AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [ `LH_AXI_LEN_W-1:0] s_axi_arlen,
    input logic [               2:0] s_axi_arsize,
    input logic [               1:0] s_axi_arburst,
    input logic                      s_axi_arvalid,
    input logic                      s_axi_arready,
    input logic [`LH_AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [ `LH_AXI_LEN_W-1:0] s_axi_awlen,
    input logic [               2:0] s_axi_awsize,
    input logic [               1:0] s_axi_awburst,
    input logic                      s_axi_awvalid,
    input logic                      s_axi_awready,
    input logic                      head_valid,
    input logic [               5:0] head_txn,
    input logic [               5:0] head_slot,
    input logic [               2:0] ready_valid,
    input logic [              17:0] ready_txn,
    input logic [   `LH_RD_TXNS-1:0] has_pred,
    input logic [   `LH_RD_TXNS-1:0] id_link,
    input logic [               5:0] id_next      [`LH_RD_TXNS]
);

  logic ar_fire;
  logic aw_fire;

  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign aw_fire = s_axi_awvalid && s_axi_awready;

  // AR burst type with every size
  cp_ar_fixed_size0 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_FIXED && s_axi_arsize == 3'd0);
  cp_ar_fixed_size1 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_FIXED && s_axi_arsize == 3'd1);
  cp_ar_fixed_size2 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_FIXED && s_axi_arsize == 3'd2);
  cp_ar_fixed_size3 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_FIXED && s_axi_arsize == 3'd3);
  cp_ar_fixed_size4 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_FIXED && s_axi_arsize == 3'd4);
  cp_ar_fixed_size5 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_FIXED && s_axi_arsize == 3'd5);
  cp_ar_fixed_size6 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_FIXED && s_axi_arsize == 3'd6);
  cp_ar_incr_size0 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_INCR && s_axi_arsize == 3'd0);
  cp_ar_incr_size1 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_INCR && s_axi_arsize == 3'd1);
  cp_ar_incr_size2 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_INCR && s_axi_arsize == 3'd2);
  cp_ar_incr_size3 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_INCR && s_axi_arsize == 3'd3);
  cp_ar_incr_size4 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_INCR && s_axi_arsize == 3'd4);
  cp_ar_incr_size5 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_INCR && s_axi_arsize == 3'd5);
  cp_ar_incr_size6 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_INCR && s_axi_arsize == 3'd6);
  cp_ar_wrap_size0 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_WRAP && s_axi_arsize == 3'd0);
  cp_ar_wrap_size1 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_WRAP && s_axi_arsize == 3'd1);
  cp_ar_wrap_size2 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_WRAP && s_axi_arsize == 3'd2);
  cp_ar_wrap_size3 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_WRAP && s_axi_arsize == 3'd3);
  cp_ar_wrap_size4 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_WRAP && s_axi_arsize == 3'd4);
  cp_ar_wrap_size5 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_WRAP && s_axi_arsize == 3'd5);
  cp_ar_wrap_size6 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_WRAP && s_axi_arsize == 3'd6);

  // AR lengths and start
  cp_ar_len1 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arlen == 8'd0);
  cp_ar_len2 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arlen == 8'd1);
  cp_ar_len16 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arlen == 8'd15);
  cp_ar_len256 :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arlen == 8'd255);
  cp_ar_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && (s_axi_araddr[5:0] & ~(6'h3f << s_axi_arsize)) != 6'd0);

  // AR wrap window of one line or less, and of more than one line
  logic [15:0] ar_bytes;
  assign ar_bytes = ({8'd0, s_axi_arlen} + 16'd1) << s_axi_arsize;
  cp_ar_wrap_in_line :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_WRAP && ar_bytes <= 16'd64);
  cp_ar_wrap_across_lines :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && s_axi_arburst == `LH_BURST_WRAP && ar_bytes > 16'd64);

  // AW burst type with every size
  cp_aw_fixed_size0 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_FIXED && s_axi_awsize == 3'd0);
  cp_aw_fixed_size1 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_FIXED && s_axi_awsize == 3'd1);
  cp_aw_fixed_size2 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_FIXED && s_axi_awsize == 3'd2);
  cp_aw_fixed_size3 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_FIXED && s_axi_awsize == 3'd3);
  cp_aw_fixed_size4 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_FIXED && s_axi_awsize == 3'd4);
  cp_aw_fixed_size5 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_FIXED && s_axi_awsize == 3'd5);
  cp_aw_fixed_size6 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_FIXED && s_axi_awsize == 3'd6);
  cp_aw_incr_size0 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_INCR && s_axi_awsize == 3'd0);
  cp_aw_incr_size1 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_INCR && s_axi_awsize == 3'd1);
  cp_aw_incr_size2 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_INCR && s_axi_awsize == 3'd2);
  cp_aw_incr_size3 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_INCR && s_axi_awsize == 3'd3);
  cp_aw_incr_size4 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_INCR && s_axi_awsize == 3'd4);
  cp_aw_incr_size5 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_INCR && s_axi_awsize == 3'd5);
  cp_aw_incr_size6 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_INCR && s_axi_awsize == 3'd6);
  cp_aw_wrap_size0 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_WRAP && s_axi_awsize == 3'd0);
  cp_aw_wrap_size1 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_WRAP && s_axi_awsize == 3'd1);
  cp_aw_wrap_size2 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_WRAP && s_axi_awsize == 3'd2);
  cp_aw_wrap_size3 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_WRAP && s_axi_awsize == 3'd3);
  cp_aw_wrap_size4 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_WRAP && s_axi_awsize == 3'd4);
  cp_aw_wrap_size5 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_WRAP && s_axi_awsize == 3'd5);
  cp_aw_wrap_size6 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_WRAP && s_axi_awsize == 3'd6);

  // AW lengths and start
  cp_aw_len1 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awlen == 8'd0);
  cp_aw_len2 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awlen == 8'd1);
  cp_aw_len16 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awlen == 8'd15);
  cp_aw_len256 :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awlen == 8'd255);
  cp_aw_unaligned :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && (s_axi_awaddr[5:0] & ~(6'h3f << s_axi_awsize)) != 6'd0);

  // AW wrap window of one line or less, and of more than one line
  logic [15:0] aw_bytes;
  assign aw_bytes = ({8'd0, s_axi_awlen} + 16'd1) << s_axi_awsize;
  cp_aw_wrap_in_line :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_WRAP && aw_bytes <= 16'd64);
  cp_aw_wrap_across_lines :
  cover property (@(posedge clk) disable iff (!rst_n) aw_fire && s_axi_awburst == `LH_BURST_WRAP && aw_bytes > 16'd64);

  // subchannel of the first line of every read transaction
  logic [`LH_RD_TXNS-1:0] first_sub;

  always_ff @(posedge clk) begin
    if (head_valid) begin
      first_sub[head_txn] <= head_slot[5];
    end
  end

  // first line of a read returns while an older read of its ID waits on the other subchannel
  logic overtake;

  always_comb begin
    overtake = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int p = 0; p < `LH_RD_TXNS; p++) begin
        if (ready_valid[b] && has_pred[ready_txn[b*6+:6]] && id_link[p] && id_next[p] == ready_txn[b*6+:6] &&
            first_sub[p] != b[0]) begin
          overtake = 1'b1;
        end
      end
    end
  end

  cp_same_id_out_of_order :
  cover property (@(posedge clk) disable iff (!rst_n) overtake);

endmodule

module lh_axi_buffer_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] rob_free0,
    input logic [5:0] rob_free1,
    input logic [2:0] rd_voq_count,
    input logic [2:0] wr_voq_count,
    input logic       wdb_full
);

  cp_rob_bank_full :
  cover property (@(posedge clk) disable iff (!rst_n) rob_free0 == 6'd0 || rob_free1 == 6'd0);
  cp_wdb_full :
  cover property (@(posedge clk) disable iff (!rst_n) wdb_full);
  cp_rd_voq_full :
  cover property (@(posedge clk) disable iff (!rst_n) rd_voq_count == 3'd4);
  cp_wr_voq_full :
  cover property (@(posedge clk) disable iff (!rst_n) wr_voq_count == 3'd4);

endmodule

bind lh_axi lh_axi_cover u_lh_axi_cover (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_araddr(s_axi_araddr),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arsize(s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_awaddr(s_axi_awaddr),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .head_valid(head_valid),
    .head_txn(head_txn),
    .head_slot(head_slot),
    .ready_valid(ready_valid),
    .ready_txn(ready_txn),
    .has_pred(u_ar.has_pred_reg),
    .id_link(u_ar.id_link_reg),
    .id_next(u_ar.id_next_reg)
);

bind lh_axi lh_axi_buffer_cover u_lh_axi_buffer_cover (
    .clk(clk),
    .rst_n(rst_n),
    .rob_free0(u_rob.free_count_reg[0]),
    .rob_free1(u_rob.free_count_reg[1]),
    .rd_voq_count(u_rob.voq_count[0]),
    .wr_voq_count(u_wq.voq_count[0]),
    .wdb_full((&u_wr.wdb_busy_reg) && (u_wr.queue_fill_reg == u_wr.queue_tail_reg))
);
