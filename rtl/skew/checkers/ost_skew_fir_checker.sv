module ost_skew_fir_checker #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned HALF_TAPS = ost_skew_pkg::HALF_TAPS,
    parameter int unsigned TUSER_W = ost_skew_pkg::TUSER_W,
    parameter int unsigned D_W = ost_skew_pkg::FILTER_W,
    parameter int unsigned E_W = ost_skew_pkg::FILTER_W,
    parameter int unsigned LOAD_STAGE = 5
) (
    input logic clk,
    input logic rst_n,

    input logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] s_axis_tdata,
    input logic [TUSER_W-1:0] s_axis_tuser,
    input logic s_axis_tvalid,
    input logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] m_axis_tdata,
    input logic [TUSER_W+ost_skew_pkg::GEN_W:0] m_axis_tuser,
    input logic m_axis_tvalid,

    input logic armed,
    input logic [ost_skew_pkg::GEN_W-1:0] generation,
    input logic [SLOTS-1:0][ost_skew_pkg::PARAM_W-1:0] live_gain,
    input logic [SLOTS-1:0][ost_skew_pkg::PARAM_W-1:0] live_delay,
    input logic [SLOTS-1:0][ost_skew_pkg::PARAM_W-1:0] live_bw,
    input logic select,
    input logic select_by_timeout,
    input logic policy_boundary,

    input logic word_valid,
    input logic word_fenced,
    input logic load_valid,
    input logic load_marker,
    input logic [ost_skew_pkg::GEN_W-1:0] load_generation,
    input logic multiply_valid,
    input logic [ost_skew_pkg::GEN_W-1:0] multiply_generation,
    input logic [SLOTS-1:0][ost_skew_pkg::PARAM_W-1:0] gain,
    input logic [SLOTS-1:0][ost_skew_pkg::PARAM_W-1:0] delay,
    input logic [SLOTS-1:0][ost_skew_pkg::PARAM_W-1:0] bw,

    input logic word_if_valid,
    input logic word_if_marker,
    input logic word_if_bypass,
    input logic [ost_skew_pkg::GEN_W-1:0] word_if_generation,
    input logic [SLOTS-1:0][ost_skew_pkg::SAMPLE_W-1:0] word_if_sample
);

  import ost_skew_pkg::*;

  import ost_skew_coef_pkg::D_COEF;
  import ost_skew_coef_pkg::MAX_HALF_TAPS;

  localparam int unsigned MARKER_BIT = TUSER_W;

  typedef logic [3*SLOTS*PARAM_W-1:0] set_t;

  logic [LATENCY:1] presented;
  logic [LATENCY:1][SLOTS-1:0][SAMPLE_W-1:0] tdata_delay;
  logic [LATENCY:1][TUSER_W-1:0] tuser_delay;
  logic [LATENCY-1:1] select_delay;
  logic [GEN_W-1:0] output_generation;
  logic [GEN_W-1:0] set_generation;
  set_t live_set;
  set_t work_set;

  logic out_marker;
  logic [GEN_W-1:0] out_generation;

  assign live_set = {live_gain, live_delay, live_bw};
  assign work_set = {gain, delay, bw};
  assign out_marker = m_axis_tuser[MARKER_BIT];
  assign out_generation = m_axis_tuser[TUSER_W+GEN_W:TUSER_W+1];

  // sizes and the antisymmetry that the pre-subtract relies on
  initial begin
    a_half_taps : assert (HALF_TAPS >= 1 && HALF_TAPS <= MAX_HALF_TAPS && HALF_TAPS <= SLOTS);
    a_term_widths : assert (D_W <= FILTER_W && E_W <= FILTER_W);
    a_d_centre : assert (D_COEF[MAX_HALF_TAPS] == '0);
    for (int k = 1; k <= int'(MAX_HALF_TAPS); k++) begin
      a_d_antisymmetric : assert (D_COEF[int'(MAX_HALF_TAPS)+k] == -D_COEF[int'(MAX_HALF_TAPS)-k]);
    end
  end

  // words taken and not lost to a reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      presented <= '0;
    end else begin
      presented <= {presented[LATENCY-1:1], s_axis_tvalid};
    end
  end

  always_ff @(posedge clk) begin
    tdata_delay  <= {tdata_delay[LATENCY-1:1], s_axis_tdata};
    tuser_delay  <= {tuser_delay[LATENCY-1:1], s_axis_tuser};
    select_delay <= {select_delay[LATENCY-2:1], select};
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);
  // the disable sees rst_n as driven after the edge, so the sampled rst_n covers the last cycle of
  // a reset, before the shift register is cleared
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid == (rst_n && presented[LATENCY]));
  a_tuser :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tuser[TUSER_W-1:0] == tuser_delay[LATENCY]);
  a_bypass :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && word_if_bypass |-> m_axis_tdata == tdata_delay[LATENCY]);

  // word interface follows the stream
  a_word_if :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_if_valid == m_axis_tvalid && (!m_axis_tvalid || (word_if_sample == m_axis_tdata &&
      word_if_marker == out_marker && word_if_generation == out_generation)));

  // selection
  a_select_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> armed && word_valid && !word_fenced);
  a_select_by_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_by_timeout |-> select && policy_boundary);
  a_disarmed_after_select :
  assert property (@(posedge clk) disable iff (!rst_n) select |=> !armed);
  a_fence :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> ##2 !select [* COMMIT_FENCE]);
  a_marker_from_select :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && out_marker |-> select_delay[LATENCY-1]);
  a_select_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      select |-> ##(LATENCY - 1) m_axis_tvalid && out_marker);

  // the live set holds from the cycle after the selection until the marked word loads it
  a_live_held :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> ##2 $stable(
      live_set
  ) [* LOAD_STAGE - 2]);
  a_load_after_select :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid && load_marker |-> $past(
      select, LOAD_STAGE - 1
  ));
  a_load_copies_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && load_marker |=> work_set == $past(
      live_set
  ));

  // one set per word, by generation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_generation <= '0;
    end else if (load_valid && load_marker) begin
      set_generation <= load_generation;
    end
  end

  a_one_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      multiply_valid |-> multiply_generation == set_generation);
  a_marker_generation :
  assert property (@(posedge clk) disable iff (!rst_n) select |=> $past(
      generation
  ) + 1'b1 == generation);

  // generation of the output words steps by one at each marker
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      output_generation <= '0;
    end else if (m_axis_tvalid) begin
      output_generation <= out_generation;
    end
  end

  a_generation_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> out_generation == output_generation + GEN_W'(out_marker));

  c_select_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) select_by_timeout);
  c_fenced :
  cover property (@(posedge clk) disable iff (!rst_n) word_valid && armed && word_fenced);
  c_marker_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && out_marker && word_if_bypass);

endmodule

bind ost_skew_fir ost_skew_fir_checker #(
    .SLOTS     (SLOTS),
    .HALF_TAPS (HALF_TAPS),
    .TUSER_W   (TUSER_W),
    .D_W       (D_W),
    .E_W       (E_W),
    .LOAD_STAGE(LOAD_STAGE)
) u_fir_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_tdata       (s_axis_tdata),
    .s_axis_tuser       (s_axis_tuser),
    .s_axis_tvalid      (s_axis_tvalid),
    .m_axis_tdata       (m_axis_tdata),
    .m_axis_tuser       (m_axis_tuser),
    .m_axis_tvalid      (m_axis_tvalid),
    .armed              (commit.armed),
    .generation         (commit.generation),
    .live_gain          (commit.live_gain),
    .live_delay         (commit.live_delay),
    .live_bw            (commit.live_bw),
    .select             (commit.select),
    .select_by_timeout  (commit.select_by_timeout),
    .policy_boundary    (commit.policy_boundary),
    .word_valid         (valid[1]),
    .word_fenced        (u_select.word_fenced),
    .load_valid         (valid[LOAD_STAGE]),
    .load_marker        (marker[LOAD_STAGE]),
    .load_generation    (generation[LOAD_STAGE]),
    .multiply_valid     (valid[TERM_STAGE]),
    .multiply_generation(generation[TERM_STAGE]),
    .gain               (gain),
    .delay              (delay),
    .bw                 (bw),
    .word_if_valid      (word.valid),
    .word_if_marker     (word.marker),
    .word_if_bypass     (word.bypass),
    .word_if_generation (word.generation),
    .word_if_sample     (word.sample)
);
