`include "lh_defs.vh"

module lh_axi_map #(
    parameter RD_TAG_W = 10,
    parameter WR_TAG_W = 13
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         throttle,
    input  wire [                 15:0] cfg_throttle_interval,
    input  wire                         rd_line_valid,
    input  wire [  `LH_LINE_ADDR_W-1:0] rd_line_addr,
    input  wire [         RD_TAG_W-1:0] rd_line_tag,
    input  wire [                  1:0] rd_room,
    output wire                         rd_line_take,
    input  wire                         wr_line_valid,
    input  wire [  `LH_LINE_ADDR_W-1:0] wr_line_addr,
    input  wire [         WR_TAG_W-1:0] wr_line_tag,
    input  wire [                  1:0] wr_room,
    output wire                         wr_line_take,
    output wire [                  1:0] map_valid,
    output wire [2*`LH_LINE_ADDR_W-1:0] map_line,
    input  wire [                  1:0] map_rsp_valid,
    output wire                         rsp_rd_valid,
    output wire [         RD_TAG_W-1:0] rsp_rd_tag,
    output wire                         rsp_wr_valid,
    output wire [         WR_TAG_W-1:0] rsp_wr_tag,
    output wire                         busy
);

  localparam LANE_RD = 0;
  localparam LANE_WR = 1;

  // per-lane request pipes, aligned with the two map stages
  reg  [         1:0] stage1_valid_reg;
  reg  [         1:0] stage2_valid_reg;
  reg  [RD_TAG_W-1:0] stage1_rd_tag_reg;
  reg  [RD_TAG_W-1:0] stage2_rd_tag_reg;
  reg  [WR_TAG_W-1:0] stage1_wr_tag_reg;
  reg  [WR_TAG_W-1:0] stage2_wr_tag_reg;

  wire [         1:0] line_valid;
  wire [         1:0] ready;

  assign line_valid = {wr_line_valid, rd_line_valid};

  // credits cover every subchannel because the map picks the queue
  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_lane
      wire [1:0] lane_room;
      wire [1:0] inflight;

      assign lane_room = (g == LANE_RD) ? rd_room : wr_room;
      assign inflight = {1'b0, stage1_valid_reg[g]} + {1'b0, stage2_valid_reg[g]};
      assign ready[g] = line_valid[g] && (lane_room > inflight);
    end
  endgenerate

  // throttle, one line of either lane per interval
  reg  [15:0] since_reg;
  reg  [15:0] since_next;
  reg         prefer_write_reg;
  reg         prefer_write_next;
  wire        admit;
  wire        single;
  wire [ 1:0] grant;
  wire        send;

  assign admit = !throttle || (since_reg >= cfg_throttle_interval);
  assign single = throttle && (&ready);
  assign grant[LANE_RD] = admit && ready[LANE_RD] && !(single && prefer_write_reg);
  assign grant[LANE_WR] = admit && ready[LANE_WR] && !(single && !prefer_write_reg);
  assign send = |grant;

  always @(*) begin
    prefer_write_next = prefer_write_reg;
    if (grant[LANE_RD] && !grant[LANE_WR]) begin
      prefer_write_next = 1'b1;
    end else if (grant[LANE_WR] && !grant[LANE_RD]) begin
      prefer_write_next = 1'b0;
    end

    since_next = since_reg;
    if (send) begin
      since_next = 16'd1;
    end else if (since_reg != 16'hffff) begin
      since_next = since_reg + 16'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid_reg <= 2'b00;
      stage2_valid_reg <= 2'b00;
      prefer_write_reg <= 1'b0;
      since_reg <= 16'hffff;
    end else begin
      stage1_valid_reg <= grant;
      stage2_valid_reg <= stage1_valid_reg;
      prefer_write_reg <= prefer_write_next;
      since_reg <= since_next;
    end
  end

  always @(posedge clk) begin
    stage1_rd_tag_reg <= rd_line_tag;
    stage2_rd_tag_reg <= stage1_rd_tag_reg;
    stage1_wr_tag_reg <= wr_line_tag;
    stage2_wr_tag_reg <= stage1_wr_tag_reg;
  end

  assign rd_line_take = grant[LANE_RD];
  assign wr_line_take = grant[LANE_WR];
  assign map_valid = grant;
  assign map_line = {wr_line_addr, rd_line_addr};

  assign rsp_rd_valid = map_rsp_valid[LANE_RD] && stage2_valid_reg[LANE_RD];
  assign rsp_rd_tag = stage2_rd_tag_reg;
  assign rsp_wr_valid = map_rsp_valid[LANE_WR] && stage2_valid_reg[LANE_WR];
  assign rsp_wr_tag = stage2_wr_tag_reg;
  assign busy = (|stage1_valid_reg) || (|stage2_valid_reg);

endmodule
