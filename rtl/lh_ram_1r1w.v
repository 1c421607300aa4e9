module lh_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 32,
    parameter ADDR_W = 5,
    parameter MASK_GRAN = 8
) (
    input  wire                       clk,
    input  wire                       wr_en,
    input  wire [         ADDR_W-1:0] wr_addr,
    input  wire [          WIDTH-1:0] wr_data,
    input  wire [WIDTH/MASK_GRAN-1:0] wr_mask,
    input  wire                       rd_en,
    input  wire [         ADDR_W-1:0] rd_addr,
    output wire [          WIDTH-1:0] rd_data
);

  // expand the write mask to bits
  wire [WIDTH-1:0] bit_mask;

  genvar g;
  generate
    for (g = 0; g < WIDTH; g = g + 1) begin : g_mask
      assign bit_mask[g] = wr_mask[g/MASK_GRAN];
    end
  endgenerate

  // the ASAP7 build places arrays over 4,096 bits in fakeregfile tiles (1R1W, bit write
  // mask, registered read), and keeps smaller ones in flops
`ifdef LH_ASAP7_RAM
  localparam USE_TILES = (WIDTH * DEPTH > 4096);
`else
  localparam USE_TILES = 0;
`endif

  generate
    if (USE_TILES) begin : g_tiles
`ifdef LH_ASAP7_RAM
      // 32x46 tiles for up to 32 words, 64x64 for up to 64, and rows of 128x64 tiles
      // stacked by the upper address bits beyond that
      localparam TILE_W = (DEPTH <= 32) ? 46 : 64;
      localparam TILE_D = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
      localparam TILE_A = (DEPTH <= 32) ? 5 : ((DEPTH <= 64) ? 6 : 7);
      localparam TILES = (WIDTH + TILE_W - 1) / TILE_W;
      localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
      localparam ROW_W = (ROWS > 1) ? ADDR_W - TILE_A : 1;
      localparam PAD_W = TILES * TILE_W;

      wire [PAD_W-1:0] pad_data;
      wire [PAD_W-1:0] pad_mask;
      wire [ADDR_W+TILE_A-1:0] wide_wr_addr;
      wire [ADDR_W+TILE_A-1:0] wide_rd_addr;
      wire [TILE_A-1:0] tile_wr_addr;
      wire [TILE_A-1:0] tile_rd_addr;
      wire [ROW_W-1:0] wr_row;
      wire [ROW_W-1:0] rd_row;
      wire [ROWS*PAD_W-1:0] row_q;
      wire [PAD_W-1:0] pad_q;
      wire pad_unused;
      wire addr_unused;

      if (PAD_W > WIDTH) begin : g_pad
        assign pad_data = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
        assign pad_mask = {{(PAD_W - WIDTH) {1'b0}}, bit_mask};
      end else begin : g_no_pad
        assign pad_data = wr_data;
        assign pad_mask = bit_mask;
      end
      assign wide_wr_addr = {{TILE_A{1'b0}}, wr_addr};
      assign wide_rd_addr = {{TILE_A{1'b0}}, rd_addr};
      assign tile_wr_addr = wide_wr_addr[TILE_A-1:0];
      assign tile_rd_addr = wide_rd_addr[TILE_A-1:0];
      assign wr_row = (ROWS > 1) ? wide_wr_addr[TILE_A+ROW_W-1:TILE_A] : {ROW_W{1'b0}};
      assign rd_row = (ROWS > 1) ? wide_rd_addr[TILE_A+ROW_W-1:TILE_A] : {ROW_W{1'b0}};

      // the tiles hold their read data between reads, so the row select is held too
      if (ROWS > 1) begin : g_row_select
        reg [ROW_W-1:0] rd_row_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_row_reg <= rd_row;
          end
        end

        assign pad_q = row_q[rd_row_reg*PAD_W+:PAD_W];
      end else begin : g_one_row
        assign pad_q = row_q;
      end
      assign rd_data = pad_q[WIDTH-1:0];
      assign pad_unused = ^pad_q;
      assign addr_unused = ^{wide_wr_addr, wide_rd_addr};

      genvar r;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire row_wr_en = wr_en && (wr_row == r);
        wire row_rd_en = rd_en && (rd_row == r);

        for (g = 0; g < TILES; g = g + 1) begin : g_tile
          if (TILE_D == 32) begin : g_32x46
            fakeregfile_32x46 u_tile (
                .rdata_out(row_q[r*PAD_W+g*TILE_W+:TILE_W]),
                .raddr_in (tile_rd_addr),
                .ren_in   (row_rd_en),
                .wdata_in (pad_data[g*TILE_W+:TILE_W]),
                .waddr_in (tile_wr_addr),
                .wen_in   (row_wr_en),
                .wmask_in (pad_mask[g*TILE_W+:TILE_W]),
                .rclk     (clk),
                .wclk     (clk)
            );
          end else if (TILE_D == 64) begin : g_64x64
            fakeregfile_64x64 u_tile (
                .rdata_out(row_q[r*PAD_W+g*TILE_W+:TILE_W]),
                .raddr_in (tile_rd_addr),
                .ren_in   (row_rd_en),
                .wdata_in (pad_data[g*TILE_W+:TILE_W]),
                .waddr_in (tile_wr_addr),
                .wen_in   (row_wr_en),
                .wmask_in (pad_mask[g*TILE_W+:TILE_W]),
                .rclk     (clk),
                .wclk     (clk)
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_tile (
                .rdata_out(row_q[r*PAD_W+g*TILE_W+:TILE_W]),
                .raddr_in (tile_rd_addr),
                .ren_in   (row_rd_en),
                .wdata_in (pad_data[g*TILE_W+:TILE_W]),
                .waddr_in (tile_wr_addr),
                .wen_in   (row_wr_en),
                .wmask_in (pad_mask[g*TILE_W+:TILE_W]),
                .rclk     (clk),
                .wclk     (clk)
            );
          end
        end
      end
`endif
    end else begin : g_flops
      // behavioural array, read data registered
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= (mem_reg[wr_addr] & ~bit_mask) | (wr_data & bit_mask);
        end
      end

      // a read of the word written in the same cycle returns the old word
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
