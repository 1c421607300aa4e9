`include "lh_defs.vh"

module lh_axi_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter IDX_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    output wire [  IDX_W:0] count
);

  reg [WIDTH-1:0] data_reg[0:DEPTH-1];
  reg [IDX_W-1:0] read_ptr_reg;
  reg [IDX_W-1:0] read_ptr_next;
  reg [IDX_W-1:0] write_ptr_reg;
  reg [IDX_W-1:0] write_ptr_next;
  reg [IDX_W:0] count_reg;
  reg [IDX_W:0] count_next;

  // pointers wrap at DEPTH, which need not be a power of two
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [IDX_W-1:0] LAST = LAST_INDEX[IDX_W-1:0];

  wire [IDX_W-1:0] write_ptr_step;
  wire [IDX_W-1:0] read_ptr_step;

  assign write_ptr_step = (write_ptr_reg == LAST) ? {IDX_W{1'b0}} : write_ptr_reg + 1'b1;
  assign read_ptr_step = (read_ptr_reg == LAST) ? {IDX_W{1'b0}} : read_ptr_reg + 1'b1;

  always @(*) begin
    read_ptr_next = read_ptr_reg;
    write_ptr_next = write_ptr_reg;
    count_next = count_reg;
    if (push) begin
      write_ptr_next = write_ptr_step;
    end
    if (pop) begin
      read_ptr_next = read_ptr_step;
    end
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_reg <= {IDX_W{1'b0}};
      write_ptr_reg <= {IDX_W{1'b0}};
      count_reg <= {(IDX_W + 1) {1'b0}};
    end else begin
      read_ptr_reg <= read_ptr_next;
      write_ptr_reg <= write_ptr_next;
      count_reg <= count_next;
    end
  end

  always @(posedge clk) begin
    if (push) begin
      data_reg[write_ptr_reg] <= push_data;
    end
  end

  assign head_valid = (count_reg != {(IDX_W + 1) {1'b0}});
  assign head_data = data_reg[read_ptr_reg];
  assign count = count_reg;

endmodule
