module ost_skew_stats_cover (
    input logic clk,
    input logic rst_n,
    input logic running,
    input logic word_valid,
    input logic adapt,
    input logic bypass,
    input logic bypass_now,
    input logic restart,
    input logic restart_now
);

  // Bypass cuts a running block, so bypass turned off in a block means turned off under a
  // stream with adaptation on, where the cut block starts again.
  bypass_on_mid_block: cover property (@(posedge clk) rst_n && running && !bypass && bypass_now);
  bypass_off_mid_block: cover property (@(posedge clk)
      rst_n && word_valid && adapt && bypass && !bypass_now);
  restart_mid_block: cover property (@(posedge clk) rst_n && running && !restart && restart_now);

endmodule

bind ost_skew_stats ost_skew_stats_cover u_stats_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .running    (running_q),
    .word_valid (word_valid_q),
    .adapt      (adapt_q),
    .bypass     (bypass_q),
    .bypass_now (ctrl.bypass),
    .restart    (restart_q),
    .restart_now(ctrl.restart)
);
