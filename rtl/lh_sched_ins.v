`include "lh_defs.vh"

module lh_sched_ins #(
    parameter BANKS = `LH_RANKS * `LH_BANKS,
    parameter BANK_IDX_W = ((`LH_RANKS > 1) ? 1 : 0) + `LH_BG_BITS + 2
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         run,
    input  wire                         scrub_rd_valid,
    input  wire                         scrub_wr_valid,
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
    output reg  [`LH_WQ_W-1:0]          wr_insert_req,
    output wire [`LH_PORTS*`LH_A_W-1:0] rd_offer_addr,
    output reg                          share_fill,
    output reg  [1:0]                   share_fill_port,
    output reg  [BANK_IDX_W-1:0]        share_fill_bank,
    output reg                          share_free,
    output reg  [1:0]                   share_free_port,
    output reg  [BANK_IDX_W-1:0]        share_free_bank,
    output wire                         hold_empty
);

  wire [`LH_PORTS*2-1:0] rd_class;
  wire [`LH_PORTS*2-1:0] wr_class;
  wire [`LH_PORTS-1:0]   rd_blocked;
  wire [`LH_PORTS-1:0]   wr_blocked;
  wire [`LH_PORTS-1:0]   rd_grant;
  wire [`LH_PORTS-1:0]   wr_grant;
  wire [`LH_PORTS-1:0]   rd_request;
  wire [`LH_PORTS-1:0]   rd_offer;
  wire [`LH_PORTS*`LH_RQ_W-1:0] rd_offer_req;

  genvar p;
  generate
    for (p = 0; p < `LH_PORTS; p = p + 1) begin : g_port
      assign rd_class[p*2+:2] = rd_offer_req[p*`LH_RQ_W+`LH_RQ_CLASS+:2];
      assign wr_class[p*2+:2] = wr_voq_req[p*`LH_WQ_W+`LH_WQ_CLASS+:2];
      assign rd_offer_addr[p*`LH_A_W+:`LH_A_W] = rd_offer_req[p*`LH_RQ_W+`LH_RQ_ADDR+:`LH_A_W];
      assign rd_blocked[p] = ~run | scrub_rd_valid | rq_full | (rd_port_count[p*7+:7] >= cfg_port_cap_rd) |
          ~rd_offer[p];
      assign wr_blocked[p] = ~run | scrub_wr_valid | wq_full | (wr_port_count[p*6+:6] >= cfg_port_cap_wr);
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

  // a port that reaches or leaves BANK_CAP at a bank, a cycle late, for the read queue's ACT
  // order. An insertion and a CAS pick of one port and bank leave its count as it was.
  wire [2:0] insert_share = bank_count_reg[{rd_insert_port, rd_insert_bank}];
  wire [2:0] take_share = bank_count_reg[{rd_take_port, rd_take_bank}];
  wire same_share = rd_insert && rd_take && (rd_insert_port == rd_take_port) && (rd_insert_bank == rd_take_bank);

  always @(posedge clk) begin
    if (!rst_n) begin
      share_fill <= 1'b0;
      share_fill_port <= 2'd0;
      share_fill_bank <= {BANK_IDX_W{1'b0}};
      share_free <= 1'b0;
      share_free_port <= 2'd0;
      share_free_bank <= {BANK_IDX_W{1'b0}};
    end else begin
      share_fill <= rd_insert && !same_share && (insert_share == BANK_CAP - 3'd1);
      share_fill_port <= rd_insert_port;
      share_fill_bank <= rd_insert_bank;
      share_free <= rd_take && !same_share && (take_share == BANK_CAP);
      share_free_port <= rd_take_port;
      share_free_bank <= rd_take_bank;
    end
  end

  // hold slots per port
  // a read head whose bank is at BANK_CAP moves to a hold slot of its port, so that the port's
  // later reads to other banks keep entering the queue. The port offers its oldest read whose
  // bank is below BANK_CAP. Slots are kept in age order and every one is older than the head,
  // so reads of one bank still enter in VOQ order.
  localparam HOLD_DEPTH = 4;
  localparam HOLD_IDX_W = 2;
  localparam [HOLD_IDX_W:0] HOLD_FULL = HOLD_DEPTH;

  wire [`LH_PORTS-1:0] hold_any;

  generate
    for (p = 0; p < `LH_PORTS; p = p + 1) begin : g_hold
      wire [1:0] port_index = p;
      wire [`LH_RQ_W-1:0] head_req = rd_voq_req[p*`LH_RQ_W+:`LH_RQ_W];
      wire [BANK_IDX_W-1:0] head_bank = head_req[`LH_RQ_ADDR+`LH_A_BANK+:BANK_IDX_W];
      wire head_full = bank_count_reg[{port_index, head_bank}] >= BANK_CAP;
      wire head_open = rd_voq_valid[p] & ~head_full;

      reg [`LH_RQ_W-1:0] hold_req_reg[0:HOLD_DEPTH-1];
      reg [`LH_RQ_W-1:0] hold_req_next[0:HOLD_DEPTH-1];
      reg [HOLD_IDX_W:0] hold_count_reg;
      reg [HOLD_IDX_W:0] hold_count_next;
      reg [HOLD_IDX_W:0] park_index;
      reg [HOLD_DEPTH-1:0] hold_pick;
      reg [HOLD_DEPTH-1:0] hold_shift;
      reg [`LH_RQ_W-1:0] hold_pick_req;
      reg hold_found;
      reg hold_below;
      reg [BANK_IDX_W-1:0] hold_bank;
      integer h;

      wire park = run & rd_voq_valid[p] & head_full & (hold_count_reg < HOLD_FULL);
      wire take = rd_grant[p] & hold_found;

      // oldest open slot
      always @* begin
        hold_pick = {HOLD_DEPTH{1'b0}};
        hold_found = 1'b0;
        hold_pick_req = {`LH_RQ_W{1'b0}};
        for (h = 0; h < HOLD_DEPTH; h = h + 1) begin
          hold_bank = hold_req_reg[h][`LH_RQ_ADDR+`LH_A_BANK+:BANK_IDX_W];
          if (!hold_found && (h < hold_count_reg) && (bank_count_reg[{port_index, hold_bank}] < BANK_CAP)) begin
            hold_pick[h] = 1'b1;
            hold_found = 1'b1;
            hold_pick_req = hold_req_reg[h];
          end
        end
      end

      // close the gap of a taken slot, then park the head behind the rest
      always @* begin
        hold_shift = {HOLD_DEPTH{1'b0}};
        hold_below = 1'b0;
        for (h = 0; h < HOLD_DEPTH; h = h + 1) begin
          hold_below = hold_below | hold_pick[h];
          hold_shift[h] = take & hold_below;
        end
        for (h = 0; h < HOLD_DEPTH - 1; h = h + 1) begin
          hold_req_next[h] = hold_shift[h] ? hold_req_reg[h+1] : hold_req_reg[h];
        end
        hold_req_next[HOLD_DEPTH-1] = hold_req_reg[HOLD_DEPTH-1];
        park_index = hold_count_reg - {{HOLD_IDX_W{1'b0}}, take};
        if (park) begin
          hold_req_next[park_index[HOLD_IDX_W-1:0]] = head_req;
        end
        hold_count_next = park_index + {{HOLD_IDX_W{1'b0}}, park};
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          hold_count_reg <= {(HOLD_IDX_W + 1) {1'b0}};
        end else begin
          hold_count_reg <= hold_count_next;
        end
      end

      always @(posedge clk) begin
        for (h = 0; h < HOLD_DEPTH; h = h + 1) begin
          hold_req_reg[h] <= hold_req_next[h];
        end
      end

      assign hold_any[p] = (hold_count_reg != {(HOLD_IDX_W + 1) {1'b0}});
      assign rd_request[p] = rd_voq_valid[p] | hold_any[p];
      assign rd_offer[p] = hold_found | head_open;
      assign rd_offer_req[p*`LH_RQ_W+:`LH_RQ_W] = hold_found ? hold_pick_req : head_req;
      assign rd_voq_ready[p] = park | (rd_grant[p] & ~hold_found);
    end
  endgenerate

  assign hold_empty = ~|hold_any;

  lh_sched_arb u_rd_arb (
      .clk(clk),
      .rst_n(rst_n),
      .request(rd_request),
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

  // selected heads, an AND-OR of the one-hot grants
  integer i;

  always @* begin
    rd_insert = |rd_grant;
    rd_insert_port = 2'd0;
    rd_insert_req = {`LH_RQ_W{1'b0}};
    wr_insert = |wr_grant;
    wr_insert_port = 2'd0;
    wr_insert_req = {`LH_WQ_W{1'b0}};
    for (i = 0; i < `LH_PORTS; i = i + 1) begin
      rd_insert_port = rd_insert_port | ({2{rd_grant[i]}} & i[1:0]);
      rd_insert_req = rd_insert_req | ({`LH_RQ_W{rd_grant[i]}} & rd_offer_req[i*`LH_RQ_W+:`LH_RQ_W]);
      wr_insert_port = wr_insert_port | ({2{wr_grant[i]}} & i[1:0]);
      wr_insert_req = wr_insert_req | ({`LH_WQ_W{wr_grant[i]}} & wr_voq_req[i*`LH_WQ_W+:`LH_WQ_W]);
    end
  end

  assign wr_voq_ready = wr_grant;

endmodule
