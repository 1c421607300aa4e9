`include "lh_defs.vh"

module lh_sched_ins (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         run,
    input  wire [15:0]                  cfg_ins_age_cap,
    input  wire [6:0]                   cfg_port_cap_rd,
    input  wire [5:0]                   cfg_port_cap_wr,
    input  wire [`LH_PORTS-1:0]         rd_voq_valid,
    input  wire [`LH_PORTS*`LH_RQ_W-1:0] rd_voq_req,
    output wire [`LH_PORTS-1:0]         rd_voq_ready,
    input  wire [`LH_PORTS-1:0]         wr_voq_valid,
    input  wire [`LH_PORTS*`LH_WQ_W-1:0] wr_voq_req,
    output wire [`LH_PORTS-1:0]         wr_voq_ready,
    input  wire [`LH_PORTS*7-1:0]       rd_port_count,
    input  wire [`LH_PORTS*6-1:0]       wr_port_count,
    input  wire                         rq_full,
    input  wire                         wq_full,
    output reg                          rd_insert,
    output reg  [1:0]                   rd_insert_port,
    output reg  [`LH_RQ_W-1:0]          rd_insert_req,
    output reg                          wr_insert,
    output reg  [1:0]                   wr_insert_port,
    output reg  [`LH_WQ_W-1:0]          wr_insert_req
);

  wire [`LH_PORTS*2-1:0] rd_class;
  wire [`LH_PORTS*2-1:0] wr_class;
  wire [`LH_PORTS-1:0]   rd_blocked;
  wire [`LH_PORTS-1:0]   wr_blocked;
  wire [`LH_PORTS-1:0]   rd_grant;
  wire [`LH_PORTS-1:0]   wr_grant;

  genvar p;
  generate
    for (p = 0; p < `LH_PORTS; p = p + 1) begin : g_port
      assign rd_class[p*2+:2] = rd_voq_req[p*`LH_RQ_W+`LH_RQ_CLASS+:2];
      assign wr_class[p*2+:2] = wr_voq_req[p*`LH_WQ_W+`LH_WQ_CLASS+:2];
      assign rd_blocked[p] = ~run | rq_full | (rd_port_count[p*7+:7] >= cfg_port_cap_rd);
      assign wr_blocked[p] = ~run | wq_full | (wr_port_count[p*6+:6] >= cfg_port_cap_wr);
    end
  endgenerate

  lh_sched_arb u_rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(rd_voq_valid),
      .request_class(rd_class),
      .blocked(rd_blocked),
      .cfg_age_cap(cfg_ins_age_cap),
      .grant(rd_grant)
  );

  lh_sched_arb u_wr_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(wr_voq_valid),
      .request_class(wr_class),
      .blocked(wr_blocked),
      .cfg_age_cap(cfg_ins_age_cap),
      .grant(wr_grant)
  );

  // selected heads
  integer i;

  always @* begin
    rd_insert = |rd_grant;
    rd_insert_port = 2'd0;
    rd_insert_req = {`LH_RQ_W{1'b0}};
    wr_insert = |wr_grant;
    wr_insert_port = 2'd0;
    wr_insert_req = {`LH_WQ_W{1'b0}};
    for (i = 0; i < `LH_PORTS; i = i + 1) begin
      if (rd_grant[i]) begin
        rd_insert_port = i[1:0];
        rd_insert_req = rd_voq_req[i*`LH_RQ_W+:`LH_RQ_W];
      end
      if (wr_grant[i]) begin
        wr_insert_port = i[1:0];
        wr_insert_req = wr_voq_req[i*`LH_WQ_W+:`LH_WQ_W];
      end
    end
  end

  assign rd_voq_ready = rd_grant;
  assign wr_voq_ready = wr_grant;

endmodule
