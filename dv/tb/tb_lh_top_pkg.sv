`include "lh_defs.vh"

package tb_lh_top_pkg;

  import "DPI-C" function void lh_mem_reset();
  import "DPI-C" function int lh_mem_write(input int port, input longint line,
                                           input bit [511:0] data, input bit [63:0] strb,
                                           input longint aw_time);
  import "DPI-C" function void lh_mem_write_done(input int handle, input longint b_time,
                                                 input int dropped);
  import "DPI-C" function int lh_mem_check_read(input int port, input int id, input longint line,
                                                input longint ar_time, input longint r_time,
                                                input bit [511:0] data, input bit [63:0] lanes);
  import "DPI-C" function int lh_mem_check_line(input int port, input int id, input longint line,
                                                input longint ar_time, input longint r_time,
                                                input bit [511:0] data, input bit [63:0] lanes);
  import "DPI-C" function void lh_mem_poison(input longint line, input int on);
  import "DPI-C" function int lh_mem_poisoned(input longint line);
  import "DPI-C" function int lh_mem_written(input longint line);
  import "DPI-C" function int lh_ecc_check(input bit [639:0] burst);
  import "DPI-C" function void lh_map_dpi_set_cfg(input int reduced, input int map_cfg,
                                                  input int xor0, input int xor1, input int xor2,
                                                  input int xor3);
  import "DPI-C" function longint lh_map_dpi_capacity();
  import "DPI-C" function longint lh_map_dpi_encode(input int sub, input int addr);
  import "DPI-C" function void lh_map_dpi_decode(input longint line, output int sub,
                                                 output int addr, output int decerr);

  localparam int LINE_BYTES = 64;

  // MAP_CFG fields
  localparam int MAP_CFG_TWO_RANKS = 1 << 8;
  localparam int MAP_CFG_COL_LOW_SHIFT = 12;
  localparam int MAP_COL_LOW_RESET = 3;

  // one AXI burst as the master sees it
  class axi_burst;
    bit is_write;
    int id;
    longint address;
    int length;
    int size;
    int kind;
    int qos;
    longint beat_address[$];
    bit [63:0] beat_lanes[$];
    bit [511:0] beat_data[$];
    bit [63:0] beat_strb[$];
    // line requests: line, merged strobes and data, whether in range
    longint line[$];
    bit [63:0] line_strb[$];
    bit [511:0] line_data[$];
    bit line_in_range[$];
    int handle[$];
    longint start_time;
    longint end_time;
    bit done;
    int beats_done;
    // the line request being returned, checked as a whole when it ends
    bit [511:0] return_data;
    bit [63:0] return_lanes;
    bit return_okay;

    // beat addresses and byte lanes of AXI4, then the line requests
    function void plan(longint capacity);
      int bytes;
      longint aligned;
      longint wrap_size;
      longint wrap_base;
      int burst_kind;
      bytes = 1 << size;
      burst_kind = kind;
      if (kind == `LH_BURST_WRAP && !(length == 2 || length == 4 || length == 8 || length == 16))
        burst_kind = `LH_BURST_INCR;
      if (kind == `LH_BURST_WRAP) address = (address / bytes) * bytes;
      aligned = (address / bytes) * bytes;
      wrap_size = longint'(bytes) * length;
      wrap_base = (address / wrap_size) * wrap_size;
      beat_address.delete();
      beat_lanes.delete();
      for (int n = 0; n < length; n++) begin
        longint beat;
        longint lane_low;
        longint lane_high;
        bit [63:0] lanes;
        case (burst_kind)
          `LH_BURST_FIXED: beat = address;
          `LH_BURST_WRAP: begin
            beat = aligned + longint'(n) * bytes;
            if (beat >= wrap_base + wrap_size) beat -= wrap_size;
          end
          default: beat = (n == 0) ? address : aligned + longint'(n) * bytes;
        endcase
        lane_low = beat % LINE_BYTES;
        lane_high = ((beat / bytes) * bytes) % LINE_BYTES + bytes - 1;
        lanes = '0;
        for (longint j = lane_low; j <= lane_high; j++) lanes[j] = 1'b1;
        beat_address.push_back(beat);
        beat_lanes.push_back(lanes);
      end
      if (is_write) begin
        beat_data.delete();
        beat_strb.delete();
        for (int n = 0; n < length; n++) begin
          bit [511:0] data;
          // no zero byte, because zero is the content of an unwritten line
          for (int j = 0; j < 64; j++) data[j*8+:8] = 8'(1 + $urandom % 255);
          beat_data.push_back(data);
          beat_strb.push_back(beat_lanes[n]);
        end
      end
      build_lines(capacity);
    endfunction

    function void build_lines(longint capacity);
      line.delete();
      line_strb.delete();
      line_data.delete();
      line_in_range.delete();
      handle.delete();
      for (int n = 0; n < length; n++) begin
        longint this_line;
        this_line = beat_address[n] >> 6;
        if (line.size() == 0 || line[$] != this_line) begin
          line.push_back(this_line);
          line_strb.push_back('0);
          line_data.push_back('0);
          line_in_range.push_back(this_line < capacity);
          handle.push_back(-1);
        end
        if (is_write) begin
          for (int j = 0; j < 64; j++)
            if (beat_strb[n][j]) begin
              line_strb[$][j] = 1'b1;
              line_data[$][j*8+:8] = beat_data[n][j*8+:8];
            end
        end
      end
    endfunction

    function int line_index(int beat);
      longint this_line;
      this_line = beat_address[beat] >> 6;
      for (int i = 0; i < line.size(); i++) if (line[i] == this_line) return i;
      return -1;
    endfunction

    function bit any_out_of_range();
      foreach (line_in_range[i]) if (!line_in_range[i]) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  // one AXI master port with its checks
  class axi_agent;
    virtual tb_lh_top_axi_if vif;
    int port;
    longint now;
    longint capacity;
    int errors;
    int print_limit;

    // traffic shape
    int aw_gap_percent;
    int w_gap_percent;
    int ar_gap_percent;
    int b_ready_percent;
    int r_ready_percent;
    int max_reads;
    int max_writes;

    // checks that tests relax
    bit ports_open;
    bit allow_slverr;

    axi_burst write_queue[$];
    axi_burst write_data_queue[$];
    axi_burst write_response_queue[$];
    axi_burst read_queue[$];
    axi_burst reads_out[int][$];
    int reads_outstanding;
    axi_burst aw_current;
    axi_burst ar_current;
    bit w_presented;
    int r_burst_id;

    // statistics
    longint read_bytes;
    longint write_bytes;
    longint reads_done;
    longint writes_done;
    longint slverr_count;
    longint decerr_count;
    longint last_read_latency;

    function new(virtual tb_lh_top_axi_if bus, int index);
      vif = bus;
      port = index;
      errors = 0;
      print_limit = 20;
      aw_gap_percent = 0;
      w_gap_percent = 0;
      ar_gap_percent = 0;
      b_ready_percent = 100;
      r_ready_percent = 100;
      max_reads = 64;
      max_writes = 32;
      ports_open = 1'b0;
      allow_slverr = 1'b0;
      capacity = 0;
      clear();
    endfunction

    function void clear();
      write_queue.delete();
      write_data_queue.delete();
      write_response_queue.delete();
      read_queue.delete();
      reads_out.delete();
      reads_outstanding = 0;
      aw_current = null;
      ar_current = null;
      w_presented = 1'b0;
      r_burst_id = -1;
      read_bytes = 0;
      write_bytes = 0;
      reads_done = 0;
      writes_done = 0;
      slverr_count = 0;
      decerr_count = 0;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= print_limit) $display("ERROR port %0d cycle %0d: %s", port, now, text);
    endfunction

    function bit idle();
      return write_queue.size() == 0 && write_data_queue.size() == 0 &&
          write_response_queue.size() == 0 && read_queue.size() == 0 && reads_outstanding == 0 &&
          aw_current == null && ar_current == null;
    endfunction

    function void queue_burst(axi_burst burst);
      burst.plan(capacity);
      if (burst.is_write) write_queue.push_back(burst);
      else read_queue.push_back(burst);
    endfunction

    function bit chance(int percent);
      return ($urandom % 100) < percent;
    endfunction

    // handshakes of the rising edge that ends cycle now
    function void sample();
      if (!ports_open && (vif.awready || vif.wready || vif.arready || vif.bvalid || vif.rvalid))
        fail("ready or valid before the ports are open");

      if (vif.awvalid && vif.awready) begin
        aw_current.start_time = now;
        foreach (aw_current.line[i])
          if (aw_current.line_in_range[i])
            aw_current.handle[i] = lh_mem_write(port, aw_current.line[i], aw_current.line_data[i],
                                                aw_current.line_strb[i], now);
        write_data_queue.push_back(aw_current);
        write_response_queue.push_back(aw_current);
        aw_current = null;
      end

      if (vif.wvalid && vif.wready) begin
        axi_burst burst;
        burst = write_data_queue[0];
        w_presented = 1'b0;
        burst.beats_done++;
        write_bytes += $countones(burst.beat_strb[burst.beats_done-1]);
        if (burst.beats_done == burst.length) void'(write_data_queue.pop_front());
      end

      if (vif.arvalid && vif.arready) begin
        ar_current.start_time = now;
        reads_out[ar_current.id].push_back(ar_current);
        reads_outstanding++;
        ar_current = null;
      end

      if (vif.bvalid && vif.bready) check_response();
      if (vif.rvalid && vif.rready) check_read_beat();
    endfunction

    function void check_response();
      axi_burst burst;
      int expected;
      bit partial_poisoned;
      if (write_response_queue.size() == 0) begin
        fail($sformatf("B id %0d with no write outstanding", vif.bid));
        return;
      end
      burst = write_response_queue.pop_front();
      writes_done++;
      burst.done = 1'b1;
      burst.end_time = now;
      partial_poisoned = 1'b0;
      foreach (burst.line[i])
        if (burst.line_in_range[i] && burst.line_strb[i] != '1 && lh_mem_poisoned(burst.line[i]))
          partial_poisoned = 1'b1;
      expected = burst.any_out_of_range() ? `LH_RESP_DECERR :
          (partial_poisoned ? `LH_RESP_SLVERR : `LH_RESP_OKAY);
      if (vif.bid != burst.id[7:0]) fail($sformatf("B id %0d, expected %0d (AW order)", vif.bid, burst.id));
      if (vif.bresp == `LH_RESP_SLVERR) slverr_count++;
      if (vif.bresp == `LH_RESP_DECERR) decerr_count++;
      if (vif.bresp != expected &&
          !(allow_slverr && vif.bresp == `LH_RESP_SLVERR && expected == `LH_RESP_OKAY))
        fail($sformatf("B id %0d resp %0d, expected %0d, address %h", vif.bid, vif.bresp, expected,
                       burst.address));

      // lines of a partial write whose merge read failed keep their old value
      foreach (burst.line[i]) begin
        int dropped;
        if (!burst.line_in_range[i]) continue;
        dropped = 0;
        if (burst.line_strb[i] != '1 && lh_mem_poisoned(burst.line[i])) dropped = 1;
        else if (vif.bresp == `LH_RESP_SLVERR && burst.line_strb[i] != '1) dropped = 2;
        lh_mem_write_done(burst.handle[i], now, dropped);
        if (burst.line_strb[i] == '1 && lh_mem_poisoned(burst.line[i])) lh_mem_poison(burst.line[i], 0);
      end
    endfunction

    function void check_read_beat();
      axi_burst burst;
      int beat;
      int index;
      longint this_line;
      int expected;
      if (!reads_out.exists(int'(vif.rid)) || reads_out[int'(vif.rid)].size() == 0) begin
        fail($sformatf("R id %0d with no read outstanding", vif.rid));
        return;
      end
      if (r_burst_id >= 0 && int'(vif.rid) != r_burst_id)
        fail($sformatf("R id %0d inside the burst of id %0d", vif.rid, r_burst_id));
      burst = reads_out[int'(vif.rid)][0];
      beat = burst.beats_done;
      index = burst.line_index(beat);
      this_line = burst.beat_address[beat] >> 6;
      if (beat > 0 && this_line != burst.beat_address[beat-1] >> 6) check_read_line(burst, beat - 1);
      if (beat == 0 || this_line != burst.beat_address[beat-1] >> 6) begin
        burst.return_data = '0;
        burst.return_lanes = '0;
        burst.return_okay = burst.line_in_range[index];
      end
      if (vif.rresp != `LH_RESP_OKAY) burst.return_okay = 1'b0;
      for (int j = 0; j < 64; j++)
        if (burst.beat_lanes[beat][j]) burst.return_data[j*8+:8] = vif.rdata[j*8+:8];
      burst.return_lanes |= burst.beat_lanes[beat];
      read_bytes += $countones(burst.beat_lanes[beat]);
      if (vif.rlast != (beat == burst.length - 1))
        fail($sformatf("R id %0d beat %0d of %0d: rlast %0d", vif.rid, beat, burst.length, vif.rlast));
      if (!burst.line_in_range[index]) expected = `LH_RESP_DECERR;
      else if (lh_mem_poisoned(this_line)) expected = `LH_RESP_SLVERR;
      else expected = `LH_RESP_OKAY;
      if (vif.rresp == `LH_RESP_SLVERR) slverr_count++;
      if (vif.rresp == `LH_RESP_DECERR) decerr_count++;
      if (vif.rresp != expected &&
          !(allow_slverr && vif.rresp == `LH_RESP_SLVERR && expected == `LH_RESP_OKAY) &&
          !(expected == `LH_RESP_OKAY && !lh_mem_written(this_line)))
        fail($sformatf("R id %0d beat %0d resp %0d, expected %0d, line %h", vif.rid, beat, vif.rresp,
                       expected, this_line));
      if (expected == `LH_RESP_DECERR) begin
        if ((vif.rdata & lanes_to_bits(burst.beat_lanes[beat])) != '0)
          fail($sformatf("R id %0d DECERR beat with data", vif.rid));
      end else if (vif.rresp == `LH_RESP_OKAY) begin
        if (lh_mem_check_read(port, int'(vif.rid), this_line, burst.start_time, now, vif.rdata,
                              burst.beat_lanes[beat]) != 0)
          fail($sformatf("R id %0d beat %0d data, line %h", vif.rid, beat, this_line));
      end
      burst.beats_done++;
      r_burst_id = int'(vif.rid);
      if (burst.beats_done == burst.length) begin
        check_read_line(burst, beat);
        r_burst_id = -1;
        void'(reads_out[int'(vif.rid)].pop_front());
        reads_outstanding--;
        reads_done++;
        last_read_latency = now - burst.start_time;
        burst.done = 1'b1;
        burst.end_time = now;
      end
    endfunction

    // one line request of a read is one state of the line
    function void check_read_line(axi_burst burst, int beat);
      longint this_line;
      this_line = burst.beat_address[beat] >> 6;
      if (!burst.return_okay) return;
      if (lh_mem_check_line(port, burst.id, this_line, burst.start_time, now, burst.return_data,
                            burst.return_lanes) != 0)
        fail($sformatf("R id %0d line %h is not one state of the line", burst.id, this_line));
    endfunction

    function bit [511:0] lanes_to_bits(bit [63:0] lanes);
      bit [511:0] bits;
      for (int j = 0; j < 64; j++) bits[j*8+:8] = {8{lanes[j]}};
      return bits;
    endfunction

    // outputs for the next cycle
    function void drive();
      if (aw_current == null && write_queue.size() > 0 &&
          write_response_queue.size() < max_writes && !chance(aw_gap_percent))
        aw_current = write_queue.pop_front();
      vif.awvalid = (aw_current != null);
      if (aw_current != null) begin
        vif.awid = aw_current.id[7:0];
        vif.awaddr = aw_current.address[39:0];
        vif.awlen = 8'(aw_current.length - 1);
        vif.awsize = aw_current.size[2:0];
        vif.awburst = aw_current.kind[1:0];
        vif.awqos = aw_current.qos[3:0];
        vif.awlock = 1'b0;
        vif.awcache = 4'h3;
        vif.awprot = 3'h0;
      end

      if (!w_presented && write_data_queue.size() > 0 && !chance(w_gap_percent)) w_presented = 1'b1;
      vif.wvalid = w_presented;
      if (w_presented) begin
        axi_burst burst;
        burst = write_data_queue[0];
        vif.wvalid = 1'b1;
        vif.wdata = burst.beat_data[burst.beats_done];
        vif.wstrb = burst.beat_strb[burst.beats_done];
        vif.wlast = (burst.beats_done == burst.length - 1);
      end

      if (ar_current == null && read_queue.size() > 0 && reads_outstanding < max_reads &&
          !chance(ar_gap_percent))
        ar_current = read_queue.pop_front();
      vif.arvalid = (ar_current != null);
      if (ar_current != null) begin
        vif.arid = ar_current.id[7:0];
        vif.araddr = ar_current.address[39:0];
        vif.arlen = 8'(ar_current.length - 1);
        vif.arsize = ar_current.size[2:0];
        vif.arburst = ar_current.kind[1:0];
        vif.arqos = ar_current.qos[3:0];
        vif.arlock = 1'b0;
        vif.arcache = 4'h3;
        vif.arprot = 3'h0;
      end

      vif.bready = chance(b_ready_percent);
      vif.rready = chance(r_ready_percent);
    endfunction

    // a reset drops every transfer without a response
    function void reset_port();
      clear();
      vif.awvalid = 1'b0;
      vif.wvalid = 1'b0;
      vif.arvalid = 1'b0;
      vif.bready = 1'b0;
      vif.rready = 1'b0;
    endfunction
  endclass

endpackage
