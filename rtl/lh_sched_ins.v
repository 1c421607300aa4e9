`include "lh_defs.vh"

module lh_sched_ins #(
    parameter BANKS = `LH_RANKS * `LH_BANKS,
    parameter BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2
) (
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
    input  wire                         rd_take,
    input  wire [1:0]                   rd_take_port,
    input  wire [BANK_IDX_W-1:0]        rd_take_bank,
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
  wire [`LH_PORTS-1:0]   rd_bank_full;

  genvar p;
  generate
    for (p = 0; p < `LH_PORTS; p = p + 1) begin : g_port
      assign rd_class[p*2+:2] = rd_voq_req[p*`LH_RQ_W+`LH_RQ_CLASS+:2];
      assign wr_class[p*2+:2] = wr_voq_req[p*`LH_WQ_W+`LH_WQ_CLASS+:2];
      assign rd_blocked[p] = ~run | rq_full | (rd_port_count[p*7+:7] >= cfg_port_cap_rd) | rd_bank_full[p];
      assign wr_blocked[p] = ~run | wq_full | (wr_port_count[p*6+:6] >= cfg_port_cap_wr);
    end
  endgenerate

  // read entries per port and bank
  // a port may hold only BANK_CAP reads of one bank, so a stream of misses to one bank cannot
  // fill the queue with entries that all pass the age cap and hold up other ports' reads there
  localparam [2:0] BANK_CAP = 3'd4;

  reg [2:0] bank_count_reg [0:`LH_PORTS*BANKS-1];

  wire [BANK_IDX_W-1:0] rd_insert_bank = rd_insert_req[`LH_RQ_ADDR+`LH_A_BANK+:BANK_IDX_W];

  integer c;

  always @(posedge clk) begin
    for (c = 0; c < `LH_PORTS * BANKS; c = c + 1) begin
      if (!rst_n) begin
        bank_count_reg[c] <= 3'd0;
      end else if (rd_insert && {rd_insert_port, rd_insert_bank} == c[BANK_IDX_W+1:0] &&
                   !(rd_take && {rd_take_port, rd_take_bank} == c[BANK_IDX_W+1:0])) begin
        bank_count_reg[c] <= bank_count_reg[c] + 3'd1;
      end else if (rd_take && {rd_take_port, rd_take_bank} == c[BANK_IDX_W+1:0] &&
                   !(rd_insert && {rd_insert_port, rd_insert_bank} == c[BANK_IDX_W+1:0])) begin
        bank_count_reg[c] <= bank_count_reg[c] - 3'd1;
      end
    end
  end

  generate
    for (p = 0; p < `LH_PORTS; p = p + 1) begin : g_bank_cap
      wire [1:0] port_index = p;
      wire [BANK_IDX_W-1:0] head_bank = rd_voq_req[p*`LH_RQ_W+`LH_RQ_ADDR+`LH_A_BANK+:BANK_IDX_W];
      assign rd_bank_full[p] = bank_count_reg[{port_index, head_bank}] >= BANK_CAP;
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
