`include "lh_defs.vh"

module lh_ecc_enc (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   line_valid,
    input  wire [ `LH_LINE_W-1:0] line,
    output wire                   enc_valid,
    output wire [`LH_BURST_W-1:0] enc_burst
);

  localparam SYM_W = 8;
  localparam NIBBLE_W = 4;
  localparam WORDS = 8;
  localparam DATA_SYMS = 8;
  localparam WORD_W = DATA_SYMS * SYM_W;

  // 1/(1 + alpha), which turns the two parities into the first check symbol
  localparam [SYM_W-1:0] INV_ONE_PLUS_ALPHA = 8'hF4;

  `include "lh_gf.vh"

  reg                    enc_valid_reg;
  reg  [`LH_BURST_W-1:0] enc_burst_reg;
  wire [`LH_BURST_W-1:0] enc_burst_next;

  // check symbols and burst layout
  genvar k;
  genvar d;
  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_word
      wire [WORD_W-1:0] message;
      wire [WORD_W-1:0] weighted;
      reg [SYM_W-1:0] parity_plain;
      reg [SYM_W-1:0] parity_weighted;
      wire [SYM_W-1:0] check_high;
      wire [SYM_W-1:0] check_low;
      integer i;

      assign message = line[k*WORD_W+:WORD_W];

      for (d = 0; d < DATA_SYMS; d = d + 1) begin : g_weight
        assign weighted[d*SYM_W+:SYM_W] = gf_mul(
            message[d*SYM_W+:SYM_W], gf_alpha_pow(`LH_DEVICES - 1 - d)
        );
      end

      always @(*) begin
        parity_plain = {SYM_W{1'b0}};
        parity_weighted = {SYM_W{1'b0}};
        for (i = 0; i < DATA_SYMS; i = i + 1) begin
          parity_plain = parity_plain ^ message[i*SYM_W+:SYM_W];
          parity_weighted = parity_weighted ^ weighted[i*SYM_W+:SYM_W];
        end
      end

      assign check_high = gf_mul(parity_plain ^ parity_weighted, INV_ONE_PLUS_ALPHA);
      assign check_low  = parity_plain ^ check_high;

      for (d = 0; d < `LH_DEVICES; d = d + 1) begin : g_device
        wire [SYM_W-1:0] symbol;

        if (d < DATA_SYMS) begin : g_data
          assign symbol = message[d*SYM_W+:SYM_W];
        end else if (d == DATA_SYMS) begin : g_check_high
          assign symbol = check_high;
        end else begin : g_check_low
          assign symbol = check_low;
        end

        assign enc_burst_next[(2*k)*`LH_BEAT_W+d*NIBBLE_W+:NIBBLE_W]   = symbol[NIBBLE_W-1:0];
        assign enc_burst_next[(2*k+1)*`LH_BEAT_W+d*NIBBLE_W+:NIBBLE_W] = symbol[SYM_W-1:NIBBLE_W];
      end
    end
  endgenerate

  // output stage
  always @(posedge clk) begin
    if (!rst_n) begin
      enc_valid_reg <= 1'b0;
    end else begin
      enc_valid_reg <= line_valid;
    end
  end

  always @(posedge clk) begin
    if (line_valid) begin
      enc_burst_reg <= enc_burst_next;
    end
  end

  assign enc_valid = enc_valid_reg;
  assign enc_burst = enc_burst_reg;

endmodule
