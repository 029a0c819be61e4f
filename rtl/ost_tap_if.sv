interface ost_tap_if #(
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) ();
  logic valid;
  logic in_record;
  logic [CODE_W-1:0] target_code;
  logic target_overrange;
  logic [CODE_W-1:0] reference_code;

  modport source(output valid, in_record, target_code, target_overrange, reference_code);
  modport sink(input valid, in_record, target_code, target_overrange, reference_code);
endinterface
