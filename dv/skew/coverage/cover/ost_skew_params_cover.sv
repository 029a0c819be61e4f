module ost_skew_params_cover (
    input logic clk,
    input logic rst_n,
    input logic select,
    input logic select_by_timeout,
    input logic revert,
    input logic policy_boundary,
    input logic timeout_enable,
    input logic cancel,
    input logic restart_disarm
);

  logic selected;

  assign selected = rst_n && select;

  // commit policies
  commit_immediate: cover property (@(posedge clk) selected && !policy_boundary);
  commit_boundary_pulse: cover property (@(posedge clk)
      selected && policy_boundary && !timeout_enable);
  commit_boundary_pulse_in_timeout: cover property (@(posedge clk)
      selected && policy_boundary && timeout_enable && !select_by_timeout);
  commit_boundary_timeout: cover property (@(posedge clk)
      selected && policy_boundary && select_by_timeout);

  // revert and cancel
  revert_committed: cover property (@(posedge clk) selected && revert);
  commit_cancelled: cover property (@(posedge clk) rst_n && cancel);
  commit_restart_disarmed: cover property (@(posedge clk) rst_n && restart_disarm);

endmodule

bind ost_skew_params ost_skew_params_cover u_params_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .select           (select),
    .select_by_timeout(commit.select_by_timeout),
    .revert           (revert_q),
    .policy_boundary  (policy_boundary_q),
    .timeout_enable   (timeout_enable_q),
    .cancel           (cancel),
    .restart_disarm   (restart_disarm)
);
