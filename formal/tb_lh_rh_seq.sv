module tb_lh_rh_seq;

  localparam [3:0] T = 4'd8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [3:0] cfg_l = 4'd2;
  logic window_tick = 1'b0;
  logic clear_all = 1'b0;
  logic [1:0] clear_sb = 2'b00;
  logic act_valid = 1'b0;
  logic act_sb = 1'b0;
  logic [3:0] act_tag = 4'd0;
  logic act_mit = 1'b0;
  logic sample = 1'b0;
  logic trig_valid;
  logic trig_sample;
  logic [3:0] mode_flat;
  logic [7:0] spill_flat;
  logic [63:0] table_flat;
  int unsigned seed = 1;
  int triggers = 0;

  always #5 clk = ~clk;

  lh_rh_seq #(
      .ENTRIES (4),
      .SUBBANKS(2),
      .SB_W    (1),
      .TAG_W   (4),
      .COUNT_W (4)
  ) u_seq (
      .clk(clk), .rst_n(rst_n), .cfg_t(T), .cfg_l(cfg_l),
      .window_tick(window_tick), .clear_all(clear_all), .clear_sb(clear_sb),
      .act_valid(act_valid), .act_sb(act_sb), .act_tag(act_tag), .act_mit(act_mit),
      .sample(sample), .trig_valid(trig_valid), .trig_sample(trig_sample),
      .mode_flat(mode_flat), .spill_flat(spill_flat), .table_flat(table_flat)
  );

  for (genvar w = 0; w < 32; w++) begin : g_watch
    lh_rh_seq_chk #(
        .ENTRIES (4),
        .SUBBANKS(2),
        .ROWS    (16)
    ) u_chk (
        .clk(clk), .rst_n(rst_n), .cfg_t(T), .watch_sb(1'(w / 16)), .watch_row(4'(w % 16)),
        .window_tick(window_tick), .clear_all(clear_all), .clear_sb(clear_sb),
        .act_valid(act_valid), .act_sb(act_sb), .act_tag(act_tag),
        .trig_valid(trig_valid), .trig_sample(trig_sample),
        .mode_flat(mode_flat), .spill_flat(spill_flat), .table_flat(table_flat)
    );
  end

  // hammering of a few rows, rare boundaries, clears and applies
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    for (int n = 0; n < 200000; n++) begin
      @(negedge clk);
      act_valid = $urandom_range(0, 3) != 0;
      act_sb = 1'($urandom_range(0, 1));
      act_tag = ($urandom_range(0, 3) == 0) ? 4'($urandom_range(0, 15)) : 4'($urandom_range(0, 5));
      act_mit = $urandom_range(0, 7) == 0;
      sample = $urandom_range(0, 31) == 0;
      window_tick = $urandom_range(0, 199) == 0;
      clear_all = $urandom_range(0, 1999) == 0;
      clear_sb = {$urandom_range(0, 999) == 0, $urandom_range(0, 999) == 0};
      if ($urandom_range(0, 499) == 0) cfg_l = 4'($urandom_range(1, 4));
      if (trig_valid && !trig_sample) triggers++;
    end
    if (triggers == 0) $fatal(1, "no count trigger in the run");
    $display("PASS tb_lh_rh_seq: %0d count triggers", triggers);
    $finish;
  end

endmodule
