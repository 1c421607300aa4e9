`include "lh_defs.vh"
`include "lh_mit_contract.vh"

module lh_mit_formal (
    input wire       clk,
    input wire [1:0] radius_in,
    input wire       trig_valid,
    input wire       trig_sample,
    input wire [1:0] trig_port,
    input wire [1:0] act_allowed,
    input wire [1:0] bank_work,
    input wire       pre_pick,
    input wire       pre_bank,
    input wire       act_pick,
    input wire       act_bank,
    input wire [3:0] act_row,
    input wire [1:0] act_port,
    input wire [1:0] auto_close,
    input wire       other_pick
);

  localparam BANKS = 2;
  localparam DEPTH = 4;
  localparam ROW_W = 4;

  // longest runs the row picker may keep a busy bank open or a closed bank not ready, proved
  // for lh_sched_row and lh_bank by lh_mit_env
  localparam CLOSE = `LH_MIT_CLOSE;
  localparam READY = `LH_MIT_READY;

  // mitigation bound with CLOSE for T_WR and T_RAS, READY for T_RP and T_FAW, both for T_RC
  localparam BOUND_BASE = 8 + CLOSE + READY;
  localparam BOUND_VICTIM = (CLOSE + READY) + CLOSE + READY + 2 * BANKS + READY;

  // gaps that add up to the bound, one victim term per mitigation ACT and a retirement
  // within GAP_RETIRE of the last one, where 4 + GAP_RETIRE is at most BOUND_BASE
  localparam GAP_VICTIM = BOUND_VICTIM;
  localparam GAP_RETIRE = CLOSE + 1;

  reg rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // radius taken in reset and held
  reg [1:0] radius;

  always @(posedge clk) begin
    if (!rst_n) radius <= radius_in;
  end

  always @* begin
    assume (radius == 2'd1 || radius == 2'd2);
  end

  // issue register
  reg  [`LH_CMD_W-1:0] cmd0_reg;
  reg                  cmd0_mit_reg;
  reg  [`LH_CMD_W-1:0] cmd0_next;
  reg                  cmd0_mit_next;
  reg  [    BANKS-1:0] open_reg;

  wire                 mit_valid;
  wire [`LH_CMD_W-1:0] mit_cmd;
  wire [          1:0] mit_port;
  wire [    BANKS-1:0] bank_hold;
  wire [    BANKS-1:0] bank_busy;
  wire                 charge_valid;
  wire [          1:0] charge_port;
  wire                 ev_mit_count;
  wire                 ev_mit_sample;
  wire                 ev_stall;
  wire                 idle;

  wire [3:0] row_op = cmd0_reg[`LH_C_OP+:4];
  wire row_act = (row_op == `LH_OP_ACT);
  wire row_pre = (row_op == `LH_OP_PRE);
  wire row_bank = cmd0_reg[`LH_C_BANK];
  wire [ROW_W-1:0] row_row = cmd0_reg[`LH_C_ROW+:ROW_W];

  // row slot: the offer or the PRE of a busy bank, else a precharge, a demand ACT or nothing
  always @* begin
    cmd0_next = {`LH_CMD_W{1'b0}};
    cmd0_mit_next = 1'b0;
    if (mit_valid && !pre_pick) begin
      cmd0_next = mit_cmd;
      cmd0_mit_next = 1'b1;
    end else if (pre_pick) begin
      cmd0_next[`LH_C_OP+:4] = `LH_OP_PRE;
      cmd0_next[`LH_C_BANK] = pre_bank;
    end else if (act_pick) begin
      cmd0_next[`LH_C_OP+:4] = `LH_OP_ACT;
      cmd0_next[`LH_C_BANK] = act_bank;
      cmd0_next[`LH_C_ROW+:ROW_W] = act_row;
    end
  end

  always @* begin
    assume (!pre_pick || (open_reg[pre_bank] && !((row_act || row_pre) && (row_bank == pre_bank))));
    assume (!(pre_pick && mit_valid) || bank_busy[pre_bank]);
    assume (!(act_pick && !pre_pick && !mit_valid) || (act_allowed[act_bank] && !bank_hold[act_bank]));
  end

  // a demand ACT to a bank outside the model takes the row slot and is invisible to lh_mit, but
  // like every ACT it can end the ACT timing of the model's banks
  reg other_act_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd0_reg      <= {`LH_CMD_W{1'b0}};
      cmd0_mit_reg  <= 1'b0;
      other_act_reg <= 1'b0;
    end else begin
      cmd0_reg      <= cmd0_next;
      cmd0_mit_reg  <= cmd0_mit_next;
      other_act_reg <= other_pick && !mit_valid && !pre_pick && !act_pick;
    end
  end

  // bank state and readiness, a bank also closes by an auto-precharge in the column slot
  reg [4:0] open_wait  [0:BANKS-1];
  reg [4:0] closed_wait[0:BANKS-1];

  genvar gb;
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_env
      wire here = (row_bank == gb);
      wire row_here = here && (row_act || row_pre);

      always @(posedge clk) begin
        if (!rst_n) begin
          open_reg[gb] <= 1'b0;
          open_wait[gb] <= 5'd0;
          closed_wait[gb] <= 5'd0;
        end else begin
          open_reg[gb] <= (here && row_act) || (open_reg[gb] && !(here && row_pre) && !auto_close[gb]);
          open_wait[gb] <= (open_reg[gb] && bank_busy[gb] && !(here && row_pre)) ? open_wait[gb] + 5'd1 : 5'd0;
          closed_wait[gb] <= (!open_reg[gb] && !row_here && !act_allowed[gb]) ? closed_wait[gb] + 5'd1 : 5'd0;
        end
      end

      reg allowed_prev;
      reg allowed_known = 1'b0;

      always @(posedge clk) begin
        allowed_prev <= act_allowed[gb];
        allowed_known <= rst_n;
      end

      always @* begin
        assume (!allowed_known || !allowed_prev || act_allowed[gb] || row_act || other_act_reg || row_here);
        assume (!auto_close[gb] || (open_reg[gb] && !row_here));
        assume (!act_allowed[gb] || (!open_reg[gb] && !row_here));
        assume (open_wait[gb] < CLOSE);
        assume (closed_wait[gb] < READY);
      end
    end
  endgenerate

  // triggers come three cycles after their ACT, a mitigation ACT never samples
  reg [2:0] act_hist;
  reg [2:0] mit_hist;
  reg       bank_hist [0:2];
  reg [3:0] row_hist  [0:2];

  always @(posedge clk) begin
    if (!rst_n) begin
      act_hist <= 3'd0;
      mit_hist <= 3'd0;
    end else begin
      act_hist <= {act_hist[1:0], row_act};
      mit_hist <= {mit_hist[1:0], row_act && cmd0_mit_reg};
    end
    bank_hist[0] <= row_bank;
    bank_hist[1] <= bank_hist[0];
    bank_hist[2] <= bank_hist[1];
    row_hist[0]  <= row_row;
    row_hist[1]  <= row_hist[0];
    row_hist[2]  <= row_hist[1];
  end

  always @* begin
    assume (!trig_valid || act_hist[2]);
    assume (!trig_sample || (trig_valid && !mit_hist[2]));
  end

  // rows within reach of row, clipped to the bank, without the row itself
  function [15:0] victims_of;
    input [3:0] row;
    input [1:0] reach;
    reg [4:0] low;
    reg [4:0] high;
    begin
      low = ({1'b0, row} >= {3'd0, reach}) ? {1'b0, row} - {3'd0, reach} : 5'd0;
      high = ({1'b0, row} + {3'd0, reach} > 5'd15) ? 5'd15 : {1'b0, row} + {3'd0, reach};
      victims_of = (16'hffff << low) & (16'hffff >> (5'd15 - high)) & ~(16'h0001 << row);
    end
  endfunction

  lh_mit #(
      .RANKS(1),
      .BANKS(BANKS),
      .BANK_IDX_W(1),
      .DEPTH(DEPTH),
      .ROW_W(ROW_W)
  ) u_mit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_row_bits(5'd4),
      .cfg_radius(radius),
      .trig_valid(trig_valid),
      .trig_bank(bank_hist[2]),
      .trig_row(row_hist[2]),
      .trig_widen(mit_hist[2]),
      .trig_sample(trig_sample),
      .trig_port(trig_port),
      .cmd0(cmd0_reg),
      .cmd0_mit(cmd0_mit_reg),
      .bank_open(open_reg),
      .act_allowed(act_allowed),
      .bank_work(bank_work),
      .mit_valid(mit_valid),
      .mit_cmd(mit_cmd),
      .mit_port(mit_port),
      .bank_hold(bank_hold),
      .bank_busy(bank_busy),
      .charge_valid(charge_valid),
      .charge_port(charge_port),
      .ev_mit_count(ev_mit_count),
      .ev_mit_sample(ev_mit_sample),
      .ev_stall(ev_stall),
      .idle(idle)
  );

  // what lh_mit_env assumes of lh_mit: an offer is a plain ACT to a ready bank with work, and
  // work ends only on a closed bank
  reg [`LH_CMD_W-1:0] offer_fields;
  reg [BANKS-1:0] busy_prev;
  reg [BANKS-1:0] open_prev;
  reg past_valid = 1'b0;

  always @* begin
    offer_fields = {`LH_CMD_W{1'b0}};
    offer_fields[`LH_C_OP+:4] = 4'hf;
    offer_fields[`LH_C_BANK] = 1'b1;
    offer_fields[`LH_C_ROW+:ROW_W] = {ROW_W{1'b1}};
  end

  always @(posedge clk) begin
    busy_prev <= bank_busy;
    open_prev <= open_reg;
    past_valid <= rst_n;
  end

  a_offer_legal :
  assert property (@(posedge clk) !rst_n || !mit_valid ||
                   ((mit_cmd[`LH_C_OP+:4] == `LH_OP_ACT) && ((mit_cmd & ~offer_fields) == {`LH_CMD_W{1'b0}}) &&
                    act_allowed[mit_cmd[`LH_C_BANK]] && bank_busy[mit_cmd[`LH_C_BANK]]));

  a_busy_closed :
  assert property (@(posedge clk) !past_valid || ((busy_prev & ~bank_busy & open_prev) == {BANKS{1'b0}}));

  // request order of the two banks, with bank 1 at the back after reset and after a joint join
  wire [BANKS-1:0] order_join;
  wire [BANKS-1:0] victim_left;
  wire [BANKS-1:0] offer_ready = u_mit.head_ready & act_allowed;
  wire offer_bank = mit_cmd[`LH_C_BANK];
  reg back_reg;
  reg back_by_act_reg;
  reg [BANKS-1:0] passed_reg;

  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_join
      assign order_join[gb] = (row_act && cmd0_mit_reg && (row_bank == gb)) ||
          (trig_valid && (bank_hist[2] == gb) && !mit_hist[2] && (u_mit.g_bank[gb].count_reg == 3'd0));
      assign victim_left[gb] = u_mit.g_bank[gb].has_head && !u_mit.g_bank[gb].exhausted;
    end
  endgenerate

  // a bank with a victim left that is passed over at the front while not ready
  wire [BANKS-1:0] passed_now = {BANKS{mit_valid}} & victim_left & ~offer_ready &
      {!back_reg && (offer_bank == 1'b0), back_reg && (offer_bank == 1'b1)};

  always @(posedge clk) begin
    if (!rst_n) begin
      back_reg <= 1'b1;
      back_by_act_reg <= 1'b0;
      passed_reg <= {BANKS{1'b0}};
    end else begin
      if (order_join[1]) begin
        back_reg <= 1'b1;
        back_by_act_reg <= row_act && cmd0_mit_reg && !order_join[0] && (u_mit.g_bank[0].count_reg != 3'd0);
      end else if (order_join[0]) begin
        back_reg <= 1'b0;
        back_by_act_reg <= row_act && cmd0_mit_reg && (u_mit.g_bank[1].count_reg != 3'd0);
      end
      passed_reg <= (passed_reg | passed_now) & ~order_join;
    end
  end

`ifdef SERVE
  a_order_state :
  assert property (@(posedge clk) !rst_n || (u_mit.g_order[0].g_pair[1].pair_reg == !back_reg));

  a_offer_first :
  assert property (@(posedge clk) !rst_n || !(&offer_ready) || (mit_valid && (offer_bank != back_reg)));
`endif

  c_passed_over :
  cover property (@(posedge clk) rst_n && (|passed_now));

  c_kept_place :
  cover property (@(posedge clk) rst_n && (&offer_ready) && passed_reg[offer_bank]);

  c_rejoin_passed :
  cover property (@(posedge clk) rst_n && (&offer_ready) && back_by_act_reg);

  c_join_together :
  cover property (@(posedge clk) rst_n && (&order_join));

  // shadow of every queue with the time since the trigger's ACT, victims served and rows owed
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_shadow
      wire [2:0] count = u_mit.g_bank[gb].count_reg;
      wire retire = u_mit.g_bank[gb].retire;
      wire push = trig_valid && (bank_hist[2] == gb) && !mit_hist[2];
      wire widen = trig_valid && (bank_hist[2] == gb) && mit_hist[2];
      wire mit_act = row_act && cmd0_mit_reg && (row_bank == gb);
      wire [2:0] count_after = count - {2'b00, retire};

      // mitigation ACTs to the bank in the three cycles after the trigger's ACT
      reg [2:0] served_hist;
      reg [1:0] served_recent;

      always @(posedge clk) begin
        if (!rst_n) served_hist <= 3'd0;
        else served_hist <= {served_hist[1:0], mit_act};
      end

      always @* begin
        served_recent = {1'b0, served_hist[0]} + {1'b0, served_hist[1]} + {1'b0, mit_act};
      end

      // victims of the trigger's row, clipped to the bank, owed by a new entry or added to the head
      wire [15:0] owed_new = victims_of(row_hist[2], radius);

      reg [11:0] age_reg[0:DEPTH-1];
      reg [5:0] victims_reg[0:DEPTH-1];
      reg [15:0] owed_reg[0:DEPTH-1];
      reg [11:0] age_next[0:DEPTH-1];
      reg [5:0] victims_next[0:DEPTH-1];
      reg [15:0] owed_next[0:DEPTH-1];
      integer e;

      always @* begin
        for (e = 0; e < DEPTH; e = e + 1) begin
          age_next[e] = (age_reg[e] == 12'hfff) ? age_reg[e] : age_reg[e] + 12'd1;
          victims_next[e] = victims_reg[e] + {5'd0, mit_act && (victims_reg[e] != 6'h3f)};
          owed_next[e] = owed_reg[e];
          if ((e == 0) && widen) owed_next[e] = owed_next[e] | owed_new;
          if ((e == 0) && mit_act) owed_next[e][row_row] = 1'b0;
        end
      end

      always @(posedge clk) begin
        for (e = 0; e < DEPTH; e = e + 1) begin
          if (retire && (e < DEPTH - 1)) begin
            age_reg[e] <= age_next[e+1];
            victims_reg[e] <= victims_next[e+1];
            owed_reg[e] <= owed_reg[e+1];
          end else begin
            age_reg[e] <= age_next[e];
            victims_reg[e] <= victims_next[e];
            owed_reg[e] <= owed_next[e];
          end
          if (push && (count_after == e)) begin
            age_reg[e] <= 12'd4;
            victims_reg[e] <= {4'd0, served_recent};
            owed_reg[e] <= owed_new;
          end
        end
      end

      wire [11:0] age_head = age_reg[0];
      wire [5:0] victims_head = victims_reg[0];
      wire [15:0] owed_head = owed_reg[0];
      wire [13:0] bound_head = BOUND_BASE + victims_head * BOUND_VICTIM;

      // nothing is dropped, proved in every task
      a_room :
      assert property (@(posedge clk) !rst_n || !push || count_after < DEPTH);

      a_widen_head :
      assert property (@(posedge clk) !rst_n || !widen || count != 3'd0);

      reg [2:0] count_prev;

      always @(posedge clk) begin
        count_prev <= count;
      end

      a_mit_entry :
      assert property (@(posedge clk) !rst_n || !mit_act || count_prev != 3'd0);

      a_count_legal :
      assert property (@(posedge clk) !rst_n || count <= DEPTH);

      a_hold_queued :
      assert property (@(posedge clk) !rst_n || (count == 3'd0) || bank_hold[gb]);

`ifdef SERVE
      // a mitigation ACT activates the low end of its bank's head entry
      wire [4:0] serve_low = u_mit.g_bank[gb].low_reg;

      a_serve_low :
      assert property (@(posedge clk) !rst_n || !mit_act || {1'b0, row_row} == serve_low);
`endif

`ifdef SERVED
      // a retired entry has activated every victim of its trigger
      a_victims_served :
      assert property (@(posedge clk) !rst_n || !retire || owed_head == 16'd0);

      // invariants for the induction: the head owes only rows of its range other than a skipped
      // aggressor, a waiting entry owes exactly its trigger's victims, and a mitigation ACT in
      // the issue register names the head's low end
      wire [4:0] range_low = u_mit.g_bank[gb].low_reg;
      wire [3:0] range_high = u_mit.g_bank[gb].high_reg;
      wire range_skip = u_mit.g_bank[gb].skip_reg;
      wire [3:0] head_aggressor = u_mit.g_bank[gb].aggressor_reg[0];

      for (genvar r = 0; r < 16; r = r + 1) begin : g_owed
        a_owed_in_range :
        assert property (@(posedge clk) !rst_n || (count == 3'd0) || !owed_head[r] ||
                         ((range_low <= r) && (r <= range_high) && !(range_skip && (head_aggressor == r))));
      end

      for (genvar q = 1; q < DEPTH; q = q + 1) begin : g_waiting
        wire [3:0] aggressor = u_mit.g_bank[gb].aggressor_reg[q];
        wire [15:0] owed = owed_reg[q];
        wire [15:0] victims = victims_of(aggressor, radius);

        a_waiting_owed :
        assert property (@(posedge clk) !rst_n || (q >= count) || owed == victims);
      end

      a_serve_head :
      assert property (@(posedge clk) !rst_n || !mit_act || ((count != 3'd0) && ({1'b0, row_row} == range_low)));
`endif

`ifdef GAP
      // cycles since the bank's last mitigation ACT, or since a push into its empty queue
      wire head_ready = u_mit.head_ready[gb];
      reg [6:0] since_reg;

      always @(posedge clk) begin
        if (!rst_n || mit_act || (push && (count_after == 3'd0))) begin
          since_reg <= 7'd0;
        end else if (since_reg != 7'h7f) begin
          since_reg <= since_reg + 7'd1;
        end
      end

`ifdef BOUND
      // proved by the gap task, taken as given here so that the bound closes at a smaller depth
      m_victim_gap :
      assume property (@(posedge clk) !rst_n || (count == 3'd0) || since_reg < GAP_VICTIM);

      m_retire_gap :
      assume property (@(posedge clk) !rst_n || (count == 3'd0) || head_ready || since_reg < GAP_RETIRE);
`else
      a_victim_gap :
      assert property (@(posedge clk) !rst_n || (count == 3'd0) || since_reg < GAP_VICTIM);

      a_retire_gap :
      assert property (@(posedge clk) !rst_n || (count == 3'd0) || head_ready || since_reg < GAP_RETIRE);
`endif

`endif

`ifdef BOUND
      // every entry retires within the bound, and a pending one is never past it. An entry whose
      // victim count has saturated at 63 is not checked, because its age then outgrows the shadow.
      a_complete_in_bound :
      assert property (@(posedge clk) !rst_n || !retire || (victims_head == 6'h3f) ||
                       {2'b00, age_head} <= bound_head);

      for (genvar q = 0; q < DEPTH; q = q + 1) begin : g_pending
        wire [11:0] age = age_reg[q];
        wire [5:0] victims = victims_reg[q];
        wire [13:0] bound = BOUND_BASE + (victims + 6'd1) * BOUND_VICTIM;
        wire [13:0] tracked = 4 + victims * BOUND_VICTIM + since_reg;

        a_progress :
        assert property (@(posedge clk) !rst_n || (q >= count) || (victims == 6'h3f) || {2'b00, age} <= bound);

        // the age is four, one victim term per mitigation ACT since, and the current gap
        a_age_tracks :
        assert property (@(posedge clk) !rst_n || (q >= count) || (victims == 6'h3f) || {2'b00, age} <= tracked);
      end
`endif

      c_retire_queued :
      cover property (@(posedge clk) rst_n && retire && (count >= 3'd2));

      // a widening that lowers the head's low end, and the bank's offer of the lowered row in the next cycle
      wire [4:0] head_low = u_mit.g_bank[gb].low_reg;
      reg lowered_reg;

      always @(posedge clk) begin
        lowered_reg <= rst_n && widen && (u_mit.trig_low < head_low);
      end

      c_widen_then_offer :
      cover property (@(posedge clk) rst_n && lowered_reg && mit_valid && (mit_cmd[`LH_C_BANK] == gb) &&
                      ({1'b0, mit_cmd[`LH_C_ROW+:ROW_W]} == head_low));

      c_retire_late :
      cover property (@(posedge clk) rst_n && retire && victims_head >= 6'd6);
    end
  endgenerate

endmodule
