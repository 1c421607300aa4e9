`include "lh_defs.vh"

module lh_axi #(
    parameter PORT = 0
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [            `LH_AXI_ID_W-1:0] s_axi_awid,
    input  wire [          `LH_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [           `LH_AXI_LEN_W-1:0] s_axi_awlen,
    input  wire [                         2:0] s_axi_awsize,
    input  wire [                         1:0] s_axi_awburst,
    input  wire                                s_axi_awlock,
    input  wire [                         3:0] s_axi_awcache,
    input  wire [                         2:0] s_axi_awprot,
    input  wire [                         3:0] s_axi_awqos,
    input  wire                                s_axi_awvalid,
    output wire                                s_axi_awready,
    input  wire [          `LH_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [          `LH_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                                s_axi_wlast,
    input  wire                                s_axi_wvalid,
    output wire                                s_axi_wready,
    output wire [            `LH_AXI_ID_W-1:0] s_axi_bid,
    output wire [                         1:0] s_axi_bresp,
    output wire                                s_axi_bvalid,
    input  wire                                s_axi_bready,
    input  wire [            `LH_AXI_ID_W-1:0] s_axi_arid,
    input  wire [          `LH_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [           `LH_AXI_LEN_W-1:0] s_axi_arlen,
    input  wire [                         2:0] s_axi_arsize,
    input  wire [                         1:0] s_axi_arburst,
    input  wire                                s_axi_arlock,
    input  wire [                         3:0] s_axi_arcache,
    input  wire [                         2:0] s_axi_arprot,
    input  wire [                         3:0] s_axi_arqos,
    input  wire                                s_axi_arvalid,
    output wire                                s_axi_arready,
    output wire [            `LH_AXI_ID_W-1:0] s_axi_rid,
    output wire [          `LH_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [                         1:0] s_axi_rresp,
    output wire                                s_axi_rlast,
    output wire                                s_axi_rvalid,
    input  wire                                s_axi_rready,
    input  wire                                port_enable,
    input  wire [                        31:0] cfg_qos_map,
    input  wire                                throttle,
    input  wire [                        15:0] cfg_throttle_interval,
    output wire [                         1:0] map_valid,
    output wire [       2*`LH_LINE_ADDR_W-1:0] map_line,
    input  wire [                         1:0] map_rsp_valid,
    input  wire [                         1:0] map_rsp_sub,
    input  wire [               2*`LH_A_W-1:0] map_rsp_addr,
    input  wire [                         1:0] map_rsp_decerr,
    output wire [               `LH_SUBCH-1:0] rd_voq_valid,
    output wire [      `LH_SUBCH*`LH_RQ_W-1:0] rd_voq_req,
    input  wire [               `LH_SUBCH-1:0] rd_voq_ready,
    output wire [               `LH_SUBCH-1:0] wr_voq_valid,
    output wire [      `LH_SUBCH*`LH_WQ_W-1:0] wr_voq_req,
    input  wire [               `LH_SUBCH-1:0] wr_voq_ready,
    output wire [               `LH_SUBCH-1:0] wr_data_valid,
    output wire [    `LH_SUBCH*`LH_LINE_W-1:0] wr_data,
    output wire [`LH_SUBCH*`LH_AXI_STRB_W-1:0] wr_strb,
    input  wire [               `LH_SUBCH-1:0] ret_valid,
    input  wire [             `LH_SUBCH*2-1:0] ret_port,
    input  wire [             `LH_SUBCH*5-1:0] ret_slot,
    input  wire [    `LH_SUBCH*`LH_LINE_W-1:0] ret_data,
    input  wire [               `LH_SUBCH-1:0] ret_err,
    input  wire [               `LH_SUBCH-1:0] wdone_valid,
    input  wire [             `LH_SUBCH*2-1:0] wdone_port,
    input  wire [    `LH_SUBCH*`LH_WTAG_W-1:0] wdone_tag,
    input  wire [               `LH_SUBCH-1:0] wdone_err,
    output wire                                idle
);

  localparam RD_TAG_W = 10;
  localparam WR_TAG_W = 13;
  localparam [1:0] PORT_ID = PORT;
  localparam LANE_RD = 0;
  localparam LANE_WR = 1;

  // cache, protection and lock attributes are ignored, and wlast is implied by the length
  wire unused_attributes;

  assign unused_attributes = ^{s_axi_awlock, s_axi_awcache, s_axi_awprot, s_axi_arlock,
                               s_axi_arcache, s_axi_arprot, s_axi_wlast};

  // read transactions
  wire rd_line_valid;
  wire [`LH_LINE_ADDR_W-1:0] rd_line_addr;
  wire [5:0] rd_line_txn;
  wire rd_line_first;
  wire rd_line_last;
  wire [1:0] rd_line_class;
  wire rd_line_take;
  wire head_valid;
  wire [5:0] head_txn;
  wire [5:0] head_slot;
  wire alloc_last_valid;
  wire [5:0] alloc_last_txn;
  wire [2:0] ready_valid;
  wire [17:0] ready_txn;
  wire pick_valid;
  wire [5:0] pick_txn;
  wire [`LH_AXI_ID_W-1:0] pick_id;
  wire [11:0] pick_addr;
  wire [`LH_AXI_LEN_W-1:0] pick_len;
  wire [2:0] pick_size;
  wire [1:0] pick_burst;
  wire [5:0] pick_slot;
  wire pick_take;
  wire r_done_valid;
  wire [5:0] r_done_txn;
  wire r_held_valid;
  wire [5:0] r_held_txn;
  wire rd_empty;

  lh_axi_ar u_ar (
      .clk             (clk),
      .rst_n           (rst_n),
      .port_enable     (port_enable),
      .cfg_qos_map     (cfg_qos_map),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arqos     (s_axi_arqos),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .line_valid      (rd_line_valid),
      .line_addr       (rd_line_addr),
      .line_txn        (rd_line_txn),
      .line_first      (rd_line_first),
      .line_last       (rd_line_last),
      .line_class      (rd_line_class),
      .line_take       (rd_line_take),
      .head_valid      (head_valid),
      .head_txn        (head_txn),
      .head_slot       (head_slot),
      .alloc_last_valid(alloc_last_valid),
      .alloc_last_txn  (alloc_last_txn),
      .ready_valid     (ready_valid),
      .ready_txn       (ready_txn),
      .pick_valid      (pick_valid),
      .pick_txn        (pick_txn),
      .pick_id         (pick_id),
      .pick_addr       (pick_addr),
      .pick_len        (pick_len),
      .pick_size       (pick_size),
      .pick_burst      (pick_burst),
      .pick_slot       (pick_slot),
      .pick_take       (pick_take),
      .done_valid      (r_done_valid),
      .done_txn        (r_done_txn),
      .held_valid      (r_held_valid),
      .held_txn        (r_held_txn),
      .empty           (rd_empty)
  );

  // map requests and responses, lane 0 reads and lane 1 writes
  wire wr_line_valid;
  wire [`LH_LINE_ADDR_W-1:0] wr_line_addr;
  wire [WR_TAG_W-1:0] wr_line_tag;
  wire wr_line_take;
  wire [1:0] rd_room;
  wire [1:0] wr_room;
  wire rsp_rd_valid;
  wire [RD_TAG_W-1:0] rsp_rd_tag;
  wire rsp_wr_valid;
  wire [WR_TAG_W-1:0] rsp_wr_tag;
  wire map_busy;

  lh_axi_map #(
      .RD_TAG_W(RD_TAG_W),
      .WR_TAG_W(WR_TAG_W)
  ) u_map (
      .clk                  (clk),
      .rst_n                (rst_n),
      .throttle             (throttle),
      .cfg_throttle_interval(cfg_throttle_interval),
      .rd_line_valid        (rd_line_valid),
      .rd_line_addr         (rd_line_addr),
      .rd_line_tag          ({rd_line_txn, rd_line_first, rd_line_last, rd_line_class}),
      .rd_room              (rd_room),
      .rd_line_take         (rd_line_take),
      .wr_line_valid        (wr_line_valid),
      .wr_line_addr         (wr_line_addr),
      .wr_line_tag          (wr_line_tag),
      .wr_room              (wr_room),
      .wr_line_take         (wr_line_take),
      .map_valid            (map_valid),
      .map_line             (map_line),
      .map_rsp_valid        (map_rsp_valid),
      .rsp_rd_valid         (rsp_rd_valid),
      .rsp_rd_tag           (rsp_rd_tag),
      .rsp_wr_valid         (rsp_wr_valid),
      .rsp_wr_tag           (rsp_wr_tag),
      .busy                 (map_busy)
  );

  // rob slots, read queues and returns
  wire r_read;
  wire [5:0] r_read_slot;
  wire [`LH_LINE_W-1:0] r_read_data;
  wire r_free;
  wire [5:0] r_free_slot;
  wire [63:0] slot_returned;
  wire [63:0] slot_link;
  wire [63:0] slot_err;
  wire [63:0] slot_decerr;
  wire [383:0] slot_next;
  wire rd_voq_empty;

  lh_axi_rob #(
      .PORT(PORT)
  ) u_rob (
      .clk             (clk),
      .rst_n           (rst_n),
      .rsp_valid       (rsp_rd_valid),
      .rsp_txn         (rsp_rd_tag[9:4]),
      .rsp_first       (rsp_rd_tag[3]),
      .rsp_last        (rsp_rd_tag[2]),
      .rsp_class       (rsp_rd_tag[1:0]),
      .rsp_sub         (map_rsp_sub[LANE_RD]),
      .rsp_addr        (map_rsp_addr[LANE_RD*`LH_A_W+:`LH_A_W]),
      .rsp_decerr      (map_rsp_decerr[LANE_RD]),
      .rd_voq_valid    (rd_voq_valid),
      .rd_voq_req      (rd_voq_req),
      .rd_voq_ready    (rd_voq_ready),
      .ret_valid       (ret_valid),
      .ret_port        (ret_port),
      .ret_slot        (ret_slot),
      .ret_data        (ret_data),
      .ret_err         (ret_err),
      .room            (rd_room),
      .head_valid      (head_valid),
      .head_txn        (head_txn),
      .head_slot       (head_slot),
      .alloc_last_valid(alloc_last_valid),
      .alloc_last_txn  (alloc_last_txn),
      .ready_valid     (ready_valid),
      .ready_txn       (ready_txn),
      .r_read          (r_read),
      .r_read_slot     (r_read_slot),
      .r_read_data     (r_read_data),
      .r_free          (r_free),
      .r_free_slot     (r_free_slot),
      .slot_returned   (slot_returned),
      .slot_link       (slot_link),
      .slot_err        (slot_err),
      .slot_decerr     (slot_decerr),
      .slot_next       (slot_next),
      .voq_empty       (rd_voq_empty)
  );

  // r channel
  wire r_busy;

  lh_axi_r u_r (
      .clk          (clk),
      .rst_n        (rst_n),
      .pick_valid   (pick_valid),
      .pick_txn     (pick_txn),
      .pick_id      (pick_id),
      .pick_addr    (pick_addr),
      .pick_len     (pick_len),
      .pick_size    (pick_size),
      .pick_burst   (pick_burst),
      .pick_slot    (pick_slot),
      .pick_take    (pick_take),
      .done_valid   (r_done_valid),
      .done_txn     (r_done_txn),
      .held_valid   (r_held_valid),
      .held_txn     (r_held_txn),
      .slot_returned(slot_returned),
      .slot_link    (slot_link),
      .slot_err     (slot_err),
      .slot_decerr  (slot_decerr),
      .slot_next    (slot_next),
      .r_read       (r_read),
      .r_read_slot  (r_read_slot),
      .r_read_data  (r_read_data),
      .r_free       (r_free),
      .r_free_slot  (r_free_slot),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .busy         (r_busy)
  );

  // write transactions, w and b
  wire wdb_read;
  wire [`LH_WDB_SLOT_W-1:0] wdb_read_slot;
  wire [`LH_LINE_W+`LH_AXI_STRB_W-1:0] wdb_read_data;
  wire [1:0] wdb_free_valid;
  wire [2*`LH_WDB_SLOT_W-1:0] wdb_free_slot;
  wire [1:0] wr_done_valid;
  wire [2*`LH_WTAG_W-1:0] wr_done_txn;
  wire wr_decerr_valid;
  wire [`LH_WTAG_W-1:0] wr_decerr_txn;
  wire wr_empty;

  lh_axi_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_enable  (port_enable),
      .cfg_qos_map  (cfg_qos_map),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awqos  (s_axi_awqos),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .line_valid   (wr_line_valid),
      .line_addr    (wr_line_addr),
      .line_tag     (wr_line_tag),
      .line_take    (wr_line_take),
      .wdb_read     (wdb_read),
      .wdb_read_slot(wdb_read_slot),
      .wdb_read_data(wdb_read_data),
      .free_valid   (wdb_free_valid),
      .free_slot    (wdb_free_slot),
      .done_valid   (wr_done_valid),
      .done_txn     (wr_done_txn),
      .decerr_valid (wr_decerr_valid),
      .decerr_txn   (wr_decerr_txn),
      .wdone_valid  (wdone_valid),
      .wdone_port   (wdone_port),
      .wdone_tag    (wdone_tag),
      .wdone_err    (wdone_err),
      .port_id      (PORT_ID),
      .empty        (wr_empty)
  );

  // write queues and wdb reads
  wire wr_voq_empty;

  lh_axi_wq u_wq (
      .clk          (clk),
      .rst_n        (rst_n),
      .rsp_valid    (rsp_wr_valid),
      .rsp_tag      (rsp_wr_tag),
      .rsp_sub      (map_rsp_sub[LANE_WR]),
      .rsp_addr     (map_rsp_addr[LANE_WR*`LH_A_W+:`LH_A_W]),
      .rsp_decerr   (map_rsp_decerr[LANE_WR]),
      .wr_voq_valid (wr_voq_valid),
      .wr_voq_req   (wr_voq_req),
      .wr_voq_ready (wr_voq_ready),
      .wr_data_valid(wr_data_valid),
      .wr_data      (wr_data),
      .wr_strb      (wr_strb),
      .wdb_read     (wdb_read),
      .wdb_read_slot(wdb_read_slot),
      .wdb_read_data(wdb_read_data),
      .free_valid   (wdb_free_valid),
      .free_slot    (wdb_free_slot),
      .done_valid   (wr_done_valid),
      .done_txn     (wr_done_txn),
      .decerr_valid (wr_decerr_valid),
      .decerr_txn   (wr_decerr_txn),
      .room         (wr_room),
      .empty        (wr_voq_empty)
  );

  // nothing outstanding
  // An address taken in this cycle reaches its table only at the edge, so the handshake itself
  // clears idle, which keeps an apply from taking place with that burst in flight.
  reg  idle_reg;
  wire addr_taken = (s_axi_arvalid && s_axi_arready) || (s_axi_awvalid && s_axi_awready);

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b1;
    end else begin
      idle_reg <= rd_empty && wr_empty && rd_voq_empty && wr_voq_empty && !map_busy &&
                  !r_busy && !wr_line_valid && !addr_taken;
    end
  end

  assign idle = idle_reg;

endmodule
