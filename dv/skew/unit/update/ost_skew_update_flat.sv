// flat ports around the update, so that lint and synthesis of the unit alone see its interfaces
// driven
module ost_skew_update_flat
  import ost_skew_pkg::LAGS, ost_skew_pkg::LAG_ACC_W, ost_skew_pkg::SUM_ACC_W;
  import ost_skew_pkg::SENS_KINDS, ost_skew_pkg::SENS_ACC_W, ost_skew_pkg::CLIP_COUNT_W;
  import ost_skew_pkg::WORD_COUNT_W, ost_skew_pkg::BLOCK_LOG2_MAX, ost_skew_pkg::PARAM_W;
  import ost_skew_pkg::block_code_e;
#(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS
) (
    input logic clk,
    input logic rst_n,

    input logic block_ending,
    input logic block_done,
    input logic block_cut,
    input logic signed [LAGS-1:0][SLOTS-1:0][LAG_ACC_W-1:0] block_lag,
    input logic signed [SLOTS-1:0][SUM_ACC_W-1:0] block_sum,
    input logic signed [SLOTS-1:0][SUM_ACC_W-1:0] block_parity_sum,
    input logic signed [SENS_KINDS-1:0][SENS_ACC_W-1:0] block_sens,
    input logic [CLIP_COUNT_W-1:0] block_clip_count,
    input logic [WORD_COUNT_W-1:0] block_words,
    input logic [$clog2(BLOCK_LOG2_MAX+1)-1:0] block_log2,

    input logic armed,
    input logic host_arm,
    input logic refused,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_gain,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_delay,
    input logic signed [SLOTS-1:0][PARAM_W-1:0] live_bw,
    output logic load,
    output logic signed [SLOTS-1:0][PARAM_W-1:0] gain,
    output logic signed [SLOTS-1:0][PARAM_W-1:0] delay,
    output logic signed [SLOTS-1:0][PARAM_W-1:0] bw,

    input logic adapt,
    input logic bypass,
    input logic restart,
    input logic [15:0] lim_clip,
    input logic [31:0] lim_activity,
    input logic [15:0] lim_locked,
    input logic [15:0] lim_narrow,
    input logic [15:0] lim_regular,
    input logic [15:0] lim_converged,
    input logic [7:0] conv_blocks,
    input logic [7:0] mu_acq,
    input logic [7:0] mu_track,
    input logic [7:0] mu_bw,
    input logic [15:0] acq_blocks,
    input logic [PARAM_W-1:0] clamp_gain,
    input logic [PARAM_W-1:0] clamp_delay,
    input logic [PARAM_W-1:0] clamp_bw,
    output logic result_valid,
    output block_code_e result_code,
    output logic update_busy,
    output logic converged,
    output logic clamped,
    output logic acquisition,
    output logic converged_event,
    output logic clamp_event
);

  ost_skew_block_if #(.SLOTS(SLOTS)) block_link ();
  ost_skew_update_if #(.SLOTS(SLOTS)) update_link ();
  ost_skew_ctrl_if ctrl_link ();

  assign block_link.done = block_done;
  assign block_link.cut = block_cut;
  assign block_link.running = 1'b0;
  assign block_link.ending = block_ending;
  assign block_link.lag = block_lag;
  assign block_link.sum = block_sum;
  assign block_link.parity_sum = block_parity_sum;
  assign block_link.sens = block_sens;
  assign block_link.clip_count = block_clip_count;
  assign block_link.words = block_words;
  assign block_link.block_log2 = block_log2;

  assign update_link.armed = armed;
  assign update_link.host_arm = host_arm;
  assign update_link.refused = refused;
  assign update_link.live_gain = live_gain;
  assign update_link.live_delay = live_delay;
  assign update_link.live_bw = live_bw;
  assign load = update_link.load;
  assign gain = update_link.gain;
  assign delay = update_link.delay;
  assign bw = update_link.bw;

  assign ctrl_link.adapt = adapt;
  assign ctrl_link.bypass = bypass;
  assign ctrl_link.restart = restart;
  assign ctrl_link.block_log2 = block_log2;
  assign ctrl_link.clip_lo = '0;
  assign ctrl_link.clip_hi = '0;
  assign ctrl_link.overrange_enable = 1'b0;
  assign ctrl_link.overrange_position = '0;
  assign ctrl_link.lim_clip = lim_clip;
  assign ctrl_link.lim_activity = lim_activity;
  assign ctrl_link.lim_locked = lim_locked;
  assign ctrl_link.lim_narrow = lim_narrow;
  assign ctrl_link.lim_regular = lim_regular;
  assign ctrl_link.lim_converged = lim_converged;
  assign ctrl_link.conv_blocks = conv_blocks;
  assign ctrl_link.mu_acq = mu_acq;
  assign ctrl_link.mu_track = mu_track;
  assign ctrl_link.mu_bw = mu_bw;
  assign ctrl_link.acq_blocks = acq_blocks;
  assign ctrl_link.clamp_gain = clamp_gain;
  assign ctrl_link.clamp_delay = clamp_delay;
  assign ctrl_link.clamp_bw = clamp_bw;
  assign result_valid = ctrl_link.result_valid;
  assign result_code = ctrl_link.result_code;
  assign update_busy = ctrl_link.update_busy;
  assign converged = ctrl_link.converged;
  assign clamped = ctrl_link.clamped;
  assign acquisition = ctrl_link.acquisition;
  assign converged_event = ctrl_link.converged_event;
  assign clamp_event = ctrl_link.clamp_event;

  ost_skew_update #(
      .SLOTS(SLOTS)
  ) u_update (
      .clk   (clk),
      .rst_n (rst_n),
      .block (block_link.update),
      .update(update_link.update),
      .ctrl  (ctrl_link.update)
  );

endmodule
