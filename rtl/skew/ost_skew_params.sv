module ost_skew_params #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) (
    input logic clk,
    input logic rst_n,
    ost_skew_commit_if.params commit,
    ost_skew_update_if.params update,
    ost_skew_host_if.params host,
    ost_skew_ctrl_if.params ctrl
);

  import ost_skew_pkg::*;

  typedef logic [PARAM_KINDS-1:0][SLOTS-1:0][PARAM_W-1:0] param_set_t;

  localparam int unsigned TIMEOUT_W = 32;

  // sets
  param_set_t live_q;
  param_set_t pending_q;
  param_set_t previous_q;
  param_set_t update_set;
  logic [GEN_W-1:0] generation_q;
  logic [INDEX_W-1:0] commit_index_q;

  // armed commit
  logic armed_q;
  logic revert_q;
  logic policy_boundary_q;
  logic timeout_enable_q;
  logic [TIMEOUT_W-1:0] timeout_left_q;
  logic timeout_expired_q;

  // requests of this cycle
  logic select;
  logic host_arm;
  logic update_arm;
  logic arm;
  logic cancel;
  logic restart_disarm;
  logic host_write;

  assign update_set = {update.bw, update.delay, update.gain};

  // A selected commit completes whatever else arrives in its selection cycle, so cancel and
  // restart only disarm a commit that is not being selected.
  assign select = commit.select && armed_q;
  assign host_arm = (host.cmd_commit || host.cmd_revert) && !armed_q;
  assign update_arm = update.load && !armed_q && !host_arm && !ctrl.restart;
  assign arm = host_arm || update_arm;
  assign cancel = host.cmd_cancel && armed_q && !select;
  assign restart_disarm = ctrl.restart && armed_q && !select;

  // host load of one pending entry
  assign host.write_allowed = !ctrl.adapt && !armed_q && !ctrl.update_busy && !update.load;
  assign host_write = host.write && host.write_allowed;

  // arming and disarming
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      revert_q <= 1'b0;
      policy_boundary_q <= 1'b0;
      timeout_enable_q <= 1'b0;
    end else if (select || cancel || restart_disarm) begin
      armed_q  <= 1'b0;
      revert_q <= 1'b0;
    end else if (arm) begin
      armed_q <= 1'b1;
      revert_q <= host.cmd_revert;
      policy_boundary_q <= host.policy_boundary;
      timeout_enable_q <= host.policy_boundary && host.boundary_timeout != '0;
    end
  end

  // boundary timeout
  // The count starts at T in the cycle after the arming cycle a and the flag rises once it has
  // reached zero, so the flag is high from cycle a + T + 1 on. The correction path selects in
  // cycle c + 1 a candidate presented in cycle c, so the first candidate presented in cycle
  // a + T or later is taken.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timeout_left_q <= '0;
      timeout_expired_q <= 1'b0;
    end else if (arm) begin
      timeout_left_q <= host.boundary_timeout;
      timeout_expired_q <= 1'b0;
    end else if (!armed_q || select || cancel || restart_disarm) begin
      timeout_left_q <= '0;
      timeout_expired_q <= 1'b0;
    end else begin
      if (timeout_left_q != '0) begin
        timeout_left_q <= timeout_left_q - 1'b1;
      end
      timeout_expired_q <= timeout_enable_q && timeout_left_q[TIMEOUT_W-1:1] == '0;
    end
  end

  // live and previous sets, generation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
      previous_q <= '0;
      generation_q <= '0;
      commit_index_q <= '0;
    end else if (select) begin
      previous_q <= live_q;
      live_q <= revert_q ? previous_q : pending_q;
      generation_q <= generation_q + 1'b1;
      commit_index_q <= commit.select_index;
    end
  end

  // pending set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (update_arm) begin
      pending_q <= update_set;
    end else if (host_write && 32'(host.write_kind) < PARAM_KINDS) begin
      pending_q[host.write_kind][host.write_slot] <= host.write_data;
    end
  end

  // command results
  always_comb begin
    host.cmd_refused = 1'b0;
    host.cmd_code = CMD_OK;
    if ((host.cmd_commit || host.cmd_revert) && armed_q) begin
      host.cmd_refused = 1'b1;
      host.cmd_code = CMD_ARMED;
    end else if (host.cmd_cancel && !cancel) begin
      host.cmd_refused = 1'b1;
      host.cmd_code = CMD_NOT_ARMED;
    end
  end

  // a load that a host command or a restart keeps from arming
  assign update.refused = update.load && !update_arm;
  assign update.armed = armed_q;
  assign update.host_arm = host_arm;
  assign update.live_gain = live_q[PARAM_GAIN];
  assign update.live_delay = live_q[PARAM_DELAY];
  assign update.live_bw = live_q[PARAM_BW];

  // correction path
  assign commit.armed = armed_q;
  assign commit.policy_boundary = policy_boundary_q;
  assign commit.timeout_expired = timeout_expired_q;
  assign commit.generation = generation_q;
  assign commit.live_gain = live_q[PARAM_GAIN];
  assign commit.live_delay = live_q[PARAM_DELAY];
  assign commit.live_bw = live_q[PARAM_BW];

  // host view
  assign host.live_gain = live_q[PARAM_GAIN];
  assign host.live_delay = live_q[PARAM_DELAY];
  assign host.live_bw = live_q[PARAM_BW];
  assign host.pending_gain = pending_q[PARAM_GAIN];
  assign host.pending_delay = pending_q[PARAM_DELAY];
  assign host.pending_bw = pending_q[PARAM_BW];
  assign host.previous_gain = previous_q[PARAM_GAIN];
  assign host.previous_delay = previous_q[PARAM_DELAY];
  assign host.previous_bw = previous_q[PARAM_BW];
  assign host.armed = armed_q;
  assign host.generation = generation_q;
  assign host.commit_index = commit_index_q;
  assign host.commit_event = select;
  assign host.timeout_event = select && commit.select_by_timeout;

endmodule
