// flat wrapper so that lint sees the interfaces driven
module ost_skew_fir_lint #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned HALF_TAPS = ost_skew_pkg::HALF_TAPS,
    parameter int unsigned TUSER_W = ost_skew_pkg::TUSER_W
) (
    input logic clk,
    input logic rst_n,

    input logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] s_axis_tdata,
    input logic [TUSER_W-1:0] s_axis_tuser,
    input logic s_axis_tvalid,
    input logic acq_boundary,
    output logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] m_axis_tdata,
    output logic [TUSER_W+ost_skew_pkg::GEN_W:0] m_axis_tuser,
    output logic m_axis_tvalid,

    input logic armed,
    input logic policy_boundary,
    input logic timeout_expired,
    input logic [ost_skew_pkg::GEN_W-1:0] generation,
    input logic [SLOTS-1:0][ost_skew_pkg::PARAM_W-1:0] live_gain,
    input logic [SLOTS-1:0][ost_skew_pkg::PARAM_W-1:0] live_delay,
    input logic [SLOTS-1:0][ost_skew_pkg::PARAM_W-1:0] live_bw,
    output logic select,
    output logic select_by_timeout,
    output logic [ost_skew_pkg::INDEX_W-1:0] select_index,

    input logic bypass,
    input logic [ost_skew_pkg::SAMPLE_W-1:0] clip_lo,
    input logic [ost_skew_pkg::SAMPLE_W-1:0] clip_hi,
    input logic overrange_enable,
    input logic [7:0] overrange_position,

    output logic word_valid,
    output logic word_marker,
    output logic word_bypass,
    output logic [ost_skew_pkg::GEN_W-1:0] word_generation,
    output logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] word_sample,
    output logic [SLOTS-1:0][ost_skew_pkg::FILTER_W-1:0] word_d_term,
    output logic [SLOTS-1:0][ost_skew_pkg::FILTER_W-1:0] word_e_term,
    output logic [SLOTS-1:0] word_clip
);

  import ost_skew_pkg::*;

  ost_skew_commit_if #(.SLOTS(SLOTS)) commit ();
  ost_skew_word_if #(.SLOTS(SLOTS)) word ();
  ost_skew_ctrl_if ctrl ();

  assign commit.armed = armed;
  assign commit.policy_boundary = policy_boundary;
  assign commit.timeout_expired = timeout_expired;
  assign commit.generation = generation;
  assign commit.live_gain = live_gain;
  assign commit.live_delay = live_delay;
  assign commit.live_bw = live_bw;
  assign select = commit.select;
  assign select_by_timeout = commit.select_by_timeout;
  assign select_index = commit.select_index;

  assign ctrl.bypass = bypass;
  assign ctrl.clip_lo = clip_lo;
  assign ctrl.clip_hi = clip_hi;
  assign ctrl.overrange_enable = overrange_enable;
  assign ctrl.overrange_position = overrange_position;

  assign word_valid = word.valid;
  assign word_marker = word.marker;
  assign word_bypass = word.bypass;
  assign word_generation = word.generation;
  assign word_sample = word.sample;
  assign word_d_term = word.d_term;
  assign word_e_term = word.e_term;
  assign word_clip = word.clip;

  ost_skew_fir #(
      .SLOTS    (SLOTS),
      .HALF_TAPS(HALF_TAPS),
      .TUSER_W  (TUSER_W)
  ) u_fir (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .acq_boundary (acq_boundary),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .commit       (commit),
      .word         (word),
      .ctrl         (ctrl)
  );

endmodule
