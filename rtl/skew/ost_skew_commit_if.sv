interface ost_skew_commit_if #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) ();
  import ost_skew_pkg::*;

  // armed commit, from the parameter sets
  logic armed;
  logic policy_boundary;
  logic timeout_expired;
  logic [GEN_W-1:0] generation;

  // set in force, loaded by the correction path when the commit word reaches its multiplies
  logic signed [SLOTS-1:0][PARAM_W-1:0] live_gain;
  logic signed [SLOTS-1:0][PARAM_W-1:0] live_delay;
  logic signed [SLOTS-1:0][PARAM_W-1:0] live_bw;

  // selection cycle, from the correction path
  logic select;
  logic select_by_timeout;
  logic [INDEX_W-1:0] select_index;

  modport params(
      output armed, policy_boundary, timeout_expired, generation, live_gain, live_delay, live_bw,
      input select, select_by_timeout, select_index
  );
  modport fir(
      input armed, policy_boundary, timeout_expired, generation, live_gain, live_delay, live_bw,
      output select, select_by_timeout, select_index
  );
  modport stats(input armed, generation);
  modport monitor(
      input armed, policy_boundary, timeout_expired, generation, live_gain, live_delay, live_bw,
      input select, select_by_timeout, select_index
  );
endinterface
