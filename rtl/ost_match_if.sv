interface ost_match_if #(
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) ();
  logic valid;
  logic ready;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] reference_bin;
  logic [ost_pkg::FRACTION_W-1:0] fraction;
  // absolute mode: transition level Lf of code, units of 2^-10 LSB
  logic [ost_pkg::LEVEL_W-1:0] level;
  logic last;

  modport solver(output valid, code, reference_bin, fraction, level, last, input ready);
  modport build(input valid, code, reference_bin, fraction, level, last, output ready);
endinterface
