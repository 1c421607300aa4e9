`include "lh_defs.vh"

module lh_axi_rob #(
    parameter PORT = 0
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            rsp_valid,
    input  wire [                     5:0] rsp_txn,
    input  wire                            rsp_first,
    input  wire                            rsp_last,
    input  wire [                     1:0] rsp_class,
    input  wire                            rsp_sub,
    input  wire [             `LH_A_W-1:0] rsp_addr,
    input  wire                            rsp_decerr,
    output wire [           `LH_SUBCH-1:0] rd_voq_valid,
    output wire [  `LH_SUBCH*`LH_RQ_W-1:0] rd_voq_req,
    input  wire [           `LH_SUBCH-1:0] rd_voq_ready,
    input  wire [           `LH_SUBCH-1:0] ret_valid,
    input  wire [         `LH_SUBCH*2-1:0] ret_port,
    input  wire [         `LH_SUBCH*5-1:0] ret_slot,
    input  wire [`LH_SUBCH*`LH_LINE_W-1:0] ret_data,
    input  wire [           `LH_SUBCH-1:0] ret_err,
    output wire [                     1:0] room,
    output wire                            head_valid,
    output wire [                     5:0] head_txn,
    output wire [                     5:0] head_slot,
    output wire                            alloc_last_valid,
    output wire [                     5:0] alloc_last_txn,
    output wire [                     2:0] ready_valid,
    output wire [                    17:0] ready_txn,
    input  wire                            r_read,
    input  wire [                     5:0] r_read_slot,
    output wire [          `LH_LINE_W-1:0] r_read_data,
    input  wire                            r_free,
    input  wire [                     5:0] r_free_slot,
    output wire [                    63:0] slot_returned,
    output wire [                    63:0] slot_link,
    output wire [                    63:0] slot_err,
    output wire [                    63:0] slot_decerr,
    output wire [                   383:0] slot_next,
    output wire                            voq_empty
);

  localparam SUB = `LH_SUBCH;
  localparam SLOTS = `LH_ROB_SLOTS;
  localparam SLOT_W = `LH_ROB_SLOT_W;
  localparam ALL = 64;
  localparam VOQ_DEPTH = 4;
  localparam VOQ_IDX_W = 2;
  localparam [1:0] PORT_ID = PORT;

  integer b;
  integer s;

  // slot state, bank in the top index bit
  reg [ALL-1:0] busy_reg;
  reg [ALL-1:0] busy_next;
  reg [ALL-1:0] returned_reg;
  reg [ALL-1:0] returned_next;
  reg [ALL-1:0] link_reg;
  reg [ALL-1:0] link_next;
  reg [ALL-1:0] err_reg;
  reg [ALL-1:0] err_next;
  reg [ALL-1:0] decerr_reg;
  reg [ALL-1:0] decerr_next;
  reg [ALL-1:0] first_reg;
  reg [ALL-1:0] first_next;
  reg [5:0] next_reg[0:ALL-1];
  reg [5:0] owner_reg[0:ALL-1];
  reg [5:0] prev_reg;
  reg [5:0] free_count_reg[0:1];
  reg [5:0] free_count_next[0:1];

  // free slot pick per bank
  reg [SLOT_W-1:0] pick[0:1];
  wire [SLOTS-1:0] bank_free[0:1];
  wire [SLOTS-1:0] bank_lowest[0:1];

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_pick
      assign bank_free[g]   = ~busy_reg[g*SLOTS+:SLOTS];
      assign bank_lowest[g] = bank_free[g] & (~bank_free[g] + {{(SLOTS - 1) {1'b0}}, 1'b1});
    end
  endgenerate

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      pick[b] = {SLOT_W{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (bank_lowest[b][s]) begin
          pick[b] = pick[b] | s[SLOT_W-1:0];
        end
      end
    end
  end

  // map responses wait here in ar order while the bank of their own subchannel has no room
  localparam WAIT_W = 6 + 1 + 1 + 2 + 1 + `LH_A_W + 1;

  wire wait_valid;
  wire [WAIT_W-1:0] wait_head;
  wire [VOQ_IDX_W:0] wait_count;
  wire wait_push;
  wire wait_pop;

  // the oldest waiting line, or the map response when none waits
  wire cand_valid;
  wire [5:0] cand_txn;
  wire cand_first;
  wire cand_last;
  wire [1:0] cand_class;
  wire cand_sub;
  wire [`LH_A_W-1:0] cand_addr;
  wire cand_decerr;

  assign cand_valid = wait_valid || rsp_valid;
  assign {cand_txn, cand_first, cand_last, cand_class, cand_sub, cand_addr, cand_decerr} =
      wait_valid ? wait_head :
      {rsp_txn, rsp_first, rsp_last, rsp_class, rsp_sub, rsp_addr, rsp_decerr};

  // allocation when the line's own bank has a free slot and its read queue has room
  wire alloc_bank;
  wire [5:0] alloc_slot;
  wire [VOQ_IDX_W:0] voq_count[0:SUB-1];
  wire bank_room;
  wire alloc;

  assign alloc_bank = (SUB > 1) ? (cand_sub && !cand_decerr) : 1'b0;
  assign alloc_slot = {alloc_bank, pick[alloc_bank]};
  assign bank_room = (free_count_reg[alloc_bank] != 6'd0) &&
                     (cand_decerr || (voq_count[alloc_bank] != VOQ_DEPTH[VOQ_IDX_W:0]));
  assign alloc = cand_valid && bank_room;

  assign wait_push = rsp_valid && (wait_valid || !bank_room);
  assign wait_pop = wait_valid && bank_room;

  lh_axi_fifo #(
      .WIDTH(WAIT_W),
      .DEPTH(VOQ_DEPTH),
      .IDX_W(VOQ_IDX_W)
  ) u_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (wait_push),
      .push_data ({rsp_txn, rsp_first, rsp_last, rsp_class, rsp_sub, rsp_addr, rsp_decerr}),
      .pop       (wait_pop),
      .head_valid(wait_valid),
      .head_data (wait_head),
      .count     (wait_count)
  );

  // returns of this port
  reg [1:0] ret_hit;
  reg [5:0] ret_index[0:1];

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      ret_hit[b]   = 1'b0;
      ret_index[b] = {b[0], 5'd0};
      if (b < SUB) begin
        ret_hit[b]   = ret_valid[b] && (ret_port[b*2+:2] == PORT_ID);
        ret_index[b] = {b[0], ret_slot[b*5+:5]};
      end
    end
  end

  always @(*) begin
    busy_next = busy_reg;
    returned_next = returned_reg;
    link_next = link_reg;
    err_next = err_reg;
    decerr_next = decerr_reg;
    first_next = first_reg;

    if (r_free) begin
      busy_next[r_free_slot] = 1'b0;
      returned_next[r_free_slot] = 1'b0;
      link_next[r_free_slot] = 1'b0;
    end

    for (b = 0; b < 2; b = b + 1) begin
      if (ret_hit[b]) begin
        returned_next[ret_index[b]] = 1'b1;
        err_next[ret_index[b]] = ret_err[b];
      end
    end

    if (alloc) begin
      busy_next[alloc_slot] = 1'b1;
      returned_next[alloc_slot] = cand_decerr;
      link_next[alloc_slot] = 1'b0;
      err_next[alloc_slot] = 1'b0;
      decerr_next[alloc_slot] = cand_decerr;
      first_next[alloc_slot] = cand_first;
      if (!cand_first) begin
        link_next[prev_reg] = 1'b1;
      end
    end

    for (b = 0; b < 2; b = b + 1) begin
      free_count_next[b] = free_count_reg[b];
      if (alloc && (alloc_bank == b[0]) && !(r_free && (r_free_slot[5] == b[0]))) begin
        free_count_next[b] = free_count_reg[b] - 6'd1;
      end else if (!(alloc && (alloc_bank == b[0])) && r_free && (r_free_slot[5] == b[0])) begin
        free_count_next[b] = free_count_reg[b] + 6'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {ALL{1'b0}};
      returned_reg <= {ALL{1'b0}};
      link_reg <= {ALL{1'b0}};
      err_reg <= {ALL{1'b0}};
      decerr_reg <= {ALL{1'b0}};
      first_reg <= {ALL{1'b0}};
      free_count_reg[0] <= SLOTS[5:0];
      free_count_reg[1] <= (SUB > 1) ? SLOTS[5:0] : 6'd0;
    end else begin
      // the unused bank of the reduced build stays busy so it is never picked
      busy_reg <= busy_next | ((SUB > 1) ? {ALL{1'b0}} : {{SLOTS{1'b1}}, {SLOTS{1'b0}}});
      returned_reg <= returned_next;
      link_reg <= link_next;
      err_reg <= err_next;
      decerr_reg <= decerr_next;
      first_reg <= first_next;
      free_count_reg[0] <= free_count_next[0];
      free_count_reg[1] <= free_count_next[1];
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      owner_reg[alloc_slot] <= cand_txn;
      prev_reg <= alloc_slot;
      if (!cand_first) begin
        next_reg[prev_reg] <= alloc_slot;
      end
    end
  end

  // read queues
  wire [SUB-1:0] voq_has;

  generate
    for (g = 0; g < SUB; g = g + 1) begin : g_voq
      wire push;
      wire [`LH_RQ_W-1:0] record;

      assign push   = alloc && !cand_decerr && (alloc_bank == g);
      assign record = {cand_addr, alloc_slot[SLOT_W-1:0], cand_class};

      lh_axi_fifo #(
          .WIDTH(`LH_RQ_W),
          .DEPTH(VOQ_DEPTH),
          .IDX_W(VOQ_IDX_W)
      ) u_voq (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (push),
          .push_data (record),
          .pop       (rd_voq_valid[g] && rd_voq_ready[g]),
          .head_valid(rd_voq_valid[g]),
          .head_data (rd_voq_req[g*`LH_RQ_W+:`LH_RQ_W]),
          .count     (voq_count[g])
      );

      assign voq_has[g] = rd_voq_valid[g];
    end
  endgenerate

  // map credit is the free space of the wait queue, saturated at three
  wire [VOQ_IDX_W:0] wait_space;

  assign wait_space = VOQ_DEPTH[VOQ_IDX_W:0] - wait_count;
  assign room = (wait_space > 3'd3) ? 2'd3 : wait_space[1:0];

  // rob banks
  wire [`LH_LINE_W-1:0] bank_data[0:SUB-1];

  generate
    for (g = 0; g < SUB; g = g + 1) begin : g_bank
      lh_ram_1r1w #(
          .WIDTH    (`LH_LINE_W),
          .DEPTH    (SLOTS),
          .ADDR_W   (SLOT_W),
          .MASK_GRAN(`LH_LINE_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (ret_hit[g]),
          .wr_addr(ret_slot[g*5+:5]),
          .wr_data(ret_data[g*`LH_LINE_W+:`LH_LINE_W]),
          .wr_mask(1'b1),
          .rd_en  (r_read && (r_read_slot[5] == g)),
          .rd_addr(r_read_slot[SLOT_W-1:0]),
          .rd_data(bank_data[g])
      );
    end
  endgenerate

  generate
    if (SUB > 1) begin : g_two_banks
      reg r_bank_reg;

      always @(posedge clk) begin
        if (r_read) begin
          r_bank_reg <= r_read_slot[5];
        end
      end

      assign r_read_data = r_bank_reg ? bank_data[1] : bank_data[0];
    end else begin : g_one_bank
      assign r_read_data = bank_data[0];
    end
  endgenerate

  // events to the transaction table
  assign head_valid = alloc && cand_first;
  assign head_txn = cand_txn;
  assign head_slot = alloc_slot;
  assign alloc_last_valid = alloc && cand_last;
  assign alloc_last_txn = cand_txn;
  assign ready_valid[0] = ret_hit[0] && first_reg[ret_index[0]];
  assign ready_valid[1] = ret_hit[1] && first_reg[ret_index[1]];
  assign ready_valid[2] = alloc && cand_first && cand_decerr;
  assign ready_txn[5:0] = owner_reg[ret_index[0]];
  assign ready_txn[11:6] = owner_reg[ret_index[1]];
  assign ready_txn[17:12] = cand_txn;

  // slot status for r
  generate
    for (g = 0; g < ALL; g = g + 1) begin : g_next
      assign slot_next[g*6+:6] = next_reg[g];
    end
  endgenerate

  assign slot_returned = returned_reg;
  assign slot_link = link_reg;
  assign slot_err = err_reg;
  assign slot_decerr = decerr_reg;
  assign voq_empty = ~|voq_has && !wait_valid;

endmodule
