module lh_sched_pick_chk #(
    parameter int Depth = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Depth-1:0] candidate,
    input logic [Depth-1:0] aged,
    input logic [Depth-1:0] winner,
    input logic [Depth*Depth-1:0] older
);

  // an aged candidate older than the winner
  function automatic logic aged_passed();
    for (int w = 0; w < Depth; w++) begin
      if (winner[w]) begin
        for (int c = 0; c < Depth; c++) begin
          if (candidate[c] && aged[c] && older[w*Depth+c]) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  a_aged_order :
  assert property (@(posedge clk) disable iff (!rst_n) !aged_passed())
  else $error("lh_sched_pick_chk: an aged entry passed by a younger one");

  a_aged_first :
  assert property (@(posedge clk) disable iff (!rst_n) |(candidate & aged) |-> |(winner & aged))
  else $error("lh_sched_pick_chk: an entry below the age cap picked ahead of an aged one");

  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(winner))
  else $error("lh_sched_pick_chk: more than one winner");

endmodule

bind lh_sched_rq lh_sched_pick_chk #(
    .Depth(DEPTH)
) u_cas_pick_chk (
    .clk(clk),
    .rst_n(rst_n),
    .candidate(cas_candidate),
    .aged(aged_reg),
    .winner(cas_winner),
    .older(older)
);

bind lh_sched_rq lh_sched_pick_chk #(
    .Depth(DEPTH)
) u_act_pick_chk (
    .clk(clk),
    .rst_n(rst_n),
    .candidate(act_candidate),
    .aged(aged_reg),
    .winner(act_winner),
    .older(older)
);

bind lh_sched_wq lh_sched_pick_chk #(
    .Depth(DEPTH)
) u_wr_pick_chk (
    .clk(clk),
    .rst_n(rst_n),
    .candidate(wr_candidate),
    .aged(aged_reg),
    .winner(wr_winner),
    .older(older)
);

bind lh_sched_wq lh_sched_pick_chk #(
    .Depth(DEPTH)
) u_merge_pick_chk (
    .clk(clk),
    .rst_n(rst_n),
    .candidate(merge_candidate),
    .aged(aged_reg),
    .winner(merge_winner),
    .older(older)
);

bind lh_sched_wq lh_sched_pick_chk #(
    .Depth(DEPTH)
) u_act_pick_chk (
    .clk(clk),
    .rst_n(rst_n),
    .candidate(act_candidate),
    .aged(aged_reg),
    .winner(act_winner),
    .older(older)
);
