module lh_rh_prove (
    input wire       clk,
    input wire [3:0] cfg_l,
    input wire       window_tick,
    input wire       clear_all,
    input wire [1:0] clear_sb,
    input wire       act_valid,
    input wire       act_sb,
    input wire [3:0] act_tag,
    input wire       act_mit,
    input wire       sample
);

  localparam ENTRIES = 4;
  localparam SUBBANKS = 2;
  localparam ROWS = 16;
  localparam [3:0] T = 4'd8;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // no initial value, so the watched row is any row and stays it
  reg watch_sb;
  reg [3:0] watch_row;
  always @(posedge clk) begin
    watch_sb <= watch_sb;
    watch_row <= watch_row;
  end

  always @* begin
    assume (cfg_l >= 4'd1 && cfg_l <= T / 2);
  end

  wire trig_valid;
  wire trig_sample;
  wire [2*SUBBANKS-1:0] mode_flat;
  wire [4*SUBBANKS-1:0] spill_flat;
  wire [SUBBANKS*ENTRIES*8-1:0] table_flat;

  lh_rh_seq #(
      .ENTRIES(ENTRIES),
      .SUBBANKS(SUBBANKS),
      .SB_W(1),
      .TAG_W(4),
      .COUNT_W(4)
  ) u_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_t      (T),
      .cfg_l      (cfg_l),
      .window_tick(window_tick),
      .clear_all  (clear_all),
      .clear_sb   (clear_sb),
      .act_valid  (act_valid),
      .act_sb     (act_sb),
      .act_tag    (act_tag),
      .act_mit    (act_mit),
      .sample     (sample),
      .trig_valid (trig_valid),
      .trig_sample(trig_sample),
      .mode_flat  (mode_flat),
      .spill_flat (spill_flat),
      .table_flat (table_flat)
  );

  lh_rh_seq_chk #(
      .ENTRIES (ENTRIES),
      .SUBBANKS(SUBBANKS),
      .ROWS    (ROWS)
  ) u_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg_t      (T),
      .watch_sb   (watch_sb),
      .watch_row  (watch_row),
      .window_tick(window_tick),
      .clear_all  (clear_all),
      .clear_sb   (clear_sb),
      .act_valid  (act_valid),
      .act_sb     (act_sb),
      .act_tag    (act_tag),
      .trig_valid (trig_valid),
      .trig_sample(trig_sample),
      .mode_flat  (mode_flat),
      .spill_flat (spill_flat),
      .table_flat (table_flat)
  );

endmodule
