module ost_skew_update
  import ost_skew_pkg::PARAM_W, ost_skew_pkg::UPDATE_LATENCY, ost_skew_pkg::block_code_e;
  import ost_skew_pkg::CODE_UPDATED, ost_skew_pkg::CODE_NARROWBAND, ost_skew_pkg::CODE_DISCARDED;
#(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) (
    input logic clk,
    input logic rst_n,
    ost_skew_block_if.update block,
    ost_skew_update_if.update update,
    ost_skew_ctrl_if.update ctrl
);

  // the result cycle counts from the cycle after the block's last word
  localparam int unsigned RESULT_DELAY = UPDATE_LATENCY - 1;
  localparam int unsigned ELAPSED_W = $clog2(RESULT_DELAY + 1);
  localparam int unsigned USED_W = 16;
  localparam int unsigned RUN_W = 9;

  logic working;
  logic [ELAPSED_W-1:0] elapsed;
  logic result_cycle;
  logic discard_next;
  logic stopped;
  logic abandon_armed;
  logic abandon_next;
  logic host_hit;
  logic finish_now;
  logic result_used;
  logic taken;
  logic cut_end;

  // settings of the update, sampled in the cycle after the last word
  logic [15:0] lim_clip;
  logic [31:0] lim_activity;
  logic [15:0] lim_locked;
  logic [15:0] lim_narrow;
  logic [15:0] lim_regular;
  logic [15:0] lim_converged;
  logic [7:0] conv_blocks;
  logic [7:0] loop_gain;
  logic [7:0] mu_bw;
  logic [PARAM_W-1:0] clamp_gain;
  logic [PARAM_W-1:0] clamp_delay;
  logic [PARAM_W-1:0] clamp_bw;

  logic engine_ready;
  block_code_e engine_code;
  logic engine_clamped;
  logic engine_small_step;

  logic [USED_W-1:0] used_blocks;
  logic [RUN_W-1:0] converged_run;
  logic [RUN_W-1:0] next_run;
  logic converged;
  logic clamped;
  logic acquisition;

  assign cut_end = block.done && block.cut;

  // update timeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      working <= 1'b0;
      elapsed <= '0;
    end else if (block.ending) begin
      working <= !abandon_armed && !abandon_next;
      elapsed <= ELAPSED_W'(1);
    end else if (working) begin
      working <= !abandon_armed && !abandon_next && !result_cycle;
      elapsed <= elapsed + ELAPSED_W'(1);
    end
  end

  assign result_cycle = working && (elapsed == ELAPSED_W'(RESULT_DELAY));

  always_ff @(posedge clk) begin
    if (block.ending) begin
      lim_clip <= ctrl.lim_clip;
      lim_activity <= ctrl.lim_activity;
      lim_locked <= ctrl.lim_locked;
      lim_narrow <= ctrl.lim_narrow;
      lim_regular <= ctrl.lim_regular;
      lim_converged <= ctrl.lim_converged;
      conv_blocks <= ctrl.conv_blocks;
      loop_gain <= acquisition ? ctrl.mu_acq : ctrl.mu_track;
      mu_bw <= ctrl.mu_bw;
      clamp_gain <= ctrl.clamp_gain;
      clamp_delay <= ctrl.clamp_delay;
      clamp_bw <= ctrl.clamp_bw;
    end
  end

  // A commit armed elsewhere is seen from the cycle after its arming cycle, so it ends the update
  // at once. A restart, ADAPT cleared, BYPASS set or a host COMMIT or REVERT arming in the result
  // cycle end it in the cycle after, so a held block records no code of its own in that cycle.
  assign stopped = ctrl.restart || !ctrl.adapt || ctrl.bypass;
  assign abandon_armed = (working || block.ending) && update.armed;
  assign abandon_next = (working || block.ending) && stopped && !abandon_armed;
  assign result_used = (engine_code == CODE_UPDATED) || (engine_code == CODE_NARROWBAND);
  assign update.load = result_cycle && result_used && !update.armed && !stopped;
  assign host_hit = (update.load && update.refused) || (result_cycle && update.host_arm);
  assign taken = update.load && !update.refused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_next <= 1'b0;
    end else begin
      discard_next <= abandon_next || host_hit;
    end
  end

  assign finish_now = result_cycle && !update.armed && !stopped && !host_hit;

  // results
  always_comb begin
    ctrl.result_valid = 1'b0;
    ctrl.result_code  = CODE_DISCARDED;
    if (cut_end || abandon_armed || discard_next) begin
      ctrl.result_valid = 1'b1;
    end else if (finish_now) begin
      ctrl.result_valid = 1'b1;
      ctrl.result_code  = engine_code;
    end
  end

  assign ctrl.update_busy = working || block.ending || discard_next;

  // checks and law, started when the statistics arrive
  ost_skew_update_engine #(
      .SLOTS(SLOTS)
  ) u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (!working),
      .start        (working && block.done && !block.cut),
      .block        (block),
      .live_gain    (update.live_gain),
      .live_delay   (update.live_delay),
      .live_bw      (update.live_bw),
      .lim_clip     (lim_clip),
      .lim_activity (lim_activity),
      .lim_locked   (lim_locked),
      .lim_narrow   (lim_narrow),
      .lim_regular  (lim_regular),
      .lim_converged(lim_converged),
      .loop_gain    (loop_gain),
      .mu_bw        (mu_bw),
      .clamp_gain   (clamp_gain),
      .clamp_delay  (clamp_delay),
      .clamp_bw     (clamp_bw),
      .ready        (engine_ready),
      .code         (engine_code),
      .clamped      (engine_clamped),
      .small_step   (engine_small_step),
      .next_gain    (update.gain),
      .next_delay   (update.delay),
      .next_bw      (update.bw)
  );

  // loop gain schedule and convergence
  assign acquisition = used_blocks < ctrl.acq_blocks;
  assign next_run = converged_run + RUN_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.restart) begin
      used_blocks   <= '0;
      converged_run <= '0;
      converged     <= 1'b0;
    end else if (taken) begin
      if (used_blocks != '1) begin
        used_blocks <= used_blocks + USED_W'(1);
      end
      if (!engine_small_step) begin
        converged_run <= '0;
        converged     <= 1'b0;
      end else if (next_run >= RUN_W'(conv_blocks)) begin
        converged_run <= RUN_W'(conv_blocks);
        converged     <= 1'b1;
      end else begin
        converged_run <= next_run;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clamped <= 1'b0;
    end else if (taken && engine_clamped) begin
      clamped <= 1'b1;
    end
  end

  assign ctrl.converged = converged;
  assign ctrl.clamped = clamped;
  assign ctrl.acquisition = acquisition;
  assign ctrl.clamp_event = taken && engine_clamped;
  assign ctrl.converged_event = taken && engine_small_step && !converged
      && (next_run >= RUN_W'(conv_blocks));

endmodule
