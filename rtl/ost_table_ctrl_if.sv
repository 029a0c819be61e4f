interface ost_table_ctrl_if #(
    parameter int unsigned LANES = ost_pkg::LANES
) ();
  localparam int unsigned LANE_W = $clog2(LANES);

  // one operation a cycle, answered in the same cycle
  ost_pkg::table_op_e op;
  logic [LANE_W-1:0] op_lane;
  ost_pkg::commit_policy_e op_policy;
  logic op_accept;
  logic op_refuse;

  logic cal_reset;

  ost_pkg::spare_state_e spare_state;
  ost_pkg::spare_source_e spare_source;
  logic [LANE_W-1:0] spare_lane;
  logic armed;
  logic init_busy;
  // pulses
  logic commit_done;
  logic [LANE_W-1:0] commit_lane;
  logic commit_timeout;
  logic host_write;
  logic [ost_pkg::INDEX_W-1:0] commit_index;

  modport seq(
      output op, op_lane, op_policy, cal_reset,
      input op_accept, op_refuse, spare_state, spare_source, spare_lane, armed, init_busy,
      commit_done, commit_lane, commit_timeout, host_write, commit_index
  );
  modport tables(
      input op, op_lane, op_policy, cal_reset,
      output op_accept, op_refuse, spare_state, spare_source, spare_lane, armed, init_busy,
      commit_done, commit_lane, commit_timeout, host_write, commit_index
  );
  modport monitor(
      input spare_state, spare_source, spare_lane, armed, init_busy, commit_done, commit_timeout,
      commit_index
  );
endinterface
