interface ost_solve_ctrl_if #(
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) ();
  // statistics pass, then matching once the spare is claimed
  logic stats_start;
  logic match_start;
  // absolute mode: reference levels for the common curve
  logic curve_start;
  logic cal_reset;
  ost_pkg::cal_mode_e mode;
  logic [ost_pkg::COUNT_W-1:0] accepted;
  logic [ost_pkg::COUNT_W-1:0] overrange;

  logic stats_done;
  ost_pkg::result_e stats_result;
  logic [CODE_W-1:0] span_low;
  logic [CODE_W-1:0] span_high;
  logic match_done;
  logic curve_done;
  logic busy;

  modport seq(
      output stats_start, match_start, curve_start, cal_reset, mode, accepted, overrange,
      input stats_done, stats_result, span_low, span_high, match_done, curve_done, busy
  );
  modport solver(
      input stats_start, match_start, curve_start, cal_reset, mode, accepted, overrange,
      output stats_done, stats_result, span_low, span_high, match_done, curve_done, busy
  );
endinterface
