// x^8 + x^4 + x^3 + x^2 + 1 without its top term
localparam [SYM_W-1:0] FIELD_POLY = 8'h1D;

// every second operand below is a constant, so the multiply folds to an xor network
function [SYM_W-1:0] gf_mul;
  input [SYM_W-1:0] a;
  input [SYM_W-1:0] b;
  integer i;
  reg [SYM_W-1:0] product;
  reg [SYM_W-1:0] shifted;
  begin
    product = {SYM_W{1'b0}};
    shifted = a;
    for (i = 0; i < SYM_W; i = i + 1) begin
      if (b[i]) begin
        product = product ^ shifted;
      end
      shifted = {shifted[SYM_W-2:0], 1'b0} ^ (shifted[SYM_W-1] ? FIELD_POLY : {SYM_W{1'b0}});
    end
    gf_mul = product;
  end
endfunction

function [SYM_W-1:0] gf_alpha_pow;
  input integer power;
  integer i;
  reg [SYM_W-1:0] value;
  begin
    value = 8'h01;
    for (i = 0; i < power; i = i + 1) begin
      value = {value[SYM_W-2:0], 1'b0} ^ (value[SYM_W-1] ? FIELD_POLY : {SYM_W{1'b0}});
    end
    gf_alpha_pow = value;
  end
endfunction
