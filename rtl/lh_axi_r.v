`include "lh_defs.vh"

module lh_axi_r (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      pick_valid,
    input  wire [               5:0] pick_txn,
    input  wire [  `LH_AXI_ID_W-1:0] pick_id,
    input  wire [              11:0] pick_addr,
    input  wire [ `LH_AXI_LEN_W-1:0] pick_len,
    input  wire [               2:0] pick_size,
    input  wire [               1:0] pick_burst,
    input  wire [               5:0] pick_slot,
    output wire                      pick_take,
    output wire                      done_valid,
    output wire [               5:0] done_txn,
    output wire                      held_valid,
    output wire [               5:0] held_txn,
    input  wire [              63:0] slot_returned,
    input  wire [              63:0] slot_link,
    input  wire [              63:0] slot_err,
    input  wire [              63:0] slot_decerr,
    input  wire [             383:0] slot_next,
    output wire                      r_read,
    output wire [               5:0] r_read_slot,
    input  wire [    `LH_LINE_W-1:0] r_read_data,
    output wire                      r_free,
    output wire [               5:0] r_free_slot,
    output wire [  `LH_AXI_ID_W-1:0] s_axi_rid,
    output wire [`LH_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [               1:0] s_axi_rresp,
    output wire                      s_axi_rlast,
    output wire                      s_axi_rvalid,
    input  wire                      s_axi_rready,
    output wire                      busy
);

  localparam OUT_W = `LH_AXI_DATA_W + `LH_AXI_ID_W + 3;

  // a beat is counted from its rob read, so three entries keep one beat per cycle with
  // rready high: the one leaving, the one pushed and the one being read
  localparam OUT_DEPTH = 3;

  // burst being delivered
  reg active_reg;
  reg active_next;
  reg [5:0] txn_reg;
  reg [5:0] txn_next;
  reg [`LH_AXI_ID_W-1:0] id_reg;
  reg [`LH_AXI_ID_W-1:0] id_next;
  reg [11:0] addr_reg;
  reg [11:0] addr_next;
  reg [`LH_AXI_LEN_W-1:0] left_reg;
  reg [`LH_AXI_LEN_W-1:0] left_next;
  reg [2:0] size_reg;
  reg [2:0] size_next;
  reg [1:0] burst_reg;
  reg [1:0] burst_next;
  reg [9:0] wrap_mask_reg;
  reg [9:0] wrap_mask_next;
  reg [5:0] slot_reg;
  reg [5:0] slot_next_reg;

  // next burst, loaded while the active one is delivered
  reg stage_valid_reg;
  reg stage_valid_next;
  reg [5:0] stage_txn_reg;
  reg [`LH_AXI_ID_W-1:0] stage_id_reg;
  reg [11:0] stage_addr_reg;
  reg [`LH_AXI_LEN_W-1:0] stage_len_reg;
  reg [2:0] stage_size_reg;
  reg [1:0] stage_burst_reg;
  reg [9:0] stage_wrap_mask_reg;
  reg [5:0] stage_slot_reg;

  // beat in the rob read
  reg read_valid_reg;
  reg [`LH_AXI_ID_W-1:0] read_id_reg;
  reg [1:0] read_resp_reg;
  reg read_last_reg;
  reg read_zero_reg;

  // next beat address within a 4 KiB window
  wire [11:0] step;
  wire [11:0] aligned;
  wire [11:0] incr;
  wire [11:0] beat_next;
  wire [11:0] wrap_mask;
  wire last_beat;
  wire line_end;

  assign step = 12'd1 << size_reg;
  assign aligned = addr_reg & ~(step - 12'd1);
  assign incr = aligned + step;
  assign wrap_mask = {2'b00, wrap_mask_reg};
  assign beat_next = (burst_reg == `LH_BURST_FIXED) ? addr_reg :
                     (burst_reg == `LH_BURST_WRAP) ? ((addr_reg & ~wrap_mask) | (incr & wrap_mask)) :
                     incr;
  assign last_beat = (left_reg == {`LH_AXI_LEN_W{1'b0}});
  assign line_end = last_beat || (beat_next[11:6] != addr_reg[11:6]);

  // output queue credit
  wire [2:0] out_count;
  wire out_room;
  wire issue;
  wire [5:0] link_slot;
  wire [1:0] beat_resp;

  assign out_room = ({1'b0, out_count} + {3'd0, read_valid_reg}) < OUT_DEPTH;
  assign link_slot = slot_next[slot_reg*6+:6];

  // the last beat of a line waits for the link, because the burst may still be splitting
  assign issue = active_reg && slot_returned[slot_reg] && out_room &&
                 (!line_end || last_beat || slot_link[slot_reg]);
  assign beat_resp = slot_decerr[slot_reg] ? `LH_RESP_DECERR :
                     (slot_err[slot_reg] ? `LH_RESP_SLVERR : `LH_RESP_OKAY);

  // wrap window of a new burst
  reg [2:0] beats_log;
  wire [3:0] window_log;
  wire [9:0] pick_wrap_mask;

  always @(*) begin
    case (pick_len)
      8'd1: beats_log = 3'd1;
      8'd3: beats_log = 3'd2;
      8'd7: beats_log = 3'd3;
      8'd15: beats_log = 3'd4;
      default: beats_log = 3'd0;
    endcase
  end

  assign window_log = {1'b0, pick_size} + {1'b0, beats_log};
  assign pick_wrap_mask = (10'd1 << window_log) - 10'd1;

  // burst starts, from the stage or straight from the pick when the stage is empty
  wire finish;
  wire promote;
  wire direct;
  wire stage_load;

  assign finish = issue && last_beat;
  assign promote = stage_valid_reg && (!active_reg || finish);
  assign direct = pick_valid && !stage_valid_reg && (!active_reg || finish);
  assign stage_load = pick_valid && (stage_valid_reg ? promote : (active_reg && !finish));

  always @(*) begin
    active_next = active_reg;
    txn_next = txn_reg;
    id_next = id_reg;
    addr_next = addr_reg;
    left_next = left_reg;
    size_next = size_reg;
    burst_next = burst_reg;
    wrap_mask_next = wrap_mask_reg;
    slot_next_reg = slot_reg;
    stage_valid_next = stage_valid_reg;

    if (issue) begin
      addr_next = beat_next;
      left_next = left_reg - 1'b1;
      if (line_end) begin
        slot_next_reg = link_slot;
      end
      if (last_beat) begin
        active_next = 1'b0;
      end
    end

    if (promote) begin
      active_next = 1'b1;
      txn_next = stage_txn_reg;
      id_next = stage_id_reg;
      addr_next = stage_addr_reg;
      left_next = stage_len_reg;
      size_next = stage_size_reg;
      burst_next = stage_burst_reg;
      wrap_mask_next = stage_wrap_mask_reg;
      slot_next_reg = stage_slot_reg;
    end else if (direct) begin
      active_next = 1'b1;
      txn_next = pick_txn;
      id_next = pick_id;
      addr_next = pick_addr;
      left_next = pick_len;
      size_next = pick_size;
      burst_next = pick_burst;
      wrap_mask_next = pick_wrap_mask;
      slot_next_reg = pick_slot;
    end

    if (stage_load) begin
      stage_valid_next = 1'b1;
    end else if (promote) begin
      stage_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (stage_load) begin
      stage_txn_reg <= pick_txn;
      stage_id_reg <= pick_id;
      stage_addr_reg <= pick_addr;
      stage_len_reg <= pick_len;
      stage_size_reg <= pick_size;
      stage_burst_reg <= pick_burst;
      stage_wrap_mask_reg <= pick_wrap_mask;
      stage_slot_reg <= pick_slot;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      stage_valid_reg <= 1'b0;
      read_valid_reg <= 1'b0;
    end else begin
      active_reg <= active_next;
      stage_valid_reg <= stage_valid_next;
      read_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    txn_reg <= txn_next;
    id_reg <= id_next;
    addr_reg <= addr_next;
    left_reg <= left_next;
    size_reg <= size_next;
    burst_reg <= burst_next;
    wrap_mask_reg <= wrap_mask_next;
    slot_reg <= slot_next_reg;
    if (issue) begin
      read_id_reg   <= id_reg;
      read_resp_reg <= beat_resp;
      read_last_reg <= last_beat;
      read_zero_reg <= slot_decerr[slot_reg];
    end
  end

  // r output queue
  wire [OUT_W-1:0] out_push_data;
  wire [OUT_W-1:0] out_head;
  wire out_valid;

  assign out_push_data = {
    read_zero_reg ? {`LH_AXI_DATA_W{1'b0}} : r_read_data, read_id_reg, read_resp_reg, read_last_reg
  };

  lh_axi_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH),
      .IDX_W(2)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (read_valid_reg),
      .push_data (out_push_data),
      .pop       (out_valid && s_axi_rready),
      .head_valid(out_valid),
      .head_data (out_head),
      .count     (out_count)
  );

  assign s_axi_rvalid = out_valid;
  assign s_axi_rdata = out_head[OUT_W-1-:`LH_AXI_DATA_W];
  assign s_axi_rid = out_head[3+:`LH_AXI_ID_W];
  assign s_axi_rresp = out_head[2:1];
  assign s_axi_rlast = out_head[0];

  assign pick_take = direct || stage_load;
  assign done_valid = finish;
  assign done_txn = txn_reg;
  assign held_valid = active_reg || stage_valid_reg;
  assign held_txn = stage_valid_reg ? stage_txn_reg : txn_reg;
  assign r_read = issue;
  assign r_read_slot = slot_reg;
  assign r_free = issue && line_end;
  assign r_free_slot = slot_reg;
  assign busy = active_reg || stage_valid_reg || read_valid_reg || out_valid;

endmodule
