interface ost_skew_ctrl_if ();
  import ost_skew_pkg::*;

  // settings
  logic adapt;
  logic bypass;
  logic restart;
  logic [$clog2(BLOCK_LOG2_MAX+1)-1:0] block_log2;
  logic [SAMPLE_W-1:0] clip_lo;
  logic [SAMPLE_W-1:0] clip_hi;
  logic overrange_enable;
  logic [7:0] overrange_position;
  logic [15:0] lim_clip;
  logic [31:0] lim_activity;
  logic [15:0] lim_locked;
  logic [15:0] lim_narrow;
  logic [15:0] lim_regular;
  logic [15:0] lim_converged;
  logic [7:0] conv_blocks;
  logic [7:0] mu_acq;
  logic [7:0] mu_track;
  logic [7:0] mu_bw;
  logic [15:0] acq_blocks;
  logic [PARAM_W-1:0] clamp_gain;
  logic [PARAM_W-1:0] clamp_delay;
  logic [PARAM_W-1:0] clamp_bw;

  // block results and update state
  logic result_valid;
  block_code_e result_code;
  logic update_busy;
  logic converged;
  logic clamped;
  logic acquisition;
  logic converged_event;
  logic clamp_event;

  modport regs(
      output adapt, bypass, restart, block_log2, clip_lo, clip_hi, overrange_enable,
      output overrange_position, lim_clip, lim_activity, lim_locked, lim_narrow, lim_regular,
      output lim_converged, conv_blocks, mu_acq, mu_track, mu_bw, acq_blocks, clamp_gain,
      output clamp_delay, clamp_bw,
      input result_valid, result_code, update_busy, converged, clamped, acquisition,
      input converged_event, clamp_event
  );
  modport fir(input bypass, clip_lo, clip_hi, overrange_enable, overrange_position);
  modport stats(input adapt, bypass, restart, block_log2, update_busy);
  modport update(
      input adapt, bypass, restart, lim_clip, lim_activity, lim_locked, lim_narrow, lim_regular,
      input lim_converged, conv_blocks, mu_acq, mu_track, mu_bw, acq_blocks, clamp_gain,
      input clamp_delay, clamp_bw,
      output result_valid, result_code, update_busy, converged, clamped, acquisition,
      output converged_event, clamp_event
  );
  modport params(input adapt, restart, update_busy);
  modport monitor(
      input adapt, bypass, restart, block_log2, clip_lo, clip_hi, overrange_enable,
      input overrange_position, lim_clip, lim_activity, lim_locked, lim_narrow, lim_regular,
      input lim_converged, conv_blocks, mu_acq, mu_track, mu_bw, acq_blocks, clamp_gain,
      input clamp_delay, clamp_bw,
      input result_valid, result_code, update_busy, converged, clamped, acquisition,
      input converged_event, clamp_event
  );
endinterface
