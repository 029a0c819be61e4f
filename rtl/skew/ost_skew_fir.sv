module ost_skew_fir #(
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

    ost_skew_commit_if.fir commit,
    ost_skew_word_if.source word,
    ost_skew_ctrl_if.fir ctrl
);

  import ost_skew_pkg::*;

  import ost_skew_coef_pkg::D_COEF;
  import ost_skew_coef_pkg::E_COEF;
  import ost_skew_coef_pkg::MAX_HALF_TAPS;
  import ost_skew_coef_pkg::COEF_FRAC_W;

  // filter sums sized from the coefficients in use
  function automatic longint d_magnitude();
    longint total = 0;
    for (int k = 1; k <= int'(HALF_TAPS); k++) begin
      total += D_COEF[MAX_HALF_TAPS+k] < 0 ? -longint'(D_COEF[MAX_HALF_TAPS+k]) :
          longint'(D_COEF[MAX_HALF_TAPS+k]);
    end
    return total;
  endfunction

  function automatic longint e_magnitude();
    longint total = 0;
    for (int k = -int'(HALF_TAPS); k <= int'(HALF_TAPS); k++) begin
      total += E_COEF[int'(MAX_HALF_TAPS)+k] < 0 ? -longint'(E_COEF[int'(MAX_HALF_TAPS)+k]) :
          longint'(E_COEF[int'(MAX_HALF_TAPS)+k]);
    end
    return total;
  endfunction

  localparam longint PRE_MAX = (longint'(1) << SAMPLE_W) - 1;
  localparam longint SAMPLE_MAGNITUDE = longint'(1) << (SAMPLE_W - 1);
  localparam int unsigned D_SUM_W = $clog2(d_magnitude() * PRE_MAX + 1) + 1;
  localparam int unsigned E_SUM_W = $clog2(e_magnitude() * SAMPLE_MAGNITUDE + 1) + 1;
  localparam int unsigned D_W = D_SUM_W - COEF_FRAC_W + 1;
  localparam int unsigned E_W = E_SUM_W - COEF_FRAC_W + 1;

  // stage n holds the word presented n cycles earlier
  localparam int unsigned WINDOW_STAGE = 2;
  localparam int unsigned FILTER_STAGES = 4;
  localparam int unsigned SLOT_STAGES = 4;
  localparam int unsigned TERM_STAGE = WINDOW_STAGE + FILTER_STAGES;
  localparam int unsigned LOAD_STAGE = TERM_STAGE - 1;
  localparam int unsigned RESULT_STAGE = TERM_STAGE + SLOT_STAGES;
  localparam int unsigned OVERRANGE_W = TUSER_W + SLOTS;

  typedef logic [SLOTS-1:0][SAMPLE_W-1:0] word_t;
  typedef logic [SLOTS-1:0][FILTER_W-1:0] terms_t;
  typedef logic [SLOTS-1:0][PARAM_W-1:0] set_t;

  logic [LATENCY:1] valid;
  logic [LATENCY:1] bypass;
  logic [LATENCY:1][TUSER_W-1:0] tuser;
  word_t [TERM_STAGE:1] sample;
  logic boundary;

  logic [SAMPLE_W-1:0] clip_lo;
  logic [SAMPLE_W-1:0] clip_hi;
  logic overrange_enable;
  logic [7:0] overrange_position;
  logic [OVERRANGE_W-1:0] overrange;
  logic [SLOTS-1:0] clip_now;
  logic [LATENCY:2][SLOTS-1:0] clip;

  logic word_marker;
  logic [GEN_W-1:0] word_generation;
  logic [LATENCY:2] marker;
  logic [LATENCY:2][GEN_W-1:0] generation;

  set_t gain;
  set_t delay;
  set_t bw;

  logic [SLOTS-1:0][D_W-1:0] filter_d;
  logic [SLOTS-1:0][E_W-1:0] filter_e;
  terms_t term_d;
  terms_t term_e;
  terms_t [LATENCY:TERM_STAGE+1] d_term;
  terms_t [LATENCY:TERM_STAGE+1] e_term;

  word_t slot_result;
  word_t [LATENCY:RESULT_STAGE+1] result;

  // input register and word pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      marker <= '0;
      boundary <= 1'b0;
    end else begin
      valid <= {valid[LATENCY-1:1], s_axis_tvalid};
      marker <= {marker[LATENCY-1:2], word_marker};
      boundary <= acq_boundary;
    end
  end

  always_ff @(posedge clk) begin
    sample <= {sample[TERM_STAGE-1:1], s_axis_tdata};
    tuser <= {tuser[LATENCY-1:1], s_axis_tuser};
    bypass <= {bypass[LATENCY-1:1], ctrl.bypass};
    generation <= {generation[LATENCY-1:2], word_generation};
    clip <= {clip[LATENCY-1:2], clip_now};
    d_term <= {d_term[LATENCY-1:TERM_STAGE+1], term_d};
    e_term <= {e_term[LATENCY-1:TERM_STAGE+1], term_e};
    result <= {result[LATENCY-1:RESULT_STAGE+1], slot_result};
  end

  // clip flags, with the settings of the cycle the word entered
  always_ff @(posedge clk) begin
    clip_lo <= ctrl.clip_lo;
    clip_hi <= ctrl.clip_hi;
    overrange_enable <= ctrl.overrange_enable;
    overrange_position <= ctrl.overrange_position;
  end

  assign overrange = OVERRANGE_W'(tuser[1]) >> overrange_position;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      clip_now[slot] = sample[1][slot] <= clip_lo || sample[1][slot] >= clip_hi ||
          (overrange_enable && overrange[slot]);
    end
  end

  // commit word selection
  ost_skew_fir_select u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .word_valid     (valid[1]),
      .word_boundary  (boundary),
      .commit         (commit),
      .word_marker    (word_marker),
      .word_generation(word_generation)
  );

  // the marked word loads the set it opens, one stage before the multiplies
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain  <= '0;
      delay <= '0;
      bw    <= '0;
    end else if (valid[LOAD_STAGE] && marker[LOAD_STAGE]) begin
      gain  <= commit.live_gain;
      delay <= commit.live_delay;
      bw    <= commit.live_bw;
    end
  end

  // constant filters over the previous, current and next word
  ost_skew_fir_filter #(
      .SLOTS    (SLOTS),
      .HALF_TAPS(HALF_TAPS),
      .D_SUM_W  (D_SUM_W),
      .E_SUM_W  (E_SUM_W),
      .D_W      (D_W),
      .E_W      (E_W)
  ) u_filter (
      .clk           (clk),
      .previous_word (sample[WINDOW_STAGE+1]),
      .current_word  (sample[WINDOW_STAGE]),
      .next_word     (sample[WINDOW_STAGE-1]),
      .previous_valid(valid[WINDOW_STAGE+1]),
      .next_valid    (valid[WINDOW_STAGE-1]),
      .bypass        (bypass[WINDOW_STAGE]),
      .d_term        (filter_d),
      .e_term        (filter_e)
  );

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      term_d[slot] = FILTER_W'($signed(filter_d[slot]));
      term_e[slot] = FILTER_W'($signed(filter_e[slot]));
    end
  end

  // per-slot correction
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    ost_skew_fir_slot #(
        .D_W(D_W),
        .E_W(E_W)
    ) u_slot (
        .clk   (clk),
        .sample(sample[TERM_STAGE][slot]),
        .d_term(filter_d[slot]),
        .e_term(filter_e[slot]),
        .gain  (gain[slot]),
        .delay (delay[slot]),
        .bw    (bw[slot]),
        .bypass(bypass[RESULT_STAGE-1]),
        .result(slot_result[slot])
    );
  end

  // outputs
  assign m_axis_tvalid = valid[LATENCY] && rst_n;
  assign m_axis_tdata = result[LATENCY];
  assign m_axis_tuser = {generation[LATENCY], marker[LATENCY], tuser[LATENCY]};

  assign word.valid = m_axis_tvalid;
  assign word.marker = marker[LATENCY];
  assign word.bypass = bypass[LATENCY];
  assign word.generation = generation[LATENCY];
  assign word.sample = result[LATENCY];
  assign word.d_term = d_term[LATENCY];
  assign word.e_term = e_term[LATENCY];
  assign word.clip = clip[LATENCY];

endmodule
