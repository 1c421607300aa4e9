`include "lh_defs.vh"

module lh_sched_formal (
    input wire                 clk,
    input wire [`LH_PORTS-1:0] rd_valid_in,
    input wire [          7:0] rd_class_in,
    input wire [         19:0] rd_slot_in,
    input wire [         11:0] rd_line_in,
    input wire [`LH_PORTS-1:0] wr_valid_in,
    input wire [          7:0] wr_class_in,
    input wire [         11:0] wr_line_in,
    input wire [          1:0] act_ok_in,
    input wire [          1:0] pre_ok_in,
    input wire [          1:0] rd_ok_in,
    input wire [          1:0] wr_ok_in,
    input wire [          1:0] preab_ok_in,
    input wire [          1:0] refab_ok_in,
    input wire [          1:0] refsb_ok_in,
    input wire [          1:0] ref_due_in,
    input wire [          1:0] ref_urgent_in,
    input wire [          1:0] ref_pull_in,
    input wire [          1:0] ref_sb_in,
    input wire [          1:0] mit_start_in,
    input wire [          1:0] mit_row_in,
    input wire [          1:0] page_in
);

  localparam RANKS = `LH_RANKS;
  localparam BANKS = `LH_RANKS * `LH_BANKS;
  localparam PORTS = `LH_PORTS;

  // configuration of the proof
  localparam [15:0] AGE_CAP = 16'd2;
  localparam [15:0] INS_AGE_CAP = 16'd2;
  localparam [7:0] RANK_RUN = 8'd2;
  localparam [5:0] WM_HIGH = 6'd2;
  localparam [5:0] WM_LOW = 6'd0;
  localparam [6:0] PORT_CAP_RD = 7'd2;
  localparam [5:0] PORT_CAP_WR = 6'd2;
  localparam [15:0] IDLE_CLOSE = 16'd2;
  localparam PORTS_USED = 2;
  localparam AGED_ROW_CAS = 4;

  // cycles after its last command within which the model must make a bank ready
  localparam [3:0] T_READY = 4'd2;
  localparam [3:0] T_REF = 4'd3;

  // refreshes per rank and mitigation episodes per bank in one trace
  localparam [1:0] REF_MAX = 2'd1;
  localparam [1:0] MIT_MAX = 2'd1;
  localparam [3:0] MIT_LONG = 4'd8;

  // model timing in the terms of the specification's starvation bound
  localparam T_RCD = T_READY;
  localparam T_RAS = T_READY;
  localparam T_RP = T_READY;
  localparam T_RC = T_RAS + T_RP;
  localparam T_WR = T_READY;
  localparam T_RTP = T_READY;
  localparam T_RTW = T_READY;
  localparam T_WTR_L = T_READY;
  localparam T_RANK = T_READY;
  localparam T_CCD_L = T_READY;
  localparam T_RFC1 = T_REF;
  localparam T_RFCSB = T_REF;

  // the model has no activate window and no power states
  localparam T_FAW = 0;
  localparam T_CSL = 0;
  localparam T_CPDED = 0;
  localparam T_XS = 0;
  localparam T_XS_DLL = 0;
  localparam T_XP = 0;

  // at most one refresh per rank is within POSTPONE + 2 for any interval, so the interval is
  // taken at the largest T_REFI
  localparam POSTPONE = 0;
  localparam T_REFI = 65535;
  localparam ENTRIES = `LH_RQ_DEPTH + `LH_WQ_DEPTH;
  localparam HOLD_SLOTS = 4;

  // starvation bound of a read
  localparam S = 5 * T_RC + T_RCD + T_WR + T_RTP + T_RTW + T_WTR_L + T_RANK + T_FAW + T_CCD_L +
      2 * RANK_RUN + 34;
  localparam Q = AGE_CAP + ENTRIES * (AGED_ROW_CAS + 3) * S;
  localparam A = (HOLD_SLOTS + 1) * (INS_AGE_CAP + Q);
  localparam X = T_CSL + T_CPDED + T_XS + T_XS_DLL + T_XP;
  localparam R_SB = 4 * (T_RFCSB + T_RP + T_RAS);
  localparam R_AB = T_RFC1 + T_RP + T_RAS;
  localparam I = T_REFI;
  localparam W_SB = ((A + Q + X + 2 * (POSTPONE + 2) * R_SB) * I + I - 2 * R_SB - 1) / (I - 2 * R_SB);
  localparam W_AB = ((A + Q + X + 2 * (POSTPONE + 2) * R_AB) * I + I - 2 * R_AB - 1) / (I - 2 * R_AB);

  reg rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // page policy and refresh kind taken in reset and held
  reg [1:0] page_policy;
  reg ref_sb_policy;

  always @(posedge clk) begin
    if (!rst_n) begin
      page_policy <= page_in;
      ref_sb_policy <= ref_sb_in[0];
    end
  end

  always @* begin
    assume (page_policy != 2'd3);
    if (rst_n) assume (ref_sb_in == {2{ref_sb_policy}});
  end

  // two banks, bank 0 of each rank, two rows and two columns each
  function [`LH_A_W-1:0] line_addr;
    input [2:0] line;
    begin
      line_addr = {`LH_A_W{1'b0}};
      line_addr[`LH_A_RANK] = line[2];
      line_addr[`LH_A_ROW] = line[1];
      line_addr[`LH_A_COL] = line[0];
    end
  endfunction

  // port queue heads
  wire [PORTS-1:0] rd_voq_valid = rd_valid_in;
  wire [PORTS-1:0] wr_voq_valid = wr_valid_in;
  wire [PORTS-1:0] rd_voq_ready;
  wire [PORTS-1:0] wr_voq_ready;
  reg [PORTS*`LH_RQ_W-1:0] rd_voq_req;
  reg [PORTS*`LH_WQ_W-1:0] wr_voq_req;
  integer p;

  always @* begin
    rd_voq_req = {PORTS * `LH_RQ_W{1'b0}};
    wr_voq_req = {PORTS * `LH_WQ_W{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      rd_voq_req[p*`LH_RQ_W+`LH_RQ_CLASS+:2] = rd_class_in[p*2+:2];
      rd_voq_req[p*`LH_RQ_W+`LH_RQ_SLOT+:5] = rd_slot_in[p*5+:5];
      rd_voq_req[p*`LH_RQ_W+`LH_RQ_ADDR+:`LH_A_W] = line_addr(rd_line_in[p*3+:3]);
      wr_voq_req[p*`LH_WQ_W+`LH_WQ_CLASS+:2] = wr_class_in[p*2+:2];
      wr_voq_req[p*`LH_WQ_W+`LH_WQ_TAG+:`LH_WTAG_W] = p[`LH_WTAG_W-1:0];
      wr_voq_req[p*`LH_WQ_W+`LH_WQ_ADDR+:`LH_A_W] = line_addr(wr_line_in[p*3+:3]);
    end
  end

  // a head that is not taken stays
  reg [PORTS-1:0] rd_wait_reg;
  reg [PORTS-1:0] wr_wait_reg;
  reg [PORTS*`LH_RQ_W-1:0] rd_req_reg;
  reg [PORTS*`LH_WQ_W-1:0] wr_req_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_wait_reg <= {PORTS{1'b0}};
      wr_wait_reg <= {PORTS{1'b0}};
    end else begin
      rd_wait_reg <= rd_voq_valid & ~rd_voq_ready;
      wr_wait_reg <= wr_voq_valid & ~wr_voq_ready;
    end
    rd_req_reg <= rd_voq_req;
    wr_req_reg <= wr_voq_req;
  end

  genvar gp;
  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_head
      always @* begin
        if (!rst_n || gp >= PORTS_USED) begin
          assume (!rd_voq_valid[gp] && !wr_voq_valid[gp]);
        end
        if (rd_wait_reg[gp]) begin
          assume (rd_voq_valid[gp] && rd_voq_req[gp*`LH_RQ_W+:`LH_RQ_W] == rd_req_reg[gp*`LH_RQ_W+:`LH_RQ_W]);
        end
        if (wr_wait_reg[gp]) begin
          assume (wr_voq_valid[gp] && wr_voq_req[gp*`LH_WQ_W+:`LH_WQ_W] == wr_req_reg[gp*`LH_WQ_W+:`LH_WQ_W]);
        end
      end
    end
  endgenerate

  // scheduler
  wire [`LH_CMD_W-1:0] cmd0;
  wire [`LH_CMD_W-1:0] cmd1;
  wire [`LH_RT_W-1:0] rd_tag;
  wire [RANKS-1:0] ref_issue;
  wire [BANKS-1:0] act_allowed;
  wire [BANKS-1:0] bank_work;
  wire cmd0_mit;
  wire [1:0] cmd0_port;
  wire pm_take;
  wire scrub_rd_ready;
  wire scrub_wr_ready;
  wire wr_line_valid;
  wire [`LH_LINE_W-1:0] wr_line;
  wire wdone_valid;
  wire [1:0] wdone_port;
  wire [`LH_WTAG_W-1:0] wdone_tag;
  wire wdone_err;
  wire idle;

  reg [BANKS-1:0] bank_open;
  reg [BANKS*`LH_ROW_W-1:0] bank_row;
  reg [BANKS-1:0] act_ok;
  reg [BANKS-1:0] pre_ok;
  reg [BANKS-1:0] rd_ok;
  reg [BANKS-1:0] wr_ok;
  reg [RANKS*4-1:0] refsb_ok;
  reg [BANKS-1:0] bank_busy;
  reg [BANKS-1:0] bank_hold;
  reg mit_valid;
  reg [`LH_CMD_W-1:0] mit_cmd;

  lh_sched u_sched (
      .clk(clk),
      .queue_clk(clk),
      .rst_n(rst_n),
      .run(rst_n),
      .cfg_wm_high(WM_HIGH),
      .cfg_wm_low(WM_LOW),
      .cfg_age_cap(AGE_CAP),
      .cfg_ins_age_cap(INS_AGE_CAP),
      .cfg_rank_run(RANK_RUN),
      .cfg_port_cap_rd(PORT_CAP_RD),
      .cfg_port_cap_wr(PORT_CAP_WR),
      .cfg_page_policy(page_policy),
      .cfg_page_idle_close(IDLE_CLOSE),
      .rd_voq_valid(rd_voq_valid),
      .rd_voq_req(rd_voq_req),
      .rd_voq_ready(rd_voq_ready),
      .wr_voq_valid(wr_voq_valid),
      .wr_voq_req(wr_voq_req),
      .wr_voq_ready(wr_voq_ready),
      .wr_data_valid({PORTS{1'b1}}),
      .wr_data({PORTS * `LH_LINE_W{1'b0}}),
      .wr_strb({PORTS * `LH_AXI_STRB_W{1'b1}}),
      .scrub_rd_valid(1'b0),
      .scrub_rd_addr({`LH_A_W{1'b0}}),
      .scrub_rd_ready(scrub_rd_ready),
      .scrub_wr_valid(1'b0),
      .scrub_wr_addr({`LH_A_W{1'b0}}),
      .scrub_wr_data({`LH_LINE_W{1'b0}}),
      .scrub_wr_ready(scrub_wr_ready),
      .bank_open(bank_open),
      .bank_row(bank_row),
      .act_ok(act_ok),
      .pre_ok(pre_ok),
      .rd_ok(rd_ok),
      .wr_ok(wr_ok),
      .preab_ok(preab_ok_in),
      .refab_ok(refab_ok_in),
      .refsb_ok(refsb_ok),
      .ref_due(ref_due_in),
      .ref_urgent(ref_urgent_in),
      .ref_pull_ok(ref_pull_in),
      .ref_sb(ref_sb_in),
      .ref_sb_bank(4'd0),
      .ref_issue(ref_issue),
      .rd_block(1'b0),
      .mit_valid(mit_valid),
      .mit_cmd(mit_cmd),
      .mit_port(2'd0),
      .bank_hold(bank_hold),
      .bank_busy(bank_busy),
      .pm_valid(1'b0),
      .pm_cmd({`LH_CMD_W{1'b0}}),
      .pm_take(pm_take),
      .rank_block(2'b00),
      .rank_cas_block(2'b00),
      .rank_close(2'b00),
      .act_allowed(act_allowed),
      .bank_work(bank_work),
      .cmd0(cmd0),
      .cmd0_mit(cmd0_mit),
      .cmd0_port(cmd0_port),
      .cmd1(cmd1),
      .rd_tag(rd_tag),
      .wr_line_valid(wr_line_valid),
      .wr_line(wr_line),
      .merge_valid(1'b0),
      .merge_slot({`LH_WQ_IDX_W{1'b0}}),
      .merge_data({`LH_LINE_W{1'b0}}),
      .merge_err(1'b0),
      .wdone_valid(wdone_valid),
      .wdone_port(wdone_port),
      .wdone_tag(wdone_tag),
      .wdone_err(wdone_err),
      .idle(idle)
  );

  // issue register decode
  wire [3:0] row_op = cmd0[`LH_C_OP+:4];
  wire [3:0] col_op = cmd1[`LH_C_OP+:4];
  wire row_rank = cmd0[`LH_C_RANK];
  wire col_rank = cmd1[`LH_C_RANK];
  wire row_act = (row_op == `LH_OP_ACT);
  wire row_pre = (row_op == `LH_OP_PRE);
  wire row_preab = (row_op == `LH_OP_PREAB);
  wire row_ref = (row_op == `LH_OP_REFAB) || (row_op == `LH_OP_REFSB);
  wire col_cas = (col_op == `LH_OP_RD) || (col_op == `LH_OP_RDA) || (col_op == `LH_OP_WR) || (col_op == `LH_OP_WRA);
  wire col_ap = (col_op == `LH_OP_RDA) || (col_op == `LH_OP_WRA);
  wire col_rd = (col_op == `LH_OP_RD) || (col_op == `LH_OP_RDA);

  // only bank 0 of each rank is ever addressed
  wire row_ours = (cmd0[`LH_C_BG+:3] == 3'd0) && (cmd0[`LH_C_BANK+:2] == 2'd0);
  wire col_ours = (cmd1[`LH_C_BG+:3] == 3'd0) && (cmd1[`LH_C_BANK+:2] == 2'd0);

  // cycles since the last column command of the subchannel
  reg [3:0] cas_since;

  always @(posedge clk) begin
    if (!rst_n) begin
      cas_since <= 4'd0;
    end else if (col_cas) begin
      cas_since <= 4'd0;
    end else if (cas_since != 4'hF) begin
      cas_since <= cas_since + 4'd1;
    end
  end

  // bank state and readiness
  reg [1:0] open_reg;
  reg [1:0] row_reg;
  reg [3:0] row_since[0:1];
  reg [3:0] col_since[0:1];
  reg [3:0] ref_since[0:1];
  reg [1:0] ref_count[0:1];
  reg [1:0] ref_due_reg;
  reg [1:0] ref_urgent_reg;
  reg [1:0] ref_sb_reg;

  // mitigation episodes: the bank is busy and held until its mitigation ACT has been issued and
  // the bank closed again, or for at most MIT_LONG cycles
  reg [1:0] mit_busy_reg;
  reg [1:0] mit_acted_reg;
  reg [1:0] mit_row_reg;
  reg [3:0] mit_since[0:1];
  reg [1:0] mit_count[0:1];

  genvar gb;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
      localparam INDEX = gb * `LH_BANKS;
      wire row_rank_hit = (row_rank == gb);
      wire row_here = row_ours && row_rank_hit;
      wire col_here = col_ours && (col_rank == gb);
      wire row_mask = (row_here && (row_act || row_pre)) || (row_rank_hit && (row_preab || row_ref));
      wire open_next = (row_here && row_act) ||
          (open_reg[gb] && !(row_here && row_pre) && !(row_rank_hit && row_preab) && !(col_here && col_ap));
      wire timers_done = (row_since[gb] >= T_READY) && (col_since[gb] >= T_READY);
      wire ref_done = (ref_since[gb] >= T_REF);
      wire mit_act = row_here && row_act && cmd0_mit;

      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg[gb] <= 1'b0;
          row_reg[gb] <= 1'b0;
          row_since[gb] <= 4'd0;
          col_since[gb] <= 4'd0;
          ref_since[gb] <= 4'hF;
          ref_count[gb] <= 2'd0;
          ref_due_reg[gb] <= 1'b0;
          ref_urgent_reg[gb] <= 1'b0;
          ref_sb_reg[gb] <= 1'b0;
          mit_busy_reg[gb] <= 1'b0;
          mit_acted_reg[gb] <= 1'b0;
          mit_row_reg[gb] <= 1'b0;
          mit_since[gb] <= 4'd0;
          mit_count[gb] <= 2'd0;
        end else begin
          open_reg[gb] <= open_next;
          if (row_here && row_act) begin
            row_reg[gb] <= cmd0[`LH_C_ROW];
          end
          row_since[gb] <= (row_mask || (col_here && col_ap)) ? 4'd0 :
              ((row_since[gb] != 4'hF) ? row_since[gb] + 4'd1 : row_since[gb]);
          col_since[gb] <= (col_here && col_cas) ? 4'd0 :
              ((col_since[gb] != 4'hF) ? col_since[gb] + 4'd1 : col_since[gb]);
          ref_since[gb] <= ref_issue[gb] ? 4'd0 :
              ((ref_since[gb] != 4'hF) ? ref_since[gb] + 4'd1 : ref_since[gb]);
          if (ref_issue[gb] && ref_count[gb] != 2'd3) begin
            ref_count[gb] <= ref_count[gb] + 2'd1;
          end
          ref_due_reg[gb] <= ref_due_in[gb];
          ref_urgent_reg[gb] <= ref_urgent_in[gb];
          ref_sb_reg[gb] <= ref_sb_in[gb];

          if (!mit_busy_reg[gb] && mit_start_in[gb] && mit_count[gb] < MIT_MAX) begin
            mit_busy_reg[gb] <= 1'b1;
            mit_acted_reg[gb] <= 1'b0;
            mit_row_reg[gb] <= mit_row_in[gb];
            mit_since[gb] <= 4'd0;
            mit_count[gb] <= mit_count[gb] + 2'd1;
          end else if (mit_busy_reg[gb]) begin
            mit_since[gb] <= (mit_since[gb] != 4'hF) ? mit_since[gb] + 4'd1 : mit_since[gb];
            if (mit_act) begin
              mit_acted_reg[gb] <= 1'b1;
            end
            if ((mit_acted_reg[gb] && !open_reg[gb] && !mit_act) || mit_since[gb] >= MIT_LONG) begin
              mit_busy_reg[gb] <= 1'b0;
            end
          end
        end
      end

      always @* begin
        // commands in the issue register hold the bank's readiness, as in lh_bank
        if (act_ok_in[gb]) assume (!open_reg[gb] && !row_mask && !(col_here && col_ap));
        if (pre_ok_in[gb]) assume (open_reg[gb] && !row_mask && !(col_here && col_cas));
        if (rd_ok_in[gb]) assume (open_reg[gb] && !row_mask && !(col_here && col_ap));
        if (wr_ok_in[gb]) assume (open_reg[gb] && !row_mask && !(col_here && col_ap));
        if (preab_ok_in[gb]) assume (!row_mask && !(row_rank_hit && row_act) && !(col_here && col_cas));
        if (refab_ok_in[gb] || refsb_ok_in[gb]) assume (!open_reg[gb] && !row_mask && !(col_here && col_ap) && ref_done);

        // every timer expires within T_READY of the bank's last command, and the column timers
        // within T_READY of the subchannel's last column command
        if (!open_reg[gb] && !row_mask && !(col_here && col_ap) && timers_done && ref_done) assume (act_ok_in[gb]);
        if (open_reg[gb] && !row_mask && !(col_here && col_cas) && timers_done) assume (pre_ok_in[gb]);
        if (open_reg[gb] && !row_mask && !(col_here && col_ap) && timers_done && cas_since >= T_READY) begin
          assume (rd_ok_in[gb] && wr_ok_in[gb]);
        end
        if (!row_mask && !(row_rank_hit && row_act) && !(col_here && col_cas) && timers_done) assume (preab_ok_in[gb]);
        if (!open_reg[gb] && !row_mask && !(col_here && col_ap) && timers_done && ref_done) begin
          assume (refab_ok_in[gb] && refsb_ok_in[gb]);
        end

        // a refresh request stays until its refresh issues, and a rank takes REF_MAX of them
        if (ref_due_in[gb] || ref_pull_in[gb]) assume (ref_count[gb] < REF_MAX);
        if (ref_urgent_in[gb]) assume (ref_due_in[gb]);
        if (ref_due_reg[gb] && !ref_issue[gb]) assume (ref_due_in[gb] && ref_sb_in[gb] == ref_sb_reg[gb]);
        if (ref_urgent_reg[gb] && !ref_issue[gb]) assume (ref_urgent_in[gb]);
        if (ref_pull_in[gb]) assume (!ref_due_in[gb]);
      end
    end
  endgenerate

  // mitigation ACT offered to a closed, ready bank that is busy, bank 0 first
  always @* begin
    bank_open = {BANKS{1'b0}};
    bank_row = {BANKS * `LH_ROW_W{1'b0}};
    act_ok = {BANKS{1'b0}};
    pre_ok = {BANKS{1'b0}};
    rd_ok = {BANKS{1'b0}};
    wr_ok = {BANKS{1'b0}};
    refsb_ok = {RANKS * 4{1'b1}};
    bank_busy = {BANKS{1'b0}};
    bank_hold = {BANKS{1'b0}};
    mit_valid = 1'b0;
    mit_cmd = {`LH_CMD_W{1'b0}};
    for (p = 0; p < 2; p = p + 1) begin
      bank_open[p*`LH_BANKS] = open_reg[p];
      bank_row[p*`LH_BANKS*`LH_ROW_W] = row_reg[p];
      act_ok[p*`LH_BANKS] = act_ok_in[p];
      pre_ok[p*`LH_BANKS] = pre_ok_in[p];
      rd_ok[p*`LH_BANKS] = rd_ok_in[p];
      wr_ok[p*`LH_BANKS] = wr_ok_in[p];
      refsb_ok[p*4] = refsb_ok_in[p];
      bank_busy[p*`LH_BANKS] = mit_busy_reg[p];
      bank_hold[p*`LH_BANKS] = mit_busy_reg[p];
    end
    for (p = 1; p >= 0; p = p - 1) begin
      if (mit_busy_reg[p] && !mit_acted_reg[p] && act_allowed[p*`LH_BANKS]) begin
        mit_valid = 1'b1;
        mit_cmd = {`LH_CMD_W{1'b0}};
        mit_cmd[`LH_C_OP+:4] = `LH_OP_ACT;
        mit_cmd[`LH_C_PHASE+:3] = `LH_ROW_PHASE;
        mit_cmd[`LH_C_RANK] = p[0];
        mit_cmd[`LH_C_ROW] = mit_row_reg[p];
      end
    end
  end

  // watched read: the one request that carries ROB slot 31
  reg watch_seen;
  reg watch_taken;
  reg watch_done;
  reg [1:0] watch_port;
  reg [15:0] watch_wait;

  wire [PORTS-1:0] watch_head;
  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_watch
      assign watch_head[gp] = rd_voq_valid[gp] && (rd_voq_req[gp*`LH_RQ_W+`LH_RQ_SLOT+:5] == 5'd31);
    end
  endgenerate

  reg [1:0] head_port;

  always @* begin
    head_port = 2'd0;
    for (p = 0; p < PORTS; p = p + 1) begin
      if (watch_head[p]) head_port = p[1:0];
    end
    assume ((watch_head & (watch_head - 1'b1)) == {PORTS{1'b0}});
    if (watch_taken) assume (watch_head == {PORTS{1'b0}});
    if (watch_seen && !watch_taken) assume (watch_head[watch_port]);
  end

  wire watch_cas = col_rd && (rd_tag[`LH_RT_KIND+:2] == `LH_RT_KIND_DEMAND) &&
      (rd_tag[`LH_RT_PORT+:2] == watch_port) && (rd_tag[`LH_RT_SLOT+:5] == 5'd31);

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_seen <= 1'b0;
      watch_taken <= 1'b0;
      watch_done <= 1'b0;
      watch_port <= 2'd0;
      watch_wait <= 16'd0;
    end else begin
      if (!watch_seen && |watch_head) begin
        watch_seen <= 1'b1;
        watch_port <= head_port;
      end
      if (|(watch_head & rd_voq_ready)) begin
        watch_taken <= 1'b1;
      end
      if (watch_seen && watch_cas) begin
        watch_done <= 1'b1;
      end
      if ((watch_seen || |watch_head) && !watch_done && !(watch_seen && watch_cas) && watch_wait != 16'hFFFF) begin
        watch_wait <= watch_wait + 16'd1;
      end
    end
  end

  // grants to the other ports while the watched read is aged and eligible at its head
  wire [PORTS-1:0] ins_request = u_sched.u_ins.rd_request;
  wire [PORTS-1:0] ins_blocked = u_sched.u_ins.rd_blocked;
  wire [PORTS-1:0] ins_grant = u_sched.u_ins.rd_grant;
  wire [PORTS-1:0] ins_aged = u_sched.u_ins.u_rd_arb.aged_reg;
  wire watch_eligible = ins_aged[watch_port] && ins_request[watch_port] && !ins_blocked[watch_port];
  reg [2:0] watch_passed;

  always @(posedge clk) begin
    if (!rst_n || !watch_seen || watch_taken) begin
      watch_passed <= 3'd0;
    end else if (watch_eligible && |(ins_grant & ~(1 << watch_port)) && watch_passed != 3'd7) begin
      watch_passed <= watch_passed + 3'd1;
    end
  end

  // reads of the watched read's bank taken while it is a miss past the age cap
  wire [1:0] rq_valid = u_sched.u_rq.valid_reg;
  wire [1:0] rq_hit = u_sched.u_rq.hit_reg;
  wire [1:0] rq_aged = u_sched.u_rq.aged_reg;
  wire [4:0] rq_slot0 = u_sched.u_rq.slot_reg[0];
  wire [4:0] rq_slot1 = u_sched.u_rq.slot_reg[1];
  wire [1:0] rq_port0 = u_sched.u_rq.port_reg[0];
  wire [1:0] rq_port1 = u_sched.u_rq.port_reg[1];
  wire [`LH_A_W-1:0] rq_addr0 = u_sched.u_rq.addr_reg[0];
  wire [`LH_A_W-1:0] rq_addr1 = u_sched.u_rq.addr_reg[1];
  wire watch_at0 = rq_valid[0] && rq_slot0 == 5'd31 && rq_port0 == watch_port;
  wire watch_at1 = rq_valid[1] && rq_slot1 == 5'd31 && rq_port1 == watch_port;
  wire watch_miss = (watch_at0 && rq_aged[0] && !rq_hit[0]) || (watch_at1 && rq_aged[1] && !rq_hit[1]);
  wire watch_rank = watch_at1 ? rq_addr1[`LH_A_RANK] : rq_addr0[`LH_A_RANK];
  wire [`LH_A_W-1:0] take_addr = u_sched.rq_cas_addr;
  wire other_take = u_sched.rq_take && !(u_sched.rq_cas_port == watch_port && u_sched.rq_cas_slot == 5'd31) &&
      take_addr[`LH_A_RANK] == watch_rank;
  wire watch_act = row_act && row_ours && row_rank == watch_rank;
  reg [2:0] watch_bypassed;

  always @(posedge clk) begin
    if (!rst_n || !watch_miss || watch_act) begin
      watch_bypassed <= 3'd0;
    end else if (other_take && watch_bypassed != 3'd7) begin
      watch_bypassed <= watch_bypassed + 3'd1;
    end
  end

`ifdef BOUND
  // the read's RD is in the issue register within W cycles of its first cycle at the head
  always @* begin
    if (rst_n && watch_seen && !watch_done) begin
      assert (watch_wait <= (ref_sb_policy ? W_SB : W_AB));
    end
  end
`endif

`ifdef INSERT
  // an aged port is granted within four grants once there is room
  always @* begin
    if (rst_n) assert (watch_passed <= 3'd3);
  end
`endif

`ifdef BYPASS
  // an open row takes at most AGED_ROW_CAS column commands, and one already picked, while an
  // aged miss waits at its bank, and only bank 0 of each rank is addressed, so the rank names
  // the bank
  always @* begin
    if (rst_n) assert (watch_bypassed <= AGED_ROW_CAS + 1);
  end
`endif

`ifdef COVER
  always @* begin
    if (rst_n) begin
      cover (watch_seen && watch_cas && watch_wait >= `LH_SCHED_FORMAL_COVER);
    end
  end
`endif

endmodule
