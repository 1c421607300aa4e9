`include "lh_defs.vh"

module lh_sched_starve_chk (
    input logic                          clk,
    input logic                          queue_clk,
    input logic                          sched_clk,
    input logic                          rst_n,
    input logic                          run,
    input logic                          rd_block,
    input logic [7:0]                    cfg_t_rcd,
    input logic [7:0]                    cfg_t_rp,
    input logic [7:0]                    cfg_t_ras,
    input logic [7:0]                    cfg_t_rc,
    input logic [7:0]                    cfg_t_ccd_l,
    input logic [7:0]                    cfg_t_faw,
    input logic [7:0]                    cfg_t_wtr_l,
    input logic [7:0]                    cfg_t_rtw,
    input logic [7:0]                    cfg_t_rtp,
    input logic [7:0]                    cfg_t_wr,
    input logic [7:0]                    cfg_t_rank,
    input logic [9:0]                    cfg_t_rfc1,
    input logic [9:0]                    cfg_t_rfcsb,
    input logic [15:0]                   cfg_t_refi,
    input logic [15:0]                   cfg_t_refi2,
    input logic                          cfg_ref_fgr,
    input logic                          cfg_ref_sb_en,
    input logic [3:0]                    cfg_ref_postpone,
    input logic [1:0]                    rate,
    input logic [7:0]                    cfg_t_xp,
    input logic [7:0]                    cfg_t_cpded,
    input logic [7:0]                    cfg_t_csl,
    input logic [9:0]                    cfg_t_xs,
    input logic [11:0]                   cfg_t_xs_dll,
    input logic [15:0]                   cfg_age_cap,
    input logic [15:0]                   cfg_ins_age_cap,
    input logic [7:0]                    cfg_rank_run,
    input logic [`LH_PORTS-1:0]          rd_voq_valid,
    input logic [`LH_PORTS-1:0]          rd_voq_ready,
    input logic [`LH_PORTS*`LH_RQ_W-1:0] rd_voq_req,
    input logic [`LH_PORTS-1:0]          wr_voq_valid,
    input logic [`LH_PORTS-1:0]          wr_voq_ready,
    input logic [`LH_PORTS*`LH_WQ_W-1:0] wr_voq_req,
    input logic                          rd_take,
    input logic                          rd_take_scrub,
    input logic [1:0]                    rd_take_port,
    input logic [`LH_ROB_SLOT_W-1:0]     rd_take_slot,
    input logic                          wr_take,
    input logic                          wr_take_scrub,
    input logic [1:0]                    wr_take_port,
    input logic [`LH_WTAG_W-1:0]         wr_take_tag,
    input logic [`LH_PORTS-1:0]          rd_ins_request,
    input logic [`LH_PORTS-1:0]          rd_ins_blocked,
    input logic [`LH_PORTS-1:0]          rd_ins_aged,
    input logic [`LH_PORTS-1:0]          rd_ins_grant,
    input logic [`LH_PORTS-1:0]          wr_ins_request,
    input logic [`LH_PORTS-1:0]          wr_ins_blocked,
    input logic [`LH_PORTS-1:0]          wr_ins_aged,
    input logic [`LH_PORTS-1:0]          wr_ins_grant,
    input logic                          rd_found,
    input logic                          rd_found_aged
);

  localparam int Ports = `LH_PORTS;
  localparam int Slots = 1 << `LH_ROB_SLOT_W;
  localparam int Tags = 1 << `LH_WTAG_W;
  localparam int Entries = `LH_RQ_DEPTH + `LH_WQ_DEPTH;
  // rows of the bank ahead of an aged entry, with one yielded read row per write ACT
  localparam int RowsAhead = Entries + `LH_WQ_DEPTH;
  localparam int HoldSlots = 4;
  localparam int WriteStall = 34;

  // starvation bound of the specification, from the live registers
  longint service;
  longint queue_bound;
  longint rd_head;
  longint wr_head;
  longint exit_time;
  longint ref_loss;
  longint ref_interval;
  longint rd_bound;
  longint wr_bound;
  logic bound_defined;

  function automatic longint with_refresh(longint base);
    return ((base + 2 * (longint'(cfg_ref_postpone) + 2) * ref_loss) * ref_interval +
            ref_interval - 2 * ref_loss - 1) / (ref_interval - 2 * ref_loss);
  endfunction

  always_comb begin
    service = longint'(cfg_t_rc) + cfg_t_rcd + cfg_t_wr + cfg_t_rtp + cfg_t_rtw + cfg_t_wtr_l +
        cfg_t_rank + cfg_t_faw + cfg_t_ccd_l + 2 * longint'(cfg_rank_run) + WriteStall +
        4 * longint'(cfg_t_rc);
    queue_bound = longint'(cfg_age_cap) + RowsAhead * (`LH_AGED_ROW_CAS + 3) * service;
    rd_head = (HoldSlots + 1) * (longint'(cfg_ins_age_cap) + queue_bound);
    wr_head = longint'(cfg_ins_age_cap) + queue_bound;
    exit_time = longint'(cfg_t_csl) + cfg_t_cpded + cfg_t_xs + cfg_t_xs_dll + cfg_t_xp;
    ref_loss = (cfg_ref_fgr && cfg_ref_sb_en) ? 4 * (longint'(cfg_t_rfcsb) + cfg_t_rp + cfg_t_ras) :
        longint'(cfg_t_rfc1) + cfg_t_rp + cfg_t_ras;
    ref_interval = longint'(cfg_ref_fgr ? cfg_t_refi2 : cfg_t_refi) >> rate;
    bound_defined = ref_interval > 2 * ref_loss;
    rd_bound = bound_defined ? with_refresh(rd_head + queue_bound + exit_time) : 0;
    wr_bound = bound_defined ? with_refresh(wr_head + queue_bound + exit_time) : 0;
  end

  // scheduler time: cycles out of initialization and out of phy error recovery
  longint now;

  always_ff @(posedge clk) begin
    if (!rst_n) now <= 0;
    else if (run && !rd_block) now <= now + 1;
  end

  // first cycle of every request at its port's head
  longint rd_start[Ports*Slots];
  longint wr_start[Ports*Tags];
  logic [Ports-1:0] rd_stay;
  logic [Ports-1:0] wr_stay;
  longint rd_worst;
  longint wr_worst;
  logic undefined_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_stay <= '0;
      wr_stay <= '0;
    end else begin
      rd_stay <= rd_voq_valid & ~rd_voq_ready;
      wr_stay <= wr_voq_valid & ~wr_voq_ready;
      for (int p = 0; p < Ports; p++) begin
        if (rd_voq_valid[p] && !rd_stay[p]) begin
          rd_start[p*Slots+int'(rd_voq_req[p*`LH_RQ_W+`LH_RQ_SLOT+:`LH_ROB_SLOT_W])] <= now;
        end
        if (wr_voq_valid[p] && !wr_stay[p]) begin
          wr_start[p*Tags+int'(wr_voq_req[p*`LH_WQ_W+`LH_WQ_TAG+:`LH_WTAG_W])] <= now;
        end
      end
    end
  end

  // waits at their column pick
  longint rd_wait;
  longint wr_wait;

  always_comb begin
    rd_wait = now - rd_start[int'(rd_take_port)*Slots+int'(rd_take_slot)];
    wr_wait = now - wr_start[int'(wr_take_port)*Tags+int'(wr_take_tag)];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_worst <= 0;
      wr_worst <= 0;
      undefined_seen <= 1'b0;
    end else begin
      if (rd_take && !rd_take_scrub && rd_wait > rd_worst) rd_worst <= rd_wait;
      if (wr_take && !wr_take_scrub && wr_wait > wr_worst) wr_worst <= wr_wait;
      if (!bound_defined && !undefined_seen && (rd_take || wr_take)) begin
        undefined_seen <= 1'b1;
        $display("lh_sched_starve_chk: %m: no starvation bound at a refresh interval of %0d cycles", ref_interval);
      end
    end
  end

  a_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_take && !rd_take_scrub && bound_defined) |-> (rd_wait <= rd_bound))
  else $error("lh_sched_starve_chk: read of port %0d slot %0d waited %0d cycles, bound %0d",
              rd_take_port, rd_take_slot, rd_wait, rd_bound);

  a_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_take && !wr_take_scrub && bound_defined) |-> (wr_wait <= wr_bound))
  else $error("lh_sched_starve_chk: write of port %0d tag %0d waited %0d cycles, bound %0d",
              wr_take_port, wr_take_tag, wr_wait, wr_bound);

  // grants to other ports while a port is aged and eligible at insertion
  logic [Ports-1:0][2:0] rd_passed;
  logic [Ports-1:0][2:0] wr_passed;
  logic [Ports-1:0] rd_passed_over;
  logic [Ports-1:0] wr_passed_over;

  always_ff @(posedge queue_clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!rst_n || !rd_ins_request[p] || rd_ins_grant[p]) begin
        rd_passed[p] <= '0;
      end else if (rd_ins_aged[p] && !rd_ins_blocked[p] && (rd_ins_grant & ~(Ports'(1) << p)) != '0 &&
                   rd_passed[p] != 3'd7) begin
        rd_passed[p] <= rd_passed[p] + 3'd1;
      end
      if (!rst_n || !wr_ins_request[p] || wr_ins_grant[p]) begin
        wr_passed[p] <= '0;
      end else if (wr_ins_aged[p] && !wr_ins_blocked[p] && (wr_ins_grant & ~(Ports'(1) << p)) != '0 &&
                   wr_passed[p] != 3'd7) begin
        wr_passed[p] <= wr_passed[p] + 3'd1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      rd_passed_over[p] = rd_passed[p] > 3'(Ports - 1);
      wr_passed_over[p] = wr_passed[p] > 3'(Ports - 1);
    end
  end

  // most grants seen past an aged head, for the final report
  logic [2:0] rd_passed_worst;
  logic [2:0] wr_passed_worst;

  always_ff @(posedge queue_clk) begin
    if (!rst_n) begin
      rd_passed_worst <= '0;
      wr_passed_worst <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (rd_passed[p] > rd_passed_worst) rd_passed_worst <= rd_passed[p];
        if (wr_passed[p] > wr_passed_worst) wr_passed_worst <= wr_passed[p];
      end
    end
  end

  a_read_insert_turn :
  assert property (@(posedge queue_clk) disable iff (!rst_n) rd_passed_over == '0)
  else $error("lh_sched_starve_chk: aged read head of port mask %b passed by four grants", rd_passed_over);

  a_write_insert_turn :
  assert property (@(posedge queue_clk) disable iff (!rst_n) wr_passed_over == '0)
  else $error("lh_sched_starve_chk: aged write head of port mask %b passed by four grants", wr_passed_over);

  // cycles in which an aged read is the read pick and no read is taken
  logic [8:0] rd_turn_wait;

  logic [8:0] rd_turn_worst;

  always_ff @(posedge sched_clk) begin
    if (!rst_n || !run || !rd_found || !rd_found_aged || rd_take) rd_turn_wait <= '0;
    else if (rd_turn_wait != '1) rd_turn_wait <= rd_turn_wait + 9'd1;
    if (!rst_n) rd_turn_worst <= '0;
    else if (rd_turn_wait > rd_turn_worst) rd_turn_worst <= rd_turn_wait;
  end

  a_read_turn :
  assert property (@(posedge sched_clk) disable iff (!rst_n) rd_turn_wait <= {1'b0, cfg_rank_run} + 9'd1)
  else $error("lh_sched_starve_chk: aged read pick not taken for %0d cycles", rd_turn_wait);

  final begin
    $display("lh_sched_starve_chk: %m: longest wait read %0d write %0d, bound read %0d write %0d",
             rd_worst, wr_worst, rd_bound, wr_bound);
    $display("lh_sched_starve_chk: %m: most grants past an aged head read %0d write %0d, longest aged read turn %0d",
             rd_passed_worst, wr_passed_worst, rd_turn_worst);
  end

endmodule

bind lh_subch lh_sched_starve_chk u_lh_sched_starve_chk (
    .clk(clk),
    .queue_clk(queue_clk),
    .sched_clk(sched_clk),
    .rst_n(rst_n),
    .run(init_done),
    .rd_block(rd_block),
    .cfg_t_rcd(cfg_t_rcd),
    .cfg_t_rp(cfg_t_rp),
    .cfg_t_ras(cfg_t_ras),
    .cfg_t_rc(cfg_t_rc),
    .cfg_t_ccd_l(cfg_t_ccd_l),
    .cfg_t_faw(cfg_t_faw),
    .cfg_t_wtr_l(cfg_t_wtr_l),
    .cfg_t_rtw(cfg_t_rtw),
    .cfg_t_rtp(cfg_t_rtp),
    .cfg_t_wr(cfg_t_wr),
    .cfg_t_rank(cfg_t_rank),
    .cfg_t_rfc1(cfg_t_rfc1),
    .cfg_t_rfcsb(cfg_t_rfcsb),
    .cfg_t_refi(cfg_t_refi),
    .cfg_t_refi2(cfg_t_refi2),
    .cfg_ref_fgr(cfg_ref_fgr),
    .cfg_ref_sb_en(cfg_ref_sb_en),
    .cfg_ref_postpone(cfg_ref_postpone),
    .rate(rate),
    .cfg_t_xp(cfg_t_xp),
    .cfg_t_cpded(cfg_t_cpded),
    .cfg_t_csl(cfg_t_csl),
    .cfg_t_xs(cfg_t_xs),
    .cfg_t_xs_dll(cfg_t_xs_dll),
    .cfg_age_cap(cfg_age_cap),
    .cfg_ins_age_cap(cfg_ins_age_cap),
    .cfg_rank_run(cfg_rank_run),
    .rd_voq_valid(rd_voq_valid),
    .rd_voq_ready(rd_voq_ready),
    .rd_voq_req(rd_voq_req),
    .wr_voq_valid(wr_voq_valid),
    .wr_voq_ready(wr_voq_ready),
    .wr_voq_req(wr_voq_req),
    .rd_take(u_sched.rq_take),
    .rd_take_scrub(u_sched.rq_cas_scrub),
    .rd_take_port(u_sched.rq_cas_port),
    .rd_take_slot(u_sched.rq_cas_slot),
    .wr_take(u_sched.wr_take),
    .wr_take_scrub(u_sched.u_wq.wr_scrub),
    .wr_take_port(u_sched.u_wq.wr_port),
    .wr_take_tag(u_sched.u_wq.wr_tag),
    .rd_ins_request(u_sched.u_ins.rd_request),
    .rd_ins_blocked(u_sched.u_ins.rd_blocked),
    .rd_ins_aged(u_sched.u_ins.u_rd_arb.aged_reg),
    .rd_ins_grant(u_sched.u_ins.rd_grant),
    .wr_ins_request(u_sched.u_ins.wr_voq_valid),
    .wr_ins_blocked(u_sched.u_ins.wr_blocked),
    .wr_ins_aged(u_sched.u_ins.u_wr_arb.aged_reg),
    .wr_ins_grant(u_sched.u_ins.wr_grant),
    .rd_found(u_sched.rq_cas_found),
    .rd_found_aged(u_sched.rq_cas_aged)
);
