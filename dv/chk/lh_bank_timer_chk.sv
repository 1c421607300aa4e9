module lh_bank_timer_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             load,
    input logic [WIDTH-1:0] load_value,
    input logic [WIDTH-1:0] count_reg,
    input logic             ready_reg
);

  // the count never exceeds the longest value loaded since reset, and ready follows the count
  logic [WIDTH-1:0] longest;
  logic reset_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      longest <= '0;
      reset_done <= 1'b0;
    end else begin
      if (load && (load_value > longest)) longest <= load_value;
      reset_done <= 1'b1;
    end
  end

  a_timer_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) count_reg <= longest)
  else $error("lh_bank_timer_chk: %m count %0d above every load %0d", count_reg, longest);

  a_timer_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_done) ready_reg == (count_reg <= WIDTH'(2)))
  else $error("lh_bank_timer_chk: %m ready %0b with count %0d", ready_reg, count_reg);

endmodule

bind lh_bank_timer lh_bank_timer_chk #(
    .WIDTH(WIDTH)
) u_lh_bank_timer_chk (
    .clk(clk),
    .rst_n(rst_n),
    .load(load),
    .load_value(load_value),
    .count_reg(count_reg),
    .ready_reg(ready_reg)
);
