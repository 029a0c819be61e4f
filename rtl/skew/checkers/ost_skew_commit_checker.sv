module ost_skew_commit_checker #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned GEN_W = ost_skew_pkg::GEN_W,
    parameter int unsigned SET_W = 3 * SLOTS * ost_skew_pkg::PARAM_W,
    parameter int unsigned LATENCY = ost_skew_pkg::LATENCY,
    parameter int unsigned COMMIT_FENCE = ost_skew_pkg::COMMIT_FENCE
) (
    input logic clk,
    input logic rst_n,

    input logic armed,
    input logic policy_boundary,
    input logic timeout_expired,
    input logic [GEN_W-1:0] generation,
    input logic [SET_W-1:0] live,
    input logic select,
    input logic select_by_timeout,

    input logic word_valid,
    input logic multiply_valid,
    input logic [GEN_W-1:0] multiply_generation,
    input logic [SET_W-1:0] used,

    input logic out_valid,
    input logic out_marker,
    input logic [GEN_W-1:0] out_generation
);

  localparam int unsigned SINCE_W = 4;

  logic [SET_W-1:0] replaced_q;
  logic [GEN_W-1:0] last_generation_q;
  logic [SINCE_W-1:0] since_select_q;
  logic [LATENCY-1:1] select_line_q;
  logic [LATENCY-1:1][GEN_W-1:0] generation_line_q;
  logic armed_q;
  logic fresh_q;
  logic fenced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replaced_q <= '0;
      last_generation_q <= '0;
      since_select_q <= '1;
      select_line_q <= '0;
      armed_q <= 1'b0;
      fresh_q <= 1'b0;
    end else begin
      if (select) begin
        replaced_q <= live;
        since_select_q <= SINCE_W'(1);
      end else if (!(&since_select_q)) begin
        since_select_q <= since_select_q + SINCE_W'(1);
      end
      if (out_valid) begin
        last_generation_q <= out_generation;
      end
      select_line_q <= {select_line_q[LATENCY-2:1], select};
      armed_q <= armed;
      if (select) begin
        fresh_q <= 1'b0;
      end else if (armed && !armed_q) begin
        fresh_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    generation_line_q <= {generation_line_q[LATENCY-2:1], generation};
  end

  // a word in the input register was presented the cycle before
  assign fenced = since_select_q >= SINCE_W'(2) && since_select_q <= SINCE_W'(COMMIT_FENCE + 1);

  // every word meets the set of its generation at the multiplies
  set_of_generation :
  assert property (@(posedge clk) disable iff (!rst_n) multiply_valid |->
      (multiply_generation == generation && used == live) ||
      (multiply_generation == generation - GEN_W'(1) && used == replaced_q));

  // the output generation steps exactly at a marked word
  marker_opens_generation :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      out_generation == last_generation_q + GEN_W'(out_marker));

  // a selection reaches the output marked, with the next generation, and needs an arming of its own
  selection_reaches_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && out_marker) == select_line_q[LATENCY-1]);

  marked_generation :
  assert property (@(posedge clk) disable iff (!rst_n) select_line_q[LATENCY-1] |->
      out_generation == generation_line_q[LATENCY-1] + GEN_W'(1));

  selected_once :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> fresh_q || (armed && !armed_q));

  // the first candidate outside the fence is taken at once, or once the timeout is due
  candidate_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && word_valid && !fenced && (!policy_boundary || timeout_expired) |-> select);

  never_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> !fenced);

  timeout_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) select_by_timeout |-> timeout_expired);

endmodule

bind ost_skew_fir ost_skew_commit_checker #(
    .SLOTS(SLOTS),
    .GEN_W(ost_skew_pkg::GEN_W)
) u_commit_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .armed              (commit.armed),
    .policy_boundary    (commit.policy_boundary),
    .timeout_expired    (commit.timeout_expired),
    .generation         (commit.generation),
    .live               ({commit.live_bw, commit.live_delay, commit.live_gain}),
    .select             (commit.select && commit.armed),
    .select_by_timeout  (commit.select_by_timeout),
    .word_valid         (valid[1]),
    .multiply_valid     (valid[TERM_STAGE]),
    .multiply_generation(generation[TERM_STAGE]),
    .used               ({bw, delay, gain}),
    .out_valid          (m_axis_tvalid),
    .out_marker         (marker[LATENCY]),
    .out_generation     (generation[LATENCY])
);
