`timescale 1ns / 1ps
`include "lh_defs.vh"

module tb_lh_axi;

  localparam int Port = 2;
  localparam int Subs = `LH_SUBCH;
  localparam int RowBits = 16;
`ifdef LH_REDUCED
  localparam int TwoRanks = 0;
`else
  localparam int TwoRanks = 1;
`endif
  localparam int SubBits = `LH_SC_BITS;
  localparam int BgBits = `LH_BG_BITS;
  localparam int MapBits = SubBits + BgBits + `LH_BANK_W + `LH_COL_W + TwoRanks + RowBits;
  localparam longint unsigned CapLines = 64'd1 << MapBits;
  localparam int RqW = `LH_RQ_W;
  localparam int WqW = `LH_WQ_W;
  localparam int LineW = `LH_LINE_W;
  localparam int StrbW = `LH_AXI_STRB_W;
  localparam int MaxErrors = 12;
  localparam int PrefetchBeats = 4;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n;
  logic port_enable;
  logic [31:0] cfg_qos_map;
  logic throttle;
  logic [15:0] cfg_throttle_interval;
  logic idle;

  always #1 clk = ~clk;

  // axi
  logic [`LH_AXI_ID_W-1:0] s_axi_awid;
  logic [`LH_AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [`LH_AXI_LEN_W-1:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awlock;
  logic [3:0] s_axi_awcache;
  logic [2:0] s_axi_awprot;
  logic [3:0] s_axi_awqos;
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [`LH_AXI_DATA_W-1:0] s_axi_wdata;
  logic [`LH_AXI_STRB_W-1:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [`LH_AXI_ID_W-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [`LH_AXI_ID_W-1:0] s_axi_arid;
  logic [`LH_AXI_ADDR_W-1:0] s_axi_araddr;
  logic [`LH_AXI_LEN_W-1:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arlock;
  logic [3:0] s_axi_arcache;
  logic [2:0] s_axi_arprot;
  logic [3:0] s_axi_arqos;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [`LH_AXI_ID_W-1:0] s_axi_rid;
  logic [`LH_AXI_DATA_W-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready;

  // map, lane 0 reads and lane 1 writes
  logic [1:0] map_valid;
  logic [2*`LH_LINE_ADDR_W-1:0] map_line;
  logic [1:0] map_rsp_valid;
  logic [1:0] map_rsp_sub;
  logic [2*`LH_A_W-1:0] map_rsp_addr;
  logic [1:0] map_rsp_decerr;

  // subchannel side
  logic [Subs-1:0] rd_voq_valid;
  logic [Subs*RqW-1:0] rd_voq_req;
  logic [Subs-1:0] rd_voq_ready;
  logic [Subs-1:0] wr_voq_valid;
  logic [Subs*WqW-1:0] wr_voq_req;
  logic [Subs-1:0] wr_voq_ready;
  logic [Subs-1:0] wr_data_valid;
  logic [Subs*LineW-1:0] wr_data;
  logic [Subs*StrbW-1:0] wr_strb;
  logic [Subs-1:0] ret_valid;
  logic [Subs*2-1:0] ret_port;
  logic [Subs*`LH_ROB_SLOT_W-1:0] ret_slot;
  logic [Subs*LineW-1:0] ret_data;
  logic [Subs-1:0] ret_err;
  logic [Subs-1:0] wdone_valid;
  logic [Subs*2-1:0] wdone_port;
  logic [Subs*`LH_WTAG_W-1:0] wdone_tag;
  logic [Subs-1:0] wdone_err;

  lh_axi #(
      .PORT(Port)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .port_enable(port_enable),
      .cfg_qos_map(cfg_qos_map),
      .throttle(throttle),
      .cfg_throttle_interval(cfg_throttle_interval),
      .map_valid(map_valid),
      .map_line(map_line),
      .map_rsp_valid(map_rsp_valid),
      .map_rsp_sub(map_rsp_sub),
      .map_rsp_addr(map_rsp_addr),
      .map_rsp_decerr(map_rsp_decerr),
      .rd_voq_valid(rd_voq_valid),
      .rd_voq_req(rd_voq_req),
      .rd_voq_ready(rd_voq_ready),
      .wr_voq_valid(wr_voq_valid),
      .wr_voq_req(wr_voq_req),
      .wr_voq_ready(wr_voq_ready),
      .wr_data_valid(wr_data_valid),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .ret_valid(ret_valid),
      .ret_port(ret_port),
      .ret_slot(ret_slot),
      .ret_data(ret_data),
      .ret_err(ret_err),
      .wdone_valid(wdone_valid),
      .wdone_port(wdone_port),
      .wdone_tag(wdone_tag),
      .wdone_err(wdone_err),
      .idle(idle)
  );

  // transaction records
  typedef class axi_burst;

  class line_request;
    axi_burst owner;
    longint unsigned line;
    bit decerr;
    int sub;
    int first_beat;
    int last_beat;
    bit [LineW-1:0] data;
    bit [StrbW-1:0] strb;
    bit partial;
    bit taken;
    bit returned;
    bit err;
    bit done;
    bit presented;
    int slot;
    int claim;
    int tag;
    longint due;
    longint hold_until;
    bit [StrbW-1:0] seen_mask;
    bit [LineW-1:0] seen_data;
    longint evicted_at;
  endclass

  class axi_burst;
    bit write;
    int serial;
    int id;
    int len;
    int size;
    int kind;
    int qos;
    longint unsigned addr;
    int beat_line[$];
    int beat_lo[$];
    int beat_hi[$];
    bit [LineW-1:0] wdata[$];
    bit [StrbW-1:0] wstrb[$];
    line_request lines[$];
    int next_beat;
    int w_beats;
    int tag;
    bit any_decerr;
    bit accepted;
    longint accept_cycle;
    longint b_cycle;
  endclass

  // knobs, set per test
  string test_name;
  int rd_ready_pct;
  int wr_ready_pct;
  int ret_delay_min;
  int ret_delay_max;
  int wdone_delay_min;
  int wdone_delay_max;
  int rready_pct;
  int bready_pct;
  int gap_pct;
  int bogus_pct;
  int transient_err_pct;
  bit bad_lines;
  bit ret_hold;
  bit ret_hold_sub[Subs];
  bit rd_hold;
  bit wr_hold;
  bit tb_clear;
  bit background_stop;
  bit w_stop;
  bit qos_churn;
  // state
  longint cycle;
  int errors;
  bit [LineW-1:0] mem[longint unsigned];
  bit mem_bad[longint unsigned];

  axi_burst ar_queue[$];
  axi_burst aw_queue[$];
  axi_burst w_queue[$];
  axi_burst ar_current;
  axi_burst aw_current;
  axi_burst r_outstanding[$];
  axi_burst r_current;
  axi_burst b_expect[$];
  line_request rd_expect[Subs][$];
  line_request wr_expect[Subs][$];
  line_request ret_pool[Subs][$];
  line_request wdone_pool[Subs][$];
  line_request data_expect[Subs];
  bit slot_busy[Subs][`LH_ROB_SLOTS];
  line_request slot_owner[Subs][`LH_ROB_SLOTS];
  line_request evicted[$];
  int slot_count[Subs];
  int slot_peak[Subs];
  int rob_used[Subs];
  int tag_pending[`LH_WR_TXNS];
  axi_burst tag_owner[`LH_WR_TXNS];
  logic [`LH_LINE_ADDR_W-1:0] map_stage_line[2];
  logic map_stage_valid[2];
  line_request map_expect[2][$];
  logic [31:0] qos_history_map[$];
  longint qos_history_from[$];
  bit [StrbW-1:0] seen_mask[longint unsigned];
  bit [LineW-1:0] seen_data[longint unsigned];
  line_request line_writes[longint unsigned][$];
  int w_beat;
  longint last_progress;
  longint r_stall;
  int busy_edges;
  bit accepted_since_reset;
  longint reset_edges;

  // statistics
  longint stat_r_beats;
  longint stat_w_beats;
  longint stat_rd_takes;
  longint stat_wr_takes;
  longint stat_bursts_done;
  longint stat_slverr;
  longint stat_decerr;
  longint stat_wdone_err;
  longint stat_bogus;
  longint stat_w_stall;
  longint stat_enable_blocked;
  longint stat_throttled;
  longint stat_map[2];
  longint stat_seen_bytes;
  longint stat_qos_changes;
  longint stat_w_disabled;
  longint stat_w_early;
  longint throttle_last;
  int throttle_lane;
  longint stat_throttle_switch;

  // write data buffer seen from the ports, where a line holds a slot from its first W beat
  // until two cycles after the insertion takes it
  localparam int WdbLines = `LH_WDB_SLOTS;
  bit wdb_watch;
  int wdb_lines;
  int wdb_peak;
  longint wdb_frees[$];
  longint stat_wdb_full;
  longint stat_wdb_held_with_room;
  longint wdb_first_held;
  int wdb_first_held_lines;

  // throughput event times: R beats, W beats, read and write takes, map lanes 0 and 1
  localparam int Streams = 6;
  longint tp_events[Streams][$];
  bit tp_on;

  // random numbers
  class rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function int below(int n);
      longint unsigned value;
      value = next() >> 20;
      return (n <= 0) ? 0 : int'(value % longint'(n));
    endfunction

    function bit [LineW-1:0] line();
      bit [LineW-1:0] value;
      for (int i = 0; i < LineW / 64; i++) value[i*64+:64] = next();
      return value;
    endfunction
  endclass

  rng random;

  function automatic longint unsigned rnd64();
    return random.next();
  endfunction

  function automatic int rnd(int n);
    return random.below(n);
  endfunction

  function automatic bit chance(int pct);
    return random.below(100) < pct;
  endfunction

  function automatic bit [LineW-1:0] rnd_line();
    return random.line();
  endfunction

  function automatic longint unsigned mix64(longint unsigned x);
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  // memory of the back end, one word per line
  function automatic bit [LineW-1:0] mem_read(longint unsigned line);
    bit [LineW-1:0] value;
    if (mem.exists(line)) return mem[line];
    for (int i = 0; i < LineW / 64; i++) value[i*64+:64] = mix64(line * 16 + i + 64'h5151);
    return value;
  endfunction

  function automatic bit line_is_bad(longint unsigned line);
    if (mem_bad.exists(line)) return mem_bad[line];
    return bad_lines && (mix64(line ^ 64'ha5a5_0f0f) % 32 == 0);
  endfunction

  // default map layout, masks zero
  class address_map;
    static function logic [`LH_A_W:0] decode(longint unsigned line);
      logic [`LH_A_W-1:0] addr;
      logic [2:0] bg;
      logic [1:0] bank;
      logic [6:0] col;
      logic rank;
      logic [RowBits-1:0] row;
      logic sub;
      int p;
      p   = 0;
      sub = (SubBits != 0) ? line[0] : 1'b0;
      p   = SubBits;
      bg  = '0;
      for (int i = 0; i < BgBits; i++) bg[i] = line[p+i];
      p += BgBits;
      bank = {line[p+1], line[p]};
      p += 2;
      for (int i = 0; i < 7; i++) col[i] = line[p+i];
      p += 7;
      rank = (TwoRanks != 0) ? line[p] : 1'b0;
      p += TwoRanks;
      for (int i = 0; i < RowBits; i++) row[i] = line[p+i];
      addr = '0;
      addr[`LH_A_COL+:`LH_COL_W] = col;
      addr[`LH_A_ROW+:RowBits] = row;
      addr[`LH_A_SB+:`LH_SB_W] = row[RowBits-1-:2];
      addr[`LH_A_BANK+:`LH_BANK_W] = bank;
      addr[`LH_A_BG+:`LH_BGF_W] = bg;
      addr[`LH_A_RANK] = rank;
      return {sub, addr};
    endfunction
  endclass

  function automatic logic [`LH_A_W:0] decode_line(longint unsigned line);
    return address_map::decode(line);
  endfunction

  // QOS_MAP history, so that a class can be checked while the map changes
  task automatic set_qos_map(logic [31:0] value);
    cfg_qos_map = value;
    qos_history_map.push_back(value);
    qos_history_from.push_back(cycle + 1);
    stat_qos_changes++;
  endtask

  // a class is accepted from any map in effect between the edges first and last
  function automatic bit class_allowed(int qos, longint first, longint last, int cls);
    for (int i = qos_history_map.size() - 1; i >= 0; i--) begin
      longint last_edge;
      last_edge = (i + 1 < qos_history_map.size()) ? qos_history_from[i+1] - 1 : last;
      if (last_edge < first) break;
      if (qos_history_from[i] <= last && int'(qos_history_map[i][2*qos+:2]) == cls) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= MaxErrors) begin
      $display("TEST FAILED (%0d errors, test %s)", errors, test_name);
      $finish;
    end
  endtask

  // burst construction
  class traffic;
    rng random;
    int serial;
    int id_count;
    int decerr_pct;
    longint unsigned region_low;
    longint unsigned region_high;
    int region_lines;
    int sub_only;

    function axi_burst make_burst(bit write, int id, longint unsigned addr, int len, int size,
                                  int kind, int qos, int strb_mode);
      axi_burst b;
      longint unsigned bytes;
      longint unsigned aligned;
      longint unsigned total;
      longint unsigned lower;
      longint unsigned beat_addr;
      longint unsigned line;
      longint unsigned prev_line;
      int lo;
      int hi;
      bit wrap;
      line_request l;
      b = new;
      b.write = write;
      b.serial = serial++;
      b.id = id;
      b.len = len;
      b.size = size;
      b.b_cycle = -1;
      b.kind = kind;
      b.qos = qos;
      b.addr = addr;
      bytes = 64'd1 << ((size > 6) ? 6 : size);
      aligned = addr & ~(bytes - 1);
      wrap = (kind == `LH_BURST_WRAP) && (len == 2 || len == 4 || len == 8 || len == 16);
      total = bytes * longint'(len);
      lower = aligned & ~(total - 1);
      prev_line = 0;
      for (int n = 0; n < len; n++) begin
        if (kind == `LH_BURST_FIXED) begin
          beat_addr = addr;
          lo = int'(addr % 64);
          hi = int'(aligned % 64) + int'(bytes) - 1;
        end else if (wrap) begin
          beat_addr = lower + ((aligned - lower + longint'(n) * bytes) % total);
          lo = int'(beat_addr % 64);
          hi = lo + int'(bytes) - 1;
        end else if (n == 0) begin
          beat_addr = addr;
          lo = int'(addr % 64);
          hi = int'(aligned % 64) + int'(bytes) - 1;
        end else begin
          beat_addr = aligned + longint'(n) * bytes;
          lo = int'(beat_addr % 64);
          hi = lo + int'(bytes) - 1;
        end
        line = (beat_addr >> 6) & ((64'd1 << `LH_LINE_ADDR_W) - 1);
        if (n == 0 || line != prev_line) begin
          logic [`LH_A_W:0] decoded;
          l = new;
          l.owner = b;
          l.claim = -1;
          l.line = line;
          l.decerr = line >= CapLines;
          decoded = address_map::decode(line);
          l.sub = int'(decoded[`LH_A_W]);
          l.first_beat = n;
          l.data = '0;
          l.strb = '0;
          l.hold_until = 0;
          b.lines.push_back(l);
          if (l.decerr) b.any_decerr = 1'b1;
        end
        prev_line   = line;
        l.last_beat = n;
        b.beat_line.push_back(b.lines.size() - 1);
        b.beat_lo.push_back(lo);
        b.beat_hi.push_back(hi);
        if (write) begin
          bit [LineW-1:0] data;
          bit [StrbW-1:0] strb;
          int mode;
          data = random.line();
          strb = '0;
          mode = (strb_mode >= 0) ?
              strb_mode : ((random.below(10) < 7) ? 0 : ((random.below(20) == 0) ? 2 : 1));
          for (int j = lo; j <= hi; j++) begin
            if (mode == 0) strb[j] = 1'b1;
            else if (mode == 1) strb[j] = random.below(2) != 0;
          end
          b.wdata.push_back(data);
          b.wstrb.push_back(strb);
          for (int j = 0; j < StrbW; j++) begin
            if (strb[j]) begin
              l.data[j*8+:8] = data[j*8+:8];
              l.strb[j] = 1'b1;
            end
          end
        end
      end
      foreach (b.lines[i]) b.lines[i].partial = b.lines[i].strb != {StrbW{1'b1}};
      return b;
    endfunction

    function longint unsigned pick_address(int size);
      longint unsigned line;
      int pick;
      pick = random.below(100);
      if (pick < decerr_pct) line = CapLines - 8 + longint'(random.below(24));
      else if (pick < 60) line = region_low + longint'(random.below(region_lines));
      else line = region_high + longint'(random.below(region_lines));
      return (line << 6) | longint'(random.below(64));
    endfunction

    function axi_burst random_burst(bit write);
      int kind;
      int size;
      int len;
      int pick;
      longint unsigned addr;
      pick = random.below(100);
      kind = (pick < 15) ? `LH_BURST_FIXED : ((pick < 35) ? `LH_BURST_WRAP : `LH_BURST_INCR);
      pick = random.below(100);
      size = (pick < 48) ? 6 : ((pick < 52) ? 7 : random.below(7));
      pick = random.below(100);
      if (kind == `LH_BURST_WRAP)
        len = (pick < 90) ? (2 << random.below(4)) : (3 + random.below(5));
      else if (pick < 50) len = 1 + random.below(4);
      else if (pick < 90) len = 1 + random.below(32);
      else if (pick < 97) len = 1 + random.below(256);
      else len = 256;
      addr = pick_address(size);
      if (sub_only >= 0) begin
        kind = `LH_BURST_FIXED;
        addr = (addr & ~64'h40) | (longint'(sub_only) << 6);
      end
      return make_burst(write, random.below(id_count), addr, len, size, kind, random.below(16), -1);
    endfunction
  endclass

  traffic gen;

  function automatic axi_burst make_burst(bit write, int id, longint unsigned addr, int len,
                                          int size, int kind, int qos, int strb_mode);
    return gen.make_burst(write, id, addr, len, size, kind, qos, strb_mode);
  endfunction

  function automatic axi_burst random_burst(bit write);
    return gen.random_burst(write);
  endfunction

  // master side queues
  task automatic issue(axi_burst b);
    if (b.write) aw_queue.push_back(b);
    else ar_queue.push_back(b);
  endtask

  task automatic check_progress();
    if (cycle - last_progress > 6000) begin
      fail($sformatf(
           "no progress: %0d AR queued, %0d AW queued, %0d W bursts, %0d R and %0d B outstanding",
           ar_queue.size(),
           aw_queue.size(),
           w_queue.size(),
           r_outstanding.size(),
           b_expect.size()
           ));
      $display("TEST FAILED (hang, test %s)", test_name);
      $finish;
    end
  endtask

  task automatic wait_room(int depth);
    while (ar_queue.size() + aw_queue.size() >= depth) begin
      @(negedge clk);
      check_progress();
    end
  endtask

  function automatic bit all_done();
    return ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        ar_current == null && aw_current == null && r_outstanding.size() == 0 &&
        b_expect.size() == 0;
  endfunction

  // back end and map model
  task automatic backend_clear();
    for (int s = 0; s < Subs; s++) begin
      rd_expect[s].delete();
      wr_expect[s].delete();
      ret_pool[s].delete();
      wdone_pool[s].delete();
      data_expect[s] = null;
      slot_count[s] = 0;
      rob_used[s] = 0;
      for (int i = 0; i < `LH_ROB_SLOTS; i++) begin
        slot_busy[s][i]  = 1'b0;
        slot_owner[s][i] = null;
      end
    end
    evicted.delete();
    for (int t = 0; t < `LH_WR_TXNS; t++) begin
      tag_pending[t] = 0;
      tag_owner[t]   = null;
    end
    for (int k = 0; k < 2; k++) begin
      map_stage_valid[k] = 1'b0;
      map_stage_line[k]  = '0;
      map_expect[k].delete();
    end
    mem.delete();
    mem_bad.delete();
    seen_mask.delete();
    seen_data.delete();
    line_writes.delete();
    rd_voq_ready <= '0;
    wr_voq_ready <= '0;
    ret_valid <= '0;
    ret_port <= '0;
    ret_slot <= '0;
    ret_data <= '0;
    ret_err <= '0;
    wdone_valid <= '0;
    wdone_port <= '0;
    wdone_tag <= '0;
    wdone_err <= '0;
    map_rsp_valid <= '0;
    map_rsp_sub <= '0;
    map_rsp_addr <= '0;
    map_rsp_decerr <= '0;
  endtask

  // two-cycle map pipeline per lane
  task automatic map_step();
    logic [`LH_A_W:0] decoded;
    for (int k = 0; k < 2; k++) begin
      map_rsp_valid[k] <= map_stage_valid[k];
      if (map_stage_valid[k] && map_stage_line[k] >= CapLines) begin
        map_rsp_decerr[k] <= 1'b1;
        map_rsp_sub[k] <= (Subs > 1) ? rnd(2) != 0 : 1'b0;
        map_rsp_addr[k*`LH_A_W+:`LH_A_W] <= `LH_A_W'(rnd64());
      end else begin
        decoded = decode_line(map_stage_line[k]);
        map_rsp_decerr[k] <= 1'b0;
        map_rsp_sub[k] <= decoded[`LH_A_W];
        map_rsp_addr[k*`LH_A_W+:`LH_A_W] <= decoded[`LH_A_W-1:0];
      end
      map_stage_valid[k] = map_valid[k];
      map_stage_line[k]  = map_line[k*`LH_LINE_ADDR_W+:`LH_LINE_ADDR_W];
    end
  endtask

  // lane 0 carries the read lines in AR order, lane 1 the write lines in AW order
  task automatic check_map_lanes();
    line_request l;
    logic [`LH_LINE_ADDR_W-1:0] line;
    for (int k = 0; k < 2; k++) begin
      if (!map_valid[k]) continue;
      line = map_line[k*`LH_LINE_ADDR_W+:`LH_LINE_ADDR_W];
      stat_map[k]++;
      tp_note(4 + k);
      if (map_expect[k].size() == 0) begin
        fail($sformatf(
             "map lane %0d request for line %0h with no %s line to split",
             k,
             line,
             (k == 0) ? "read" : "write"
             ));
        continue;
      end
      l = map_expect[k].pop_front();
      if (line != l.line)
        fail($sformatf(
             "map lane %0d line %0h, expected %0h (%s id %0h beat %0d)",
             k,
             line,
             l.line,
             (k == 0) ? "read" : "write",
             l.owner.id,
             l.first_beat
             ));
    end
  endtask

  // the first beat of a burst may wait one cycle after its AW handshake while the splitter
  // loads the burst, so that cycle is not counted as W held off
  task automatic wdb_monitor();
    bit offered;
    bit settled;
    bit new_line;
    axi_burst b;
    while (wdb_frees.size() > 0 && wdb_frees[0] <= cycle) begin
      void'(wdb_frees.pop_front());
      wdb_lines--;
    end

    offered  = 1'b0;
    settled  = 1'b0;
    new_line = 1'b0;
    if (s_axi_wvalid && w_queue.size() > 0 && w_queue[0].accepted && w_queue[0].accept_cycle < cycle) begin
      b = w_queue[0];
      offered = 1'b1;
      settled = cycle - b.accept_cycle > 1;
      new_line = w_beat == 0 || b.beat_line[w_beat] != b.beat_line[w_beat-1];
    end
    if (wdb_lines >= WdbLines) stat_wdb_full++;
    if (offered && settled && !s_axi_wready && wdb_lines < WdbLines) begin
      if (stat_wdb_held_with_room == 0) begin
        wdb_first_held = cycle;
        wdb_first_held_lines = wdb_lines;
      end
      stat_wdb_held_with_room++;
    end
    if (offered && s_axi_wready && new_line) begin
      if (wdb_lines >= WdbLines)
        fail($sformatf(
             "W beat of a new line taken with %0d lines in the write data buffer", wdb_lines));
      wdb_lines++;
      if (wdb_lines > wdb_peak) wdb_peak = wdb_lines;
    end

    for (int s = 0; s < Subs; s++)
      if (wr_voq_valid[s] && wr_voq_ready[s]) wdb_frees.push_back(cycle + 2);
  endtask

  task automatic tp_note(int stream);
    if (tp_on) tp_events[stream].push_back(cycle);
  endtask

  task automatic check_write_data(int s);
    line_request l;
    bit [StrbW-1:0] strb;
    bit [LineW-1:0] data;
    bit [LineW-1:0] mask;
    l = data_expect[s];
    data_expect[s] = null;
    if (l == null) begin
      if (wr_data_valid[s]) fail($sformatf("wr_data_valid[%0d] with no write taken", s));
      return;
    end
    strb = wr_strb[s*StrbW+:StrbW];
    data = wr_data[s*LineW+:LineW];
    if (!wr_data_valid[s]) begin
      fail($sformatf("wr_data_valid[%0d] missing the cycle after line %0h was taken", s, l.line));
      return;
    end
    if (strb != l.strb)
      fail($sformatf("wr_strb[%0d] line %0h: %0h, expected %0h", s, l.line, strb, l.strb));
    for (int j = 0; j < StrbW; j++) mask[j*8+:8] = {8{l.strb[j]}};
    if ((data & mask) != (l.data & mask))
      fail($sformatf("wr_data[%0d] line %0h differs on strobed bytes", s, l.line));
  endtask

  task automatic take_write(int s);
    line_request l;
    logic [WqW-1:0] req;
    logic [`LH_A_W:0] decoded;
    axi_burst owner;
    int tag;
    req = wr_voq_req[s*WqW+:WqW];
    if (wr_expect[s].size() == 0) begin
      fail($sformatf("write request on subchannel %0d with none expected (%0h)", s, req));
      return;
    end
    l = wr_expect[s].pop_front();
    owner = l.owner;
    decoded = decode_line(l.line);
    if (req[`LH_WQ_ADDR+:`LH_A_W] != decoded[`LH_A_W-1:0])
      fail($sformatf(
           "write request addr %0h, expected %0h (line %0h)",
           req[`LH_WQ_ADDR+:`LH_A_W],
           decoded[`LH_A_W-1:0],
           l.line
           ));
    if (!class_allowed(owner.qos, owner.accept_cycle - 2, cycle, int'(req[`LH_WQ_CLASS+:2])))
      fail($sformatf(
           "write class %0d does not match AWQOS %0d (line %0h)",
           req[`LH_WQ_CLASS+:2],
           owner.qos,
           l.line
           ));
    if (req[`LH_WQ_PARTIAL] != l.partial)
      fail($sformatf(
           "write partial flag %0d, expected %0d (line %0h strb %0h)",
           req[`LH_WQ_PARTIAL],
           l.partial,
           l.line,
           l.strb
           ));
    if (owner.w_beats <= l.last_beat)
      fail($sformatf("write line %0h taken before its W beats arrived", l.line));
    tag = int'(req[`LH_WQ_TAG+:`LH_WTAG_W]);
    l.tag = tag;
    l.taken = 1'b1;
    stat_wr_takes++;
    tp_note(3);
    data_expect[s] = l;

    if (!l.partial) begin
      mem[l.line] = l.data;
      mem_bad[l.line] = 1'b0;
      l.done = 1'b1;
    end else begin
      if (tag_pending[tag] != 0 && tag_owner[tag] != owner)
        fail($sformatf("write tag %0d in use by another burst", tag));
      tag_pending[tag]++;
      tag_owner[tag] = owner;
      l.err = line_is_bad(l.line);
      if (!l.err) begin
        bit [LineW-1:0] old;
        old = mem_read(l.line);
        for (int j = 0; j < StrbW; j++) if (l.strb[j]) old[j*8+:8] = l.data[j*8+:8];
        mem[l.line] = old;
      end
      l.due = cycle + wdone_delay_min + rnd(wdone_delay_max - wdone_delay_min + 1);
      wdone_pool[s].push_back(l);
    end
  endtask

  // a ROB slot is held from the VOQ head until the last beat of its line is on R. The R
  // path may read a line out of the ROB a few beats ahead of the bus, so a returned line
  // may lose its slot if its last beat follows within PrefetchBeats R beats.
  task automatic claim_slot(int s, int slot, line_request l);
    line_request holder;
    if (l.claim == slot) return;
    if (l.claim >= 0 && slot_owner[s][l.claim] == l) slot_owner[s][l.claim] = null;
    holder = slot_owner[s][slot];
    if (holder != null && !holder.returned)
      fail($sformatf(
           "ROB slot %0d of subchannel %0d reused by line %0h before line %0h returned",
           slot,
           s,
           l.line,
           holder.line
           ));
    else if (holder != null) begin
      holder.evicted_at = stat_r_beats;
      evicted.push_back(holder);
    end
    slot_owner[s][slot] = l;
    l.claim = slot;
  endtask

  task automatic check_evicted();
    for (int i = evicted.size() - 1; i >= 0; i--) begin
      line_request l;
      l = evicted[i];
      if (l.owner.next_beat > l.last_beat) evicted.delete(i);
      else if (stat_r_beats - l.evicted_at > PrefetchBeats) begin
        fail($sformatf(
             "ROB slot %0d of subchannel %0d reused %0d R beats before line %0h left",
             l.claim,
             l.sub,
             stat_r_beats - l.evicted_at,
             l.line
             ));
        evicted.delete(i);
      end
    end
  endtask

  task automatic check_voq_heads();
    for (int s = 0; s < Subs; s++) begin
      if (rd_voq_valid[s] && rd_expect[s].size() > 0)
        claim_slot(s, int'(rd_voq_req[s*RqW+`LH_RQ_SLOT+:`LH_ROB_SLOT_W]), rd_expect[s][0]);
    end
  endtask

  task automatic r_presented();
    axi_burst b;
    line_request l;
    if (!s_axi_rvalid) return;
    b = r_current;
    if (b == null) begin
      foreach (r_outstanding[i]) begin
        if (b == null && r_outstanding[i].id == int'(s_axi_rid)) b = r_outstanding[i];
      end
    end
    if (b == null || b.next_beat >= b.len) return;
    l = b.lines[b.beat_line[b.next_beat]];
    if (l.decerr || l.presented || b.next_beat != l.last_beat) return;
    l.presented = 1'b1;
    if (l.claim >= 0 && slot_owner[l.sub][l.claim] == l) slot_owner[l.sub][l.claim] = null;
  endtask

  task automatic take_read(int s);
    line_request l;
    logic [RqW-1:0] req;
    logic [`LH_A_W:0] decoded;
    int slot;
    req = rd_voq_req[s*RqW+:RqW];
    if (rd_expect[s].size() == 0) begin
      fail($sformatf("read request on subchannel %0d with none expected (%0h)", s, req));
      return;
    end
    l = rd_expect[s].pop_front();
    decoded = decode_line(l.line);
    if (req[`LH_RQ_ADDR+:`LH_A_W] != decoded[`LH_A_W-1:0])
      fail($sformatf(
           "read request addr %0h, expected %0h (line %0h)",
           req[`LH_RQ_ADDR+:`LH_A_W],
           decoded[`LH_A_W-1:0],
           l.line
           ));
    if (!class_allowed(l.owner.qos, l.owner.accept_cycle - 2, cycle, int'(req[`LH_RQ_CLASS+:2])))
      fail($sformatf(
           "read class %0d does not match ARQOS %0d (line %0h)",
           req[`LH_RQ_CLASS+:2],
           l.owner.qos,
           l.line
           ));
    slot = int'(req[`LH_RQ_SLOT+:`LH_ROB_SLOT_W]);
    claim_slot(s, slot, l);
    if (slot_busy[s][slot]) fail($sformatf("ROB slot %0d of subchannel %0d issued twice", slot, s));
    slot_busy[s][slot] = 1'b1;
    slot_count[s]++;
    rob_used[s]++;
    if (slot_count[s] > slot_peak[s]) slot_peak[s] = slot_count[s];
    l.slot  = slot;
    l.taken = 1'b1;
    l.data  = mem_read(l.line);
    l.err   = line_is_bad(l.line) || (rnd(1000) < transient_err_pct);
    l.due   = cycle + ret_delay_min + rnd(ret_delay_max - ret_delay_min + 1);
    ret_pool[s].push_back(l);
    stat_rd_takes++;
    tp_note(2);
  endtask

  task automatic backend_drive();
    for (int s = 0; s < Subs; s++) begin
      int eligible[$];
      line_request l;
      int pick;
      int other;

      // read returns, out of order among the lines that are due
      eligible.delete();
      if (!ret_hold && !ret_hold_sub[s]) begin
        foreach (ret_pool[s][i]) begin
          if (ret_pool[s][i].due <= cycle && ret_pool[s][i].hold_until <= cycle)
            eligible.push_back(i);
        end
      end
      ret_valid[s] <= 1'b0;
      ret_err[s]   <= 1'b0;
      if (eligible.size() > 0) begin
        pick = eligible[rnd(eligible.size())];
        l = ret_pool[s][pick];
        ret_pool[s].delete(pick);
        ret_valid[s] <= 1'b1;
        ret_port[s*2+:2] <= 2'(Port);
        ret_slot[s*`LH_ROB_SLOT_W+:`LH_ROB_SLOT_W] <= `LH_ROB_SLOT_W'(l.slot);
        ret_data[s*LineW+:LineW] <= l.err ? (l.data ^ rnd_line()) : l.data;
        ret_err[s] <= l.err;
        l.returned = 1'b1;
        slot_busy[s][l.slot] = 1'b0;
        slot_count[s]--;
      end else if (chance(bogus_pct)) begin
        other = (Port + 1 + rnd(3)) % 4;
        ret_valid[s] <= 1'b1;
        ret_port[s*2+:2] <= 2'(other);
        ret_slot[s*`LH_ROB_SLOT_W+:`LH_ROB_SLOT_W] <= `LH_ROB_SLOT_W'(rnd(32));
        ret_data[s*LineW+:LineW] <= rnd_line();
        ret_err[s] <= rnd(2) != 0;
        stat_bogus++;
      end

      // partial write completions
      eligible.delete();
      foreach (wdone_pool[s][i]) if (wdone_pool[s][i].due <= cycle) eligible.push_back(i);
      wdone_valid[s] <= 1'b0;
      wdone_err[s]   <= 1'b0;
      if (eligible.size() > 0) begin
        pick = eligible[rnd(eligible.size())];
        l = wdone_pool[s][pick];
        wdone_pool[s].delete(pick);
        wdone_valid[s] <= 1'b1;
        wdone_port[s*2+:2] <= 2'(Port);
        wdone_tag[s*`LH_WTAG_W+:`LH_WTAG_W] <= `LH_WTAG_W'(l.tag);
        wdone_err[s] <= l.err;
        l.done = 1'b1;
        tag_pending[l.tag]--;
        if (l.err) stat_wdone_err++;
      end else if (chance(bogus_pct)) begin
        other = (Port + 1 + rnd(3)) % 4;
        wdone_valid[s] <= 1'b1;
        wdone_port[s*2+:2] <= 2'(other);
        wdone_tag[s*`LH_WTAG_W+:`LH_WTAG_W] <= `LH_WTAG_W'(rnd(32));
        wdone_err[s] <= rnd(2) != 0;
        stat_bogus++;
      end

      rd_voq_ready[s] <= !rd_hold && chance(rd_ready_pct);
      wr_voq_ready[s] <= !wr_hold && chance(wr_ready_pct);
    end
  endtask

  // a byte written by a burst whose B came before the AR reads back as written, or as a
  // write that became visible after the AR
  task automatic check_seen(axi_burst b, int beat, line_request l);
    logic [7:0] got;
    bit ok;
    for (int j = b.beat_lo[beat]; j <= b.beat_hi[beat]; j++) begin
      if (!l.seen_mask[j]) continue;
      stat_seen_bytes++;
      got = s_axi_rdata[j*8+:8];
      if (got == l.seen_data[j*8+:8]) continue;
      ok = 1'b0;
      foreach (line_writes[l.line][i]) begin
        line_request w;
        w = line_writes[l.line][i];
        if (w.strb[j] && !w.err && (w.owner.b_cycle < 0 || w.owner.b_cycle >= b.accept_cycle) &&
            w.data[j*8+:8] == got)
          ok = 1'b1;
      end
      if (!ok) begin
        fail($sformatf(
             "read after B: line %0h byte %0d is %0h, written %0h (id %0h beat %0d)",
             l.line,
             j,
             got,
             l.seen_data[j*8+:8],
             b.id,
             beat
             ));
        return;
      end
    end
  endtask

  // read data checks
  task automatic r_beat();
    axi_burst b;
    int index;
    int beat;
    line_request l;
    logic [1:0] resp;
    bit [LineW-1:0] mask;
    b = r_current;
    if (b == null) begin
      index = -1;
      foreach (r_outstanding[i]) begin
        if (index < 0 && r_outstanding[i].id == int'(s_axi_rid)) index = i;
      end
      if (index < 0) begin
        fail($sformatf("R beat with id %0h and no read outstanding", s_axi_rid));
        return;
      end
      b = r_outstanding[index];
    end else if (int'(s_axi_rid) != b.id) begin
      fail($sformatf(
           "R id %0h interleaved into burst of id %0h (beat %0d of %0d)",
           s_axi_rid,
           b.id,
           b.next_beat,
           b.len
           ));
      return;
    end
    beat = b.next_beat;
    l = b.lines[b.beat_line[beat]];
    if (s_axi_rlast != (beat == b.len - 1))
      fail($sformatf("RLAST %0d on beat %0d of %0d (id %0h)", s_axi_rlast, beat, b.len, b.id));
    if (l.decerr) resp = `LH_RESP_DECERR;
    else if (!l.returned) begin
      fail($sformatf("R beat %0d (id %0h, line %0h) before its line returned", beat, b.id, l.line));
      resp = `LH_RESP_OKAY;
    end else resp = l.err ? `LH_RESP_SLVERR : `LH_RESP_OKAY;
    if (s_axi_rresp != resp)
      fail($sformatf(
           "RRESP %0d, expected %0d (id %0h beat %0d line %0h)",
           s_axi_rresp,
           resp,
           b.id,
           beat,
           l.line
           ));
    if (resp != `LH_RESP_SLVERR) begin
      mask = '0;
      for (int j = b.beat_lo[beat]; j <= b.beat_hi[beat]; j++) mask[j*8+:8] = 8'hff;
      if ((s_axi_rdata & mask) != ((l.decerr ? '0 : l.data) & mask))
        fail($sformatf(
             "RDATA wrong (id %0h beat %0d of %0d, line %0h, lanes %0d..%0d)",
             b.id,
             beat,
             b.len,
             l.line,
             b.beat_lo[beat],
             b.beat_hi[beat]
             ));
    end
    if (resp == `LH_RESP_OKAY && !l.decerr) check_seen(b, beat, l);
    if (resp == `LH_RESP_SLVERR) stat_slverr++;
    if (resp == `LH_RESP_DECERR) stat_decerr++;
    if (!l.decerr && beat == l.last_beat) rob_used[l.sub]--;
    b.next_beat++;
    stat_r_beats++;
    tp_note(0);
    if (b.next_beat == b.len) begin
      foreach (r_outstanding[i]) begin
        if (r_outstanding[i] == b) begin
          r_outstanding.delete(i);
          break;
        end
      end
      r_current = null;
      stat_bursts_done++;
    end else r_current = b;
  endtask

  task automatic b_beat();
    axi_burst b;
    logic [1:0] resp;
    bit slverr;
    if (b_expect.size() == 0) begin
      fail($sformatf("B with id %0h and no write outstanding", s_axi_bid));
      return;
    end
    b = b_expect.pop_front();
    if (int'(s_axi_bid) != b.id)
      fail($sformatf("BID %0h, expected %0h (B in AW order)", s_axi_bid, b.id));
    if (b.w_beats != b.len) fail("B before the last W beat");
    slverr = 1'b0;
    foreach (b.lines[i]) begin
      if (!b.lines[i].decerr && !b.lines[i].done)
        fail($sformatf(
             "B for id %0h before line %0h completed (partial %0d taken %0d)",
             b.id,
             b.lines[i].line,
             b.lines[i].partial,
             b.lines[i].taken
             ));
      if (!b.lines[i].decerr && b.lines[i].err) slverr = 1'b1;
    end
    resp = b.any_decerr ? `LH_RESP_DECERR : (slverr ? `LH_RESP_SLVERR : `LH_RESP_OKAY);
    if (s_axi_bresp != resp)
      fail($sformatf("BRESP %0d, expected %0d (id %0h)", s_axi_bresp, resp, b.id));
    b.b_cycle = cycle;
    foreach (b.lines[i]) begin
      line_request l;
      l = b.lines[i];
      if (l.decerr || l.err) continue;
      if (!seen_mask.exists(l.line)) begin
        seen_mask[l.line] = '0;
        seen_data[l.line] = '0;
      end
      for (int j = 0; j < StrbW; j++) begin
        if (l.strb[j]) seen_data[l.line][j*8+:8] = l.data[j*8+:8];
      end
      seen_mask[l.line] |= l.strb;
    end
    stat_bursts_done++;
  endtask

  // master drivers
  task automatic master_clear();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    ar_current = null;
    aw_current = null;
    r_outstanding.delete();
    r_current = null;
    b_expect.delete();
    w_beat = 0;
    s_axi_arvalid <= 1'b0;
    s_axi_awvalid <= 1'b0;
    s_axi_wvalid  <= 1'b0;
    s_axi_rready  <= 1'b0;
    s_axi_bready  <= 1'b0;
  endtask

  task automatic drive_ar(axi_burst b);
    s_axi_arid <= `LH_AXI_ID_W'(b.id);
    s_axi_araddr <= `LH_AXI_ADDR_W'(b.addr);
    s_axi_arlen <= `LH_AXI_LEN_W'(b.len - 1);
    s_axi_arsize <= 3'(b.size);
    s_axi_arburst <= 2'(b.kind);
    s_axi_arlock <= rnd(2) != 0;
    s_axi_arcache <= 4'(rnd(16));
    s_axi_arprot <= 3'(rnd(8));
    s_axi_arqos <= 4'(b.qos);
  endtask

  task automatic drive_aw(axi_burst b);
    s_axi_awid <= `LH_AXI_ID_W'(b.id);
    s_axi_awaddr <= `LH_AXI_ADDR_W'(b.addr);
    s_axi_awlen <= `LH_AXI_LEN_W'(b.len - 1);
    s_axi_awsize <= 3'(b.size);
    s_axi_awburst <= 2'(b.kind);
    s_axi_awlock <= rnd(2) != 0;
    s_axi_awcache <= 4'(rnd(16));
    s_axi_awprot <= 3'(rnd(8));
    s_axi_awqos <= 4'(b.qos);
  endtask

  task automatic master_handshakes();
    if (s_axi_arvalid && s_axi_arready) begin
      if (!port_enable) fail("AR accepted while port_enable is low");
      ar_current.accepted = 1'b1;
      ar_current.accept_cycle = cycle;
      foreach (ar_current.lines[i]) begin
        line_request l;
        l = ar_current.lines[i];
        map_expect[0].push_back(l);
        if (l.decerr) continue;
        rd_expect[l.sub].push_back(l);
        if (seen_mask.exists(l.line)) begin
          l.seen_mask = seen_mask[l.line];
          l.seen_data = seen_data[l.line];
        end
      end
      r_outstanding.push_back(ar_current);
      ar_current = null;
      accepted_since_reset = 1'b1;
      last_progress = cycle;
    end
    if (s_axi_awvalid && s_axi_awready) begin
      if (!port_enable) fail("AW accepted while port_enable is low");
      aw_current.accepted = 1'b1;
      aw_current.accept_cycle = cycle;
      foreach (aw_current.lines[i]) begin
        line_request l;
        l = aw_current.lines[i];
        map_expect[1].push_back(l);
        if (l.decerr) continue;
        wr_expect[l.sub].push_back(l);
        line_writes[l.line].push_back(l);
      end
      b_expect.push_back(aw_current);
      aw_current = null;
      accepted_since_reset = 1'b1;
      last_progress = cycle;
    end
    if (s_axi_wvalid && s_axi_wready) begin
      axi_burst b;
      b = w_queue[0];
      b.w_beats++;
      w_beat++;
      stat_w_beats++;
      if (!port_enable) stat_w_disabled++;
      last_progress = cycle;
      tp_note(1);
      if (w_beat == b.len) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end
    end
    if (s_axi_rvalid && s_axi_rready) begin
      r_beat();
      check_evicted();
      last_progress = cycle;
    end
    if (s_axi_bvalid && s_axi_bready) begin
      b_beat();
      last_progress = cycle;
    end
  endtask

  task automatic master_drive();
    if (ar_current == null && ar_queue.size() > 0 && !chance(gap_pct)) begin
      ar_current = ar_queue.pop_front();
      drive_ar(ar_current);
    end
    s_axi_arvalid <= ar_current != null;

    if (aw_current == null && aw_queue.size() > 0 && !chance(gap_pct)) begin
      aw_current = aw_queue.pop_front();
      drive_aw(aw_current);
      w_queue.push_back(aw_current);
    end
    s_axi_awvalid <= aw_current != null;

    // the W beat stays on the bus until taken
    if (!s_axi_wvalid || s_axi_wready) begin
      if (w_queue.size() > 0 && !w_stop && !chance(gap_pct)) begin
        axi_burst b;
        b = w_queue[0];
        s_axi_wvalid <= 1'b1;
        s_axi_wdata  <= b.wdata[w_beat];
        s_axi_wstrb  <= b.wstrb[w_beat];
        s_axi_wlast  <= w_beat == b.len - 1;
      end else s_axi_wvalid <= 1'b0;
    end
    s_axi_rready <= chance(rready_pct);
    s_axi_bready <= chance(bready_pct);
  endtask

  // outputs that must stay quiet in reset and before the first request
  task automatic check_quiet(bit in_reset);
    if ((in_reset || !port_enable) && (s_axi_arready || s_axi_awready || s_axi_wready))
      fail($sformatf(
           "%s: arready %0d awready %0d wready %0d",
           in_reset ? "in reset" : "port not enabled after reset",
           s_axi_arready,
           s_axi_awready,
           s_axi_wready
           ));
    if (s_axi_rvalid || s_axi_bvalid)
      fail($sformatf(
           "%s: rvalid %0d bvalid %0d",
           in_reset ? "in reset" : "after reset",
           s_axi_rvalid,
           s_axi_bvalid
           ));
    if (!in_reset && (map_valid || rd_voq_valid != '0 || wr_voq_valid != '0 || wr_data_valid != '0))
      fail("request to the map or a VOQ with nothing accepted since reset");
  endtask

  // monitors first, then the drivers of the next cycle
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_edges++;
      if (reset_edges > 1) check_quiet(1'b1);
      backend_clear();
      accepted_since_reset = 1'b0;
    end else begin
      reset_edges = 0;
      if (!accepted_since_reset && !tb_clear) check_quiet(1'b0);
      if (!port_enable && s_axi_arvalid && !s_axi_arready) stat_enable_blocked++;

      // W is taken only for an AW accepted at an earlier edge
      if (!tb_clear && !(w_queue.size() > 0 && w_queue[0].accepted)) begin
        if (s_axi_wvalid) stat_w_early++;
        if (s_axi_wready)
          fail($sformatf(
               "WREADY high with no accepted burst waiting for data (%0d on AW)", w_queue.size()));
      end
      if (wdb_watch && !tb_clear) wdb_monitor();
      map_step();
      if (!tb_clear) begin
        r_presented();
        master_handshakes();
      end
      check_map_lanes();
      check_voq_heads();
      for (int s = 0; s < Subs; s++) begin
        check_write_data(s);
        if (wr_voq_valid[s] && wr_voq_ready[s]) begin
          take_write(s);
          last_progress = cycle;
        end
        if (rd_voq_valid[s] && rd_voq_ready[s]) begin
          take_read(s);
          last_progress = cycle;
        end
      end
      if (wr_voq_valid != '0 && (wr_voq_valid & (wr_voq_valid - 1'b1)) != '0)
        fail($sformatf("write VOQ offered to two subchannels at once (%b)", wr_voq_valid));
      if (s_axi_wvalid && !s_axi_wready) stat_w_stall++;

      // a throttled port splits one line, read or write, per interval
      if (!throttle) throttle_last = -1;
      else if (map_valid != '0) begin
        if (map_valid == 2'b11) fail("throttled port split a read and a write line in one cycle");
        if (throttle_last >= 0 && cycle - throttle_last < longint'(cfg_throttle_interval))
          fail($sformatf(
               "throttled lines %0d cycles apart, interval %0d",
               cycle - throttle_last,
               cfg_throttle_interval
               ));
        if (throttle_last >= 0 && int'(map_valid[1]) != throttle_lane) stat_throttle_switch++;
        throttle_lane = int'(map_valid[1]);
        throttle_last = cycle;
        stat_throttled++;
      end
      backend_drive();

      // idle must be low while a transaction is outstanding
      if (r_outstanding.size() != 0 || b_expect.size() != 0) busy_edges++;
      else busy_edges = 0;
      if (busy_edges > 1 && idle) fail("idle high with a transaction outstanding");

      // an R burst that stops half way has hung
      if (r_current != null) begin
        r_stall = (s_axi_rvalid && s_axi_rready) ? 0 : r_stall + 1;
        if (r_stall == 3000 && rready_pct > 0)
          fail($sformatf(
               "R hung in the middle of a burst (id %0h, beat %0d of %0d)",
               r_current.id,
               r_current.next_beat,
               r_current.len
               ));
      end else r_stall = 0;
    end
    if (tb_clear) master_clear();
    else master_drive();
  end

  // axi handshake rules on the slave outputs
  property hold_r;
    @(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
        s_axi_rid
    ) && $stable(
        s_axi_rdata
    ) && $stable(
        s_axi_rresp
    ) && $stable(
        s_axi_rlast
    );
  endproperty
  property hold_b;
    @(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
        s_axi_bid
    ) && $stable(
        s_axi_bresp
    );
  endproperty
  assert property (hold_r)
  else fail("R changed or dropped before RREADY");
  assert property (hold_b)
  else fail("B changed or dropped before BREADY");

  // test sequences
  task automatic set_defaults();
    rd_ready_pct = 70;
    wr_ready_pct = 70;
    ret_delay_min = 2;
    ret_delay_max = 40;
    wdone_delay_min = 4;
    wdone_delay_max = 60;
    rready_pct = 80;
    bready_pct = 80;
    gap_pct = 20;
    bogus_pct = 0;
    transient_err_pct = 0;
    bad_lines = 1'b0;
    ret_hold = 1'b0;
    rd_hold = 1'b0;
    wr_hold = 1'b0;
    gen.id_count = 16;
    gen.decerr_pct = 0;
    gen.region_lines = 512;
    gen.sub_only = -1;
    gen.region_low = longint'(rnd(1 << 20)) * 64;
    gen.region_high = CapLines - 4096 - longint'(rnd(1024));
    set_qos_map(32'(rnd64()));
    throttle = 1'b0;
    cfg_throttle_interval = 16'd16;
  endtask

  task automatic do_reset(int edges);
    @(negedge clk);
    rst_n = 1'b0;
    tb_clear = 1'b1;
    port_enable = 1'b0;
    repeat (edges) @(negedge clk);
    tb_clear = 1'b0;
  endtask

  task automatic release_reset(int enable_delay);
    rst_n = 1'b1;
    repeat (enable_delay) @(negedge clk);
    port_enable = 1'b1;
  endtask

  task automatic drain(int limit);
    longint start;
    start = cycle;
    while (!all_done()) begin
      @(negedge clk);
      check_progress();
      if (cycle - start > limit) begin
        fail("transactions still outstanding at the drain limit");
        $display("TEST FAILED (drain, test %s)", test_name);
        $finish;
      end
    end
  endtask

  task automatic check_idle_end();
    int waited;
    waited = 0;
    while (!idle && waited < 64) begin
      @(negedge clk);
      waited++;
    end
    if (!idle) fail("idle stays low with nothing outstanding");
  endtask

  task automatic random_traffic(int bursts, int write_pct, int depth);
    for (int i = 0; i < bursts; i++) begin
      wait_room(depth);
      issue(random_burst(chance(write_pct)));
    end
  endtask

  // every burst type, size and a spread of lengths, written and read back
  task automatic test_bursts();
    int lens[$];
    longint unsigned addr;
    axi_burst b;
    for (int kind = 0; kind < 3; kind++) begin
      for (int size = 0; size < 8; size++) begin
        if (kind == `LH_BURST_WRAP) lens = '{2, 4, 8, 16, 3, 5};
        else if (kind == `LH_BURST_FIXED) lens = '{1, 2, 7, 16};
        else lens = '{1, 2, 3, 5, 16, 33, 256};
        foreach (lens[i]) begin
          for (int offset = 0; offset < 2; offset++) begin
            addr = ((gen.region_low + longint'(rnd(gen.region_lines))) << 6) | longint'(rnd(64));
            if (offset == 0) addr = addr & ~((64'd1 << ((size > 6) ? 6 : size)) - 1);
            wait_room(4);
            b = make_burst(1'b1, rnd(gen.id_count), addr, lens[i], size, kind, rnd(16), -1);
            issue(b);
            b = make_burst(1'b0, rnd(gen.id_count), addr, lens[i], size, kind, rnd(16), -1);
            issue(b);
          end
        end
      end
    end
    start_qos_churn();
    random_traffic(1500, 50, 6);
  endtask

  // one bank of the ROB full of id A lines whose first line is held back
  task automatic test_rob_deadlock();
    axi_burst b;
    longint unsigned base;
    longint release_at;
    int id_a;
    int id_b;
    id_a = 8'h3a;
    id_b = 8'h5b;
    ret_delay_min = 3;
    ret_delay_max = 12;
    rd_ready_pct = 100;
    rready_pct = 100;
    gap_pct = 0;
    base = (gen.region_low & ~64'd63) + 64;
    release_at = cycle + 2500;
    for (int k = 0; k < `LH_ROB_SLOTS; k++) begin
      b = make_burst(1'b0, id_a, (base + 2 * k) << 6, 1, 6, `LH_BURST_INCR, 0, 0);
      if (k == 0) b.lines[0].hold_until = release_at;
      issue(b);
    end

    // two beats, line 0 on subchannel 1 and line 1 on subchannel 0
    b = make_burst(1'b0, id_b, (base + 2 * `LH_ROB_SLOTS + 1) << 6, 2, 6, `LH_BURST_INCR, 0, 0);
    issue(b);
    for (int k = 0; k < 4; k++) begin
      b = make_burst(1'b0, id_a, (base + 2 * `LH_ROB_SLOTS + 8 + 2 * k) << 6, 2, 6, `LH_BURST_INCR,
                     0, 0);
      issue(b);
      b = make_burst(1'b0, id_b, (base + 2 * `LH_ROB_SLOTS + 33 + 2 * k) << 6, 1, 6, `LH_BURST_INCR,
                     0, 0);
      issue(b);
    end
    while (cycle < release_at - 10) @(negedge clk);
    $display("at release: ROB banks hold %0d and %0d lines, %0d reads accepted", rob_used[0],
             rob_used[Subs-1], r_outstanding.size());
    if (rob_used[0] != `LH_ROB_SLOTS)
      fail($sformatf("ROB bank 0 holds %0d lines with its first line held", rob_used[0]));
    drain(20000);
    random_traffic(200, 30, 6);
  endtask

  // one ROB bank full of lines whose returns are held, while single-line reads of other IDs to
  // the other subchannel complete past them
  task automatic test_rob_sub();
    axi_burst b;
    longint unsigned base;
    longint start;
    longint done_before;
    int passing;
    int completed;
    ret_delay_min = 3;
    ret_delay_max = 12;
    rd_ready_pct = 100;
    rready_pct = 100;
    gap_pct = 0;
    passing = 4 * `LH_ROB_SLOTS;
    base = (gen.region_low & ~64'd63) + 64;
    if (Subs < 2) begin
      fail("the test needs two subchannels");
      return;
    end
    for (int s = 0; s < Subs; s++) begin
      ret_hold_sub[s] = 1'b1;
      for (int k = 0; k < `LH_ROB_SLOTS; k++)
        issue(make_burst(1'b0, 8'h3a, (base + 2 * k + s) << 6, 1, 6, `LH_BURST_INCR, 0, 0));
      start = cycle;
      while (slot_count[s] != `LH_ROB_SLOTS && cycle - start < 2000) @(negedge clk);
      if (slot_count[s] != `LH_ROB_SLOTS)
        fail($sformatf("ROB bank %0d holds %0d lines with its returns held", s, slot_count[s]));

      done_before = stat_bursts_done;
      for (int k = 0; k < passing; k++) begin
        int kind;
        kind = (k % 4 == 3) ? `LH_BURST_FIXED : `LH_BURST_INCR;
        b = make_burst(1'b0, 8'h40 + k % 8, (base + 2 * (`LH_ROB_SLOTS + k) + 1 - s) << 6,
                       (kind == `LH_BURST_FIXED) ? 4 : 1, 6, kind, 0, 0);
        issue(b);
      end
      start = cycle;
      while (stat_bursts_done - done_before < passing && cycle - start < 4000) @(negedge clk);
      completed = int'(stat_bursts_done - done_before);
      $display("ROB bank %0d full and held: %0d of %0d reads to subchannel %0d complete in %0d cycles",
               s, completed, passing, 1 - s, cycle - start);
      if (completed != passing)
        fail($sformatf("only %0d of %0d reads to subchannel %0d passed the full ROB bank %0d",
                       completed, passing, 1 - s, s));
      if (slot_count[s] != `LH_ROB_SLOTS)
        fail($sformatf("ROB bank %0d lost its held lines (%0d)", s, slot_count[s]));
      ret_hold_sub[s] = 1'b0;
      drain(20000);
    end
    random_traffic(300, 30, 8);
  endtask

  // one read held in the back end while four tables' worth of reads of other IDs pass it
  task automatic test_rd_free();
    axi_burst b;
    longint unsigned base;
    longint release_at;
    int passing;
    ret_delay_min = 3;
    ret_delay_max = 12;
    rd_ready_pct = 100;
    rready_pct = 100;
    gap_pct = 0;
    base = (gen.region_low & ~64'd63) + 64;
    release_at = cycle + 3000;
    passing = 4 * `LH_RD_TXNS;
    b = make_burst(1'b0, 8'h3a, base << 6, 1, 6, `LH_BURST_INCR, 0, 0);
    b.lines[0].hold_until = release_at;
    issue(b);
    for (int k = 0; k < passing; k++) begin
      b = make_burst(1'b0, 8'h40 + k % 8, (base + 1 + k) << 6, 1, 6, `LH_BURST_INCR, 0, 0);
      issue(b);
    end

    while (cycle < release_at - 10) @(negedge clk);
    $display("at release: %0d reads waiting for AR, %0d accepted and not complete", ar_queue.size(),
             r_outstanding.size());
    if (ar_queue.size() != 0 || ar_current != null || r_outstanding.size() != 1)
      fail($sformatf("%0d of %0d reads passed the held read", passing - ar_queue.size() -
                     r_outstanding.size() + 1, passing));
    drain(20000);
    random_traffic(200, 30, 6);
  endtask

  // long read and write bursts at once without backpressure, each stream measured over
  // the window in which all of them run
  task automatic test_throughput();
    string names[Streams];
    longint first;
    longint last;
    longint count;
    real rate;
    names = '{"R beats", "W beats", "read lines", "write lines", "map lane 0", "map lane 1"};
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    ret_delay_min = 6;
    ret_delay_max = 6;
    wdone_delay_min = 6;
    wdone_delay_max = 6;
    rready_pct = 100;
    bready_pct = 100;
    gap_pct = 0;
    for (int i = 0; i < Streams; i++) tp_events[i].delete();
    tp_on = 1'b1;
    for (int i = 0; i < 96; i++) begin
      wait_room(6);
      issue(
          make_burst(
          1'b0, rnd(gen.id_count), (gen.region_low + 16 * i) << 6, 16, 6, `LH_BURST_INCR, rnd(16), 0
          ));
      issue(make_burst(
            1'b1,
            rnd(
                gen.id_count
            ),
            (gen.region_high + 16 * i) << 6,
            16,
            6,
            `LH_BURST_INCR,
            rnd(
                16
            ),
            0
            ));
    end
    drain(40000);
    tp_on = 1'b0;

    first = 0;
    last  = cycle;
    for (int i = 0; i < Streams; i++) begin
      if (tp_events[i].size() == 0) begin
        fail($sformatf("no %s seen", names[i]));
        return;
      end
      if (tp_events[i][0] > first) first = tp_events[i][0];
      if (tp_events[i][$] < last) last = tp_events[i][$];
    end
    $display("throughput window: cycles %0d to %0d", first, last);
    if (last - first < 1000) fail($sformatf("streams overlap for only %0d cycles", last - first));
    for (int i = 0; i < Streams; i++) begin
      count = 0;
      foreach (tp_events[i][j]) if (tp_events[i][j] >= first && tp_events[i][j] <= last) count++;
      rate = real'(count) / real'(last - first + 1);
      $display("throughput %11s: %0d of %0d (%.3f per cycle)", names[i], count,
               tp_events[i].size(), rate);
      if (rate < 0.97) fail($sformatf("%s below one per cycle (%.3f)", names[i], rate));
    end
  endtask

  task automatic test_rob_full();
    ret_delay_min = 1;
    ret_delay_max = 20;
    rd_ready_pct  = 90;
    fork
      begin
        while (!background_stop) begin
          repeat (300) @(negedge clk);
          ret_hold = !background_stop;
          repeat (400) @(negedge clk);
          ret_hold = 1'b0;
        end
      end
    join_none
    random_traffic(1500, 10, 8);
    background_stop = 1'b1;
    repeat (800) @(negedge clk);
    drain(100000);

    // single-line reads to one subchannel while its returns are held
    for (int s = 0; s < Subs; s++) begin
      gen.sub_only = s;
      ret_hold = 1'b1;
      random_traffic(48, 0, 8);
      repeat (200) @(negedge clk);
      if (slot_count[s] != `LH_ROB_SLOTS)
        fail($sformatf("ROB bank %0d holds %0d lines with returns held", s, slot_count[s]));
      ret_hold = 1'b0;
      drain(20000);
    end
    gen.sub_only = -1;
  endtask

  task automatic test_wdb_full();
    longint stalls;
    fork
      begin
        while (!background_stop) begin
          repeat (300) @(negedge clk);
          wr_hold = !background_stop;
          repeat (400) @(negedge clk);
          wr_hold = 1'b0;
        end
      end
    join_none
    gap_pct = 5;
    random_traffic(1500, 90, 8);
    background_stop = 1'b1;
    repeat (800) @(negedge clk);
    drain(100000);
    if (stat_w_stall < 1000) fail($sformatf("W was never held off (%0d stalls)", stat_w_stall));
  endtask

  // write insertion held on both subchannels while the port streams W data, once with full
  // lines and once with partial ones. WREADY must stay high until 32 lines hold data and stay
  // low while they do, and every line is read back afterwards.
  task automatic test_wdb_stall();
    longint unsigned base;
    longint unsigned first;
    int held;
    rd_ready_pct = 100;
    wr_ready_pct = 100;
    rready_pct = 100;
    bready_pct = 100;
    gap_pct = 0;
    base = (gen.region_low & ~64'd63) + 64;
    wdb_watch = 1'b1;
    for (int round = 0; round < 2; round++) begin
      wr_hold = 1'b1;
      repeat (4) @(negedge clk);
      for (int k = 0; k < 3; k++) begin
        first = base + 48 * round + 16 * k;
        issue(make_burst(1'b1, k, first << 6, 16, 6, `LH_BURST_INCR, 0, round));
      end
      repeat (300) @(negedge clk);
      held = wdb_lines;
      $display("round %0d: %0d lines of W data held with write insertion held back", round, held);
      if (held != WdbLines)
        fail($sformatf(
             "%0d lines of W data taken with write insertion held back, the buffer holds %0d",
             held,
             WdbLines
             ));
      wr_hold = 1'b0;
      drain(20000);
    end
    wdb_watch = 1'b0;

    // read back both rounds
    for (int k = 0; k < 6; k++)
      issue(make_burst(1'b0, 8 + k, (base + 16 * k) << 6, 16, 6, `LH_BURST_INCR, 0, 0));
    drain(20000);
    $display(
        "write data buffer: at most %0d lines, %0d cycles full, W held off with room in %0d cycles",
        wdb_peak, stat_wdb_full, stat_wdb_held_with_room);
    if (stat_wdb_held_with_room != 0)
      fail($sformatf(
           "W held off in %0d cycles with room in the write data buffer, first at cycle %0d with %0d lines",
           stat_wdb_held_with_room,
           wdb_first_held,
           wdb_first_held_lines
           ));
    if (stat_wdb_full == 0) fail("the write data buffer was never full");
  endtask

  task automatic test_backpressure();
    start_qos_churn();
    fork
      begin
        while (!background_stop) begin
          repeat (200) @(negedge clk);
          rready_pct = 0;
          bready_pct = 0;
          repeat (150) @(negedge clk);
          rready_pct = 15;
          bready_pct = 15;
          repeat (100) @(negedge clk);
          rready_pct = 70;
          bready_pct = 70;
        end
      end
    join_none
    random_traffic(2000, 50, 8);
    background_stop = 1'b1;
    repeat (500) @(negedge clk);
    drain(100000);
  endtask

  task automatic test_order();
    start_qos_churn();
    gen.id_count = 2;
    ret_delay_min = 1;
    ret_delay_max = 300;
    wdone_delay_min = 1;
    wdone_delay_max = 300;
    gen.region_lines = 64;
    random_traffic(3000, 30, 10);
    drain(100000);
  endtask

  task automatic test_errors();
    gen.decerr_pct = 8;
    bad_lines = 1'b1;
    transient_err_pct = 20;
    bogus_pct = 30;
    fork
      begin
        while (!background_stop) begin
          repeat (500 + rnd(500)) @(negedge clk);
          port_enable = 1'b0;
          repeat (30 + rnd(100)) @(negedge clk);
          port_enable = 1'b1;
        end
      end
    join_none
    random_traffic(3000, 50, 8);
    background_stop = 1'b1;
    repeat (1200) @(negedge clk);
    drain(100000);
    if (stat_enable_blocked == 0) fail("port_enable never held off an AR");

    // throttled admission
    throttle = 1'b1;
    cfg_throttle_interval = 16'(4 + rnd(12));
    random_traffic(80, 50, 4);
    drain(100000);
    throttle = 1'b0;
    if (stat_throttled < 100)
      fail($sformatf("only %0d line requests seen while throttled", stat_throttled));
    if (stat_throttle_switch < 10)
      fail(
          $sformatf(
          "throttled lines alternated between reads and writes only %0d times", stat_throttle_switch
          ));
  endtask

  task automatic test_reset();
    bogus_pct = 10;
    for (int round = 0; round < 8; round++) begin
      random_traffic(60 + rnd(60), 50, 8);
      repeat (rnd(50)) @(negedge clk);
      do_reset(16 + rnd(8));

      // an access in the first cycle after reset, with the port not yet enabled
      issue(random_burst(1'b0));
      issue(random_burst(1'b1));
      @(negedge clk);
      release_reset(20 + rnd(20));
    end
    random_traffic(200, 50, 8);
    drain(100000);
    if (stat_enable_blocked < 8 * 20)
      fail($sformatf("AR held off for only %0d cycles after resets", stat_enable_blocked));
  endtask

  // QOS_MAP changes under traffic
  task automatic start_qos_churn();
    qos_churn = 1'b1;
    fork
      begin
        while (qos_churn) begin
          repeat (40 + rnd(300)) @(negedge clk);
          if (qos_churn) set_qos_map(32'(rnd64()));
        end
      end
    join_none
  endtask

  // W beats and B of accepted writes go on while port_enable is low
  task automatic writes_while_disabled();
    axi_burst writes[$];
    axi_burst late;
    bit all_accepted;
    bit all_done;
    w_stop = 1'b1;
    for (int i = 0; i < 3; i++) begin
      writes.push_back(random_burst(1'b1));
      issue(writes[$]);
    end
    all_accepted = 1'b0;
    for (int waited = 0; waited < 2000 && !all_accepted; waited++) begin
      @(negedge clk);
      all_accepted = 1'b1;
      foreach (writes[i]) all_accepted &= writes[i].accepted;
    end
    if (!all_accepted) fail("AW not accepted with W held back");

    // a write and a read that must wait, their W beats on the bus behind the others
    port_enable = 1'b0;
    late = random_burst(1'b1);
    issue(late);
    issue(random_burst(1'b0));
    repeat (4) @(negedge clk);
    w_stop   = 1'b0;
    all_done = 1'b0;
    for (int waited = 0; waited < 4000 && !all_done; waited++) begin
      @(negedge clk);
      all_done = 1'b1;
      foreach (writes[i]) all_done &= writes[i].b_cycle >= 0;
    end
    if (!all_done)
      fail("write bursts accepted before port_enable fell did not complete while it was low");
    repeat (40) @(negedge clk);
    if (late.accepted || late.w_beats != 0) fail("write burst taken while port_enable was low");
    port_enable = 1'b1;
    drain(40000);
  endtask

  // illegal WRAP lengths, AxSIZE 7 and reads that follow a B
  task automatic write_then_read(int count);
    axi_burst w;
    axi_burst r;
    int kind;
    int size;
    int len;
    int pick;
    longint unsigned addr;
    int illegal[$];
    illegal = '{3, 5, 6, 7, 9, 12, 15, 17, 31};
    for (int i = 0; i < count; i++) begin
      pick = rnd(4);
      size = chance(30) ? 7 : rnd(7);
      if (pick == 0) begin
        kind = `LH_BURST_WRAP;
        len  = illegal[rnd(illegal.size())];
      end else if (pick == 1) begin
        kind = `LH_BURST_WRAP;
        len  = 2 << rnd(4);
      end else begin
        kind = (pick == 2) ? `LH_BURST_INCR : `LH_BURST_FIXED;
        len  = 1 + rnd(20);
      end
      addr = ((gen.region_low + longint'(rnd(64))) << 6) | longint'(rnd(64));
      w = make_burst(1'b1, rnd(gen.id_count), addr, len, size, kind, rnd(16), -1);
      issue(w);
      while (w.b_cycle < 0) begin
        @(negedge clk);
        check_progress();
      end
      repeat (rnd(3)) @(negedge clk);
      r = make_burst(1'b0, rnd(gen.id_count), addr, len, size, kind, rnd(16), -1);
      issue(r);
      if (chance(50)) issue(random_burst(chance(50)));
    end
    drain(40000);
  endtask

  task automatic test_rules();
    gen.region_lines = 64;
    start_qos_churn();
    for (int round = 0; round < 6; round++) writes_while_disabled();
    if (stat_w_disabled == 0) fail("no W beat taken while port_enable was low");
    write_then_read(250);
    random_traffic(600, 50, 8);
    drain(100000);
    if (stat_seen_bytes == 0) fail("no byte read back after its B");
  endtask

  task automatic test_random();
    start_qos_churn();
    gen.decerr_pct = 4;
    bad_lines = 1'b1;
    transient_err_pct = 5;
    bogus_pct = 10;
    random_traffic(4000, 40, 8);
    drain(100000);
  endtask

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    random = new(mix64(seed + 64'h1234_5678));
    gen = new;
    gen.random = random;
    gen.serial = 0;
    cycle = 0;
    errors = 0;
    w_beat = 0;
    last_progress = 0;
    r_stall = 0;
    busy_edges = 0;
    reset_edges = 0;
    accepted_since_reset = 1'b0;
    tp_on = 1'b0;
    background_stop = 1'b0;
    stat_r_beats = 0;
    stat_w_beats = 0;
    stat_rd_takes = 0;
    stat_wr_takes = 0;
    stat_bursts_done = 0;
    stat_slverr = 0;
    stat_decerr = 0;
    stat_wdone_err = 0;
    stat_bogus = 0;
    stat_w_stall = 0;
    stat_enable_blocked = 0;
    stat_throttled = 0;
    stat_throttle_switch = 0;
    wdb_watch = 1'b0;
    wdb_lines = 0;
    wdb_peak = 0;
    stat_wdb_full = 0;
    stat_wdb_held_with_room = 0;
    throttle_lane = 0;
    stat_map = '{0, 0};
    stat_seen_bytes = 0;
    stat_qos_changes = 0;
    stat_w_disabled = 0;
    stat_w_early = 0;
    w_stop = 1'b0;
    qos_churn = 1'b0;
    throttle_last = -1;
    for (int s = 0; s < Subs; s++) begin
      slot_peak[s] = 0;
      ret_hold_sub[s] = 1'b0;
    end
    set_defaults();
    rst_n = 1'b0;
    tb_clear = 1'b1;
    port_enable = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    repeat (20) @(negedge clk);
    tb_clear = 1'b0;
    @(negedge clk);
    release_reset(4);

    // watchdog
    fork
      begin
        repeat (600000) @(negedge clk);
        $display("TEST FAILED (watchdog, test %s)", test_name);
        $finish;
      end
    join_none

    case (test_name)
      "bursts": test_bursts();
      "rob_deadlock": test_rob_deadlock();
      "rd_free": test_rd_free();
      "rob_sub": test_rob_sub();
      "throughput": test_throughput();
      "rob_full": test_rob_full();
      "wdb_full": test_wdb_full();
      "wdb_stall": test_wdb_stall();
      "backpressure": test_backpressure();
      "order": test_order();
      "errors": test_errors();
      "reset": test_reset();
      "rules": test_rules();
      default: test_random();
    endcase
    drain(200000);
    check_idle_end();

    $display("test %s: %0d cycles, %0d bursts, %0d R beats, %0d W beats, %0d/%0d line requests",
             test_name, cycle, stat_bursts_done, stat_r_beats, stat_w_beats, stat_rd_takes,
             stat_wr_takes);
    $display("slverr beats %0d, decerr beats %0d, wdone errors %0d, foreign returns %0d",
             stat_slverr, stat_decerr, stat_wdone_err, stat_bogus);
    $display("ROB peak per subchannel %0d %0d, W stall cycles %0d", slot_peak[0],
             slot_peak[Subs-1], stat_w_stall);
    $display("map lanes %0d/%0d, QOS_MAP changes %0d, bytes read after B %0d", stat_map[0],
             stat_map[1], stat_qos_changes, stat_seen_bytes);
    $display("W beats while disabled %0d, W cycles ahead of their AW %0d", stat_w_disabled,
             stat_w_early);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
