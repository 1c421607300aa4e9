`include "lh_defs.vh"

module tb_lh_ecc;

  import "DPI-C" function void lh_ecc_dpi_encode(
    input bit [`LH_LINE_W-1:0] line,
    output bit [`LH_BURST_W-1:0] burst
  );
  import "DPI-C" function int lh_ecc_dpi_decode_marked(
    input bit [`LH_BURST_W-1:0] burst,
    output bit [`LH_LINE_W-1:0] line,
    input int marked,
    output int device
  );

  localparam int Reads = 6000;
  localparam int CycleLimit = 60000;
  localparam int MaxReports = 12;
  localparam int Clean = 0;
  localparam int Corrected = 1;
  localparam int Uncorrectable = 2;
  localparam int ErasureCorrected = 3;
  localparam int Ranks = `LH_RANKS;
  localparam int BankRowW = `LH_RANKS * `LH_BANKS * 16;

  typedef enum int {
    CaseClean,
    CaseOneDevice,
    CaseWholeDevice,
    CaseSplitDevices,
    CaseTwoInCodeword,
    CasePhyError,
    CaseGarbage,
    CaseMarkedOnly,
    CaseMarkedPlusOne,
    CaseCount
  } read_case_e;

  typedef struct {
    logic valid;
    logic [`LH_LINE_W-1:0] line;
  } write_item_t;

  typedef struct {
    logic valid;
    logic [`LH_RT_W-1:0] tag;
    logic phy_err;
    int status;
    int device;
    int marked;
    logic [`LH_LINE_W-1:0] line;
    logic [30:0] addr;
  } read_item_t;

  // a read between its RD on cmd1 and its burst
  typedef struct {
    int arrival;
    read_case_e kind;
    int other;
    logic [30:0] addr;
  } issued_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic wr_line_valid;
  logic [`LH_LINE_W-1:0] wr_line;
  logic enc_valid;
  logic [`LH_BURST_W-1:0] enc_burst;
  logic rd_valid;
  logic [`LH_BURST_W-1:0] rd_burst;
  logic [`LH_RT_W-1:0] rd_tag;
  logic rd_phy_err;
  logic rd_phy_err_late;
  bit late_pending;
  bit previous_valid;
  logic ret_valid;
  logic [1:0] ret_port;
  logic [4:0] ret_slot;
  logic [`LH_LINE_W-1:0] ret_data;
  logic ret_err;
  logic merge_valid;
  logic [4:0] merge_slot;
  logic [`LH_LINE_W-1:0] merge_data;
  logic merge_err;
  logic scrub_valid;
  logic [`LH_LINE_W-1:0] scrub_data;
  logic [1:0] scrub_outcome;
  logic ce_event;
  logic ue_event;
  logic [5:0] cfg_lat_rl;
  logic [`LH_CMD_W-1:0] cmd1;
  logic [BankRowW-1:0] bank_row;
  logic [Ranks-1:0] mark_valid;
  logic [4*Ranks-1:0] mark_device;
  logic [Ranks-1:0] mark_valid_next;
  logic [4*Ranks-1:0] mark_device_next;
  logic event_valid;
  logic [`LH_EV_W-1:0] event_record;

  longint unsigned rng_state = 64'hd1b5_4a32_d192_ed03;
  int errors = 0;
  int cycles = 0;
  int case_count[CaseCount];
  int status_count[4];
  int expected_ce = 0;
  int expected_ue = 0;
  int expected_events = 0;
  int events_seen = 0;
  int now = 0;
  int read_rank = -1;
  int last_other;
  int rl;
  logic [15:0] open_row;
  issued_t in_flight[$];
  // reads of each rank and marked device, without and with one more error
  int marked_only[Ranks][`LH_DEVICES];
  int marked_plus_one[Ranks][`LH_DEVICES][`LH_DEVICES];
  int phy_reads = 0;
  int ce_seen = 0;
  int ue_seen = 0;
  int writes_checked = 0;
  int reads_checked = 0;

  write_item_t write_hist;
  read_item_t read_hist[2];

  always #5 clk = ~clk;

  lh_ecc dut (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_lat_rl(cfg_lat_rl),
    .cmd1(cmd1),
    .bank_row(bank_row),
    .mark_valid(mark_valid),
    .mark_device(mark_device),
    .wr_line_valid(wr_line_valid),
    .wr_line(wr_line),
    .enc_valid(enc_valid),
    .enc_burst(enc_burst),
    .rd_valid(rd_valid),
    .rd_burst(rd_burst),
    .rd_tag(rd_tag),
    .rd_phy_err(rd_phy_err),
    .rd_phy_err_late(rd_phy_err_late),
    .ret_valid(ret_valid),
    .ret_port(ret_port),
    .ret_slot(ret_slot),
    .ret_data(ret_data),
    .ret_err(ret_err),
    .merge_valid(merge_valid),
    .merge_slot(merge_slot),
    .merge_data(merge_data),
    .merge_err(merge_err),
    .scrub_valid(scrub_valid),
    .scrub_data(scrub_data),
    .scrub_outcome(scrub_outcome),
    .ce_event(ce_event),
    .ue_event(ue_event),
    .event_valid(event_valid),
    .event_record(event_record)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (rst_n) begin
      ce_seen <= ce_seen + int'(ce_event);
      ue_seen <= ue_seen + int'(ue_event);
      events_seen <= events_seen + int'(event_valid);
    end
    if (cycles > CycleLimit) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % longint'(limit));
  endfunction

  function automatic logic [`LH_LINE_W-1:0] rand_line();
    logic [`LH_LINE_W-1:0] line;
    for (int i = 0; i < `LH_LINE_W / 64; i++) line[64*i+:64] = rand64();
    return line;
  endfunction

  function automatic logic [`LH_BURST_W-1:0] rand_burst();
    logic [`LH_BURST_W-1:0] burst;
    for (int i = 0; i < `LH_BURST_W / 64; i++) burst[64*i+:64] = rand64();
    return burst;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= MaxReports) $display("ERROR cycle %0d: %s", cycles, what);
  endtask

  // flip symbol bits of one device in one codeword
  function automatic logic [`LH_BURST_W-1:0] inject(logic [`LH_BURST_W-1:0] burst, int codeword,
                                                   int device, logic [7:0] error);
    burst[`LH_BEAT_W*(2*codeword)+4*device+:4] ^= error[3:0];
    burst[`LH_BEAT_W*(2*codeword+1)+4*device+:4] ^= error[7:4];
    return burst;
  endfunction

  function automatic logic [7:0] rand_error();
    return 8'(rand_range_nonzero());
  endfunction

  function automatic int rand_range_nonzero();
    return 1 + int'(rand_below(255));
  endfunction

  // device of the mark in force for a rank, or -1
  function automatic int marked_device(int rank);
    if (mark_valid[rank] && mark_device[4*rank+:4] < 4'(`LH_DEVICES)) return int'(mark_device[4*rank+:4]);
    return -1;
  endfunction

  function automatic int other_device(int device);
    return (device + 1 + int'(rand_below(`LH_DEVICES - 1))) % `LH_DEVICES;
  endfunction

  // errors for one case, placed on the marked device where there is one
  function automatic logic [`LH_BURST_W-1:0] make_burst(read_case_e kind, int marked, int other);
    logic [`LH_BURST_W-1:0] burst;
    int device = marked >= 0 ? marked : int'(rand_below(`LH_DEVICES));
    int first;
    int second;
    lh_ecc_dpi_encode(rand_line(), burst);
    case (kind)
      CaseOneDevice: begin
        for (int k = 0; k < 8; k++) if (rand_below(2) != 0) burst = inject(burst, k, device, rand_error());
        burst = inject(burst, int'(rand_below(8)), device, rand_error());
      end
      CaseWholeDevice: begin
        for (int k = 0; k < 8; k++) burst = inject(burst, k, device, rand_error());
      end
      CaseSplitDevices: begin
        other = other_device(device);
        first = int'(rand_below(8));
        second = (first + 1 + int'(rand_below(7))) % 8;
        burst = inject(burst, first, device, rand_error());
        burst = inject(burst, second, other, rand_error());
      end
      CaseTwoInCodeword: begin
        other = other_device(device);
        first = int'(rand_below(8));
        burst = inject(burst, first, device, rand_error());
        burst = inject(burst, first, other, rand_error());
      end
      CaseGarbage: burst = rand_burst();
      CaseMarkedOnly: begin
        for (int k = 0; k < 8; k++) if (rand_below(4) != 0) burst = inject(burst, k, device, rand_error());
      end
      CaseMarkedPlusOne: begin
        if (other < 0 || other == device) other = other_device(device);
        for (int k = 0; k < 8; k++) if (rand_below(2) != 0) burst = inject(burst, k, device, rand_error());
        burst = inject(burst, int'(rand_below(8)), other, rand_error());
        last_other = other;
      end
      default: ;
    endcase
    return burst;
  endfunction

  function automatic logic [`LH_CMD_W-1:0] column_word(logic [3:0] op, logic [30:0] addr);
    logic [`LH_CMD_W-1:0] word = '0;
    word[3:0] = op;
    word[6:4] = 3'd4;
    word[7] = addr[30];
    word[10:8] = addr[29:27];
    word[12:11] = addr[26:25];
    word[35:29] = addr[6:0];
    return word;
  endfunction

  function automatic logic [`LH_EV_W-1:0] expected_event(read_item_t item);
    logic [`LH_EV_W-1:0] record = '0;
    int device = item.device;
    case (item.status)
      Corrected: record[1:0] = 2'd1;
      ErasureCorrected: record[1:0] = 2'd2;
      default: begin
        record[1:0] = 2'd3;
        device = item.marked >= 0 ? item.marked : 15;
      end
    endcase
    record[3:2] = item.tag[`LH_RT_KIND+:2];
    record[7:4] = 4'(device);
    record[38:8] = item.addr;
    return record;
  endfunction

  // outcome code of a scrub return, a phy error counts as uncorrectable
  function automatic logic [1:0] scrub_expected(read_item_t item);
    if (item.phy_err) return 2'd3;
    case (item.status)
      Corrected: return 2'd1;
      ErasureCorrected: return 2'd2;
      Uncorrectable: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // compare with the inputs of earlier cycles, then drive this cycle
  task automatic step(input logic write, input logic read, input read_case_e kind, input int other);
    logic [`LH_BURST_W-1:0] burst;
    bit [`LH_BURST_W-1:0] expected_burst;
    bit [`LH_LINE_W-1:0] expected_line;
    int device;
    int rank;
    logic quiet;
    read_item_t item;
    read_item_t old;
    issued_t issued;

    @(negedge clk);

    // encoder, one cycle
    if (enc_valid !== write_hist.valid) begin
      fail($sformatf("enc_valid %b, expected %b", enc_valid, write_hist.valid));
    end else if (write_hist.valid) begin
      lh_ecc_dpi_encode(write_hist.line, expected_burst);
      writes_checked++;
      if (enc_burst !== expected_burst)
        fail($sformatf("line %h encodes to %h, expected %h", write_hist.line, enc_burst,
                       expected_burst));
    end

    // decoder, two cycles
    old = read_hist[0];
    if (ret_valid !== (old.valid && old.tag[`LH_RT_KIND+:2] == `LH_RT_KIND_DEMAND))
      fail($sformatf("ret_valid %b for tag %h valid %b", ret_valid, old.tag, old.valid));
    if (merge_valid !== (old.valid && old.tag[`LH_RT_KIND+:2] == `LH_RT_KIND_MERGE))
      fail($sformatf("merge_valid %b for tag %h valid %b", merge_valid, old.tag, old.valid));
    if (old.valid && ret_valid === 1'b1) begin
      reads_checked++;
      if (ret_port !== old.tag[`LH_RT_PORT+:2] || ret_slot !== old.tag[`LH_RT_SLOT+:5])
        fail($sformatf("return port %0d slot %0d for tag %h", ret_port, ret_slot, old.tag));
      if (ret_err !== (old.phy_err || old.status == Uncorrectable))
        fail($sformatf("ret_err %b, status %0d mark %0d phy_err %b", ret_err, old.status,
                       old.marked, old.phy_err));
      else if (!old.phy_err && ret_data !== old.line)
        fail($sformatf("ret_data %h, expected %h (status %0d mark %0d)", ret_data, old.line,
                       old.status, old.marked));
    end
    if (old.valid && merge_valid === 1'b1) begin
      reads_checked++;
      if (merge_slot !== old.tag[`LH_RT_SLOT+:5])
        fail($sformatf("merge slot %0d for tag %h", merge_slot, old.tag));
      if (merge_err !== (old.phy_err || old.status == Uncorrectable))
        fail($sformatf("merge_err %b, status %0d mark %0d phy_err %b", merge_err, old.status,
                       old.marked, old.phy_err));
      else if (!old.phy_err && merge_data !== old.line)
        fail($sformatf("merge_data %h, expected %h (status %0d mark %0d)", merge_data, old.line,
                       old.status, old.marked));
    end

    if (scrub_valid !== (old.valid && old.tag[`LH_RT_KIND+:2] == `LH_RT_KIND_SCRUB))
      fail($sformatf("scrub_valid %b for tag %h valid %b", scrub_valid, old.tag, old.valid));
    if (old.valid && scrub_valid === 1'b1) begin
      reads_checked++;
      if (scrub_outcome !== scrub_expected(old))
        fail($sformatf("scrub_outcome %0d, status %0d mark %0d phy_err %b", scrub_outcome,
                       old.status, old.marked, old.phy_err));
      else if (scrub_outcome != 2'd3 && scrub_data !== old.line)
        fail($sformatf("scrub_data %h, expected %h (status %0d mark %0d)", scrub_data, old.line,
                       old.status, old.marked));
    end

    // event record with the return
    if (event_valid !== (old.valid && !old.phy_err && old.status != Clean))
      fail($sformatf("event_valid %b, status %0d mark %0d phy_err %b valid %b", event_valid,
                     old.status, old.marked, old.phy_err, old.valid));
    else if (event_valid === 1'b1 && event_record !== expected_event(old))
      fail($sformatf("event %h, expected %h (status %0d mark %0d, marks now valid %b device %h)",
                     event_record, expected_event(old), old.status, old.marked, mark_valid,
                     mark_device));
    if (ce_event !== (old.valid && !old.phy_err && old.status == Corrected))
      fail($sformatf("ce_event %b, status %0d mark %0d", ce_event, old.status, old.marked));
    if (ue_event !== (old.valid && !old.phy_err && old.status == Uncorrectable))
      fail($sformatf("ue_event %b, status %0d mark %0d", ue_event, old.status, old.marked));
    read_hist[0] = read_hist[1];

    // this cycle, a new mark applies to the burst presented with it
    mark_valid = mark_valid_next;
    mark_device = mark_device_next;
    write_hist.valid = write;
    write_hist.line = rand_line();
    wr_line_valid = write;
    wr_line = write_hist.line;

    // the open row changes only away from an rd, so any capture cycle sees one row
    quiet = now % 16 == 0 || now % 16 == 1 || now % 16 == 15;
    if (now % 16 == 0) begin
      open_row = 16'(rand64());
      for (int i = 0; i < BankRowW / 16; i++) bank_row[16*i+:16] = open_row;
    end
    if (read && !quiet) begin
      issued.arrival = now + rl + 1;
      issued.kind = kind;
      issued.other = other;
      issued.addr = 31'(rand64());
      issued.addr[22:7] = open_row;
      issued.addr[24:23] = 2'b00;
      if (read_rank >= 0) issued.addr[30] = 1'(read_rank);
      if (Ranks == 1) issued.addr[30] = 1'b0;
      in_flight.push_back(issued);
      cmd1 = column_word(rand_below(2) != 0 ? `LH_OP_RD : `LH_OP_RDA, issued.addr);
    end else begin
      cmd1 = column_word(rand_below(3) == 0 ? 4'd0 : (rand_below(2) != 0 ? `LH_OP_WR : `LH_OP_WRA),
                         31'(rand64()));
      if (cmd1[3:0] == 4'd0) cmd1 = '0;
    end

    item.valid = in_flight.size() > 0 && in_flight[0].arrival == now;
    if (item.valid) issued = in_flight.pop_front();
    rank = item.valid ? int'(issued.addr[30]) : 0;
    item.marked = marked_device(rank);
    item.phy_err = item.valid && issued.kind == CasePhyError;
    item.addr = issued.addr;
    item.tag = '0;
    item.tag[`LH_RT_KIND+:2] = 2'(rand_below(3));
    item.tag[`LH_RT_PORT+:2] = 2'(rand64());
    item.tag[`LH_RT_SLOT+:5] = 5'(rand64());
    burst = item.valid ? make_burst(issued.kind, item.marked, issued.other) : rand_burst();
    item.status = lh_ecc_dpi_decode_marked(burst, expected_line, item.marked, device);
    item.device = device;
    item.line = expected_line;
    if (item.valid) begin
      case_count[issued.kind]++;
      if (item.phy_err) begin
        phy_reads++;
      end else begin
        status_count[item.status]++;
        if (item.status == Corrected) expected_ce++;
        if (item.status == Uncorrectable) expected_ue++;
        if (item.status != Clean) expected_events++;
      end
      if (item.marked < 0 && (issued.kind == CaseOneDevice || issued.kind == CaseWholeDevice)) begin
        if (item.status != Corrected) $fatal(1, "model did not correct one device");
      end
      if (item.marked < 0 && issued.kind == CaseSplitDevices && item.status != Uncorrectable)
        $fatal(1, "model corrected errors on two devices");
      if (item.marked >= 0 && !item.phy_err) begin
        if (item.status == Corrected) $fatal(1, "model gives a plain correction with a mark");
        if (issued.kind == CaseMarkedOnly) begin
          if (item.status == Uncorrectable) $fatal(1, "model did not correct an erasure");
          if (item.status == ErasureCorrected) marked_only[rank][item.marked]++;
        end
        if (issued.kind == CaseMarkedPlusOne) begin
          if (item.status != Uncorrectable) $fatal(1, "model corrected an erasure and one more error");
          marked_plus_one[rank][item.marked][last_other]++;
        end
      end
    end
    read_hist[1] = item;
    rd_valid = item.valid;
    rd_burst = burst;
    rd_tag = item.valid ? item.tag : `LH_RT_W'(rand64());
    rd_phy_err = item.valid ? item.phy_err : 1'(rand64());
    // half of the phy errors come one cycle late, as from an early burst in the next slot
    rd_phy_err_late = previous_valid ? late_pending : 1'(rand64());
    late_pending = 1'b0;
    if (item.phy_err && rand_below(2) == 0) begin
      rd_phy_err = 1'b0;
      late_pending = 1'b1;
    end
    previous_valid = item.valid;
    now++;
  endtask

  task automatic set_mark(int rank, logic valid, int device);
    mark_valid_next[rank] = valid;
    mark_device_next[4*rank+:4] = 4'(device);
  endtask

  task automatic drain();
    repeat (rl + 4) step(1'b0, 1'b0, CaseClean, -1);
  endtask

  initial begin
    read_case_e kind;
    logic read;
    int reads_sent;
    int seed;
    int missing;
    bit mark_change;

    mark_change = $test$plusargs("mark_change");
    if ($value$plusargs("seed=%d", seed)) rng_state ^= 64'(seed) * 64'h9e37_79b9_7f4a_7c15;
    rl = 2 + int'(rand_below(30));
    cfg_lat_rl = 6'(rl);
    write_hist.valid = 1'b0;
    read_hist[0].valid = 1'b0;
    read_hist[1].valid = 1'b0;
    wr_line_valid = 1'b0;
    wr_line = '0;
    rd_valid = 1'b0;
    rd_burst = '0;
    rd_tag = '0;
    rd_phy_err = 1'b0;
    rd_phy_err_late = 1'b0;
    late_pending = 1'b0;
    previous_valid = 1'b0;
    cmd1 = '0;
    bank_row = '0;
    open_row = '0;
    mark_valid = '0;
    mark_device = '0;
    mark_valid_next = '0;
    mark_device_next = '0;
    reads_sent = 0;
    repeat (16) @(negedge clk);
    rst_n = 1'b1;

    // every marked device of every rank, alone and with one more error on each other device
    for (int rank = 0; rank < Ranks; rank++) begin
      for (int marked = 0; marked < `LH_DEVICES; marked++) begin
        for (int r = 0; r < Ranks; r++) set_mark(r, 1'b1, int'(rand_below(16)));
        set_mark(rank, 1'b1, marked);
        read_rank = rank;
        for (int other = 0; other < `LH_DEVICES; other++) begin
          while ((now + 1) % 16 == 0 || now % 16 <= 1) step(1'b0, 1'b0, CaseClean, -1);
          step(rand_below(2) != 0, 1'b1, other == marked ? CaseMarkedOnly : CaseMarkedPlusOne, other);
          while ((now + 1) % 16 == 0 || now % 16 <= 1) step(1'b0, 1'b0, CaseClean, -1);
          step(rand_below(2) != 0, 1'b1, CaseMarkedOnly, -1);
        end
        drain();
      end
    end

    // random marks, cases and gaps
    read_rank = -1;
    while (reads_sent < Reads) begin
      // marks change between reads, or with +mark_change also during a decode
      if (rand_below(40) == 0) begin
        if (!mark_change) drain();
        for (int r = 0; r < Ranks; r++) set_mark(r, rand_below(4) != 0, int'(rand_below(16)));
      end
      read = rand_below(8) < 6 && (now + 1) % 16 != 0 && now % 16 > 1;
      kind = read_case_e'(rand_below(CaseCount));
      step(rand_below(3) != 0, read, kind, -1);
      if (read) reads_sent++;
    end
    drain();
    repeat (4) @(negedge clk);

    missing = 0;
    for (int r = 0; r < Ranks; r++)
      for (int p = 0; p < `LH_DEVICES; p++) begin
        if (marked_only[r][p] == 0) missing++;
        for (int q = 0; q < `LH_DEVICES; q++)
          if (q != p && marked_plus_one[r][p][q] == 0) missing++;
      end
    $display("reads by case: clean %0d, one device %0d, whole device %0d, split %0d, two in codeword %0d, phy %0d, garbage %0d, marked only %0d, marked and one more %0d",
             case_count[CaseClean], case_count[CaseOneDevice], case_count[CaseWholeDevice],
             case_count[CaseSplitDevices], case_count[CaseTwoInCodeword], case_count[CasePhyError],
             case_count[CaseGarbage], case_count[CaseMarkedOnly], case_count[CaseMarkedPlusOne]);
    $display("model results: %0d clean, %0d corrected, %0d erasure-corrected, %0d uncorrectable; %0d writes, %0d reads checked, rl %0d",
             status_count[Clean], status_count[Corrected], status_count[ErasureCorrected],
             status_count[Uncorrectable], writes_checked, reads_checked, rl);
    $display("%0d ce, %0d ue and %0d event records, %0d reads ended by a phy error", ce_seen,
             ue_seen, events_seen, phy_reads);
    if (missing != 0)
      fail($sformatf("%0d rank, marked device and second device combinations not read", missing));
    if (ce_seen != expected_ce)
      fail($sformatf("%0d ce events, expected %0d", ce_seen, expected_ce));
    // a read completed by a phy error counts only as a phy error
    if (ue_seen != expected_ue) fail($sformatf("%0d ue events, expected %0d", ue_seen, expected_ue));
    if (events_seen != expected_events)
      fail($sformatf("%0d event records, expected %0d", events_seen, expected_events));
    if (errors == 0 && reads_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
