  // R and W handshakes of port 0 while the rate window is open
  bit rate_counting;
  longint rate_read_beats;
  longint rate_write_beats;

  always @(posedge clk)
    if (rate_counting && rst_n) begin
      if (axi0.rvalid && axi0.rready) rate_read_beats++;
      if (axi0.wvalid && axi0.wready) rate_write_beats++;
    end

  // one port writing its own region in 1 KiB bursts
  task automatic sequential_write_stream(int port);
    int n;
    n = 0;
    while (background_on) begin
      while (agents[port].write_queue.size() < 8) begin
        queue_demand(port, make_burst(1'b1, n % 8, (longint'(port) << 24) + (longint'(1) << 23) +
                                      longint'(n % 8192) * 1024, 16, 6, `LH_BURST_INCR, 0));
        n++;
      end
      @(negedge clk);
    end
  endtask

  // beats per cycle of one port at the top level, reported without a target
  class rate_modes;

    task automatic measure(bit is_write, longint window, output real read_rate, output real write_rate);
      background_on = 1'b1;
      if (is_write)
        fork
          sequential_write_stream(0);
        join_none
      else
        fork
          sequential_stream(0);
        join_none
      repeat (2000) @(negedge clk);

      rate_read_beats = 0;
      rate_write_beats = 0;
      rate_counting = 1'b1;
      repeat (window) @(negedge clk);
      rate_counting = 1'b0;
      read_rate = real'(rate_read_beats) / real'(window);
      write_rate = real'(rate_write_beats) / real'(window);

      stop_background(50000);
    endtask

    task automatic run_one_port_rate(longint window);
      real read_rate;
      real write_rate;
      real unused;

      measure(1'b0, window, read_rate, unused);
      measure(1'b1, window, unused, write_rate);

      $display("one port: %0.3f R beats per cycle reading, %0.3f W beats per cycle writing, %0d cycles each",
               read_rate, write_rate, window);
      $display("RATE %s R %0.3f W %0.3f target none", test_name("one_port_rate"), read_rate, write_rate);
    endtask

  endclass
