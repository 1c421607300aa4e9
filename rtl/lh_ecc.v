`include "lh_defs.vh"

module lh_ecc (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [                              5:0] cfg_lat_rl,
    input  wire [                    `LH_CMD_W-1:0] cmd1,
    input  wire [`LH_RANKS*`LH_BANKS*`LH_ROW_W-1:0] bank_row,
    input  wire [                    `LH_RANKS-1:0] mark_valid,
    input  wire [                  4*`LH_RANKS-1:0] mark_device,
    input  wire                                     wr_line_valid,
    input  wire [                   `LH_LINE_W-1:0] wr_line,
    output wire                                     enc_valid,
    output wire [                  `LH_BURST_W-1:0] enc_burst,
    input  wire                                     rd_valid,
    input  wire [                  `LH_BURST_W-1:0] rd_burst,
    input  wire [                     `LH_RT_W-1:0] rd_tag,
    input  wire                                     rd_phy_err,
    input  wire                                     rd_phy_err_late,
    output wire                                     ret_valid,
    output wire [                              1:0] ret_port,
    output wire [                              4:0] ret_slot,
    output wire [                   `LH_LINE_W-1:0] ret_data,
    output wire                                     ret_err,
    output wire                                     merge_valid,
    output wire [                              4:0] merge_slot,
    output wire [                   `LH_LINE_W-1:0] merge_data,
    output wire                                     merge_err,
    output wire                                     scrub_valid,
    output wire [                   `LH_LINE_W-1:0] scrub_data,
    output wire [                              1:0] scrub_outcome,
    output wire                                     ce_event,
    output wire                                     ue_event,
    output wire                                     event_valid,
    output wire [                     `LH_EV_W-1:0] event_record
);

  // the decoder carries the read tag, the read address and the mark beside the burst
  localparam SIDE_RT = 0;
  localparam SIDE_ADDR = SIDE_RT + `LH_RT_W;
  localparam SIDE_MARKED = SIDE_ADDR + `LH_A_W;
  localparam SIDE_DEVICE = SIDE_MARKED + 1;
  localparam SIDE_W = SIDE_DEVICE + 4;

  localparam [3:0] LAST_DEVICE = `LH_DEVICES - 1;

  wire [     `LH_A_W-1:0] rd_addr;
  wire                    rd_rank;
  wire                    mark_on;
  wire [             3:0] mark_index;
  reg  [ `LH_DEVICES-1:0] erase_mask;
  wire [      SIDE_W-1:0] side_in;

  wire                    dec_valid;
  wire [      SIDE_W-1:0] dec_side;
  wire [    `LH_RT_W-1:0] dec_tag;
  wire [  `LH_LINE_W-1:0] dec_line;
  wire                    dec_corrected;
  wire                    dec_uncorrectable;
  wire                    dec_phy_err;
  wire [             3:0] dec_device;
  wire                    dec_marked;
  wire [             3:0] dec_mark_index;
  wire [             1:0] dec_kind;
  wire                    tag_slot_unused;
  reg  [             1:0] event_type;
  reg  [             3:0] event_device;

  lh_ecc_enc u_enc (
      .clk       (clk),
      .rst_n     (rst_n),
      .line_valid(wr_line_valid),
      .line      (wr_line),
      .enc_valid (enc_valid),
      .enc_burst (enc_burst)
  );

  lh_ecc_addr u_addr (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_lat_rl(cfg_lat_rl),
      .cmd1      (cmd1),
      .bank_row  (bank_row),
      .rd_addr   (rd_addr)
  );

  // mark of the read's rank, a device index above 9 marks nothing
  assign rd_rank = (`LH_RANKS > 1) ? rd_addr[`LH_A_RANK] : 1'b0;
  assign mark_index = mark_device[rd_rank*4+:4];
  assign mark_on = mark_valid[rd_rank] && (mark_index <= LAST_DEVICE);

  always @(*) begin : erase_decode
    integer i;
    for (i = 0; i < `LH_DEVICES; i = i + 1) begin
      erase_mask[i] = !mark_on || (mark_index == i[3:0]);
    end
  end

  assign side_in[SIDE_RT+:`LH_RT_W] = rd_tag;
  assign side_in[SIDE_ADDR+:`LH_A_W] = rd_addr;
  assign side_in[SIDE_MARKED] = mark_on;
  assign side_in[SIDE_DEVICE+:4] = mark_index;

  lh_ecc_dec #(
      .TAG_W(SIDE_W)
  ) u_dec (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (rd_valid),
      .in_burst         (rd_burst),
      .in_tag           (side_in),
      .in_phy_err       (rd_phy_err),
      .in_phy_err_late  (rd_phy_err_late),
      .in_erase_mask    (erase_mask),
      .out_valid        (dec_valid),
      .out_tag          (dec_side),
      .out_line         (dec_line),
      .out_corrected    (dec_corrected),
      .out_uncorrectable(dec_uncorrectable),
      .out_phy_err      (dec_phy_err),
      .out_device       (dec_device)
  );

  assign dec_tag = dec_side[SIDE_RT+:`LH_RT_W];
  assign dec_marked = dec_side[SIDE_MARKED];
  assign dec_mark_index = dec_side[SIDE_DEVICE+:4];

  // return routing by tag kind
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

  // a scrub read ended by a phy error is uncorrectable to the scrub, so it writes nothing back
  assign scrub_valid = dec_valid && (dec_kind == `LH_RT_KIND_SCRUB);
  assign scrub_data = dec_line;
  assign scrub_outcome = event_type;

  // a read completed by a phy error was never decoded, so it is no ecc event
  assign ce_event = dec_valid && dec_corrected && !dec_marked;
  assign ue_event = dec_valid && dec_uncorrectable && !dec_phy_err;

  // event record for the ras registers
  always @(*) begin
    event_type   = `LH_EV_TYPE_NONE;
    event_device = `LH_DEVICE_NONE;
    if (dec_uncorrectable) begin
      event_type = `LH_EV_TYPE_UE;
      if (dec_marked) begin
        event_device = dec_mark_index;
      end
    end else if (dec_corrected) begin
      event_type   = dec_marked ? `LH_EV_TYPE_EC : `LH_EV_TYPE_CE;
      event_device = dec_device;
    end
  end

  assign event_valid = dec_valid && !dec_phy_err && (dec_corrected || dec_uncorrectable);
  assign event_record[`LH_EV_TYPE+:2] = event_type;
  assign event_record[`LH_EV_SOURCE+:2] = dec_kind;
  assign event_record[`LH_EV_DEVICE+:4] = event_device;
  assign event_record[`LH_EV_ADDR+:`LH_A_W] = dec_side[SIDE_ADDR+:`LH_A_W];

endmodule
