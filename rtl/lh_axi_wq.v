`include "lh_defs.vh"

module lh_axi_wq (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 rsp_valid,
    input  wire [                         12:0] rsp_tag,
    input  wire                                 rsp_sub,
    input  wire [                  `LH_A_W-1:0] rsp_addr,
    input  wire                                 rsp_decerr,
    output wire [                `LH_SUBCH-1:0] wr_voq_valid,
    output wire [       `LH_SUBCH*`LH_WQ_W-1:0] wr_voq_req,
    input  wire [                `LH_SUBCH-1:0] wr_voq_ready,
    output wire [                `LH_SUBCH-1:0] wr_data_valid,
    output wire [     `LH_SUBCH*`LH_LINE_W-1:0] wr_data,
    output wire [ `LH_SUBCH*`LH_AXI_STRB_W-1:0] wr_strb,
    output wire                                 wdb_read,
    output wire [           `LH_WDB_SLOT_W-1:0] wdb_read_slot,
    input  wire [`LH_LINE_W+`LH_AXI_STRB_W-1:0] wdb_read_data,
    output wire [                          1:0] free_valid,
    output wire [         2*`LH_WDB_SLOT_W-1:0] free_slot,
    output wire [                          1:0] done_valid,
    output wire [             2*`LH_WTAG_W-1:0] done_txn,
    output wire                                 decerr_valid,
    output wire [               `LH_WTAG_W-1:0] decerr_txn,
    output wire [                          1:0] room,
    output wire                                 empty
);

  localparam SUB = `LH_SUBCH;
  localparam SLOT_W = `LH_WDB_SLOT_W;
  localparam TAG_W = `LH_WTAG_W;
  localparam ENTRY_W = `LH_WQ_W + SLOT_W;
  localparam VOQ_DEPTH = 4;
  localparam VOQ_IDX_W = 2;

  integer s;
  genvar g;

  // response fields, tag is txn, slot, partial, class
  wire [TAG_W-1:0] rsp_txn;
  wire [SLOT_W-1:0] rsp_slot;
  wire rsp_partial;
  wire [1:0] rsp_class;
  wire rsp_queue;

  assign {rsp_txn, rsp_slot, rsp_partial, rsp_class} = rsp_tag;
  assign rsp_queue = (SUB > 1) ? rsp_sub : 1'b0;

  // write queues
  wire [SUB-1:0] head_valid;
  wire [ENTRY_W-1:0] head_entry[0:SUB-1];
  wire [VOQ_IDX_W:0] voq_count[0:SUB-1];
  wire [SUB-1:0] pop;
  wire offer;

  generate
    for (g = 0; g < SUB; g = g + 1) begin : g_voq
      wire push;

      assign push = rsp_valid && !rsp_decerr && (rsp_queue == g);

      lh_axi_fifo #(
          .WIDTH(ENTRY_W),
          .DEPTH(VOQ_DEPTH),
          .IDX_W(VOQ_IDX_W)
      ) u_voq (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (push),
          .push_data ({rsp_slot, rsp_addr, rsp_txn, rsp_partial, rsp_class}),
          .pop       (pop[g]),
          .head_valid(head_valid[g]),
          .head_data (head_entry[g]),
          .count     (voq_count[g])
      );

      assign wr_voq_valid[g] = head_valid[g] && (offer == g);
      assign wr_voq_req[g*`LH_WQ_W+:`LH_WQ_W] = head_entry[g][`LH_WQ_W-1:0];
      assign pop[g] = wr_voq_valid[g] && wr_voq_ready[g];
    end
  endgenerate

  // one wdb read per cycle, so the offer alternates while both queues have a head
  reg toggle_reg;

  generate
    if (SUB > 1) begin : g_alternate
      assign offer = (head_valid[0] && head_valid[1]) ? toggle_reg : !head_valid[0];
    end else begin : g_single
      assign offer = 1'b0;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      toggle_reg <= 1'b0;
    end else begin
      toggle_reg <= !toggle_reg;
    end
  end

  wire taken;
  wire [SLOT_W-1:0] taken_slot;
  wire [TAG_W-1:0] taken_txn;
  wire taken_partial;

  assign taken = |pop;
  assign taken_slot = head_entry[offer][ENTRY_W-1-:SLOT_W];
  assign taken_txn = head_entry[offer][`LH_WQ_TAG+:TAG_W];
  assign taken_partial = head_entry[offer][`LH_WQ_PARTIAL];

  // wdb data one cycle after the take
  reg taken_reg;
  reg taken_queue_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= 1'b0;
    end else begin
      taken_reg <= taken;
    end
  end

  always @(posedge clk) begin
    if (taken) begin
      taken_queue_reg <= offer;
    end
  end

  generate
    for (g = 0; g < SUB; g = g + 1) begin : g_data
      assign wr_data_valid[g] = taken_reg && (taken_queue_reg == g);
      assign wr_data[g*`LH_LINE_W+:`LH_LINE_W] = wdb_read_data[`LH_LINE_W-1:0];
      assign wr_strb[g*`LH_AXI_STRB_W+:`LH_AXI_STRB_W] = wdb_read_data[`LH_LINE_W+:`LH_AXI_STRB_W];
    end
  endgenerate

  assign wdb_read = taken;
  assign wdb_read_slot = taken_slot;

  // the slot is released in the cycle of its wdb read, because a w beat can write it two
  // cycles later at the earliest, after the read data has left the ram
  assign free_valid = {rsp_valid && rsp_decerr, taken};
  assign free_slot = {rsp_slot, taken_slot};
  assign done_valid = {rsp_valid && rsp_decerr, taken && !taken_partial};
  assign done_txn = {rsp_txn, taken_txn};
  assign decerr_valid = rsp_valid && rsp_decerr;
  assign decerr_txn = rsp_txn;

  // room in every subchannel, saturated at three
  reg [2:0] room_min;

  always @(*) begin
    room_min = 3'd3;
    for (s = 0; s < SUB; s = s + 1) begin
      if ((VOQ_DEPTH[2:0] - voq_count[s]) < room_min) begin
        room_min = VOQ_DEPTH[2:0] - voq_count[s];
      end
    end
  end

  assign room  = room_min[1:0];
  assign empty = ~|head_valid && !taken_reg;

endmodule
