// simulation model of the ASAP7 register-file macro, written for the RAM wrapper's
// tile build: a read of the word written in the same cycle returns the old word,
// and rdata_out holds between reads
module fakeregfile_128x64 (
    output reg  [63:0] rdata_out,
    input  wire [ 6:0] raddr_in,
    input  wire        ren_in,
    input  wire [63:0] wdata_in,
    input  wire [ 6:0] waddr_in,
    input  wire        wen_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        wclk
);

  reg [63:0] mem[0:127];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
