// Carry-save helpers for a module that defines SUM_W. The carry out of the top bit is dropped,
// so a sum built from them is exact modulo 2^SUM_W.
function [SUM_W-1:0] csa_sum;
  input [SUM_W-1:0] x;
  input [SUM_W-1:0] y;
  input [SUM_W-1:0] z;
  begin
    csa_sum = x ^ y ^ z;
  end
endfunction

/* verilator lint_off UNUSEDSIGNAL */
function [SUM_W-1:0] csa_carry;
  input [SUM_W-1:0] x;
  input [SUM_W-1:0] y;
  input [SUM_W-1:0] z;
  begin
    csa_carry = {
      (x[SUM_W-2:0] & y[SUM_W-2:0]) | (x[SUM_W-2:0] & z[SUM_W-2:0]) | (y[SUM_W-2:0] & z[SUM_W-2:0]),
      1'b0
    };
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */
