interface ost_skew_update_if #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) ();
  import ost_skew_pkg::*;

  // a new set from the update, written to the pending set and armed in the same cycle
  logic load;
  logic signed [SLOTS-1:0][PARAM_W-1:0] gain;
  logic signed [SLOTS-1:0][PARAM_W-1:0] delay;
  logic signed [SLOTS-1:0][PARAM_W-1:0] bw;

  // a commit armed by anyone, a host COMMIT or REVERT arming in this cycle, and a load not taken
  // because a host command arms in its cycle; the update in progress is then abandoned
  logic armed;
  logic host_arm;
  logic refused;

  // the set in force, which the steps are added to
  logic signed [SLOTS-1:0][PARAM_W-1:0] live_gain;
  logic signed [SLOTS-1:0][PARAM_W-1:0] live_delay;
  logic signed [SLOTS-1:0][PARAM_W-1:0] live_bw;

  modport update(
      output load, gain, delay, bw,
      input armed, host_arm, refused, live_gain, live_delay, live_bw
  );
  modport params(
      input load, gain, delay, bw,
      output armed, host_arm, refused, live_gain, live_delay, live_bw
  );
  modport monitor(
      input load, gain, delay, bw, armed, host_arm, refused, live_gain, live_delay, live_bw
  );
endinterface
