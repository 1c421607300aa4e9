`include "lh_defs.vh"

module tb_lh_ecc;

  import "DPI-C" function void lh_ecc_dpi_encode(
    input bit [`LH_LINE_W-1:0] line,
    output bit [`LH_BURST_W-1:0] burst
  );
  import "DPI-C" function int lh_ecc_dpi_decode(
    input bit [`LH_BURST_W-1:0] burst,
    output bit [`LH_LINE_W-1:0] line,
    output int device
  );

  localparam int Reads = 4000;
  localparam int CycleLimit = 40000;
  localparam int MaxReports = 12;
  localparam int Clean = 0;
  localparam int Corrected = 1;
  localparam int Uncorrectable = 2;

  typedef enum int {
    CaseClean,
    CaseOneDevice,
    CaseWholeDevice,
    CaseSplitDevices,
    CaseTwoInCodeword,
    CasePhyError,
    CaseGarbage,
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
    logic [`LH_LINE_W-1:0] line;
  } read_item_t;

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
  logic ret_valid;
  logic [1:0] ret_port;
  logic [4:0] ret_slot;
  logic [`LH_LINE_W-1:0] ret_data;
  logic ret_err;
  logic merge_valid;
  logic [4:0] merge_slot;
  logic [`LH_LINE_W-1:0] merge_data;
  logic merge_err;
  logic ce_event;
  logic ue_event;

  longint unsigned rng_state = 64'hd1b5_4a32_d192_ed03;
  int errors = 0;
  int cycles = 0;
  int case_count[CaseCount];
  int status_count[3];
  int expected_ce = 0;
  int expected_ue = 0;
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
    .wr_line_valid(wr_line_valid),
    .wr_line(wr_line),
    .enc_valid(enc_valid),
    .enc_burst(enc_burst),
    .rd_valid(rd_valid),
    .rd_burst(rd_burst),
    .rd_tag(rd_tag),
    .rd_phy_err(rd_phy_err),
    .ret_valid(ret_valid),
    .ret_port(ret_port),
    .ret_slot(ret_slot),
    .ret_data(ret_data),
    .ret_err(ret_err),
    .merge_valid(merge_valid),
    .merge_slot(merge_slot),
    .merge_data(merge_data),
    .merge_err(merge_err),
    .ce_event(ce_event),
    .ue_event(ue_event)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (rst_n) begin
      ce_seen <= ce_seen + int'(ce_event);
      ue_seen <= ue_seen + int'(ue_event);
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

  function automatic logic [`LH_BURST_W-1:0] make_burst(read_case_e kind);
    logic [`LH_BURST_W-1:0] burst;
    int device = int'(rand_below(`LH_DEVICES));
    int other;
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
        other = (device + 1 + int'(rand_below(`LH_DEVICES - 1))) % `LH_DEVICES;
        first = int'(rand_below(8));
        second = (first + 1 + int'(rand_below(7))) % 8;
        burst = inject(burst, first, device, rand_error());
        burst = inject(burst, second, other, rand_error());
      end
      CaseTwoInCodeword: begin
        other = (device + 1 + int'(rand_below(`LH_DEVICES - 1))) % `LH_DEVICES;
        first = int'(rand_below(8));
        burst = inject(burst, first, device, rand_error());
        burst = inject(burst, first, other, rand_error());
      end
      CaseGarbage: burst = rand_burst();
      default: ;
    endcase
    return burst;
  endfunction

  // compare with the inputs of earlier cycles, then drive this cycle
  task automatic step(input logic write, input logic read, input read_case_e kind);
    logic [`LH_BURST_W-1:0] burst;
    bit [`LH_BURST_W-1:0] expected_burst;
    bit [`LH_LINE_W-1:0] expected_line;
    int device;
    read_item_t item;
    read_item_t old;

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
        fail($sformatf("ret_err %b, status %0d phy_err %b", ret_err, old.status, old.phy_err));
      else if (!old.phy_err && ret_data !== old.line)
        fail($sformatf("ret_data %h, expected %h (status %0d)", ret_data, old.line, old.status));
    end
    if (old.valid && merge_valid === 1'b1) begin
      reads_checked++;
      if (merge_slot !== old.tag[`LH_RT_SLOT+:5])
        fail($sformatf("merge slot %0d for tag %h", merge_slot, old.tag));
      if (merge_err !== (old.phy_err || old.status == Uncorrectable))
        fail($sformatf("merge_err %b, status %0d phy_err %b", merge_err, old.status, old.phy_err));
      else if (!old.phy_err && merge_data !== old.line)
        fail($sformatf("merge_data %h, expected %h (status %0d)", merge_data, old.line, old.status));
    end
    read_hist[0] = read_hist[1];

    // this cycle
    write_hist.valid = write;
    write_hist.line = rand_line();
    wr_line_valid = write;
    wr_line = write_hist.line;

    item.valid = read;
    item.phy_err = read && kind == CasePhyError;
    item.tag = '0;
    item.tag[`LH_RT_KIND+:2] = rand_below(2) != 0 ? `LH_RT_KIND_DEMAND : `LH_RT_KIND_MERGE;
    item.tag[`LH_RT_PORT+:2] = 2'(rand64());
    item.tag[`LH_RT_SLOT+:5] = 5'(rand64());
    burst = read ? make_burst(kind) : rand_burst();
    item.status = lh_ecc_dpi_decode(burst, expected_line, device);
    item.line = expected_line;
    if (read) begin
      case_count[kind]++;
      if (item.phy_err) begin
        phy_reads++;
      end else begin
        status_count[item.status]++;
        if (item.status == Corrected) expected_ce++;
        if (item.status == Uncorrectable) expected_ue++;
      end
      if (kind == CaseOneDevice || kind == CaseWholeDevice) begin
        if (item.status != Corrected) $fatal(1, "model did not correct one device");
      end
      if (kind == CaseSplitDevices && item.status != Uncorrectable)
        $fatal(1, "model corrected errors on two devices");
    end
    read_hist[1] = item;
    rd_valid = read;
    rd_burst = burst;
    rd_tag = read ? item.tag : `LH_RT_W'(rand64());
    rd_phy_err = read ? item.phy_err : 1'(rand64());
  endtask

  initial begin
    read_case_e kind;
    logic read;
    int reads_sent;
    int seed;

    if ($value$plusargs("seed=%d", seed)) rng_state ^= 64'(seed) * 64'h9e37_79b9_7f4a_7c15;
    write_hist.valid = 1'b0;
    read_hist[0].valid = 1'b0;
    read_hist[1].valid = 1'b0;
    wr_line_valid = 1'b0;
    wr_line = '0;
    rd_valid = 1'b0;
    rd_burst = '0;
    rd_tag = '0;
    rd_phy_err = 1'b0;
    reads_sent = 0;
    repeat (16) @(negedge clk);
    rst_n = 1'b1;

    // bursts of back-to-back reads and idle stretches
    while (reads_sent < Reads) begin
      read = rand_below(8) < 6;
      kind = read_case_e'(rand_below(CaseCount));
      step(rand_below(3) != 0, read, kind);
      if (read) reads_sent++;
    end
    repeat (4) step(1'b0, 1'b0, CaseClean);
    repeat (4) @(negedge clk);

    $display("reads by case: clean %0d, one device %0d, whole device %0d, split %0d, two in codeword %0d, phy %0d, garbage %0d",
             case_count[CaseClean], case_count[CaseOneDevice], case_count[CaseWholeDevice],
             case_count[CaseSplitDevices], case_count[CaseTwoInCodeword], case_count[CasePhyError],
             case_count[CaseGarbage]);
    $display("model results: %0d clean, %0d corrected, %0d uncorrectable; %0d writes, %0d reads checked",
             status_count[Clean], status_count[Corrected], status_count[Uncorrectable],
             writes_checked, reads_checked);
    $display("%0d ce and %0d ue events, %0d reads ended by a phy error", ce_seen, ue_seen, phy_reads);
    if (ce_seen != expected_ce)
      fail($sformatf("%0d ce events, expected %0d", ce_seen, expected_ce));
    // a read completed by a phy error counts only as a phy error
    if (ue_seen != expected_ue) fail($sformatf("%0d ue events, expected %0d", ue_seen, expected_ue));
    if (errors == 0 && reads_checked > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
