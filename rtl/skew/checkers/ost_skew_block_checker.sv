module ost_skew_block_checker
  import ost_skew_pkg::UPDATE_LATENCY, ost_skew_pkg::block_code_e, ost_skew_pkg::CODE_DISCARDED;
(
    input logic clk,
    input logic rst_n,

    input logic block_running,
    input logic block_ending,
    input logic armed,
    input logic load,
    input logic working,
    input logic stop_cause,

    input logic result_valid,
    input block_code_e result_code,
    input logic update_busy
);

  localparam int unsigned AGE_W = $clog2(UPDATE_LATENCY + 1);

  logic running_q;
  logic armed_q;
  logic dirty_q;
  logic owed_q;
  logic [AGE_W-1:0] age_q;

  // A block is dirty once a commit is armed after its primer. The cycle of its primer holds no
  // armed commit, or it would not have started.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      armed_q <= 1'b0;
      dirty_q <= 1'b0;
    end else begin
      running_q <= block_running;
      armed_q <= armed;
      if (block_running && !running_q) begin
        dirty_q <= armed;
      end else if (armed) begin
        dirty_q <= 1'b1;
      end
    end
  end

  // a whole block owes a result from the cycle after its last word on the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
      age_q  <= '0;
    end else if (block_ending) begin
      owed_q <= !result_valid;
      age_q  <= AGE_W'(1);
    end else begin
      if (result_valid) begin
        owed_q <= 1'b0;
      end
      if (owed_q && age_q != '1) begin
        age_q <= age_q + AGE_W'(1);
      end
    end
  end

  // no block or update overlaps a commit
  used_block_clean :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !dirty_q && !armed);

  no_start_while_armed :
  assert property (@(posedge clk) disable iff (!rst_n) block_ending |-> !armed && !armed_q);

  no_update_while_armed :
  assert property (@(posedge clk) disable iff (!rst_n) working |-> !armed_q);

  no_block_during_update :
  assert property (@(posedge clk) disable iff (!rst_n) block_running && !running_q |-> $past(
      !working && !block_ending
  ));

  // the result comes when due, or DISCARDED a cycle later after a cause in that cycle
  result_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) owed_q |->
      age_q <= AGE_W'(UPDATE_LATENCY) && update_busy);

  result_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_q && age_q == AGE_W'(UPDATE_LATENCY - 1) && !stop_cause |-> result_valid);

  discarded_after_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      owed_q && age_q == AGE_W'(UPDATE_LATENCY) |-> result_valid && result_code == CODE_DISCARDED);

  checked_result_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (result_valid && result_code != CODE_DISCARDED) || load |->
      owed_q && age_q == AGE_W'(UPDATE_LATENCY - 1));

endmodule

bind ost_skew_update ost_skew_block_checker u_block_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .block_running(block.running),
    .block_ending (block.ending),
    .armed        (update.armed),
    .load         (update.load),
    .working      (working),
    .stop_cause   (stopped || host_hit),
    .result_valid (ctrl.result_valid),
    .result_code  (ctrl.result_code),
    .update_busy  (ctrl.update_busy)
);
