// lh_ram_1r1w built with LH_ASAP7_RAM on the fakeregfile models, in every shape the design uses
module tb_lh_ram_tiles;

  localparam int CASES = 8;
  localparam int CYCLES = 20000;

  logic clk = 0;
  logic reset = 1;
  logic run = 0;
  int   reads_checked[CASES];
  int   errors       [CASES];

  always #5 clk = ~clk;

  // write data buffer, write queue data, reorder buffer, write data delay
  tb_lh_ram_case #(576, 32, 5, 8, 11) u_wdb (
      clk,
      reset,
      run,
      reads_checked[0],
      errors[0]
  );
  tb_lh_ram_case #(576, 32, 5, 576, 12) u_wq (
      clk,
      reset,
      run,
      reads_checked[1],
      errors[1]
  );
  tb_lh_ram_case #(512, 32, 5, 512, 13) u_rob (
      clk,
      reset,
      run,
      reads_checked[2],
      errors[2]
  );
  tb_lh_ram_case #(640, 16, 4, 640, 14) u_delay (
      clk,
      reset,
      run,
      reads_checked[3],
      errors[3]
  );

  // tracker words of the full and the reduced build
  tb_lh_ram_case #(688, 256, 8, 688, 15) u_tracker (
      clk,
      reset,
      run,
      reads_checked[4],
      errors[4]
  );
  tb_lh_ram_case #(688, 32, 5, 688, 16) u_tracker_reduced (
      clk,
      reset,
      run,
      reads_checked[5],
      errors[5]
  );

  // 64x64 tiles, which no unit uses yet, and an array small enough to stay in flops
  tb_lh_ram_case #(100, 64, 6, 4, 17) u_deep64 (
      clk,
      reset,
      run,
      reads_checked[6],
      errors[6]
  );
  tb_lh_ram_case #(64, 32, 5, 8, 18) u_flops (
      clk,
      reset,
      run,
      reads_checked[7],
      errors[7]
  );

  initial begin
    int total_errors;
    int idle_cases;
    repeat (2) @(posedge clk);
    reset = 0;
    run   = 1;
    repeat (CYCLES) @(posedge clk);
    run = 0;
    repeat (4) @(posedge clk);
    total_errors = 0;
    idle_cases   = 0;
    for (int c = 0; c < CASES; c++) begin
      $display("case %0d: %0d reads checked, %0d errors", c, reads_checked[c], errors[c]);
      total_errors += errors[c];
      if (reads_checked[c] < CYCLES / 4) idle_cases++;
    end
    if (total_errors == 0 && idle_cases == 0) $display("TEST PASSED");
    else
      $display("TEST FAILED: %0d errors, %0d cases with too few reads", total_errors, idle_cases);
    $finish;
  end

endmodule
