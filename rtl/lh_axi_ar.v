`include "lh_defs.vh"

module lh_axi_ar (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       port_enable,
    input  wire [               31:0] cfg_qos_map,
    input  wire [   `LH_AXI_ID_W-1:0] s_axi_arid,
    input  wire [ `LH_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [  `LH_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [                2:0] s_axi_arsize,
    input  wire [                1:0] s_axi_arburst,
    input  wire [                3:0] s_axi_arqos,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,
    output wire                       line_valid,
    output wire [`LH_LINE_ADDR_W-1:0] line_addr,
    output wire [                5:0] line_txn,
    output wire                       line_first,
    output wire                       line_last,
    output wire [                1:0] line_class,
    input  wire                       line_take,
    input  wire                       head_valid,
    input  wire [                5:0] head_txn,
    input  wire [                5:0] head_slot,
    input  wire                       alloc_last_valid,
    input  wire [                5:0] alloc_last_txn,
    input  wire [                2:0] ready_valid,
    input  wire [               17:0] ready_txn,
    output wire                       pick_valid,
    output wire [                5:0] pick_txn,
    output wire [   `LH_AXI_ID_W-1:0] pick_id,
    output wire [               11:0] pick_addr,
    output wire [  `LH_AXI_LEN_W-1:0] pick_len,
    output wire [                2:0] pick_size,
    output wire [                1:0] pick_burst,
    output wire [                5:0] pick_slot,
    input  wire                       pick_take,
    input  wire                       done_valid,
    input  wire [                5:0] done_txn,
    input  wire                       held_valid,
    input  wire [                5:0] held_txn,
    output wire                       empty
);

  localparam TXNS = `LH_RD_TXNS;
  localparam TXN_W = 6;

  // transaction record, one word of the tables
  localparam REC_ID = 0;
  localparam REC_ADDR = REC_ID + `LH_AXI_ID_W;
  localparam REC_LEN = REC_ADDR + `LH_AXI_ADDR_W;
  localparam REC_SIZE = REC_LEN + `LH_AXI_LEN_W;
  localparam REC_BURST = REC_SIZE + 3;
  localparam REC_CLASS = REC_BURST + 2;
  localparam REC_LINES = REC_CLASS + 2;
  localparam REC_WRAP = REC_LINES + 9;
  localparam REC_W = REC_WRAP + 4;

  integer e;
  integer k;

  // lowest set bit, found per group of eight and then within the group
  function [2:0] lowest8;
    input [7:0] bits;
    begin
      casez (bits)
        8'b???????1: lowest8 = 3'd0;
        8'b??????10: lowest8 = 3'd1;
        8'b?????100: lowest8 = 3'd2;
        8'b????1000: lowest8 = 3'd3;
        8'b???10000: lowest8 = 3'd4;
        8'b??100000: lowest8 = 3'd5;
        8'b?1000000: lowest8 = 3'd6;
        default: lowest8 = 3'd7;
      endcase
    end
  endfunction

  function [5:0] lowest64;
    input [63:0] bits;
    reg [7:0] group_any;
    reg [2:0] group;
    integer i;
    begin
      for (i = 0; i < 8; i = i + 1) begin
        group_any[i] = |bits[i*8+:8];
      end
      group = lowest8(group_any);
      lowest64 = {group, lowest8(bits[group*8+:8])};
    end
  endfunction

  // fields searched or read at several indices in one cycle, in flops
  reg [`LH_AXI_ID_W-1:0] id_reg[0:TXNS-1];
  reg [TXN_W-1:0] id_next_reg[0:TXNS-1];
  reg [5:0] head_slot_reg[0:TXNS-1];

  // transaction state
  reg [TXNS-1:0] alloc_reg;
  reg [TXNS-1:0] alloc_next;
  reg [TXNS-1:0] started_reg;
  reg [TXNS-1:0] started_next;
  reg [TXNS-1:0] has_pred_reg;
  reg [TXNS-1:0] has_pred_next;
  reg [TXNS-1:0] is_tail_reg;
  reg [TXNS-1:0] is_tail_next;
  reg [TXNS-1:0] id_link_reg;
  reg [TXNS-1:0] id_link_next;
  reg [TXNS-1:0] slots_held_reg;
  reg [TXNS-1:0] slots_held_next;
  reg [TXNS-1:0] first_ready_reg;
  reg [TXNS-1:0] first_ready_next;

  reg [TXN_W:0] count_reg;
  reg [TXN_W:0] count_next;
  reg arready_reg;

  // free entries, and the entries in ar order up to their split
  reg [TXN_W-1:0] free_list_reg[0:TXNS-1];
  reg [TXN_W:0] free_read_reg;
  reg [TXN_W:0] free_read_next;
  reg [TXN_W:0] free_write_reg;
  reg [TXN_W:0] free_write_next;
  reg [TXN_W-1:0] order_reg[0:TXNS-1];
  reg [TXN_W:0] order_write_reg;
  reg [TXN_W:0] order_write_next;
  reg [TXN_W:0] split_reg;
  reg [TXN_W:0] split_next;
  reg [TXN_W-1:0] pick_base_reg;

  // line walker
  reg walk_active_reg;
  reg walk_active_next;
  reg [TXN_W-1:0] walk_txn_reg;
  reg [TXN_W-1:0] walk_txn_next;
  reg [`LH_LINE_ADDR_W-1:0] walk_line_reg;
  reg [`LH_LINE_ADDR_W-1:0] walk_line_next;
  reg [8:0] walk_left_reg;
  reg [8:0] walk_left_next;
  reg walk_wrap_reg;
  reg walk_wrap_next;
  reg [3:0] walk_mask_reg;
  reg [3:0] walk_mask_next;
  reg walk_first_reg;
  reg walk_first_next;
  reg [1:0] walk_class_reg;
  reg [1:0] walk_class_next;

  wire [TXN_W-1:0] alloc_index;
  wire [TXN_W-1:0] split_index;

  assign alloc_index = free_list_reg[free_read_reg[TXN_W-1:0]];
  assign split_index = order_reg[split_reg[TXN_W-1:0]];

  // burst normalization at accept
  wire ar_fire;
  wire [2:0] size_clamp;
  wire [6:0] step;
  wire wrap_len_ok;
  wire is_wrap;
  wire is_fixed;
  wire [1:0] burst_norm;
  wire [`LH_AXI_ADDR_W-1:0] addr_aligned;
  wire [`LH_AXI_ADDR_W-1:0] addr_norm;
  wire [8:0] incr_end_line;
  wire [5:0] incr_end_unused;
  wire [8:0] incr_lines;
  reg [2:0] wrap_beats_log;
  wire [3:0] wrap_log;
  wire [8:0] wrap_lines;
  wire [3:0] wrap_line_mask;
  wire [8:0] lines_norm;
  wire [1:0] class_norm;

  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign size_clamp = (s_axi_arsize > 3'd6) ? 3'd6 : s_axi_arsize;
  assign step = 7'd1 << size_clamp;
  assign addr_aligned = s_axi_araddr & ~{{(`LH_AXI_ADDR_W - 7) {1'b0}}, step - 7'd1};

  always @(*) begin
    case (s_axi_arlen)
      8'd1: wrap_beats_log = 3'd1;
      8'd3: wrap_beats_log = 3'd2;
      8'd7: wrap_beats_log = 3'd3;
      8'd15: wrap_beats_log = 3'd4;
      default: wrap_beats_log = 3'd0;
    endcase
  end

  assign wrap_len_ok = (wrap_beats_log != 3'd0);
  assign is_wrap = (s_axi_arburst == `LH_BURST_WRAP) && wrap_len_ok;
  assign is_fixed = (s_axi_arburst == `LH_BURST_FIXED);
  assign burst_norm = is_fixed ? `LH_BURST_FIXED : (is_wrap ? `LH_BURST_WRAP : `LH_BURST_INCR);
  assign addr_norm = is_wrap ? addr_aligned : s_axi_araddr;

  assign {incr_end_line, incr_end_unused} = {1'b0, {6'd0, s_axi_arlen} << size_clamp} +
                                           {9'd0, addr_aligned[5:0]};
  assign incr_lines = incr_end_line + 9'd1;

  // a wrap window larger than a line revisits the first line when the start is not line aligned
  assign wrap_log = {1'b0, size_clamp} + {1'b0, wrap_beats_log};
  assign wrap_lines = (wrap_log <= 4'd6) ? 9'd1 :
                      ((9'd1 << (wrap_log - 4'd6)) + {8'd0, (addr_norm[5:0] != 6'd0)});
  assign wrap_line_mask = (wrap_log <= 4'd6) ? 4'd0 : ((4'd1 << (wrap_log - 4'd6)) - 4'd1);
  assign lines_norm = is_fixed ? 9'd1 : (is_wrap ? wrap_lines : incr_lines);
  assign class_norm = cfg_qos_map[{s_axi_arqos, 1'b0}+:2];

  // same-id predecessor lookup
  reg [TXNS-1:0] tail_match;
  wire [TXNS-1:0] done_hit;
  wire pred_found;

  always @(*) begin
    for (e = 0; e < TXNS; e = e + 1) begin
      tail_match[e] = alloc_reg[e] && is_tail_reg[e] && (id_reg[e] == s_axi_arid);
    end
  end

  assign done_hit   = done_valid ? ({{(TXNS - 1) {1'b0}}, 1'b1} << done_txn) : {TXNS{1'b0}};
  assign pred_found = |(tail_match & ~done_hit);

  // line walker load
  wire [REC_W-1:0] walk_record;
  wire [REC_W-1:0] cand_record;
  wire [REC_W-1:0] next_record;
  wire [REC_W-1:0] pick_record;
  wire walk_last;
  wire walk_free;
  wire load;
  wire [`LH_LINE_ADDR_W-1:0] walk_line_step;

  assign walk_last = walk_active_reg && line_take && (walk_left_reg == 9'd1);
  assign walk_free = !walk_active_reg || walk_last;
  assign load = walk_free && (split_reg != order_write_reg);
  assign walk_line_step = walk_line_reg + {{(`LH_LINE_ADDR_W - 1) {1'b0}}, 1'b1};

  always @(*) begin
    walk_active_next = walk_active_reg;
    walk_txn_next = walk_txn_reg;
    walk_line_next = walk_line_reg;
    walk_left_next = walk_left_reg;
    walk_wrap_next = walk_wrap_reg;
    walk_mask_next = walk_mask_reg;
    walk_first_next = walk_first_reg;
    walk_class_next = walk_class_reg;
    split_next = split_reg;

    if (walk_active_reg && line_take) begin
      walk_left_next  = walk_left_reg - 9'd1;
      walk_first_next = 1'b0;
      if (walk_wrap_reg) begin
        walk_line_next = (walk_line_reg & ~{{(`LH_LINE_ADDR_W - 4) {1'b0}}, walk_mask_reg}) |
                         (walk_line_step & {{(`LH_LINE_ADDR_W - 4) {1'b0}}, walk_mask_reg});
      end else begin
        walk_line_next = walk_line_step;
      end
    end
    if (walk_last) begin
      walk_active_next = 1'b0;
    end

    if (load) begin
      walk_active_next = 1'b1;
      walk_txn_next = split_index;
      walk_line_next = walk_record[REC_ADDR+6+:`LH_LINE_ADDR_W];
      walk_left_next = walk_record[REC_LINES+:9];
      walk_wrap_next = (walk_record[REC_BURST+:2] == `LH_BURST_WRAP);
      walk_mask_next = walk_record[REC_WRAP+:4];
      walk_first_next = 1'b1;
      walk_class_next = walk_record[REC_CLASS+:2];
      split_next = split_reg + 1'b1;
    end
  end

  // next eligible burst in round robin order, held in a register for r
  reg                      cand_valid_reg;
  reg  [        TXN_W-1:0] cand_txn_reg;
  reg  [              5:0] cand_slot_reg;

  reg  [         TXNS-1:0] eligible;
  wire [         TXNS-1:0] cand_onehot;
  wire [         TXNS-1:0] others;
  wire [         TXNS-1:0] from_base;
  wire [         TXNS-1:0] others_above;
  wire                     hold_any;
  wire [        TXN_W-1:0] others_index;
  wire                     others_valid;

  // a burst may start before all its lines hold a slot only while no other burst holds
  // slots, which makes it the oldest undelivered burst, because bursts are split in ar order
  assign hold_any = |(alloc_reg & slots_held_reg);

  always @(*) begin
    for (e = 0; e < TXNS; e = e + 1) begin
      eligible[e] = alloc_reg[e] && !started_reg[e] && !has_pred_reg[e] && first_ready_reg[e] &&
                    (slots_held_reg[e] || !hold_any);
    end
  end

  // the held candidate is still eligible, so it is masked out and the rest searched
  assign cand_onehot = cand_valid_reg ? ({{(TXNS - 1) {1'b0}}, 1'b1} << cand_txn_reg) :
                       {TXNS{1'b0}};
  assign others = eligible & ~cand_onehot;
  assign from_base = {TXNS{1'b1}} << pick_base_reg;
  assign others_above = others & from_base;
  assign others_index = (|others_above) ? lowest64(others_above) : lowest64(others);
  assign others_valid = |others;

  // the same-id successor of the youngest burst held by r can follow it without a gap, and
  // it is taken only when no other burst waits so that one id cannot hold r
  wire [TXN_W-1:0] successor;
  wire successor_ready;
  wire use_successor;
  wire [TXN_W-1:0] start_index;

  assign successor = id_next_reg[held_txn];
  assign successor_ready = held_valid && id_link_reg[held_txn] && alloc_reg[successor] &&
                           !started_reg[successor] && first_ready_reg[successor] &&
                           (slots_held_reg[successor] || !hold_any);
  assign use_successor = successor_ready && !cand_valid_reg;
  assign start_index = use_successor ? successor : cand_txn_reg;

  // keep the candidate until it starts, then search on from the index after it
  wire take_cand;
  wire keep_cand;
  wire cand_valid_next;

  assign take_cand = pick_take && !use_successor;
  assign keep_cand = cand_valid_reg && !take_cand;
  assign cand_valid_next = keep_cand || others_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= 1'b0;
      pick_base_reg  <= {TXN_W{1'b0}};
    end else begin
      cand_valid_reg <= cand_valid_next;
      if (take_cand) begin
        pick_base_reg <= cand_txn_reg + 1'b1;
      end
    end
  end

  // the pick table is read with the candidate, so its read data is the candidate's record
  always @(posedge clk) begin
    if (!keep_cand) begin
      cand_txn_reg  <= others_index;
      cand_slot_reg <= head_slot_reg[others_index];
    end
  end

  // state update, an entry is freed as its last beat leaves the rob
  always @(*) begin
    alloc_next = alloc_reg;
    started_next = started_reg;
    has_pred_next = has_pred_reg;
    is_tail_next = is_tail_reg;
    id_link_next = id_link_reg;
    slots_held_next = slots_held_reg;
    first_ready_next = first_ready_reg;
    free_read_next = free_read_reg;
    free_write_next = free_write_reg;
    order_write_next = order_write_reg;
    count_next = count_reg;

    if (alloc_last_valid) begin
      slots_held_next[alloc_last_txn] = 1'b1;
    end
    for (k = 0; k < 3; k = k + 1) begin
      if (ready_valid[k]) begin
        first_ready_next[ready_txn[k*TXN_W+:TXN_W]] = 1'b1;
      end
    end

    if (pick_take) begin
      started_next[start_index] = 1'b1;
    end

    if (done_valid) begin
      alloc_next[done_txn] = 1'b0;
      is_tail_next[done_txn] = 1'b0;
      free_write_next = free_write_reg + 1'b1;
      if (id_link_reg[done_txn]) begin
        has_pred_next[id_next_reg[done_txn]] = 1'b0;
      end
    end

    if (ar_fire) begin
      for (e = 0; e < TXNS; e = e + 1) begin
        if (tail_match[e]) begin
          is_tail_next[e] = 1'b0;
          id_link_next[e] = 1'b1;
        end
      end
      alloc_next[alloc_index] = 1'b1;
      started_next[alloc_index] = 1'b0;
      has_pred_next[alloc_index] = pred_found;
      is_tail_next[alloc_index] = 1'b1;
      id_link_next[alloc_index] = 1'b0;
      slots_held_next[alloc_index] = 1'b0;
      first_ready_next[alloc_index] = 1'b0;
      free_read_next = free_read_reg + 1'b1;
      order_write_next = order_write_reg + 1'b1;
    end

    if (ar_fire && !done_valid) begin
      count_next = count_reg + 1'b1;
    end else if (!ar_fire && done_valid) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg <= {TXNS{1'b0}};
      started_reg <= {TXNS{1'b0}};
      has_pred_reg <= {TXNS{1'b0}};
      is_tail_reg <= {TXNS{1'b0}};
      id_link_reg <= {TXNS{1'b0}};
      slots_held_reg <= {TXNS{1'b0}};
      first_ready_reg <= {TXNS{1'b0}};
      free_read_reg <= {(TXN_W + 1) {1'b0}};
      free_write_reg <= TXNS[TXN_W:0];
      order_write_reg <= {(TXN_W + 1) {1'b0}};
      split_reg <= {(TXN_W + 1) {1'b0}};
      count_reg <= {(TXN_W + 1) {1'b0}};
      arready_reg <= 1'b0;
      walk_active_reg <= 1'b0;
    end else begin
      alloc_reg <= alloc_next;
      started_reg <= started_next;
      has_pred_reg <= has_pred_next;
      is_tail_reg <= is_tail_next;
      id_link_reg <= id_link_next;
      slots_held_reg <= slots_held_next;
      first_ready_reg <= first_ready_next;
      free_read_reg <= free_read_next;
      free_write_reg <= free_write_next;
      order_write_reg <= order_write_next;
      split_reg <= split_next;
      count_reg <= count_next;
      arready_reg <= (count_next != TXNS[TXN_W:0]);
      walk_active_reg <= walk_active_next;
    end
  end

  always @(posedge clk) begin
    walk_txn_reg   <= walk_txn_next;
    walk_line_reg  <= walk_line_next;
    walk_left_reg  <= walk_left_next;
    walk_wrap_reg  <= walk_wrap_next;
    walk_mask_reg  <= walk_mask_next;
    walk_first_reg <= walk_first_next;
    walk_class_reg <= walk_class_next;
  end

  // the free list starts with every entry
  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < TXNS; e = e + 1) begin
        free_list_reg[e] <= e[TXN_W-1:0];
      end
    end else if (done_valid) begin
      free_list_reg[free_write_reg[TXN_W-1:0]] <= done_txn;
    end
  end

  // table writes
  always @(posedge clk) begin
    if (ar_fire) begin
      id_reg[alloc_index] <= s_axi_arid;
      order_reg[order_write_reg[TXN_W-1:0]] <= alloc_index;
    end
    if (head_valid) begin
      head_slot_reg[head_txn] <= head_slot;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < TXNS; e = e + 1) begin
      if (ar_fire && tail_match[e]) begin
        id_next_reg[e] <= alloc_index;
      end
    end
  end

  // record tables, one copy per read index: the walker's next burst, the candidate search
  // and the successor of the burst held by r. A word written in the cycle of its read comes
  // from the accept register instead, because the tables return the old word.
  wire [REC_W-1:0] ar_record;
  reg  [REC_W-1:0] ar_record_reg;
  wire [TXN_W-1:0] walk_read_index;
  wire [REC_W-1:0] walk_read_data;
  reg              walk_bypass_reg;
  wire [TXN_W-1:0] fetch_held;
  wire [TXN_W-1:0] fetch_successor;
  wire [TXN_W-1:0] fetch_cand;
  wire [TXN_W-1:0] next_read_index;
  wire [REC_W-1:0] next_read_data;
  reg              next_bypass_reg;

  assign ar_record = {wrap_line_mask, lines_norm, class_norm, burst_norm, size_clamp, s_axi_arlen, addr_norm,
                      s_axi_arid};
  // the walker's next burst is the one accepted in this cycle when the order queue runs empty
  assign walk_read_index = (split_next == order_write_reg) ? alloc_index :
                           order_reg[split_next[TXN_W-1:0]];

  // r holds the picked burst as its youngest from the next cycle, so the successor is
  // fetched a cycle ahead, including a same-id link made by this cycle's accept. pick_take
  // comes late from r, so the fetches are formed for each outcome and it selects last.
  assign fetch_held = (ar_fire && tail_match[held_txn]) ? alloc_index : id_next_reg[held_txn];
  assign fetch_successor = (ar_fire && tail_match[successor]) ? alloc_index : id_next_reg[successor];
  assign fetch_cand = (ar_fire && tail_match[cand_txn_reg]) ? alloc_index : id_next_reg[cand_txn_reg];
  assign next_read_index = !pick_take ? fetch_held : (use_successor ? fetch_successor : fetch_cand);

  always @(posedge clk) begin
    if (ar_fire) begin
      ar_record_reg <= ar_record;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_bypass_reg <= 1'b0;
      next_bypass_reg <= 1'b0;
    end else begin
      walk_bypass_reg <= ar_fire && (split_next == order_write_reg);
      next_bypass_reg <= ar_fire && (next_read_index == alloc_index);
    end
  end

  lh_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(TXNS),
      .ADDR_W(TXN_W),
      .MASK_GRAN(REC_W)
  ) u_walk_table (
      .clk    (clk),
      .wr_en  (ar_fire),
      .wr_addr(alloc_index),
      .wr_data(ar_record),
      .wr_mask(1'b1),
      .rd_en  (1'b1),
      .rd_addr(walk_read_index),
      .rd_data(walk_read_data)
  );

  lh_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(TXNS),
      .ADDR_W(TXN_W),
      .MASK_GRAN(REC_W)
  ) u_pick_table (
      .clk    (clk),
      .wr_en  (ar_fire),
      .wr_addr(alloc_index),
      .wr_data(ar_record),
      .wr_mask(1'b1),
      .rd_en  (!keep_cand),
      .rd_addr(others_index),
      .rd_data(cand_record)
  );

  lh_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(TXNS),
      .ADDR_W(TXN_W),
      .MASK_GRAN(REC_W)
  ) u_next_table (
      .clk    (clk),
      .wr_en  (ar_fire),
      .wr_addr(alloc_index),
      .wr_data(ar_record),
      .wr_mask(1'b1),
      .rd_en  (1'b1),
      .rd_addr(next_read_index),
      .rd_data(next_read_data)
  );

  assign walk_record = walk_bypass_reg ? ar_record_reg : walk_read_data;
  assign next_record = next_bypass_reg ? ar_record_reg : next_read_data;

  // the walker and r use parts of the record only
  wire record_unused = ^{walk_record[REC_ID+:REC_ADDR+6-REC_ID], walk_record[REC_LEN+:REC_BURST-REC_LEN],
                         pick_record[REC_ADDR+12+:REC_LEN-REC_ADDR-12], pick_record[REC_CLASS+:REC_W-REC_CLASS]};

  assign s_axi_arready = port_enable && arready_reg;

  assign line_valid = walk_active_reg;
  assign line_addr = walk_line_reg;
  assign line_txn = walk_txn_reg;
  assign line_first = walk_first_reg;
  assign line_last = (walk_left_reg == 9'd1);
  assign line_class = walk_class_reg;

  assign pick_record = use_successor ? next_record : cand_record;
  assign pick_valid = cand_valid_reg || successor_ready;
  assign pick_txn = start_index;
  assign pick_id = pick_record[REC_ID+:`LH_AXI_ID_W];
  assign pick_addr = pick_record[REC_ADDR+:12];
  assign pick_len = pick_record[REC_LEN+:`LH_AXI_LEN_W];
  assign pick_size = pick_record[REC_SIZE+:3];
  assign pick_burst = pick_record[REC_BURST+:2];
  assign pick_slot = use_successor ? head_slot_reg[successor] : cand_slot_reg;

  assign empty = (count_reg == {(TXN_W + 1) {1'b0}});

endmodule
