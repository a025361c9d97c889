// ============================================================================
// nvu_gf_func.vh : GF(2^6) arithmetic functions
// ============================================================================
// Included inside module bodies after nvu_code_defs.vh.

// Product modulo x^6 + x + 1
function automatic [5:0] gf_mul;
  input [5:0] a;
  input [5:0] b;
  reg [10:0] prod;
  integer i;
  begin
    prod = 11'd0;
    for (i = 0; i < 6; i = i + 1) begin
      if (b[i]) prod = prod ^ ({5'd0, a} << i);
    end
    for (i = 10; i >= 6; i = i - 1) begin
      if (prod[i]) prod = prod ^ ({4'd0, NVU_GF_POLY} << (i - 6));
    end
    gf_mul = prod[5:0];
  end
endfunction
