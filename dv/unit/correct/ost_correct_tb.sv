module ost_correct_tb #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned CYCLES = 60000
);

  localparam int unsigned TABLES = LANES + 1;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TABLE_W = $clog2(TABLES);
  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned WORDS = 1 << ADDR_W;
  localparam int unsigned ENTRY_W = ost_pkg::ENTRY_W;
  localparam int unsigned GEN_W = ost_pkg::GEN_W;
  localparam int unsigned INDEX_W = ost_pkg::INDEX_W;
  localparam int unsigned LATENCY = 6;
  localparam int unsigned SPARE_QUIET = 8;
  localparam int unsigned MAX_ERRORS = 20;

  typedef logic [LANES-1:0][LANE_W-1:0] order_t;
  typedef logic [LANES-1:0][TABLE_W-1:0] lane_tables_t;

  typedef struct {
    int cycle;
    logic [INDEX_W-1:0] index;
    logic [LANES-1:0][CODE_W-1:0] code;
    logic [LANES-1:0] overrange;
    order_t order;
    lane_tables_t lane_table;
    logic [GEN_W-1:0] generation;
    logic marker;
  } presented_t;

  typedef struct {
    int cycle;
    logic [LANES-1:0][ENTRY_W-1:0] sample;
    logic [LANES-1:0] overrange;
    logic marker;
    logic [GEN_W-1:0] generation;
  } expected_out_t;

  typedef struct {
    int cycle;
    logic in_record;
    logic [CODE_W-1:0] target_code;
    logic target_overrange;
    logic [CODE_W-1:0] reference_code;
  } expected_tap_t;

  logic clk;
  logic rst_n;
  logic [LANES-1:0][CODE_W-1:0] adc_code;
  logic [LANES-1:0] adc_overrange;
  logic adc_valid;
  logic acq_boundary;
  logic init_busy;
  logic overrange_mode;
  logic [ost_pkg::LFSR_W-1:0] lfsr_seed;
  logic [31:0] timeout;

  logic out_valid;
  logic [LANES-1:0][ENTRY_W-1:0] out_sample;
  logic out_marker;
  logic [GEN_W-1:0] out_generation;
  logic [LANES-1:0] out_overrange;

  ost_word_if #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) word ();
  ost_tap_if #(.CODE_W(CODE_W)) tap ();
  ost_map_if #(
      .LANES (LANES),
      .TABLES(TABLES)
  ) map ();
  ost_select_if select ();
  ost_lane_read_if #(
      .TABLES(TABLES),
      .ADDR_W(ADDR_W)
  ) lane_read ();
  ost_ingress_ctrl_if #(.LANES(LANES)) ctrl ();

  ost_ingress #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_code      (adc_code),
      .adc_overrange (adc_overrange),
      .adc_valid     (adc_valid),
      .acq_boundary  (acq_boundary),
      .init_busy     (init_busy),
      .overrange_mode(overrange_mode),
      .lfsr_seed     (lfsr_seed),
      .timeout       (timeout),
      .ctrl          (ctrl),
      .select        (select),
      .word          (word),
      .tap           (tap)
  );

  ost_correct #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_correct (
      .clk           (clk),
      .rst_n         (rst_n),
      .word          (word),
      .map           (map),
      .lane_read     (lane_read),
      .out_valid     (out_valid),
      .out_sample    (out_sample),
      .out_marker    (out_marker),
      .out_generation(out_generation),
      .out_overrange (out_overrange)
  );

  // tables model
  logic [2*ENTRY_W-1:0] memory[TABLES][WORDS];
  lane_tables_t table_of_lane;
  int spare_table;
  logic [GEN_W-1:0] generation;
  logic armed;
  ost_pkg::commit_policy_e armed_policy;
  int armed_lane;
  int last_commit;

  // last cycle's requests to the tables model
  logic previous_reset;
  logic previous_select;
  logic previous_arm;
  logic previous_cancel;
  ost_pkg::commit_policy_e previous_policy;
  int previous_lane;

  // stimulus
  logic arm_start;
  logic cancel;
  ost_pkg::commit_policy_e arm_policy;
  int arm_lane;
  logic order_apply;
  order_t order_pending;
  logic record_open;
  logic [LANE_W-1:0] target_lane;
  int reset_left;
  int init_left;
  int valid_percent;
  int boundary_permille;
  int code_mode;
  logic [CODE_W-1:0] steady_code;

  // correction path model
  logic model_armed;
  logic model_held;
  int model_arm_cycle;
  ost_pkg::commit_policy_e model_policy;
  logic [31:0] model_timeout;
  int model_lane;
  order_t model_order;
  lane_tables_t model_table_of_lane;
  int model_spare;
  logic [GEN_W-1:0] model_generation;
  logic [INDEX_W-1:0] model_index;
  logic [ost_pkg::LFSR_W-1:0] model_lfsr;
  logic model_started;
  logic [INDEX_W-1:0] model_record_index;

  presented_t pending[$];
  expected_out_t expected_out[$];
  expected_tap_t expected_tap[$];
  logic expect_select;
  logic [INDEX_W-1:0] expect_select_index;
  logic expect_select_timeout;

  int cycle_now;
  logic due_select;
  logic [INDEX_W-1:0] due_select_index;
  logic due_select_timeout;

  int errors;
  int outputs_checked;
  int taps_checked;
  int commits_immediate;
  int commits_pulse;
  int commits_held;
  int commits_timeout;
  int cancels;
  int cancels_late;
  int pulses_at_arming;
  int resets;
  int order_changes;
  int records;
  int markers_seen;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [ost_pkg::LFSR_W-1:0] lfsr_step(input logic [ost_pkg::LFSR_W-1:0] state);
    return {state[14:0], state[15] ^ state[13] ^ state[12] ^ state[10]};
  endfunction

  function automatic order_t identity_order();
    order_t order;
    for (int slot = 0; slot < LANES; slot++) begin
      order[slot] = LANE_W'(slot);
    end
    return order;
  endfunction

  function automatic order_t random_order();
    order_t order;
    order = identity_order();
    for (int slot = LANES - 1; slot > 0; slot--) begin
      int other;
      logic [LANE_W-1:0] swap;
      other = int'($urandom_range(slot, 0));
      swap = order[slot];
      order[slot] = order[other];
      order[other] = swap;
    end
    return order;
  endfunction

  function automatic logic [CODE_W-1:0] random_code();
    case (code_mode)
      0: return CODE_W'($urandom);
      1: return steady_code;
      default:
      return $urandom_range(
          1, 0
      ) != 0 ? {CODE_W{1'b1}} - CODE_W'($urandom_range(
          2, 0
      )) : CODE_W'($urandom_range(
          2, 0
      ));
    endcase
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle_now, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "too many errors");
    end
  endtask

  task automatic fill_table(input int table_index);
    for (int address = 0; address < WORDS; address++) begin
      memory[table_index][address] = $urandom;
    end
  endtask

  task automatic drive_map();
    map.table_live = '0;
    map.lane_of_table = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      map.table_of_lane[lane] = table_of_lane[lane];
      map.lane_of_table[table_of_lane[lane]] = LANE_W'(lane);
      map.table_live[table_of_lane[lane]] = 1'b1;
      map.lane_generation[lane] = '0;
    end
    map.spare_table = TABLE_W'(spare_table);
    map.generation  = generation;
  endtask

  task automatic reset_tables();
    for (int lane = 0; lane < LANES; lane++) begin
      table_of_lane[lane] = TABLE_W'(lane);
    end
    spare_table = LANES;
    generation = '0;
    armed = 1'b0;
  endtask

  task automatic reset_model();
    model_armed = 1'b0;
    model_held  = 1'b0;
    model_order = identity_order();
    for (int lane = 0; lane < LANES; lane++) begin
      model_table_of_lane[lane] = TABLE_W'(lane);
    end
    model_spare = LANES;
    model_generation = '0;
    model_index = '0;
    model_lfsr = ost_pkg::LFSR_SEED_RESET;
    model_started = 1'b0;
    model_record_index = '0;
    pending.delete();
    expect_select = 1'b0;
  endtask

  // one cycle of the tables, from the requests of the cycle before
  task automatic step_tables();
    if (previous_reset) begin
      reset_tables();
    end else begin
      if (previous_select && armed) begin
        int retired;
        retired = int'(table_of_lane[armed_lane]);
        table_of_lane[armed_lane] = TABLE_W'(spare_table);
        spare_table = retired;
        generation = generation + 1'b1;
        armed = 1'b0;
        last_commit = cycle_now;
      end else if (previous_cancel) begin
        armed = 1'b0;
      end
      if (previous_arm) begin
        armed = 1'b1;
        armed_policy = previous_policy;
        armed_lane = previous_lane;
      end
    end
    drive_map();
    select.armed  = armed;
    select.policy = armed_policy;
  endtask

  task automatic choose_phase();
    valid_percent = $urandom_range(3, 0) == 0 ? 60 : ($urandom_range(1, 0) == 0 ? 100 : 95);
    boundary_permille = $urandom_range(2, 0) == 0 ? 0 : int'($urandom_range(60, 2));
    code_mode = int'($urandom_range(9, 0));
    code_mode = code_mode < 6 ? 0 : (code_mode < 8 ? 1 : 2);
    steady_code = CODE_W'($urandom);
  endtask

  task automatic choose_inputs();
    arm_start = 1'b0;
    cancel = 1'b0;
    order_apply = 1'b0;
    acq_boundary = 1'b0;
    adc_valid = 1'b0;

    if (reset_left > 0) begin
      reset_left--;
      rst_n = 1'b0;
    end else if ($urandom_range(2999, 0) == 0) begin
      reset_left = int'($urandom_range(2, 0));
      rst_n = 1'b0;
    end else begin
      rst_n = 1'b1;
    end

    if (!rst_n) begin
      init_left = int'($urandom_range(40, 1));
      init_busy = 1'b1;
      return;
    end
    init_busy = init_left > 0;
    if (init_left > 0) begin
      init_left--;
    end

    adc_valid = int'($urandom_range(99, 0)) < valid_percent;
    for (int lane = 0; lane < LANES; lane++) begin
      adc_code[lane] = random_code();
      adc_overrange[lane] = $urandom_range(15, 0) == 0;
    end
    acq_boundary = int'($urandom_range(999, 0)) < boundary_permille;
    if ($urandom_range(499, 0) == 0) begin
      overrange_mode = ~overrange_mode;
    end
    if ($urandom_range(999, 0) == 0) begin
      lfsr_seed = ost_pkg::LFSR_W'($urandom_range(16'hFFFF, 1));
    end
    if ($urandom_range(299, 0) == 0) begin
      target_lane = LANE_W'($urandom);
    end
    if ($urandom_range(199, 0) == 0) begin
      record_open = ~record_open;
    end
    if (init_busy) begin
      return;
    end

    // host and scheduler side
    if ($urandom_range(299, 0) == 0) begin
      order_pending = random_order();
      order_apply   = 1'b1;
    end
    if (!armed && !model_armed) begin
      if ($urandom_range(99, 0) == 0) begin
        timeout = $urandom_range(3, 0) == 0 ? 32'd0 : 32'($urandom_range(40, 1));
      end
      if (cycle_now - last_commit >= SPARE_QUIET && $urandom_range(3, 0) == 0) begin
        fill_table(spare_table);
      end
      if ($urandom_range(19, 0) == 0) begin
        arm_start = 1'b1;
        arm_policy = $urandom_range(2, 0) == 0 ? ost_pkg::POLICY_IMMEDIATE :
            ost_pkg::POLICY_BOUNDARY;
        arm_lane = int'($urandom_range(LANES - 1, 0));
      end
    end else if (armed && model_armed && $urandom_range(99, 0) == 0) begin
      cancel = 1'b1;
    end else if (armed && !model_armed && $urandom_range(1, 0) == 0) begin
      // the selected word sits in stage 1 now, so the cancel meets the selection
      cancel = 1'b1;
    end
  endtask

  // order, selection, map and index of the word presented in this cycle
  task automatic present_word();
    logic taken;
    logic chosen;
    logic by_timeout;
    presented_t word_in;

    if (order_apply) begin
      model_order = order_pending;
      order_changes++;
    end
    if (arm_start) begin
      model_armed = 1'b1;
      model_held = 1'b0;
      model_arm_cycle = cycle_now;
      model_policy = arm_policy;
      model_timeout = timeout;
      model_lane = arm_lane;
    end
    if (cancel && model_armed) begin
      model_armed = 1'b0;
      model_held  = 1'b0;
      cancels++;
    end else if (cancel) begin
      cancels_late++;
    end
    if (arm_start && acq_boundary) begin
      pulses_at_arming++;
    end

    taken = adc_valid && !init_busy;
    chosen = 1'b0;
    by_timeout = 1'b0;
    if (model_armed && taken) begin
      by_timeout = model_timeout != 0 && cycle_now >= model_arm_cycle + int'(model_timeout);
      chosen = model_policy == ost_pkg::POLICY_IMMEDIATE || acq_boundary || model_held ||
          by_timeout;
      if (chosen) begin
        if (model_policy == ost_pkg::POLICY_IMMEDIATE) begin
          commits_immediate++;
        end else if (acq_boundary) begin
          commits_pulse++;
        end else if (model_held) begin
          commits_held++;
        end else begin
          commits_timeout++;
        end
        expect_select = 1'b1;
        expect_select_index = model_index;
        expect_select_timeout = model_policy == ost_pkg::POLICY_BOUNDARY && !acq_boundary &&
            !model_held;
        begin
          int retired;
          retired = int'(model_table_of_lane[model_lane]);
          model_table_of_lane[model_lane] = TABLE_W'(model_spare);
          model_spare = retired;
        end
        model_generation = model_generation + 1'b1;
        model_armed = 1'b0;
        model_held = 1'b0;
      end
    end else if (model_armed && acq_boundary) begin
      model_held = 1'b1;
    end

    if (taken) begin
      word_in.cycle = cycle_now;
      word_in.index = model_index;
      word_in.code = adc_code;
      word_in.overrange = adc_overrange;
      word_in.order = model_order;
      word_in.lane_table = model_table_of_lane;
      word_in.generation = model_generation;
      word_in.marker = chosen;
      pending.push_back(word_in);
      model_index = model_index + 1'b1;
    end
  endtask

  // overrange handling, lookups and taps of the word now in stage 1
  task automatic stage_one_word();
    presented_t word_in;
    expected_out_t result;
    expected_tap_t tap_result;
    logic [LANES-1:0][CODE_W-1:0] handled;
    logic [ost_pkg::LFSR_W-1:0] state;
    logic first;

    first = 1'b0;
    if (pending.size() != 0 && pending[0].cycle == cycle_now - 1) begin
      word_in = pending.pop_front();
      for (int lane = 0; lane < LANES; lane++) begin
        handled[lane] = word_in.code[lane];
        if (overrange_mode && word_in.overrange[lane]) begin
          handled[lane] = word_in.code[lane][CODE_W-1] ? {CODE_W{1'b1}} : '0;
        end
      end

      result.cycle = word_in.cycle + LATENCY;
      result.marker = word_in.marker;
      result.generation = word_in.generation;
      for (int slot = 0; slot < LANES; slot++) begin
        int lane;
        int table_index;
        logic [2*ENTRY_W-1:0] table_word;
        lane = int'(word_in.order[slot]);
        table_index = int'(word_in.lane_table[lane]);
        table_word = memory[table_index][handled[lane][CODE_W-1:1]];
        result.sample[slot] = handled[lane][0] ? table_word[2*ENTRY_W-1:ENTRY_W] :
            table_word[ENTRY_W-1:0];
        result.overrange[slot] = word_in.overrange[lane];
      end
      expected_out.push_back(result);

      first = record_open && !model_started;
      state = first ? lfsr_seed : model_lfsr;
      if (first) begin
        model_record_index = word_in.index;
        records++;
      end
      model_lfsr = lfsr_step(state);
      tap_result.cycle = cycle_now + 1;
      tap_result.in_record = record_open;
      tap_result.target_code = handled[target_lane];
      tap_result.target_overrange = word_in.overrange[target_lane];
      tap_result.reference_code = handled[state[LANE_W-1:0]];
      expected_tap.push_back(tap_result);
    end
    if (!record_open) begin
      model_started = 1'b0;
    end else if (first) begin
      model_started = 1'b1;
    end
  endtask

  task automatic check_outputs(input logic expect_started, input logic [INDEX_W-1:0] expect_record,
                               input logic [INDEX_W-1:0] expect_word_index,
                               input order_t expect_order);
    if (!rst_n) begin
      if (out_valid) begin
        fail("out_valid during rst_n");
      end
      return;
    end

    // commit selection
    if (select.select !== due_select) begin
      fail($sformatf("select %b, expected %b", select.select, due_select));
    end else if (due_select && (select.select_index !== due_select_index ||
                                select.select_timeout !== due_select_timeout)) begin
      fail($sformatf(
           "select index %0d timeout %b, expected %0d %b",
           select.select_index,
           select.select_timeout,
           due_select_index,
           due_select_timeout
           ));
    end

    // corrected word
    if (expected_out.size() != 0 && expected_out[0].cycle < cycle_now) begin
      fail("corrected word missing");
      void'(expected_out.pop_front());
    end
    if (expected_out.size() != 0 && expected_out[0].cycle == cycle_now) begin
      expected_out_t result;
      result = expected_out.pop_front();
      if (out_valid !== 1'b1) begin
        fail("out_valid low where a word was due");
      end else begin
        outputs_checked++;
        if (out_marker) begin
          markers_seen++;
        end
        if (out_marker !== result.marker || out_generation !== result.generation) begin
          fail($sformatf(
               "marker %b generation %0d, expected %b %0d",
               out_marker,
               out_generation,
               result.marker,
               result.generation
               ));
        end
        for (int slot = 0; slot < LANES; slot++) begin
          if (out_sample[slot] !== result.sample[slot] ||
              out_overrange[slot] !== result.overrange[slot]) begin
            fail($sformatf(
                 "slot %0d sample %h overrange %b, expected %h %b",
                 slot,
                 out_sample[slot],
                 out_overrange[slot],
                 result.sample[slot],
                 result.overrange[slot]
                 ));
          end
        end
      end
    end else if (out_valid !== 1'b0) begin
      fail("out_valid high where no word was due");
    end

    // taps
    if (expected_tap.size() != 0 && expected_tap[0].cycle == cycle_now) begin
      expected_tap_t tap_result;
      tap_result = expected_tap.pop_front();
      if (tap.valid !== 1'b1) begin
        fail("tap missing");
      end else begin
        taps_checked++;
        if (tap.in_record !== tap_result.in_record ||
            tap.target_code !== tap_result.target_code ||
            tap.target_overrange !== tap_result.target_overrange ||
            tap.reference_code !== tap_result.reference_code) begin
          fail($sformatf(
               "tap %b %h %b %h, expected %b %h %b %h",
               tap.in_record,
               tap.target_code,
               tap.target_overrange,
               tap.reference_code,
               tap_result.in_record,
               tap_result.target_code,
               tap_result.target_overrange,
               tap_result.reference_code
               ));
        end
      end
    end else if (tap.valid !== 1'b0) begin
      fail("tap valid where no word was due");
    end

    // control outputs
    if (ctrl.record_started !== expect_started ||
        (expect_started && ctrl.record_index !== expect_record)) begin
      fail($sformatf(
           "record started %b index %0d, expected %b %0d",
           ctrl.record_started,
           ctrl.record_index,
           expect_started,
           expect_record
           ));
    end
    if (ctrl.word_index !== expect_word_index) begin
      fail($sformatf("word index %0d, expected %0d", ctrl.word_index, expect_word_index));
    end
    if (ctrl.order_active !== expect_order) begin
      fail("order_active differs from the applied order");
    end
  endtask

  initial begin
    int unsigned seed;
    logic expect_started;
    logic [INDEX_W-1:0] expect_record;
    logic [INDEX_W-1:0] expect_word_index;
    order_t expect_order;

    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    errors = 0;
    outputs_checked = 0;
    taps_checked = 0;
    commits_immediate = 0;
    commits_pulse = 0;
    commits_held = 0;
    commits_timeout = 0;
    cancels = 0;
    cancels_late = 0;
    pulses_at_arming = 0;
    resets = 0;
    order_changes = 0;
    records = 0;
    markers_seen = 0;

    cycle_now = 0;
    rst_n = 1'b0;
    reset_left = 3;
    init_left = 0;
    init_busy = 1'b1;
    adc_valid = 1'b0;
    adc_code = '0;
    adc_overrange = '0;
    acq_boundary = 1'b0;
    overrange_mode = 1'b0;
    lfsr_seed = ost_pkg::LFSR_SEED_RESET;
    timeout = '0;
    record_open = 1'b0;
    target_lane = '0;
    order_pending = identity_order();
    armed_policy = ost_pkg::POLICY_IMMEDIATE;
    armed_lane = 0;
    last_commit = 0;
    previous_reset = 1'b1;
    previous_select = 1'b0;
    previous_arm = 1'b0;
    previous_cancel = 1'b0;
    previous_policy = ost_pkg::POLICY_IMMEDIATE;
    previous_lane = 0;
    select.arm_start = 1'b0;
    ctrl.order_apply = 1'b0;
    ctrl.order_pending = order_pending;
    ctrl.record_open = 1'b0;
    ctrl.target_lane = '0;
    reset_tables();
    reset_model();
    drive_map();
    select.armed  = 1'b0;
    select.policy = ost_pkg::POLICY_IMMEDIATE;
    for (int table_index = 0; table_index < TABLES; table_index++) begin
      fill_table(table_index);
    end
    choose_phase();

    for (cycle_now = 0; cycle_now < int'(CYCLES); cycle_now++) begin
      @(negedge clk);
      if (cycle_now % 2000 == 0) begin
        choose_phase();
      end
      step_tables();

      due_select = expect_select;
      due_select_index = expect_select_index;
      due_select_timeout = expect_select_timeout;
      expect_started = model_started;
      expect_record = model_record_index;
      expect_word_index = model_index;
      expect_order = model_order;

      choose_inputs();
      if (!rst_n) begin
        resets++;
        reset_model();
        while (expected_out.size() != 0 && expected_out[$].cycle >= cycle_now) begin
          void'(expected_out.pop_back());
        end
        while (expected_tap.size() != 0 && expected_tap[$].cycle >= cycle_now) begin
          void'(expected_tap.pop_back());
        end
        if (reset_left == 0) begin
          for (int table_index = 0; table_index < TABLES; table_index++) begin
            fill_table(table_index);
          end
        end
      end else begin
        stage_one_word();
        expect_select = 1'b0;
        present_word();
      end

      select.arm_start   = arm_start;
      ctrl.order_apply   = order_apply;
      ctrl.order_pending = order_pending;
      ctrl.record_open   = record_open;
      ctrl.target_lane   = target_lane;

      #1;
      if (rst_n) begin
        check_outputs(expect_started, expect_record, expect_word_index, expect_order);
      end else if (out_valid) begin
        fail("out_valid during rst_n");
      end

      previous_reset = !rst_n;
      previous_select = rst_n && select.select;
      previous_arm = arm_start;
      previous_cancel = cancel;
      previous_policy = arm_policy;
      previous_lane = arm_lane;
    end

    $display(
        "outputs %0d taps %0d markers %0d commits: immediate %0d pulse %0d held %0d timeout %0d",
        outputs_checked, taps_checked, markers_seen, commits_immediate, commits_pulse,
        commits_held, commits_timeout);
    $display("cancels %0d (%0d meeting a selection) pulses at arming %0d resets %0d", cancels,
             cancels_late, pulses_at_arming, resets);
    $display("order changes %0d records %0d", order_changes, records);
    if (commits_immediate == 0 || commits_pulse == 0 || commits_held == 0 ||
        commits_timeout == 0 || cancels == 0 || cancels_late == 0 || pulses_at_arming == 0 || resets == 0 || order_changes == 0 ||
        records == 0 || markers_seen == 0) begin
      fail("a stimulus class was never exercised");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL with %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

  // lane reads, data one cycle after enable
  always @(posedge clk) begin
    for (int table_index = 0; table_index < TABLES; table_index++) begin
      if (lane_read.enable[table_index]) begin
        lane_read.data[table_index] <= memory[table_index][lane_read.addr[table_index]];
      end
    end
  end

endmodule
