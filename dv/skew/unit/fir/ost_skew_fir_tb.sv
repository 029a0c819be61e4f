module ost_skew_fir_tb #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned HALF_TAPS = ost_skew_pkg::HALF_TAPS,
    parameter int unsigned TUSER_W = ost_skew_pkg::TUSER_W,
    parameter int unsigned CYCLES = 60000
);

  import ost_skew_pkg::*;

  localparam int unsigned MAX_SLOTS = 16;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned OUT_TUSER_W = TUSER_W + GEN_W + 1;

  typedef logic [SLOTS-1:0][SAMPLE_W-1:0] word_t;
  typedef logic [SLOTS-1:0][PARAM_W-1:0] set_t;
  typedef logic [SLOTS-1:0][FILTER_W-1:0] terms_t;
  typedef int slot_values_t[MAX_SLOTS];

  typedef struct {
    logic taken;
    word_t data;
    logic [TUSER_W-1:0] tuser;
    logic boundary;
    logic bypass;
    logic [SLOTS-1:0] clip;
    logic [INDEX_W-1:0] index;
  } presented_t;

  typedef struct {
    int cycle;
    word_t sample;
    logic [TUSER_W-1:0] tuser;
    logic marker;
    logic [GEN_W-1:0] generation;
    logic bypass;
    logic [SLOTS-1:0] clip;
    terms_t d_term;
    terms_t e_term;
  } expected_t;

  import "DPI-C" function void ost_skew_fir_ref_word(
    input int slots,
    input int half_taps,
    input int previous[MAX_SLOTS],
    input int current[MAX_SLOTS],
    input int next[MAX_SLOTS],
    input int previous_valid,
    input int next_valid,
    input int gain[MAX_SLOTS],
    input int delay[MAX_SLOTS],
    input int bw[MAX_SLOTS],
    input int bypass,
    output int out[MAX_SLOTS],
    output int d_term[MAX_SLOTS],
    output int e_term[MAX_SLOTS]
  );

  logic clk;
  logic rst_n;
  word_t s_axis_tdata;
  logic [TUSER_W-1:0] s_axis_tuser;
  logic s_axis_tvalid;
  logic acq_boundary;
  word_t m_axis_tdata;
  logic [OUT_TUSER_W-1:0] m_axis_tuser;
  logic m_axis_tvalid;

  ost_skew_commit_if #(.SLOTS(SLOTS)) commit ();
  ost_skew_word_if #(.SLOTS(SLOTS)) word ();
  ost_skew_ctrl_if ctrl ();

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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // stand-in for the parameter sets
  logic active;
  int arm_cycle;
  int timeout;
  logic policy_boundary;
  logic [GEN_W-1:0] generation;
  set_t live_gain;
  set_t live_delay;
  set_t live_bw;
  set_t next_gain;
  set_t next_delay;
  set_t next_bw;
  logic arm_planned;

  // reference selection
  logic held;
  logic held_fenced;
  int fence_until;
  logic [INDEX_W-1:0] word_count;
  presented_t current;
  presented_t last;
  presented_t before_last;
  expected_t expected[$];

  // stimulus
  int reset_left;
  logic reset_driven;
  int burst_left;
  int gap_left;
  int data_mode;
  word_t walk;

  int errors;
  int words_checked;
  int selects_immediate;
  int selects_boundary;
  int selects_held;
  int selects_held_fenced;
  int selects_timeout;
  int fenced;
  int cancels;
  int resets;
  int gap_windows;
  int saturated;
  int bypassed;
  int bypass_markers;
  int arming_pulses;
  logic before_reset;
  int first_after_reset;

  function automatic logic [SLOTS-1:0] clip_flags(input word_t data,
                                                  input logic [TUSER_W-1:0] tuser);
    logic [SLOTS-1:0] flags;
    for (int slot = 0; slot < SLOTS; slot++) begin
      int position;
      position = int'(ctrl.overrange_position) + slot;
      flags[slot] = data[slot] <= ctrl.clip_lo || data[slot] >= ctrl.clip_hi ||
          (ctrl.overrange_enable && position < int'(TUSER_W) && tuser[position]);
    end
    return flags;
  endfunction

  function automatic set_t random_set(input int mode);
    set_t values;
    for (int slot = 0; slot < SLOTS; slot++) begin
      case (mode)
        0: values[slot] = '0;
        1: values[slot] = PARAM_W'($urandom_range(4000) - 2000);
        default: values[slot] = PARAM_W'($urandom);
      endcase
    end
    return values;
  endfunction

  task automatic choose_next_set();
    int mode;
    mode = $urandom_range(9) == 0 ? 0 : ($urandom_range(3) == 0 ? 2 : 1);
    next_gain  = random_set(mode);
    next_delay = random_set(mode);
    next_bw    = random_set(mode);
  endtask

  function automatic word_t random_word();
    word_t data;
    for (int slot = 0; slot < SLOTS; slot++) begin
      case (data_mode)
        0: data[slot] = SAMPLE_W'($urandom);
        1: data[slot] = SAMPLE_W'(32768 + $urandom_range(4000) - 2000);
        2: begin
          int unsigned pick;
          pick = $urandom_range(4);
          case (pick)
            0: data[slot] = '0;
            1: data[slot] = '1;
            2: data[slot] = 16'd1;
            3: data[slot] = 16'hFFFE;
            default: data[slot] = MID_SCALE;
          endcase
        end
        default: begin
          int value;
          value = int'(walk[slot]) + int'($urandom_range(6000)) - 3000;
          value = value < 0 ? 0 : (value > 65535 ? 65535 : value);
          data[slot] = SAMPLE_W'(value);
        end
      endcase
    end
    return data;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $error("%s", message);
    end
  endtask

  // the word presented at t - 1, with the words either side, through the reference arithmetic
  task automatic push_expected(input int cycle, input logic selected);
    slot_values_t previous_values;
    slot_values_t current_values;
    slot_values_t next_values;
    slot_values_t gain_values;
    slot_values_t delay_values;
    slot_values_t bw_values;
    slot_values_t out_values;
    slot_values_t d_values;
    slot_values_t e_values;
    expected_t entry;
    set_t gain;
    set_t delay;
    set_t bw;

    gain  = selected ? next_gain : live_gain;
    delay = selected ? next_delay : live_delay;
    bw    = selected ? next_bw : live_bw;
    for (int slot = 0; slot < int'(MAX_SLOTS); slot++) begin
      previous_values[slot] = 0;
      current_values[slot] = 0;
      next_values[slot] = 0;
      gain_values[slot] = 0;
      delay_values[slot] = 0;
      bw_values[slot] = 0;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      previous_values[slot] = int'(before_last.data[slot]);
      current_values[slot] = int'(last.data[slot]);
      next_values[slot] = int'(current.data[slot]);
      gain_values[slot] = int'($signed(gain[slot]));
      delay_values[slot] = int'($signed(delay[slot]));
      bw_values[slot] = int'($signed(bw[slot]));
    end
    ost_skew_fir_ref_word(SLOTS, HALF_TAPS, previous_values, current_values, next_values,
                          int'(before_last.taken), int'(current.taken), gain_values, delay_values,
                          bw_values, int'(last.bypass), out_values, d_values, e_values);

    entry.cycle = cycle + LATENCY;
    entry.tuser = last.tuser;
    entry.marker = selected;
    entry.generation = generation + GEN_W'(selected);
    entry.bypass = last.bypass;
    entry.clip = last.clip;
    for (int slot = 0; slot < SLOTS; slot++) begin
      entry.sample[slot] = SAMPLE_W'(out_values[slot]);
      entry.d_term[slot] = FILTER_W'(d_values[slot]);
      entry.e_term[slot] = FILTER_W'(e_values[slot]);
      if (!last.bypass && (out_values[slot] == 0 || out_values[slot] == 65535) &&
          out_values[slot] != current_values[slot]) begin
        saturated++;
      end
    end
    if (!before_last.taken || !current.taken) begin
      gap_windows++;
    end
    if (last.bypass) begin
      bypassed++;
      if (selected) begin
        bypass_markers++;
      end
    end
    expected.push_back(entry);
  endtask

  task automatic check_output(input int cycle);
    expected_t entry;
    if (expected.size() != 0 && expected[0].cycle == cycle) begin
      entry = expected.pop_front();
      words_checked++;
      if (!m_axis_tvalid) begin
        fail($sformatf("cycle %0d: word missing at the output", cycle));
      end else begin
        if (m_axis_tdata !== entry.sample) begin
          fail($sformatf("cycle %0d: samples %h, expected %h", cycle, m_axis_tdata, entry.sample));
        end
        if (m_axis_tuser !== {entry.generation, entry.marker, entry.tuser}) begin
          fail($sformatf(
               "cycle %0d: tuser %h, expected generation %0d marker %0d tuser %h",
               cycle,
               m_axis_tuser,
               entry.generation,
               entry.marker,
               entry.tuser
               ));
        end
        if (word.valid !== 1'b1 || word.sample !== entry.sample || word.marker !== entry.marker ||
            word.generation !== entry.generation || word.bypass !== entry.bypass) begin
          fail($sformatf("cycle %0d: word interface differs from the stream", cycle));
        end
        if (word.clip !== entry.clip) begin
          fail($sformatf("cycle %0d: clip flags %b, expected %b", cycle, word.clip, entry.clip));
        end
        if (word.d_term !== entry.d_term || word.e_term !== entry.e_term) begin
          fail($sformatf(
               "cycle %0d: filter terms differ, d %h expected %h, e %h expected %h",
               cycle,
               word.d_term,
               entry.d_term,
               word.e_term,
               entry.e_term
               ));
        end
      end
    end else if (m_axis_tvalid !== 1'b0 || word.valid !== 1'b0) begin
      fail($sformatf("cycle %0d: output word without an input word", cycle));
    end
  endtask

  // the word presented at t - 1 against the selection rules
  task automatic check_selection(input int cycle);
    int   presented_at;
    logic candidate;
    logic boundary_hit;
    logic timeout_hit;
    logic selected;
    logic by_timeout;
    int   timeout_kind;

    presented_at = cycle - 1;
    candidate = last.taken && active && presented_at >= arm_cycle && presented_at > fence_until;
    boundary_hit = last.boundary || held;
    timeout_hit = timeout != 0 && presented_at >= arm_cycle + timeout;
    selected = candidate && (!policy_boundary || boundary_hit || timeout_hit);
    by_timeout = selected && policy_boundary && !boundary_hit;

    if (last.taken && active && presented_at >= arm_cycle && presented_at <= fence_until) begin
      fenced++;
    end
    if (commit.select !== selected || commit.select_by_timeout !== by_timeout) begin
      fail($sformatf(
           "cycle %0d: select %b by timeout %b, expected %b %b",
           cycle,
           commit.select,
           commit.select_by_timeout,
           selected,
           by_timeout
           ));
    end
    if (selected && commit.select_index !== last.index) begin
      fail($sformatf(
           "cycle %0d: select index %0d, expected %0d", cycle, commit.select_index, last.index));
    end
    if (selected) begin
      if (!policy_boundary) begin
        selects_immediate++;
      end else if (last.boundary) begin
        selects_boundary++;
      end else if (held) begin
        selects_held++;
        if (held_fenced) begin
          selects_held_fenced++;
        end
      end else begin
        selects_timeout++;
      end
    end

    if (last.taken) begin
      push_expected(cycle - 1, selected);
    end

    // pulses in gaps and on fenced candidates are remembered until the commit ends
    if (active && presented_at >= arm_cycle && last.boundary &&
        (!last.taken || presented_at <= fence_until)) begin
      held = 1'b1;
      held_fenced = held_fenced || last.taken;
    end

    // the parameter unit at the end of the cycle
    if (selected) begin
      live_gain = next_gain;
      live_delay = next_delay;
      live_bw = next_bw;
      generation = generation + 1'b1;
      active = 1'b0;
      held = 1'b0;
      held_fenced = 1'b0;
      fence_until = cycle + COMMIT_FENCE;
      choose_next_set();
    end else if (active && presented_at >= arm_cycle && $urandom_range(199) == 0) begin
      active = 1'b0;
      held = 1'b0;
      held_fenced = 1'b0;
      cancels++;
    end else if (!active && arm_planned) begin
      active = 1'b1;
      held = 1'b0;
      held_fenced = 1'b0;
      arm_cycle = cycle;
      if (current.boundary) begin
        arming_pulses++;
      end
      policy_boundary = $urandom_range(1) == 1;
      timeout_kind = $urandom_range(2);
      case (timeout_kind)
        0: timeout = 0;
        1: timeout = 1 + $urandom_range(19);
        default: timeout = 20 + $urandom_range(180);
      endcase
    end
  endtask

  task automatic reset_reference();
    active = 1'b0;
    held = 1'b0;
    held_fenced = 1'b0;
    arm_cycle = 0;
    timeout = 0;
    policy_boundary = 1'b0;
    generation = '0;
    live_gain = '0;
    live_delay = '0;
    live_bw = '0;
    fence_until = -100;
    word_count = '0;
    expected.delete();
    current.taken = 1'b0;
    last.taken = 1'b0;
    before_last.taken = 1'b0;
  endtask

  task automatic drive_next(input int cycle);
    // resets, now and then and mid-traffic
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= 1'b0;
      reset_driven = 1'b1;
    end else if ($urandom_range(3999) == 0) begin
      reset_left = $urandom_range(3);
      rst_n <= 1'b0;
      reset_driven = 1'b1;
      resets++;
    end else begin
      rst_n <= 1'b1;
      // often a word in the first cycle after a reset
      if (reset_driven && $urandom_range(1) == 0) begin
        burst_left = burst_left + 1;
      end
      reset_driven = 1'b0;
    end

    // bursts with gaps of one and of many cycles
    if (burst_left > 0) begin
      burst_left--;
      s_axis_tvalid <= 1'b1;
    end else if (gap_left > 0) begin
      gap_left--;
      s_axis_tvalid <= 1'b0;
    end else begin
      burst_left = $urandom_range(3) == 0 ? $urandom_range(3) : $urandom_range(300);
      gap_left   = $urandom_range(1) == 0 ? 0 : ($urandom_range(2) == 0 ? $urandom_range(40) : 1);
      data_mode  = $urandom_range(3);
      s_axis_tvalid <= 1'b0;
    end
    walk = random_word();
    s_axis_tdata <= walk;
    s_axis_tuser <= TUSER_W'({$urandom, $urandom});

    // arming is planned a cycle ahead, so that a pulse can fall in the arming cycle
    arm_planned = !active && $urandom_range(29) == 0;
    acq_boundary <= arm_planned ? $urandom_range(1) == 1 : $urandom_range(15) == 0;

    // settings
    if ($urandom_range(799) == 0) begin
      ctrl.bypass <= !ctrl.bypass;
    end
    if ($urandom_range(499) == 0) begin
      ctrl.clip_lo <= SAMPLE_W'($urandom_range(32'h2000));
      ctrl.clip_hi <= SAMPLE_W'(16'hE000 + $urandom_range(32'h1FFF));
      ctrl.overrange_enable <= $urandom_range(1) == 1;
      ctrl.overrange_position <= 8'($urandom_range(TUSER_W + 4));
    end

    // the stand-in's outputs for the next cycle
    commit.armed <= active;
    commit.policy_boundary <= policy_boundary;
    commit.timeout_expired <= active && timeout != 0 && cycle + 1 >= arm_cycle + timeout + 1;
    commit.generation <= generation;
    commit.live_gain <= live_gain;
    commit.live_delay <= live_delay;
    commit.live_bw <= live_bw;
  endtask

  initial begin
    errors = 0;
    words_checked = 0;
    selects_immediate = 0;
    selects_boundary = 0;
    selects_held = 0;
    selects_held_fenced = 0;
    selects_timeout = 0;
    fenced = 0;
    cancels = 0;
    resets = 0;
    gap_windows = 0;
    saturated = 0;
    bypassed = 0;
    bypass_markers = 0;
    arming_pulses = 0;
    first_after_reset = 0;
    before_reset = 1'b0;
    reset_driven = 1'b1;
    reset_left = 4;
    burst_left = 0;
    gap_left = 0;
    data_mode = 0;
    arm_planned = 1'b0;
    walk = {SLOTS{MID_SCALE}};
    reset_reference();
    choose_next_set();

    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    acq_boundary = 1'b0;
    ctrl.bypass = 1'b0;
    ctrl.clip_lo = CLIP_LO_RESET;
    ctrl.clip_hi = CLIP_HI_RESET;
    ctrl.overrange_enable = 1'b0;
    ctrl.overrange_position = 8'd17;
    commit.armed = 1'b0;
    commit.policy_boundary = 1'b0;
    commit.timeout_expired = 1'b0;
    commit.generation = '0;
    commit.live_gain = '0;
    commit.live_delay = '0;
    commit.live_bw = '0;

    for (int cycle = 0; cycle < int'(CYCLES); cycle++) begin
      @(posedge clk);

      // the cycle that just ended
      current.taken = s_axis_tvalid && rst_n;
      current.data = s_axis_tdata;
      current.tuser = s_axis_tuser;
      current.boundary = acq_boundary;
      current.bypass = ctrl.bypass;
      current.clip = clip_flags(s_axis_tdata, s_axis_tuser);
      current.index = word_count;

      if (rst_n && before_reset && current.taken) begin
        first_after_reset++;
      end
      before_reset = !rst_n;

      if (!rst_n) begin
        if (m_axis_tvalid !== 1'b0) begin
          fail($sformatf("cycle %0d: output valid in reset", cycle));
        end
        reset_reference();
      end else begin
        if (current.taken) begin
          word_count++;
        end
        check_output(cycle);
        check_selection(cycle);
      end

      before_last = last;
      last = current;
      drive_next(cycle);
    end

    $display(
        "fir unit: %0d words checked, selected %0d immediate, %0d boundary, %0d held, %0d timeout",
        words_checked, selects_immediate, selects_boundary, selects_held, selects_timeout);
    $display("fir unit: %0d fenced, %0d cancels, %0d resets, %0d gap windows, %0d saturated",
             fenced, cancels, resets, gap_windows, saturated);
    $display("fir unit: %0d bypassed words, %0d markers in bypass", bypassed, bypass_markers);
    $display("fir unit: %0d selected by a pulse on a fenced word", selects_held_fenced);
    $display("fir unit: %0d pulses in an arming cycle, %0d words in the first cycle after reset",
             arming_pulses, first_after_reset);

    // the run must have reached every case it is meant to cover
    if (words_checked < int'(CYCLES) / 4 || selects_immediate == 0 || selects_boundary == 0 ||
        selects_held == 0 || selects_timeout == 0 || fenced == 0 || cancels == 0 ||
        resets == 0 || gap_windows == 0 || saturated == 0 || bypassed == 0 ||
        bypass_markers == 0 || arming_pulses == 0 || first_after_reset == 0 ||
        selects_held_fenced == 0) begin
      fail("a case was not reached");
    end
    if (errors != 0) begin
      $fatal(1, "fir unit: %0d errors", errors);
    end
    $display("fir unit: passed");
    $finish;
  end

endmodule
