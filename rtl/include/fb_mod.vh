// residue arithmetic modulo 2 * NEAR + 1; the including module defines MOD_W
function [MOD_W-1:0] mod_add;
  input [MOD_W-1:0] left;
  input [MOD_W-1:0] right;
  input [MOD_W-1:0] base;
  reg [MOD_W:0] sum;
  reg [MOD_W-1:0] wrapped;
  begin
    sum = {1'b0, left} + {1'b0, right};
    wrapped = sum[MOD_W-1:0] - base;
    mod_add = (sum >= {1'b0, base}) ? wrapped : sum[MOD_W-1:0];
  end
endfunction

function [MOD_W-1:0] mod_neg;
  input [MOD_W-1:0] value;
  input [MOD_W-1:0] base;
  begin
    mod_neg = (value == {MOD_W{1'b0}}) ? {MOD_W{1'b0}} : (base - value);
  end
endfunction
