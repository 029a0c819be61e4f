interface ost_skew_host_if #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) ();
  import ost_skew_pkg::*;

  // the three sets, for the windows
  logic signed [SLOTS-1:0][PARAM_W-1:0] live_gain;
  logic signed [SLOTS-1:0][PARAM_W-1:0] live_delay;
  logic signed [SLOTS-1:0][PARAM_W-1:0] live_bw;
  logic signed [SLOTS-1:0][PARAM_W-1:0] pending_gain;
  logic signed [SLOTS-1:0][PARAM_W-1:0] pending_delay;
  logic signed [SLOTS-1:0][PARAM_W-1:0] pending_bw;
  logic signed [SLOTS-1:0][PARAM_W-1:0] previous_gain;
  logic signed [SLOTS-1:0][PARAM_W-1:0] previous_delay;
  logic signed [SLOTS-1:0][PARAM_W-1:0] previous_bw;

  // host write of one pending entry, refused while adaptation runs, an update works or a commit
  // is armed
  logic write;
  logic [$clog2(SLOTS)-1:0] write_slot;
  param_kind_e write_kind;
  logic [PARAM_W-1:0] write_data;
  logic write_allowed;

  // commands, in the command cycle
  logic cmd_commit;
  logic cmd_revert;
  logic cmd_cancel;
  logic policy_boundary;
  logic [31:0] boundary_timeout;
  logic cmd_refused;
  cmd_code_e cmd_code;

  // state and events
  logic armed;
  logic [GEN_W-1:0] generation;
  logic [INDEX_W-1:0] commit_index;
  logic commit_event;
  logic timeout_event;

  modport regs(
      input live_gain, live_delay, live_bw, pending_gain, pending_delay, pending_bw,
      input previous_gain, previous_delay, previous_bw,
      output write, write_slot, write_kind, write_data, input write_allowed,
      output cmd_commit, cmd_revert, cmd_cancel, policy_boundary, boundary_timeout,
      input cmd_refused, cmd_code,
      input armed, generation, commit_index, commit_event, timeout_event
  );
  modport params(
      output live_gain, live_delay, live_bw, pending_gain, pending_delay, pending_bw,
      output previous_gain, previous_delay, previous_bw,
      input write, write_slot, write_kind, write_data, output write_allowed,
      input cmd_commit, cmd_revert, cmd_cancel, policy_boundary, boundary_timeout,
      output cmd_refused, cmd_code,
      output armed, generation, commit_index, commit_event, timeout_event
  );
endinterface
