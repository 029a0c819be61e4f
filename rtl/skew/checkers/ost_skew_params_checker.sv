module ost_skew_params_checker #(
    parameter int unsigned SET_W = 768,
    parameter int unsigned GEN_W = 16,
    parameter int unsigned TIMEOUT_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic select,
    input logic armed,
    input logic revert,
    input logic arm,
    input logic host_arm,
    input logic update_load,
    input logic update_arm,
    input logic update_refused,
    input logic update_host_arm,
    input logic restart,
    input logic commit_command,
    input logic revert_command,
    input logic cancel_command,
    input logic host_write,
    input logic write_allowed,
    input logic policy_boundary,
    input logic [TIMEOUT_W-1:0] boundary_timeout,
    input logic timeout_expired,
    input logic [GEN_W-1:0] generation,
    input logic [SET_W-1:0] live,
    input logic [SET_W-1:0] pending,
    input logic [SET_W-1:0] previous
);

  // arming cycle, sampled timeout and cycles since the arming cycle
  logic [TIMEOUT_W:0] since_arm_q;
  logic [TIMEOUT_W-1:0] timeout_q;
  logic timeout_on_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_arm_q  <= '0;
      timeout_q    <= '0;
      timeout_on_q <= 1'b0;
    end else if (arm) begin
      since_arm_q  <= (TIMEOUT_W + 1)'(1);
      timeout_q    <= boundary_timeout;
      timeout_on_q <= policy_boundary && boundary_timeout != '0;
    end else if (!(&since_arm_q)) begin
      since_arm_q <= since_arm_q + 1'b1;
    end
  end

  // commits
  arm_only_when_disarmed :
  assert property (@(posedge clk) disable iff (!rst_n) arm |-> !armed);

  select_only_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> armed);

  select_disarms :
  assert property (@(posedge clk) disable iff (!rst_n) select |=> !armed);

  generation_steps_at_select :
  assert property (@(posedge clk) disable iff (!rst_n) select |=> generation == $past(
      generation
  ) + 1'b1);

  generation_holds :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      select
  ) |-> $stable(
      generation
  ));

  // A candidate presented in cycle c is selected in cycle c + 1, so the flag must be high exactly
  // from cycle a + T + 1 for the first candidate of cycle a + T or later to be taken.
  timeout_exact :
  assert property (@(posedge clk) disable iff (!rst_n) armed |->
      timeout_expired == (timeout_on_q && since_arm_q > (TIMEOUT_W + 1)'(timeout_q)));

  timeout_only_when_armed :
  assert property (@(posedge clk) disable iff (!rst_n) !armed |-> !timeout_expired);

  // sets
  live_changes_at_select :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && ($changed(
      live
  ) || $changed(
      previous
  )) |-> $past(
      select
  ));

  pending_changes_at_load_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      pending
  ) |-> $past(
      update_arm || (host_write && write_allowed)
  ));

  write_allowed_only_disarmed :
  assert property (@(posedge clk) disable iff (!rst_n) write_allowed |-> !armed && !update_load);

  // update handshake
  load_only_when_disarmed :
  assert property (@(posedge clk) disable iff (!rst_n) update_load |-> !armed);

  load_refused_by_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_load && host_arm |-> update_refused && !update_arm);

  load_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_load && !armed && !host_arm && !restart |-> update_arm && !update_refused);

  // the update sees every host COMMIT or REVERT in its arming cycle
  host_arm_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_host_arm == ((commit_command || revert_command) && !armed));

  host_arm_arms :
  assert property (@(posedge clk) disable iff (!rst_n) update_host_arm |=> armed);

  select_commits_set :
  assert property (@(posedge clk) disable iff (!rst_n) select |=> live == $past(
      revert ? previous : pending
  ) && previous == $past(
      live
  ));

  // cancel and restart never undo a selection
  selection_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      select && (cancel_command || restart) |=> !armed && generation == $past(
      generation
  ) + 1'b1);

  cancel_disarms :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel_command && armed && !select |=> !armed);

endmodule

bind ost_skew_params ost_skew_params_checker #(
    .SET_W($bits(live_q)),
    .GEN_W(ost_skew_pkg::GEN_W),
    .TIMEOUT_W(TIMEOUT_W)
) u_params_checker (
    .clk(clk),
    .rst_n(rst_n),
    .select(select),
    .armed(armed_q),
    .revert(revert_q),
    .arm(arm),
    .host_arm(host_arm),
    .update_load(update.load),
    .update_arm(update_arm),
    .update_refused(update.refused),
    .update_host_arm(update.host_arm),
    .restart(ctrl.restart),
    .commit_command(host.cmd_commit),
    .revert_command(host.cmd_revert),
    .cancel_command(host.cmd_cancel),
    .host_write(host.write),
    .write_allowed(host.write_allowed),
    .policy_boundary(host.policy_boundary),
    .boundary_timeout(host.boundary_timeout),
    .timeout_expired(commit.timeout_expired),
    .generation(commit.generation),
    .live(live_q),
    .pending(pending_q),
    .previous(previous_q)
);
