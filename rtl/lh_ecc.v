`include "lh_defs.vh"

module lh_ecc (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   wr_line_valid,
    input  wire [ `LH_LINE_W-1:0] wr_line,
    output wire                   enc_valid,
    output wire [`LH_BURST_W-1:0] enc_burst,
    input  wire                   rd_valid,
    input  wire [`LH_BURST_W-1:0] rd_burst,
    input  wire [   `LH_RT_W-1:0] rd_tag,
    input  wire                   rd_phy_err,
    output wire                   ret_valid,
    output wire [            1:0] ret_port,
    output wire [            4:0] ret_slot,
    output wire [ `LH_LINE_W-1:0] ret_data,
    output wire                   ret_err,
    output wire                   merge_valid,
    output wire [            4:0] merge_slot,
    output wire [ `LH_LINE_W-1:0] merge_data,
    output wire                   merge_err,
    output wire                   ce_event,
    output wire                   ue_event
);

  wire                  dec_valid;
  wire [  `LH_RT_W-1:0] dec_tag;
  wire [`LH_LINE_W-1:0] dec_line;
  wire                  dec_corrected;
  wire                  dec_uncorrectable;
  wire                  dec_phy_err;
  wire [           1:0] dec_kind;
  wire                  tag_slot_unused;

  lh_ecc_enc u_enc (
      .clk       (clk),
      .rst_n     (rst_n),
      .line_valid(wr_line_valid),
      .line      (wr_line),
      .enc_valid (enc_valid),
      .enc_burst (enc_burst)
  );

  lh_ecc_dec u_dec (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (rd_valid),
      .in_burst         (rd_burst),
      .in_tag           (rd_tag),
      .in_phy_err       (rd_phy_err),
      .out_valid        (dec_valid),
      .out_tag          (dec_tag),
      .out_line         (dec_line),
      .out_corrected    (dec_corrected),
      .out_uncorrectable(dec_uncorrectable),
      .out_phy_err      (dec_phy_err)
  );

  // return routing by tag kind, scrub returns only count events
  assign dec_kind = dec_tag[`LH_RT_KIND+:2];
  assign tag_slot_unused = dec_tag[`LH_RT_PORT-1];

  assign ret_valid = dec_valid && (dec_kind == `LH_RT_KIND_DEMAND);
  assign ret_port = dec_tag[`LH_RT_PORT+:2];
  assign ret_slot = dec_tag[`LH_RT_SLOT+:5];
  assign ret_data = dec_line;
  assign ret_err = dec_uncorrectable;

  assign merge_valid = dec_valid && (dec_kind == `LH_RT_KIND_MERGE);
  assign merge_slot = dec_tag[`LH_RT_SLOT+:5];
  assign merge_data = dec_line;
  assign merge_err = dec_uncorrectable;

  // a read completed by a phy error was never decoded, so it is no ecc event
  assign ce_event = dec_valid && dec_corrected;
  assign ue_event = dec_valid && dec_uncorrectable && !dec_phy_err;

endmodule
