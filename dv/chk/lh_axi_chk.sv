`include "lh_defs.vh"

module lh_axi_chk #(
    parameter int PORT = 0
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                port_enable,
    input logic [`LH_AXI_ID_W-1:0]             s_axi_awid,
    input logic                                s_axi_awvalid,
    input logic                                s_axi_awready,
    input logic                                s_axi_wvalid,
    input logic                                s_axi_wready,
    input logic                                s_axi_wlast,
    input logic [`LH_AXI_ID_W-1:0]             s_axi_bid,
    input logic [1:0]                          s_axi_bresp,
    input logic                                s_axi_bvalid,
    input logic                                s_axi_bready,
    input logic [`LH_AXI_ID_W-1:0]             s_axi_arid,
    input logic [`LH_AXI_LEN_W-1:0]            s_axi_arlen,
    input logic                                s_axi_arvalid,
    input logic                                s_axi_arready,
    input logic [`LH_AXI_ID_W-1:0]             s_axi_rid,
    input logic [`LH_AXI_DATA_W-1:0]           s_axi_rdata,
    input logic [1:0]                          s_axi_rresp,
    input logic                                s_axi_rlast,
    input logic                                s_axi_rvalid,
    input logic                                s_axi_rready,
    input logic                                throttle,
    input logic [15:0]                         cfg_throttle_interval,
    input logic [1:0]                          map_valid,
    input logic [1:0]                          map_rsp_valid,
    input logic [`LH_SUBCH-1:0]                rd_voq_valid,
    input logic [`LH_SUBCH*`LH_RQ_W-1:0]       rd_voq_req,
    input logic [`LH_SUBCH-1:0]                rd_voq_ready,
    input logic [`LH_SUBCH-1:0]                wr_voq_valid,
    input logic [`LH_SUBCH*`LH_WQ_W-1:0]       wr_voq_req,
    input logic [`LH_SUBCH-1:0]                wr_voq_ready,
    input logic [`LH_SUBCH-1:0]                wr_data_valid,
    input logic [`LH_SUBCH-1:0]                ret_valid,
    input logic [`LH_SUBCH*2-1:0]              ret_port,
    input logic [`LH_SUBCH*5-1:0]              ret_slot,
    input logic                                idle,
    // rob slots
    input logic [63:0]                         rob_busy,
    input logic [63:0]                         rob_returned,
    input logic [63:0]                         rob_decerr,
    input logic                                rob_alloc,
    input logic [5:0]                          rob_alloc_slot,
    input logic                                rob_free,
    input logic [5:0]                          rob_free_slot,
    input logic                                rob_read,
    input logic [5:0]                          rob_read_slot,
    // wdb lines
    input logic [31:0]                         wdb_busy,
    input logic                                wdb_alloc,
    input logic [4:0]                          wdb_alloc_slot,
    input logic [1:0]                          wdb_free,
    input logic [9:0]                          wdb_free_slot,
    // r burst start
    input logic                                r_start,
    input logic [5:0]                          r_start_txn,
    input logic [63:0]                         r_slots_held,
    input logic [63:0]                         r_started,
    // map lanes with a line and a credit
    input logic [1:0]                          lane_ready
);

  localparam int Sub = `LH_SUBCH;
  localparam logic [1:0] PortId = PORT[1:0];

  // axi handshakes
  property p_stay(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  a_rvalid_stays : assert property (p_stay(s_axi_rvalid, s_axi_rready));
  a_bvalid_stays : assert property (p_stay(s_axi_bvalid, s_axi_bready));

  a_r_stable : assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=>
      $stable({s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}));
  a_b_stable : assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> $stable({s_axi_bid, s_axi_bresp}));

  a_no_exokay_r : assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rresp != `LH_RESP_EXOKAY);
  a_no_exokay_b : assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> s_axi_bresp != `LH_RESP_EXOKAY);

  // quiet in reset and until the port is first enabled
  logic enabled_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) enabled_seen <= 1'b0;
    else if (port_enable) enabled_seen <= 1'b1;
  end

  a_reset_quiet : assert property (@(posedge clk)
      !rst_n |=> !s_axi_rvalid && !s_axi_bvalid && !s_axi_awready && !s_axi_arready &&
                 !s_axi_wready);
  a_enable_quiet : assert property (@(posedge clk) disable iff (!rst_n)
      !enabled_seen && !port_enable |->
      !s_axi_rvalid && !s_axi_bvalid && !s_axi_awready && !s_axi_arready && !s_axi_wready);
  a_no_accept_disabled : assert property (@(posedge clk) disable iff (!rst_n)
      !port_enable |-> !s_axi_awready && !s_axi_arready);

  // r bursts: contiguous, and rlast on the beat given by arlen
  int unsigned len_q[256][$];
  bit in_burst;
  logic [`LH_AXI_ID_W-1:0] burst_id;
  int unsigned burst_len;
  int unsigned burst_beat;
  logic [`LH_AXI_ID_W-1:0] b_id_q[$];
  bit w_in_burst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) len_q[i].delete();
      b_id_q.delete();
      in_burst <= 1'b0;
    end else begin
      if (s_axi_arvalid && s_axi_arready) len_q[s_axi_arid].push_back(s_axi_arlen);
      if (s_axi_awvalid && s_axi_awready) b_id_q.push_back(s_axi_awid);
      if (s_axi_rvalid && s_axi_rready) begin
        automatic int unsigned len = burst_len;
        automatic int unsigned beat = burst_beat;
        if (!in_burst) begin
          a_r_known : assert (len_q[s_axi_rid].size() > 0)
          else $error("r beat with id %0d and no burst outstanding", s_axi_rid);
          len = (len_q[s_axi_rid].size() > 0) ? len_q[s_axi_rid].pop_front() : 0;
          beat = 0;
          burst_id <= s_axi_rid;
          burst_len <= len;
        end else begin
          a_r_contiguous : assert (s_axi_rid == burst_id)
          else $error("r burst of id %0d interleaved by id %0d", burst_id, s_axi_rid);
        end
        a_rlast : assert (s_axi_rlast == (beat == len))
        else $error("rlast %0d on beat %0d of %0d", s_axi_rlast, beat, len + 1);
        burst_beat <= beat + 1;
        in_burst <= !s_axi_rlast;
      end
      if (s_axi_bvalid && s_axi_bready) begin
        a_b_order : assert (b_id_q.size() > 0 && b_id_q[0] == s_axi_bid)
        else $error("b with id %0d out of aw order", s_axi_bid);
        if (b_id_q.size() > 0) void'(b_id_q.pop_front());
      end
    end
  end

  // w data is only taken for an accepted aw
  always_ff @(posedge clk) begin
    if (!rst_n) w_in_burst <= 1'b0;
    else if (s_axi_wvalid && s_axi_wready) w_in_burst <= !s_axi_wlast;
  end

  // map responses come back on their own lane two cycles after the request
  for (genvar k = 0; k < 2; k++) begin : g_lane
    a_map_latency : assert property (@(posedge clk) disable iff (!rst_n)
        map_rsp_valid[k] == $past(map_valid[k], 2));
  end

  // a throttled port sends one line of either lane per interval
  logic [15:0] since_send;

  always_ff @(posedge clk) begin
    if (!rst_n) since_send <= 16'hffff;
    else if (|map_valid) since_send <= 16'd1;
    else if (since_send != 16'hffff) since_send <= since_send + 16'd1;
  end

  a_throttle_one_lane : assert property (@(posedge clk) disable iff (!rst_n)
      throttle |-> $onehot0(map_valid));
  a_throttle_interval : assert property (@(posedge clk) disable iff (!rst_n)
      throttle && |map_valid |-> since_send >= cfg_throttle_interval);

  // when both lanes want a throttled slot, the lane that did not send last wins
  logic [1:0] last_lane;

  always_ff @(posedge clk) begin
    if (!rst_n) last_lane <= 2'b10;
    else if ($onehot(map_valid)) last_lane <= map_valid;
  end

  a_throttle_alternate : assert property (@(posedge clk) disable iff (!rst_n)
      throttle && &lane_ready && |map_valid |-> map_valid != last_lane);

  // queue handshakes
  for (genvar s = 0; s < Sub; s++) begin : g_queue
    a_rd_voq_stays : assert property (@(posedge clk) disable iff (!rst_n)
        rd_voq_valid[s] && !rd_voq_ready[s] |=>
        rd_voq_valid[s] && $stable(rd_voq_req[s*`LH_RQ_W+:`LH_RQ_W]));
    a_wr_voq_stable : assert property (@(posedge clk) disable iff (!rst_n)
        wr_voq_valid[s] && !wr_voq_ready[s] |=> $stable(wr_voq_req[s*`LH_WQ_W+:`LH_WQ_W]));
    a_wr_data_follows : assert property (@(posedge clk) disable iff (!rst_n)
        wr_voq_valid[s] && wr_voq_ready[s] |=> wr_data_valid[s]);
    a_wr_data_only : assert property (@(posedge clk) disable iff (!rst_n)
        wr_data_valid[s] |-> $past(wr_voq_valid[s] && wr_voq_ready[s]));
    a_ret_issued : assert property (@(posedge clk) disable iff (!rst_n)
        ret_valid[s] && ret_port[s*2+:2] == PortId |->
        rob_busy[{s[0], ret_slot[s*5+:5]}] && !rob_returned[{s[0], ret_slot[s*5+:5]}] &&
        !rob_decerr[{s[0], ret_slot[s*5+:5]}]);
  end

  a_one_write_offer : assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(wr_voq_valid));

  // rob and wdb slot accounting
  a_rob_alloc_free : assert property (@(posedge clk) disable iff (!rst_n)
      rob_alloc |-> !rob_busy[rob_alloc_slot]);
  a_rob_free_busy : assert property (@(posedge clk) disable iff (!rst_n)
      rob_free |-> rob_busy[rob_free_slot] && rob_returned[rob_free_slot]);
  a_rob_read_ready : assert property (@(posedge clk) disable iff (!rst_n)
      rob_read |-> rob_busy[rob_read_slot] && rob_returned[rob_read_slot]);
  a_wdb_alloc_free : assert property (@(posedge clk) disable iff (!rst_n)
      wdb_alloc |-> !wdb_busy[wdb_alloc_slot]);
  for (genvar k = 0; k < 2; k++) begin : g_wdb_free
    a_wdb_free_busy : assert property (@(posedge clk) disable iff (!rst_n)
        wdb_free[k] |-> wdb_busy[wdb_free_slot[k*5+:5]]);
  end
  a_wdb_free_distinct : assert property (@(posedge clk) disable iff (!rst_n)
      &wdb_free |-> wdb_free_slot[4:0] != wdb_free_slot[9:5]);

  a_r_start_once : assert property (@(posedge clk) disable iff (!rst_n)
      r_start |-> !r_started[r_start_txn]);

  a_idle_quiet : assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !s_axi_rvalid && !s_axi_bvalid && rd_voq_valid == '0 && wr_voq_valid == '0);

endmodule

module lh_axi_fifo_chk #(
    parameter int DEPTH = 4,
    parameter int IDX_W = 2
) (
    input logic           clk,
    input logic           rst_n,
    input logic           push,
    input logic           pop,
    input logic           head_valid,
    input logic [IDX_W:0] count
);

  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
      push && !pop |-> count < DEPTH);
  a_no_underflow : assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> head_valid);

endmodule

module lh_axi_ar_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    load,
    input logic [5:0]              split_index,
    input logic [`LH_AXI_ID_W-1:0] walk_id,
    input logic [`LH_AXI_ID_W-1:0] split_id,
    input logic                    cand_valid,
    input logic [`LH_AXI_ID_W-1:0] cand_id,
    input logic [`LH_AXI_ID_W-1:0] cand_table_id,
    input logic                    successor_ready,
    input logic [5:0]              successor,
    input logic [5:0]              next_read_index,
    input logic [`LH_AXI_ID_W-1:0] next_id,
    input logic [`LH_AXI_ID_W-1:0] successor_table_id,
    input logic                    ar_fire,
    input logic [5:0]              alloc_index,
    input logic                    done_valid,
    input logic [5:0]              done_txn,
    input logic                    start,
    input logic [5:0]              start_index,
    input logic [63:0]             alloc,
    input logic [63:0]             slots_held,
    input logic [6:0]              count
);

  // each table copy returns the record of the index its reader uses
  a_walk_record : assert property (@(posedge clk) disable iff (!rst_n)
      load |-> walk_id == split_id);
  a_cand_record : assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid |-> cand_id == cand_table_id);
  a_next_fetched : assert property (@(posedge clk) disable iff (!rst_n)
      successor_ready |-> $past(next_read_index) == successor);
  a_next_record : assert property (@(posedge clk) disable iff (!rst_n)
      successor_ready |-> next_id == successor_table_id);

  // entries are taken free and freed taken, and the count follows them
  a_alloc_free : assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire |-> !alloc[alloc_index]);
  a_done_taken : assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> alloc[done_txn]);
  a_count : assert property (@(posedge clk) disable iff (!rst_n)
      count == 7'($countones(alloc)));

  // undelivered bursts in ar order, kept apart from the table. A burst starts with every
  // line holding a slot, unless it is the oldest undelivered one.
  int order_q[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_q.delete();
    end else begin
      if (start && !slots_held[start_index]) begin
        a_rob_slot_rule : assert (order_q.size() > 0 && order_q[0] == int'(start_index))
        else $error("burst %0d started without its slots and is not the oldest undelivered", start_index);
      end
      if (done_valid)
        foreach (order_q[i])
          if (order_q[i] == int'(done_txn)) begin
            order_q.delete(i);
            break;
          end
      if (ar_fire) order_q.push_back(int'(alloc_index));
    end
  end

endmodule

bind lh_axi lh_axi_chk #(
    .PORT(PORT)
) u_lh_axi_chk (
    .rob_busy      (u_rob.busy_reg),
    .rob_returned  (u_rob.returned_reg),
    .rob_decerr    (u_rob.decerr_reg),
    .rob_alloc     (u_rob.alloc),
    .rob_alloc_slot(u_rob.alloc_slot),
    .rob_free      (u_rob.r_free),
    .rob_free_slot (u_rob.r_free_slot),
    .rob_read      (u_rob.r_read),
    .rob_read_slot (u_rob.r_read_slot),
    .wdb_busy      (u_wr.wdb_busy_reg),
    .wdb_alloc     (u_wr.split_emit),
    .wdb_alloc_slot(u_wr.wdb_pick),
    .wdb_free      (u_wr.free_valid),
    .wdb_free_slot (u_wr.free_slot),
    .r_start       (u_ar.pick_take),
    .r_start_txn   (u_ar.start_index),
    .r_slots_held  (u_ar.slots_held_reg),
    .r_started     (u_ar.started_reg),
    .lane_ready    (u_map.ready),
    .*
);

// w fills the described line at the fill pointer, which belongs to the burst the walker is on
module lh_axi_wr_chk #(
    parameter int TXN_W  = 5,
    parameter int SLOT_W = 5
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       w_fire,
    input logic                       split_emit,
    input logic [TXN_W-1:0]           walk_txn,
    input logic [`LH_LINE_ADDR_W-1:0] walk_line,
    input logic [TXN_W-1:0]           fill_txn,
    input logic [`LH_LINE_ADDR_W-1:0] fill_line,
    input logic [SLOT_W:0]            queue_head,
    input logic [SLOT_W:0]            queue_fill,
    input logic [SLOT_W:0]            queue_tail,
    input logic [31:0]                wdb_busy
);

  logic [SLOT_W:0] queued;
  logic [SLOT_W:0] filled;

  assign queued = queue_tail - queue_head;
  assign filled = queue_fill - queue_head;

  a_fill_txn : assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> fill_txn == walk_txn);
  a_fill_line : assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> fill_line == walk_line)
  else $error("w beat in line %h fills the line described for %h", walk_line, fill_line);
  a_queue_order : assert property (@(posedge clk) disable iff (!rst_n)
      filled <= queued && queued <= (SLOT_W + 1)'($countones(wdb_busy)));
  a_split_room : assert property (@(posedge clk) disable iff (!rst_n)
      split_emit |-> queued < (SLOT_W + 1)'(1 << SLOT_W));

endmodule

bind lh_axi_wr lh_axi_wr_chk #(
    .TXN_W (TXN_W),
    .SLOT_W(SLOT_W)
) u_lh_axi_wr_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .w_fire    (w_fire),
    .split_emit(split_emit),
    .walk_txn  (walk_txn_reg),
    .walk_line (walk_addr_reg[`LH_AXI_ADDR_W-1:6]),
    .fill_txn  (queue_txn_reg[queue_fill_index]),
    .fill_line (queue_line_reg[queue_fill_index]),
    .queue_head(queue_head_reg),
    .queue_fill(queue_fill_reg),
    .queue_tail(queue_tail_reg),
    .wdb_busy  (wdb_busy_reg)
);

bind lh_axi_fifo lh_axi_fifo_chk #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_lh_axi_fifo_chk (
    .*
);

bind lh_axi_ar lh_axi_ar_chk u_lh_axi_ar_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .load              (load),
    .split_index       (split_index),
    .walk_id           (walk_record[REC_ID+:`LH_AXI_ID_W]),
    .split_id          (id_reg[split_index]),
    .cand_valid        (cand_valid_reg),
    .cand_id           (cand_record[REC_ID+:`LH_AXI_ID_W]),
    .cand_table_id     (id_reg[cand_txn_reg]),
    .successor_ready   (successor_ready),
    .successor         (successor),
    .next_read_index   (next_read_index),
    .next_id           (next_record[REC_ID+:`LH_AXI_ID_W]),
    .successor_table_id(id_reg[successor]),
    .ar_fire           (ar_fire),
    .alloc_index       (alloc_index),
    .done_valid        (done_valid),
    .done_txn          (done_txn),
    .start             (pick_take),
    .start_index       (start_index),
    .alloc             (alloc_reg),
    .slots_held        (slots_held_reg),
    .count             (count_reg)
);
