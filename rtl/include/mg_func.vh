// Constant functions for parameter arithmetic

// These are called only in parameter expressions, so they never run in
// simulation. Their coverage is switched off here and not in coverage.vlt,
// because Verilator applies the file rules of a .vlt only to the first unit
// that includes this file.
/* verilator coverage_off */

function integer mg_clog2;
  input integer value;
  integer shifted;
  begin
    shifted  = value - 1;
    mg_clog2 = 0;
    while (shifted > 0) begin
      shifted  = shifted >> 1;
      mg_clog2 = mg_clog2 + 1;
    end
  end
endfunction

// SECDED check bits for a data width: Hamming bits plus overall parity
function integer mg_secded_checks;
  input integer data_width;
  integer hamming;
  begin
    hamming = 1;
    while ((1 << hamming) < data_width + hamming + 1) hamming = hamming + 1;
    mg_secded_checks = hamming + 1;
  end
endfunction
/* verilator coverage_on */
