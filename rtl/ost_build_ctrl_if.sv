interface ost_build_ctrl_if #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) ();
  localparam int unsigned TABLE_W = $clog2(LANES + 1);

  logic start;
  // absolute mode: entries from levels, and the curve pass
  ost_pkg::cal_mode_e mode;
  logic curve_start;
  logic cal_reset;
  logic curve_clear;
  // the target's current table, read for the carried-over entries
  logic [TABLE_W-1:0] current_table;
  logic [CODE_W-1:0] span_low;
  logic [CODE_W-1:0] span_high;

  logic done;
  ost_pkg::result_e result;
  logic curve_done;
  logic busy;
  logic curve_valid;

  modport seq(
      output start, mode, curve_start, cal_reset, curve_clear, current_table, span_low, span_high,
      input done, result, curve_done, busy, curve_valid
  );
  modport build(
      input start, mode, curve_start, cal_reset, curve_clear, current_table, span_low, span_high,
      output done, result, curve_done, busy, curve_valid
  );
endinterface
