`include "lh_defs.vh"

module lh_ecc_dec #(
    parameter TAG_W = `LH_RT_W
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire [`LH_BURST_W-1:0] in_burst,
    input  wire [      TAG_W-1:0] in_tag,
    input  wire                   in_phy_err,
    input  wire                   in_phy_err_late,
    input  wire [`LH_DEVICES-1:0] in_erase_mask,
    output wire                   out_valid,
    output wire [      TAG_W-1:0] out_tag,
    output wire [ `LH_LINE_W-1:0] out_line,
    output wire                   out_corrected,
    output wire                   out_uncorrectable,
    output wire                   out_phy_err,
    output wire [            3:0] out_device
);

  localparam SYM_W = 8;
  localparam NIBBLE_W = 4;
  localparam WORDS = 8;
  localparam DATA_SYMS = 8;
  localparam WORD_W = DATA_SYMS * SYM_W;
  localparam SYN_W = WORDS * SYM_W;
  localparam CODEWORD_W = `LH_DEVICES * SYM_W;
  localparam LOC_W = WORDS * `LH_DEVICES;

  `include "lh_gf.vh"

  // stage 1: syndromes and error locations
  reg                    syn_valid_reg;
  reg  [      TAG_W-1:0] syn_tag_reg;
  reg  [`LH_DEVICES-1:0] syn_erase_mask_reg;
  reg                    syn_phy_err_reg;
  reg  [ `LH_LINE_W-1:0] syn_line_reg;
  wire [ `LH_LINE_W-1:0] syn_line_next;
  reg  [      SYN_W-1:0] syn0_reg;
  reg  [      SYN_W-1:0] syn1_reg;
  reg  [      LOC_W-1:0] location_reg;
  wire [      LOC_W-1:0] location_next;
  wire [      SYN_W-1:0] syn0_next;
  wire [      SYN_W-1:0] syn1_next;

  // stage 2: device check and correction
  wire                   phy_err;
  wire [      LOC_W-1:0] location_kept;
  wire [      WORDS-1:0] word_error;
  wire [      WORDS-1:0] word_bad;
  wire [`LH_DEVICES-1:0] device_hit;
  wire [ `LH_LINE_W-1:0] fix_mask;
  reg                    multi_device;
  reg                    seen_device;
  wire                   uncorrectable;
  wire                   corrected;
  reg  [            3:0] device_index;

  // output registers
  reg                    out_valid_reg;
  reg  [      TAG_W-1:0] out_tag_reg;
  reg  [ `LH_LINE_W-1:0] out_line_reg;
  reg                    out_corrected_reg;
  reg                    out_uncorrectable_reg;
  reg                    out_phy_err_reg;
  reg  [            3:0] out_device_reg;

  // syndromes, one pair per codeword
  genvar k;
  genvar d;
  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_syn
      wire    [`LH_BEAT_W-1:0] beat_low;
      wire    [`LH_BEAT_W-1:0] beat_high;
      wire    [CODEWORD_W-1:0] symbols;
      wire    [CODEWORD_W-1:0] weighted;
      reg     [     SYM_W-1:0] sum_plain;
      reg     [     SYM_W-1:0] sum_weighted;
      integer                  i;

      assign beat_low  = in_burst[(2*k)*`LH_BEAT_W+:`LH_BEAT_W];
      assign beat_high = in_burst[(2*k+1)*`LH_BEAT_W+:`LH_BEAT_W];

      for (d = 0; d < `LH_DEVICES; d = d + 1) begin : g_device
        assign symbols[d*SYM_W+:SYM_W] = {
          beat_high[d*NIBBLE_W+:NIBBLE_W], beat_low[d*NIBBLE_W+:NIBBLE_W]
        };
        assign weighted[d*SYM_W+:SYM_W] = gf_mul(
            symbols[d*SYM_W+:SYM_W], gf_alpha_pow(`LH_DEVICES - 1 - d)
        );
      end

      always @(*) begin
        sum_plain = {SYM_W{1'b0}};
        sum_weighted = {SYM_W{1'b0}};
        for (i = 0; i < `LH_DEVICES; i = i + 1) begin
          sum_plain = sum_plain ^ symbols[i*SYM_W+:SYM_W];
          sum_weighted = sum_weighted ^ weighted[i*SYM_W+:SYM_W];
        end
      end

      assign syn_line_next[k*WORD_W+:WORD_W] = symbols[WORD_W-1:0];
      assign syn0_next[k*SYM_W+:SYM_W] = sum_plain;
      assign syn1_next[k*SYM_W+:SYM_W] = sum_weighted;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      syn_valid_reg <= 1'b0;
    end else begin
      syn_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      syn_tag_reg        <= in_tag;
      syn_phy_err_reg    <= in_phy_err;
      syn_erase_mask_reg <= in_erase_mask;
      syn_line_reg       <= syn_line_next;
      syn0_reg           <= syn0_next;
      syn1_reg           <= syn1_next;
      location_reg       <= location_next;
    end
  end

  // locate: a single error at device d gives syn1 = syn0 * alpha^(9-d)
  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_locate
      wire [SYM_W-1:0] syn0;
      wire [SYM_W-1:0] syn1;

      assign syn0 = syn0_next[k*SYM_W+:SYM_W];
      assign syn1 = syn1_next[k*SYM_W+:SYM_W];

      for (d = 0; d < `LH_DEVICES; d = d + 1) begin : g_device
        assign location_next[k*`LH_DEVICES+d] = (syn0 != {SYM_W{1'b0}}) && (gf_mul(
            syn0, gf_alpha_pow(`LH_DEVICES - 1 - d)
        ) == syn1);
      end
    end
  endgenerate

  // stage 2 starts from the registered syndromes and locations. With a marked device the
  // mask keeps only its location, so S0 is the erasure value and S1 the check on it.
  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_word
      assign location_kept[k*`LH_DEVICES+:`LH_DEVICES] =
          location_reg[k*`LH_DEVICES+:`LH_DEVICES] & syn_erase_mask_reg;
      assign word_error[k] = (syn0_reg[k*SYM_W+:SYM_W] != {SYM_W{1'b0}}) ||
          (syn1_reg[k*SYM_W+:SYM_W] != {SYM_W{1'b0}});
      assign word_bad[k] = word_error[k] &&
          (location_kept[k*`LH_DEVICES+:`LH_DEVICES] == {`LH_DEVICES{1'b0}});
    end
  endgenerate

  // device check across the codewords of the burst
  generate
    for (d = 0; d < `LH_DEVICES; d = d + 1) begin : g_device_hit
      wire [WORDS-1:0] per_word;

      for (k = 0; k < WORDS; k = k + 1) begin : g_word
        assign per_word[k] = location_kept[k*`LH_DEVICES+d];
      end

      assign device_hit[d] = |per_word;
    end
  endgenerate

  always @(*) begin : multi_device_scan
    integer i;
    multi_device = 1'b0;
    seen_device  = 1'b0;
    for (i = 0; i < `LH_DEVICES; i = i + 1) begin
      multi_device = multi_device | (seen_device & device_hit[i]);
      seen_device  = seen_device | device_hit[i];
    end
  end

  // the late phy error belongs to the read in this stage
  assign phy_err = syn_phy_err_reg || in_phy_err_late;
  assign uncorrectable = phy_err || (|word_bad) || multi_device;
  assign corrected = !uncorrectable && (|word_error);

  // located device, meaningful only when corrected
  always @(*) begin : device_encode
    integer i;
    device_index = 4'd0;
    for (i = 0; i < `LH_DEVICES; i = i + 1) begin
      if (device_hit[i]) begin
        device_index = device_index | i[3:0];
      end
    end
  end

  // correct: the error value of a single-symbol error is syn0
  generate
    for (k = 0; k < WORDS; k = k + 1) begin : g_correct
      for (d = 0; d < DATA_SYMS; d = d + 1) begin : g_device
        assign fix_mask[k*WORD_W+d*SYM_W+:SYM_W] =
            location_kept[k*`LH_DEVICES+d] ? syn0_reg[k*SYM_W+:SYM_W] : {SYM_W{1'b0}};
      end
    end
  endgenerate

  // output stage, an uncorrectable line leaves uncorrected
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= syn_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (syn_valid_reg) begin
      out_tag_reg           <= syn_tag_reg;
      out_line_reg          <= uncorrectable ? syn_line_reg : (syn_line_reg ^ fix_mask);
      out_corrected_reg     <= corrected;
      out_uncorrectable_reg <= uncorrectable;
      out_phy_err_reg       <= phy_err;
      out_device_reg        <= device_index;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_tag = out_tag_reg;
  assign out_line = out_line_reg;
  assign out_corrected = out_corrected_reg;
  assign out_uncorrectable = out_uncorrectable_reg;
  assign out_phy_err = out_phy_err_reg;
  assign out_device = out_device_reg;

endmodule
