module ost_skew_update_checker
  import ost_skew_pkg::PARAM_W, ost_skew_pkg::UPDATE_LATENCY, ost_skew_pkg::block_code_e;
  import ost_skew_pkg::CODE_UPDATED, ost_skew_pkg::CODE_NARROWBAND, ost_skew_pkg::CODE_DISCARDED;
#(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) (
    input logic clk,
    input logic rst_n,

    input logic block_ending,
    input logic block_done,
    input logic block_cut,
    input logic restart,
    input logic adapt,
    input logic bypass,
    input logic armed,
    input logic host_arm,
    input logic refused,

    input logic result_valid,
    input block_code_e result_code,
    input logic update_busy,
    input logic load,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] gain,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] delay,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] bw,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_gain,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_delay,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_bw,
    input logic [PARAM_W-1:0] clamp_gain,
    input logic [PARAM_W-1:0] clamp_delay,
    input logic [PARAM_W-1:0] clamp_bw,

    input logic result_cycle,
    input logic engine_ready,
    input logic engine_clamped
);

  localparam int unsigned RESULT_DELAY = UPDATE_LATENCY - 1;
  localparam int unsigned BUSY_W = $clog2(RESULT_DELAY + 3);
  // rounding the mean leaves less than one LSB a slot
  localparam int unsigned SUM_W = 32;
  localparam logic signed [SUM_W-1:0] SPAN = SUM_W'(SLOTS);

  logic owed;
  logic due;
  logic abandoned;
  logic [BUSY_W-1:0] since_end;
  logic [BUSY_W-1:0] busy_run;
  logic in_clamp;
  logic zero_mean;
  logic used_code;

  // a whole block owes one result from the cycle after its last word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= 1'b0;
    end else if (block_ending && !result_valid) begin
      owed <= 1'b1;
    end else if (result_valid) begin
      owed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_end <= '0;
    end else if (block_ending) begin
      since_end <= BUSY_W'(1);
    end else if (since_end != '1) begin
      since_end <= since_end + BUSY_W'(1);
    end
  end

  // abandoned until the next block end
  always_ff @(posedge clk) begin
    if (!rst_n || block_ending) begin
      abandoned <= 1'b0;
    end else if ((owed && (armed || host_arm || restart || !adapt || bypass))
        || (load && refused)) begin
      abandoned <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !update_busy) begin
      busy_run <= '0;
    end else if (busy_run != '1) begin
      busy_run <= busy_run + BUSY_W'(1);
    end
  end

  function automatic logic in_limit(logic signed [PARAM_W-1:0] value, logic [PARAM_W-1:0] limit);
    logic signed [PARAM_W:0] wide;
    wide = (PARAM_W + 1)'(value);
    return (wide <= $signed({1'b0, limit})) && (wide >= -$signed({1'b0, limit}));
  endfunction

  // new set within the clamps, and centred where nothing was clamped
  always_comb begin
    logic signed [SUM_W-1:0] sum_gain;
    logic signed [SUM_W-1:0] sum_delay;
    logic signed [SUM_W-1:0] sum_bw;
    in_clamp = 1'b1;
    sum_gain = '0;
    sum_delay = '0;
    sum_bw = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic gain_in;
      logic delay_in;
      logic bw_in;
      gain_in  = in_limit($signed(gain[slot]), clamp_gain);
      delay_in = in_limit($signed(delay[slot]), clamp_delay);
      bw_in    = in_limit($signed(bw[slot]), clamp_bw);
      if (!gain_in || !delay_in || !bw_in) begin
        in_clamp = 1'b0;
      end
      sum_gain += SUM_W'($signed(gain[slot])) - SUM_W'($signed(live_gain[slot]));
      sum_delay += SUM_W'($signed(delay[slot])) - SUM_W'($signed(live_delay[slot]));
      sum_bw += SUM_W'($signed(bw[slot])) - SUM_W'($signed(live_bw[slot]));
    end
    zero_mean = (sum_gain < SPAN) && (sum_gain > -SPAN) && (sum_delay < SPAN)
        && (sum_delay > -SPAN) && (sum_bw < SPAN) && (sum_bw > -SPAN);
  end

  assign used_code = (result_code == CODE_UPDATED) || (result_code == CODE_NARROWBAND);
  assign due = owed && since_end == BUSY_W'(RESULT_DELAY);

  // one result per block end
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |->
      owed || block_ending || (block_done && block_cut));
  assert property (@(posedge clk) disable iff (!rst_n) block_ending |-> !owed && !block_done);
  assert property (@(posedge clk) disable iff (!rst_n) block_done && block_cut |-> !owed);
  assert property (@(posedge clk) disable iff (!rst_n) block_done && block_cut |->
      result_valid && result_code == CODE_DISCARDED);
  assert property (@(posedge clk) disable iff (!rst_n)
      owed |-> busy_run <= BUSY_W'(RESULT_DELAY + 1));

  // a used or held block's result and a load come exactly at the end of the latency
  assert property (@(posedge clk) disable iff (!rst_n) result_valid
      && result_code != CODE_DISCARDED |-> owed && since_end == BUSY_W'(RESULT_DELAY));
  assert property (@(posedge clk) disable iff (!rst_n)
      load |-> owed && since_end == BUSY_W'(RESULT_DELAY));

  // a host COMMIT or REVERT arming in the result cycle abandons a used and a held block alike
  assert property (@(posedge clk) disable iff (!rst_n) due && !abandoned && host_arm |->
      !result_valid ##1 result_valid && result_code == CODE_DISCARDED);

  // loads
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !armed);
  assert property (@(posedge clk) disable iff (!rst_n) load && !refused |->
      result_valid && used_code);
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && used_code |-> load);
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !abandoned);
  assert property (@(posedge clk) disable iff (!rst_n) load |-> in_clamp);
  assert property (@(posedge clk) disable iff (!rst_n) load && !engine_clamped |-> zero_mean);

  // busy and the engine's budget
  assert property (@(posedge clk) disable iff (!rst_n) owed |-> update_busy);
  assert property (@(posedge clk) disable iff (!rst_n) busy_run <= BUSY_W'(RESULT_DELAY + 2));
  assert property (@(posedge clk) disable iff (!rst_n) result_cycle |-> engine_ready);

  cover property (@(posedge clk) disable iff (!rst_n) load && !refused);
  cover property (@(posedge clk) disable iff (!rst_n) load && refused);
  cover property (@(posedge clk) disable iff (!rst_n) due && !abandoned && host_arm && !load);
  cover property (@(posedge clk) disable iff (!rst_n) owed && armed);
  cover property (@(posedge clk) disable iff (!rst_n) owed && restart);
  cover property (@(posedge clk) disable iff (!rst_n) load && engine_clamped);

endmodule

bind ost_skew_update ost_skew_update_checker #(
    .SLOTS(SLOTS)
) u_update_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .block_ending  (block.ending),
    .block_done    (block.done),
    .block_cut     (block.cut),
    .restart       (ctrl.restart),
    .adapt         (ctrl.adapt),
    .bypass        (ctrl.bypass),
    .armed         (update.armed),
    .host_arm      (update.host_arm),
    .refused       (update.refused),
    .result_valid  (ctrl.result_valid),
    .result_code   (ctrl.result_code),
    .update_busy   (ctrl.update_busy),
    .load          (update.load),
    .gain          (update.gain),
    .delay         (update.delay),
    .bw            (update.bw),
    .live_gain     (update.live_gain),
    .live_delay    (update.live_delay),
    .live_bw       (update.live_bw),
    .clamp_gain    (clamp_gain),
    .clamp_delay   (clamp_delay),
    .clamp_bw      (clamp_bw),
    .result_cycle  (result_cycle),
    .engine_ready  (engine_ready),
    .engine_clamped(engine_clamped)
);
