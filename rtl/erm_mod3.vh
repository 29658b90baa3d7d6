// Modulo-3 arithmetic on residues 0, 1 and 2

function [1:0] erm_mod3_add;
  input [1:0] lhs;
  input [1:0] rhs;
  reg [2:0] sum;
  begin
    sum = {1'b0, lhs} + {1'b0, rhs};
    erm_mod3_add = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
  end
endfunction

// Residue of lhs - rhs
function [1:0] erm_mod3_sub;
  input [1:0] lhs;
  input [1:0] rhs;
  begin
    erm_mod3_sub = erm_mod3_add(lhs, (rhs == 2'd0) ? 2'd0 : 2'd3 - rhs);
  end
endfunction

function [1:0] erm_mod3_mul;
  input [1:0] lhs;
  input [1:0] rhs;
  begin
    if (lhs == 2'd0 || rhs == 2'd0) erm_mod3_mul = 2'd0;
    else if (lhs == rhs) erm_mod3_mul = 2'd1;
    else erm_mod3_mul = 2'd2;
  end
endfunction

// Residue of 2^k, which alternates 1 and 2
function [1:0] erm_mod3_pow2;
  input odd_k;
  begin
    erm_mod3_pow2 = odd_k ? 2'd2 : 2'd1;
  end
endfunction
