`include "lh_defs.vh"

module lh_axi_wr (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 port_enable,
    input  wire [                         31:0] cfg_qos_map,
    input  wire [             `LH_AXI_ID_W-1:0] s_axi_awid,
    input  wire [           `LH_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [            `LH_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [                          2:0] s_axi_awsize,
    input  wire [                          1:0] s_axi_awburst,
    input  wire [                          3:0] s_axi_awqos,
    input  wire                                 s_axi_awvalid,
    output wire                                 s_axi_awready,
    input  wire [           `LH_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [           `LH_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                                 s_axi_wvalid,
    output wire                                 s_axi_wready,
    output wire [             `LH_AXI_ID_W-1:0] s_axi_bid,
    output wire [                          1:0] s_axi_bresp,
    output wire                                 s_axi_bvalid,
    input  wire                                 s_axi_bready,
    output wire                                 line_valid,
    output wire [          `LH_LINE_ADDR_W-1:0] line_addr,
    output wire [                         12:0] line_tag,
    input  wire                                 line_take,
    input  wire                                 wdb_read,
    input  wire [           `LH_WDB_SLOT_W-1:0] wdb_read_slot,
    output wire [`LH_LINE_W+`LH_AXI_STRB_W-1:0] wdb_read_data,
    input  wire [                          1:0] free_valid,
    input  wire [         2*`LH_WDB_SLOT_W-1:0] free_slot,
    input  wire [                          1:0] done_valid,
    input  wire [             2*`LH_WTAG_W-1:0] done_txn,
    input  wire                                 decerr_valid,
    input  wire [               `LH_WTAG_W-1:0] decerr_txn,
    input  wire [                `LH_SUBCH-1:0] wdone_valid,
    input  wire [              `LH_SUBCH*2-1:0] wdone_port,
    input  wire [     `LH_SUBCH*`LH_WTAG_W-1:0] wdone_tag,
    input  wire [                `LH_SUBCH-1:0] wdone_err,
    input  wire [                          1:0] port_id,
    output wire                                 empty
);

  localparam SUB = `LH_SUBCH;
  localparam TXNS = `LH_WR_TXNS;
  localparam TXN_W = `LH_WTAG_W;
  localparam SLOTS = `LH_WDB_SLOTS;
  localparam SLOT_W = `LH_WDB_SLOT_W;
  localparam WDB_W = `LH_LINE_W + `LH_AXI_STRB_W;

  integer e;
  integer k;

  // transaction fields
  reg [`LH_AXI_ID_W-1:0] id_reg[0:TXNS-1];
  reg [`LH_AXI_ADDR_W-1:0] addr_reg[0:TXNS-1];
  reg [`LH_AXI_LEN_W-1:0] len_reg[0:TXNS-1];
  reg [2:0] size_reg[0:TXNS-1];
  reg [1:0] burst_reg[0:TXNS-1];
  reg [1:0] class_reg[0:TXNS-1];
  reg [8:0] lines_reg[0:TXNS-1];
  reg [3:0] wrap_lines_reg[0:TXNS-1];

  // transaction state
  reg [TXNS-1:0] alloc_reg;
  reg [TXNS-1:0] alloc_next;
  reg [TXNS-1:0] data_done_reg;
  reg [TXNS-1:0] data_done_next;
  reg [TXNS-1:0] decerr_reg;
  reg [TXNS-1:0] decerr_next;
  reg [TXNS-1:0] slverr_reg;
  reg [TXNS-1:0] slverr_next;
  reg [8:0] pending_reg[0:TXNS-1];
  reg [8:0] pending_next[0:TXNS-1];

  reg [TXN_W:0] head_reg;
  reg [TXN_W:0] head_next;
  reg [TXN_W:0] tail_reg;
  reg [TXN_W:0] tail_next;
  reg [TXN_W:0] load_reg;
  reg [TXN_W:0] load_next;
  reg [TXN_W:0] split_reg;
  reg [TXN_W:0] split_next;
  reg [TXN_W:0] count_reg;
  reg [TXN_W:0] count_next;
  reg awready_reg;

  reg [SLOTS-1:0] wdb_busy_reg;
  reg [SLOTS-1:0] wdb_busy_next;

  wire [TXN_W-1:0] head_index;
  wire [TXN_W-1:0] tail_index;
  wire [TXN_W-1:0] load_index;
  wire [TXN_W-1:0] split_index;

  assign head_index  = head_reg[TXN_W-1:0];
  assign tail_index  = tail_reg[TXN_W-1:0];
  assign load_index  = load_reg[TXN_W-1:0];
  assign split_index = split_reg[TXN_W-1:0];

  // burst normalization at accept
  wire aw_fire;
  wire [2:0] size_clamp;
  wire [6:0] step_accept;
  reg [2:0] wrap_beats_log;
  wire is_wrap;
  wire is_fixed;
  wire [1:0] burst_norm;
  wire [`LH_AXI_ADDR_W-1:0] addr_aligned;
  wire [`LH_AXI_ADDR_W-1:0] addr_norm;
  wire [8:0] incr_end_line;
  wire [5:0] incr_end_unused;
  wire [3:0] wrap_log;
  wire [8:0] wrap_lines;
  wire [3:0] wrap_line_mask;
  wire [8:0] lines_norm;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign size_clamp = (s_axi_awsize > 3'd6) ? 3'd6 : s_axi_awsize;
  assign step_accept = 7'd1 << size_clamp;
  assign addr_aligned = s_axi_awaddr & ~{{(`LH_AXI_ADDR_W - 7) {1'b0}}, step_accept - 7'd1};

  always @(*) begin
    case (s_axi_awlen)
      8'd1: wrap_beats_log = 3'd1;
      8'd3: wrap_beats_log = 3'd2;
      8'd7: wrap_beats_log = 3'd3;
      8'd15: wrap_beats_log = 3'd4;
      default: wrap_beats_log = 3'd0;
    endcase
  end

  assign is_wrap = (s_axi_awburst == `LH_BURST_WRAP) && (wrap_beats_log != 3'd0);
  assign is_fixed = (s_axi_awburst == `LH_BURST_FIXED);
  assign burst_norm = is_fixed ? `LH_BURST_FIXED : (is_wrap ? `LH_BURST_WRAP : `LH_BURST_INCR);
  assign addr_norm = is_wrap ? addr_aligned : s_axi_awaddr;

  // lines of the burst, as the w walker will close them
  assign {incr_end_line, incr_end_unused} = {1'b0, {6'd0, s_axi_awlen} << size_clamp} +
                                           {9'd0, addr_aligned[5:0]};

  // a wrap window larger than a line revisits the first line when the start is not line aligned
  assign wrap_log = {1'b0, size_clamp} + {1'b0, wrap_beats_log};
  assign wrap_lines = (wrap_log <= 4'd6) ? 9'd1 :
                      ((9'd1 << (wrap_log - 4'd6)) + {8'd0, (addr_norm[5:0] != 6'd0)});
  assign wrap_line_mask = (wrap_log <= 4'd6) ? 4'd0 : ((4'd1 << (wrap_log - 4'd6)) - 4'd1);
  assign lines_norm = is_fixed ? 9'd1 : (is_wrap ? wrap_lines : (incr_end_line + 9'd1));

  // w walker
  reg walk_active_reg;
  reg walk_active_next;
  reg [TXN_W-1:0] walk_txn_reg;
  reg [TXN_W-1:0] walk_txn_next;
  reg [`LH_AXI_ADDR_W-1:0] walk_addr_reg;
  reg [`LH_AXI_ADDR_W-1:0] walk_addr_next;
  reg [`LH_AXI_LEN_W-1:0] walk_left_reg;
  reg [`LH_AXI_LEN_W-1:0] walk_left_next;
  reg [2:0] walk_size_reg;
  reg [2:0] walk_size_next;
  reg [1:0] walk_burst_reg;
  reg [1:0] walk_burst_next;
  reg [9:0] walk_mask_reg;
  reg [9:0] walk_mask_next;
  reg line_open_reg;
  reg line_open_next;
  reg [`LH_AXI_STRB_W-1:0] line_strb_reg;
  reg [`LH_AXI_STRB_W-1:0] line_strb_next;

  wire [`LH_AXI_ADDR_W-1:0] step;
  wire [`LH_AXI_ADDR_W-1:0] aligned;
  wire [`LH_AXI_ADDR_W-1:0] incr;
  wire [`LH_AXI_ADDR_W-1:0] wrap_mask;
  wire [`LH_AXI_ADDR_W-1:0] beat_next;
  wire [5:0] lane_top;
  wire [`LH_AXI_STRB_W-1:0] lanes;
  wire [`LH_AXI_STRB_W-1:0] strb_beat;
  wire [`LH_AXI_STRB_W-1:0] strb_merged;
  wire last_beat;
  wire line_close;

  assign step = {{(`LH_AXI_ADDR_W - 1) {1'b0}}, 1'b1} << walk_size_reg;
  assign aligned = walk_addr_reg & ~(step -{{(`LH_AXI_ADDR_W - 1) {1'b0}}, 1'b1});
  assign incr = aligned + step;
  assign wrap_mask = {{(`LH_AXI_ADDR_W - 10) {1'b0}}, walk_mask_reg};
  assign beat_next = (walk_burst_reg == `LH_BURST_FIXED) ? walk_addr_reg :
                     (walk_burst_reg == `LH_BURST_WRAP) ?
                     ((walk_addr_reg & ~wrap_mask) | (incr & wrap_mask)) : incr;
  assign last_beat = (walk_left_reg == {`LH_AXI_LEN_W{1'b0}});
  assign line_close = last_beat || (beat_next[`LH_AXI_ADDR_W-1:6] != walk_addr_reg[`LH_AXI_ADDR_W-1:6]);

  // byte lanes of a narrow or unaligned beat
  assign lane_top = aligned[5:0] + (step[5:0] - 6'd1);
  assign lanes = ({`LH_AXI_STRB_W{1'b1}} << walk_addr_reg[5:0]) &
                 ({`LH_AXI_STRB_W{1'b1}} >> (6'd63 - lane_top));
  assign strb_beat = s_axi_wstrb & lanes;
  assign strb_merged = (line_open_reg ? line_strb_reg : {`LH_AXI_STRB_W{1'b0}}) | strb_beat;

  // free wdb line
  wire [ SLOTS-1:0] wdb_free;
  wire [ SLOTS-1:0] wdb_lowest;
  reg  [SLOT_W-1:0] wdb_pick;

  assign wdb_free   = ~wdb_busy_reg;
  assign wdb_lowest = wdb_free & (~wdb_free + {{(SLOTS - 1) {1'b0}}, 1'b1});

  always @(*) begin
    wdb_pick = {SLOT_W{1'b0}};
    for (e = 0; e < SLOTS; e = e + 1) begin
      if (wdb_lowest[e]) begin
        wdb_pick = wdb_pick | e[SLOT_W-1:0];
      end
    end
  end

  // line splitter, one described line per cycle from the oldest burst not yet split
  reg split_active_reg;
  reg split_active_next;
  reg [TXN_W-1:0] split_txn_reg;
  reg [TXN_W-1:0] split_txn_next;
  reg [`LH_LINE_ADDR_W-1:0] split_line_reg;
  reg [`LH_LINE_ADDR_W-1:0] split_line_next;
  reg [8:0] split_left_reg;
  reg [8:0] split_left_next;
  reg [3:0] split_mask_reg;
  reg [3:0] split_mask_next;
  reg [1:0] split_class_reg;
  reg [1:0] split_class_next;

  wire split_load;
  wire split_valid;
  wire split_emit;
  wire [TXN_W-1:0] cur_txn;
  wire [`LH_LINE_ADDR_W-1:0] cur_line;
  wire [8:0] cur_left;
  wire [3:0] cur_mask;
  wire [1:0] cur_class;
  wire [`LH_LINE_ADDR_W-1:0] cur_line_step;
  wire [`LH_LINE_ADDR_W-1:0] cur_mask_wide;

  assign split_load = !split_active_reg && (split_reg != tail_reg);
  assign split_valid = split_active_reg || split_load;
  assign split_emit = split_valid && (|wdb_free);

  assign cur_txn = split_active_reg ? split_txn_reg : split_index;
  assign cur_line = split_active_reg ? split_line_reg : addr_reg[split_index][`LH_AXI_ADDR_W-1:6];
  assign cur_left = split_active_reg ? split_left_reg : lines_reg[split_index];
  assign cur_mask = split_active_reg ? split_mask_reg : wrap_lines_reg[split_index];
  assign cur_class = split_active_reg ? split_class_reg : class_reg[split_index];

  // a fixed burst is one line and an incr burst has no mask, so the masked step covers all three
  assign cur_mask_wide = {{(`LH_LINE_ADDR_W - 4) {1'b0}}, cur_mask};
  assign cur_line_step = (cur_mask == 4'd0) ? (cur_line + 1'b1) :
                         ((cur_line & ~cur_mask_wide) | ((cur_line + 1'b1) & cur_mask_wide));

  always @(*) begin
    split_active_next = split_active_reg;
    split_txn_next = cur_txn;
    split_line_next = cur_line;
    split_left_next = cur_left;
    split_mask_next = cur_mask;
    split_class_next = cur_class;
    split_next = split_reg;

    if (split_load) begin
      split_active_next = 1'b1;
      split_next = split_reg + 1'b1;
    end
    if (split_emit) begin
      split_active_next = (cur_left != 9'd1);
      split_line_next   = cur_line_step;
      split_left_next   = cur_left - 9'd1;
    end
  end

  // described lines in split order, each entry with its wdb slot. Entries from head to fill
  // hold data and wait for the map, and entries from fill to tail wait for W.
  localparam QUEUE_W = SLOT_W + 1;

  reg [SLOT_W-1:0] queue_slot_reg[0:SLOTS-1];
  reg [`LH_LINE_ADDR_W-1:0] queue_line_reg[0:SLOTS-1];
  reg [TXN_W-1:0] queue_txn_reg[0:SLOTS-1];
  reg [1:0] queue_class_reg[0:SLOTS-1];
  reg [SLOTS-1:0] queue_partial_reg;
  reg [QUEUE_W-1:0] queue_head_reg;
  reg [QUEUE_W-1:0] queue_fill_reg;
  reg [QUEUE_W-1:0] queue_tail_reg;

  wire [SLOT_W-1:0] queue_head_index;
  wire [SLOT_W-1:0] queue_fill_index;
  wire [SLOT_W-1:0] queue_tail_index;
  wire described;
  wire [SLOT_W-1:0] beat_slot;

  assign queue_head_index = queue_head_reg[SLOT_W-1:0];
  assign queue_fill_index = queue_fill_reg[SLOT_W-1:0];
  assign queue_tail_index = queue_tail_reg[SLOT_W-1:0];
  assign described = (queue_fill_reg != queue_tail_reg);
  assign beat_slot = queue_slot_reg[queue_fill_index];

  // w fills described lines only, so WREADY waits for the AW split
  wire w_fire;
  wire line_push;
  wire walk_load;

  assign s_axi_wready = walk_active_reg && described;
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign line_push = w_fire && line_close;
  assign walk_load = (!walk_active_reg || (w_fire && last_beat)) && (load_reg != tail_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg <= {QUEUE_W{1'b0}};
      queue_fill_reg <= {QUEUE_W{1'b0}};
      queue_tail_reg <= {QUEUE_W{1'b0}};
    end else begin
      if (line_take) begin
        queue_head_reg <= queue_head_reg + 1'b1;
      end
      if (line_push) begin
        queue_fill_reg <= queue_fill_reg + 1'b1;
      end
      if (split_emit) begin
        queue_tail_reg <= queue_tail_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (split_emit) begin
      queue_slot_reg[queue_tail_index]  <= wdb_pick;
      queue_line_reg[queue_tail_index]  <= cur_line;
      queue_txn_reg[queue_tail_index]   <= cur_txn;
      queue_class_reg[queue_tail_index] <= cur_class;
    end
    if (line_push) begin
      queue_partial_reg[queue_fill_index] <= ~&strb_merged;
    end
  end

  assign line_valid = (queue_head_reg != queue_fill_reg);
  assign line_addr = queue_line_reg[queue_head_index];
  assign line_tag = {
    queue_txn_reg[queue_head_index],
    queue_slot_reg[queue_head_index],
    queue_partial_reg[queue_head_index],
    queue_class_reg[queue_head_index]
  };

  // wrap window of the burst being loaded
  reg  [2:0] beats_log;
  wire [3:0] window_log;

  always @(*) begin
    case (len_reg[load_index])
      8'd1: beats_log = 3'd1;
      8'd3: beats_log = 3'd2;
      8'd7: beats_log = 3'd3;
      8'd15: beats_log = 3'd4;
      default: beats_log = 3'd0;
    endcase
  end

  assign window_log = {1'b0, size_reg[load_index]} + {1'b0, beats_log};

  always @(*) begin
    walk_active_next = walk_active_reg;
    walk_txn_next = walk_txn_reg;
    walk_addr_next = walk_addr_reg;
    walk_left_next = walk_left_reg;
    walk_size_next = walk_size_reg;
    walk_burst_next = walk_burst_reg;
    walk_mask_next = walk_mask_reg;
    line_open_next = line_open_reg;
    line_strb_next = line_strb_reg;
    load_next = load_reg;

    if (w_fire) begin
      walk_addr_next = beat_next;
      walk_left_next = walk_left_reg - 1'b1;
      line_open_next = !line_close;
      line_strb_next = strb_merged;
      if (last_beat) begin
        walk_active_next = 1'b0;
      end
    end

    if (walk_load) begin
      walk_active_next = 1'b1;
      walk_txn_next = load_index;
      walk_addr_next = addr_reg[load_index];
      walk_left_next = len_reg[load_index];
      walk_size_next = size_reg[load_index];
      walk_burst_next = burst_reg[load_index];
      walk_mask_next = (10'd1 << window_log) - 10'd1;
      load_next = load_reg + 1'b1;
    end
  end

  // b response register
  reg bvalid_reg;
  reg [`LH_AXI_ID_W-1:0] bid_reg;
  reg [1:0] bresp_reg;
  wire head_complete;
  wire b_load;

  assign head_complete = (count_reg != {(TXN_W + 1) {1'b0}}) && data_done_reg[head_index] &&
                         (pending_reg[head_index] == 9'd0);
  assign b_load = head_complete && (!bvalid_reg || s_axi_bready);

  // completion events
  reg [SUB-1:0] wdone_hit;
  reg [2:0] pending_drop;
  reg [3:0] pending_delta;

  always @(*) begin
    for (k = 0; k < SUB; k = k + 1) begin
      wdone_hit[k] = wdone_valid[k] && (wdone_port[k*2+:2] == port_id);
    end
  end

  always @(*) begin
    alloc_next = alloc_reg;
    data_done_next = data_done_reg;
    decerr_next = decerr_reg;
    slverr_next = slverr_reg;
    head_next = head_reg;
    tail_next = tail_reg;
    count_next = count_reg;

    // one add per entry of the pushed line less the completions
    for (e = 0; e < TXNS; e = e + 1) begin
      pending_drop = 3'd0;
      for (k = 0; k < 2; k = k + 1) begin
        if (done_valid[k] && (done_txn[k*TXN_W+:TXN_W] == e[TXN_W-1:0])) begin
          pending_drop = pending_drop + 3'd1;
        end
      end
      for (k = 0; k < SUB; k = k + 1) begin
        if (wdone_hit[k] && (wdone_tag[k*TXN_W+:TXN_W] == e[TXN_W-1:0])) begin
          pending_drop = pending_drop + 3'd1;
        end
      end
      pending_delta   = {3'd0, line_push && (walk_txn_reg == e[TXN_W-1:0])} - {1'b0, pending_drop};
      pending_next[e] = pending_reg[e] + {{5{pending_delta[3]}}, pending_delta};
    end

    for (k = 0; k < SUB; k = k + 1) begin
      if (wdone_hit[k] && wdone_err[k]) begin
        slverr_next[wdone_tag[k*TXN_W+:TXN_W]] = 1'b1;
      end
    end
    if (decerr_valid) begin
      decerr_next[decerr_txn] = 1'b1;
    end
    if (w_fire && last_beat) begin
      data_done_next[walk_txn_reg] = 1'b1;
    end

    if (b_load) begin
      alloc_next[head_index] = 1'b0;
      head_next = head_reg + 1'b1;
    end

    if (aw_fire) begin
      alloc_next[tail_index] = 1'b1;
      data_done_next[tail_index] = 1'b0;
      decerr_next[tail_index] = 1'b0;
      slverr_next[tail_index] = 1'b0;
      tail_next = tail_reg + 1'b1;
    end

    if (aw_fire && !b_load) begin
      count_next = count_reg + 1'b1;
    end else if (!aw_fire && b_load) begin
      count_next = count_reg - 1'b1;
    end
  end

  // wdb line ownership
  always @(*) begin
    wdb_busy_next = wdb_busy_reg;
    for (k = 0; k < 2; k = k + 1) begin
      if (free_valid[k]) begin
        wdb_busy_next[free_slot[k*SLOT_W+:SLOT_W]] = 1'b0;
      end
    end
    if (split_emit) begin
      wdb_busy_next[wdb_pick] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg <= {TXNS{1'b0}};
      data_done_reg <= {TXNS{1'b0}};
      decerr_reg <= {TXNS{1'b0}};
      slverr_reg <= {TXNS{1'b0}};
      head_reg <= {(TXN_W + 1) {1'b0}};
      tail_reg <= {(TXN_W + 1) {1'b0}};
      load_reg <= {(TXN_W + 1) {1'b0}};
      split_reg <= {(TXN_W + 1) {1'b0}};
      count_reg <= {(TXN_W + 1) {1'b0}};
      awready_reg <= 1'b0;
      wdb_busy_reg <= {SLOTS{1'b0}};
      walk_active_reg <= 1'b0;
      split_active_reg <= 1'b0;
      line_open_reg <= 1'b0;
      bvalid_reg <= 1'b0;
    end else begin
      alloc_reg <= alloc_next;
      data_done_reg <= data_done_next;
      decerr_reg <= decerr_next;
      slverr_reg <= slverr_next;
      head_reg <= head_next;
      tail_reg <= tail_next;
      load_reg <= load_next;
      split_reg <= split_next;
      count_reg <= count_next;
      awready_reg <= (count_next != TXNS[TXN_W:0]);
      wdb_busy_reg <= wdb_busy_next;
      walk_active_reg <= walk_active_next;
      split_active_reg <= split_active_next;
      line_open_reg <= line_open_next;
      if (b_load) begin
        bvalid_reg <= 1'b1;
      end else if (s_axi_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // pending counts are reset with their entry at accept
  always @(posedge clk) begin
    for (e = 0; e < TXNS; e = e + 1) begin
      if (!rst_n || (aw_fire && (tail_index == e[TXN_W-1:0]))) begin
        pending_reg[e] <= 9'd0;
      end else begin
        pending_reg[e] <= pending_next[e];
      end
    end
  end

  always @(posedge clk) begin
    walk_txn_reg <= walk_txn_next;
    walk_addr_reg <= walk_addr_next;
    walk_left_reg <= walk_left_next;
    walk_size_reg <= walk_size_next;
    walk_burst_reg <= walk_burst_next;
    walk_mask_reg <= walk_mask_next;
    line_strb_reg <= line_strb_next;
    split_txn_reg <= split_txn_next;
    split_line_reg <= split_line_next;
    split_left_reg <= split_left_next;
    split_mask_reg <= split_mask_next;
    split_class_reg <= split_class_next;
    if (b_load) begin
      bid_reg <= id_reg[head_index];
      bresp_reg <= decerr_reg[head_index] ? `LH_RESP_DECERR :
                   (slverr_reg[head_index] ? `LH_RESP_SLVERR : `LH_RESP_OKAY);
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      id_reg[tail_index] <= s_axi_awid;
      addr_reg[tail_index] <= addr_norm;
      len_reg[tail_index] <= s_axi_awlen;
      size_reg[tail_index] <= size_clamp;
      burst_reg[tail_index] <= burst_norm;
      class_reg[tail_index] <= cfg_qos_map[{s_axi_awqos, 1'b0}+:2];
      lines_reg[tail_index] <= lines_norm;
      wrap_lines_reg[tail_index] <= is_wrap ? wrap_line_mask : 4'd0;
    end
  end

  // wdb, data bytes under the strobes and the merged strobes of the line
  wire [  WDB_W-1:0] wdb_write_data;
  wire [WDB_W/8-1:0] wdb_write_mask;

  assign wdb_write_data = {strb_merged, s_axi_wdata};
  assign wdb_write_mask = {{(`LH_AXI_STRB_W / 8) {1'b1}}, strb_beat};

  lh_ram_1r1w #(
      .WIDTH    (WDB_W),
      .DEPTH    (SLOTS),
      .ADDR_W   (SLOT_W),
      .MASK_GRAN(8)
  ) u_wdb (
      .clk    (clk),
      .wr_en  (w_fire),
      .wr_addr(beat_slot),
      .wr_data(wdb_write_data),
      .wr_mask(wdb_write_mask),
      .rd_en  (wdb_read),
      .rd_addr(wdb_read_slot),
      .rd_data(wdb_read_data)
  );

  assign s_axi_awready = port_enable && awready_reg;
  assign s_axi_bvalid = bvalid_reg;
  assign s_axi_bid = bid_reg;
  assign s_axi_bresp = bresp_reg;
  assign empty = (count_reg == {(TXN_W + 1) {1'b0}}) && !bvalid_reg;

endmodule
