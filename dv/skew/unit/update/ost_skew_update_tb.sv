module ost_skew_update_tb;
  import ost_skew_pkg::*;

  parameter int unsigned SLOTS = 16;
  parameter int unsigned BLOCKS = 60;
  parameter int unsigned PLANT_BLOCKS = 16;

  // the result comes UPDATE_LATENCY cycles after the last word, counted here from the cycle after
  localparam int unsigned RESULT_DELAY = UPDATE_LATENCY - 1;

  import "DPI-C" function void model_configure(
    int slots,
    int seed
  );
  import "DPI-C" function longint model_get_stat(
    int kind,
    int index
  );
  import "DPI-C" function void model_set_stat(
    int kind,
    int index,
    longint value
  );
  import "DPI-C" function void model_random_stats(
    int block_log2,
    int power,
    int spread,
    int lock,
    int clip
  );
  import "DPI-C" function void model_plant_stats(
    int input_kind,
    int seed,
    int block_log2
  );
  import "DPI-C" function void model_two_tone_stats(
    int seed,
    int block_log2,
    int phase_step
  );
  import "DPI-C" function int model_limit_stats(
    int kind,
    int above,
    int block_log2
  );
  import "DPI-C" function int model_locked_tone_stats(
    int seed,
    int above,
    int block_log2
  );
  import "DPI-C" function void model_set_live(
    int kind,
    int slot,
    int value
  );
  import "DPI-C" function int model_get_live(
    int kind,
    int slot
  );
  import "DPI-C" function void model_set_settings(
    int lim_clip,
    int lim_activity,
    int lim_locked,
    int lim_narrow,
    int lim_regular,
    int lim_converged,
    int conv_blocks,
    int mu_acq,
    int mu_track,
    int mu_bw,
    int acq_blocks,
    int clamp_gain,
    int clamp_delay,
    int clamp_bw
  );
  import "DPI-C" function int model_run(int block_log2);
  import "DPI-C" function longint model_lag0_peak();
  import "DPI-C" function int model_narrow();
  import "DPI-C" function int model_delay_hold();
  import "DPI-C" function longint model_lag1_mean();
  import "DPI-C" function longint model_delay_sensitivity();
  import "DPI-C" function int model_high_band_stats(
    int above,
    int block_log2
  );
  import "DPI-C" function void model_take();
  import "DPI-C" function int model_next(
    int kind,
    int slot
  );
  import "DPI-C" function int model_clamped_now();
  import "DPI-C" function int model_converged_rise();
  import "DPI-C" function int model_state(int which);
  import "DPI-C" function void model_restart();
  import "DPI-C" function void model_reset();

  typedef enum int {
    CAUSE_NONE,
    CAUSE_ARMED,
    CAUSE_RESTART,
    CAUSE_REFUSED,
    CAUSE_ADAPT,
    CAUSE_BYPASS,
    CAUSE_RESET,
    CAUSE_HOST,
    CAUSE_HOST_LATE
  } cause_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int errors = 0;
  int results_seen = 0;
  int loads_seen = 0;
  int code_count[8];
  int host_held = 0;

  ost_skew_block_if #(.SLOTS(SLOTS)) block_link ();
  ost_skew_update_if #(.SLOTS(SLOTS)) update_link ();
  ost_skew_ctrl_if ctrl_link ();

  ost_skew_update #(
      .SLOTS(SLOTS)
  ) u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .block (block_link.update),
      .update(update_link.update),
      .ctrl  (ctrl_link.update)
  );

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // expectations of the bench model
  bit expect_result;
  longint unsigned expect_cycle;
  block_code_e expect_code;
  bit expect_load;
  longint unsigned load_cycle;

  // results and loads, checked at each rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (ctrl_link.result_valid) begin
        results_seen++;
        if (!expect_result || cycle != expect_cycle || ctrl_link.result_code != expect_code) begin
          $error("cycle %0d: result %s, expected %s at %0d (pending %0b)", cycle,
                 ctrl_link.result_code.name(), expect_code.name(), expect_cycle, expect_result);
          errors++;
        end
        expect_result = 1'b0;
      end else if (expect_result && cycle >= expect_cycle) begin
        $error("cycle %0d: no result, expected %s at %0d", cycle, expect_code.name(), expect_cycle);
        errors++;
        expect_result = 1'b0;
      end

      if (update_link.load) begin
        loads_seen++;
        if (!expect_load || cycle != load_cycle) begin
          $error("cycle %0d: load not expected", cycle);
          errors++;
        end
        if (update_link.armed) begin
          $error("cycle %0d: load while armed", cycle);
          errors++;
        end
      end
    end
  end

  // the longest engine run, from the statistics to its result
  longint unsigned engine_start = 0;
  longint unsigned engine_longest = 0;
  logic engine_ready_before = 1'b0;

  always @(posedge clk) begin
    if (u_dut.u_engine.start) begin
      engine_start = cycle;
    end
    if (u_dut.engine_ready && !engine_ready_before && cycle - engine_start > engine_longest) begin
      engine_longest = cycle - engine_start;
    end
    engine_ready_before = u_dut.engine_ready;
  end

  // bench settings
  int lim_clip;
  int lim_activity;
  int lim_locked;
  int lim_narrow;
  int lim_regular;
  int lim_converged;
  int conv_blocks;
  int mu_acq;
  int mu_track;
  int mu_bw;
  int acq_blocks;
  int clamp_limit[3];

  task automatic apply_settings();
    ctrl_link.lim_clip = 16'(lim_clip);
    ctrl_link.lim_activity = 32'(lim_activity);
    ctrl_link.lim_locked = 16'(lim_locked);
    ctrl_link.lim_narrow = 16'(lim_narrow);
    ctrl_link.lim_regular = 16'(lim_regular);
    ctrl_link.lim_converged = 16'(lim_converged);
    ctrl_link.conv_blocks = 8'(conv_blocks);
    ctrl_link.mu_acq = 8'(mu_acq);
    ctrl_link.mu_track = 8'(mu_track);
    ctrl_link.mu_bw = 8'(mu_bw);
    ctrl_link.acq_blocks = 16'(acq_blocks);
    ctrl_link.clamp_gain = 16'(clamp_limit[0]);
    ctrl_link.clamp_delay = 16'(clamp_limit[1]);
    ctrl_link.clamp_bw = 16'(clamp_limit[2]);
    model_set_settings(lim_clip, lim_activity, lim_locked, lim_narrow, lim_regular, lim_converged,
                       conv_blocks, mu_acq, mu_track, mu_bw, acq_blocks, clamp_limit[0],
                       clamp_limit[1], clamp_limit[2]);
  endtask

  task automatic default_settings();
    lim_clip = LIM_CLIP_RESET;
    lim_activity = LIM_ACTIVITY_RESET;
    lim_locked = LIM_LOCKED_RESET;
    lim_narrow = LIM_NARROW_RESET;
    lim_regular = LIM_REGULAR_RESET;
    lim_converged = LIM_CONVERGED_RESET;
    conv_blocks = CONV_BLOCKS_RESET;
    mu_acq = MU_ACQ_RESET;
    mu_track = MU_TRACK_RESET;
    mu_bw = MU_BW_RESET;
    acq_blocks = ACQ_BLOCKS_RESET;
    clamp_limit[0] = CLAMP_GAIN_RESET;
    clamp_limit[1] = CLAMP_DELAY_RESET;
    clamp_limit[2] = CLAMP_BW_RESET;
    apply_settings();
  endtask

  // live set, the same in the model and on the interface
  task automatic set_live(int kind, int slot, int value);
    model_set_live(kind, slot, value);
    case (kind)
      0: update_link.live_gain[slot] = 16'(value);
      1: update_link.live_delay[slot] = 16'(value);
      default: update_link.live_bw[slot] = 16'(value);
    endcase
  endtask

  task automatic random_live(int magnitude);
    for (int kind = 0; kind < 3; kind++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        set_live(kind, slot, $urandom_range(2 * magnitude) - magnitude);
      end
    end
  endtask

  task automatic follow_live();
    for (int kind = 0; kind < 3; kind++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        set_live(kind, slot, model_get_live(kind, slot));
      end
    end
  endtask

  task automatic load_snapshot(int block_log2);
    logic [SLOTS-1:0][SUM_ACC_W-1:0] slot_sums;
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lag = 0; lag < LAGS; lag++) begin
        block_link.lag[lag][slot] = LAG_ACC_W'(model_get_stat(lag, slot));
      end
      slot_sums[slot] = SUM_ACC_W'(model_get_stat(3, slot));
      block_link.parity_sum[slot] = SUM_ACC_W'(model_get_stat(4, slot));
    end
    for (int k = 0; k < SENS_KINDS; k++) begin
      block_link.sens[k] = SENS_ACC_W'(model_get_stat(5, k));
    end
    block_link.sum = slot_sums;
    block_link.clip_count = CLIP_COUNT_W'(model_get_stat(6, 0));
    block_link.words = WORD_COUNT_W'(model_get_stat(7, 0));
    block_link.block_log2 = 5'(block_log2);
  endtask

  task automatic check_flags(string where);
    bit acquisition;
    acquisition = model_state(0) < acq_blocks;
    if (ctrl_link.converged !== 1'(model_state(
            2
        )) || ctrl_link.clamped !== 1'(model_state(
            3
        )) || ctrl_link.acquisition !== acquisition) begin
      $error("cycle %0d %s: flags converged %0b clamped %0b acquisition %0b, model %0d %0d %0b",
             cycle, where, ctrl_link.converged, ctrl_link.clamped, ctrl_link.acquisition,
             model_state(2), model_state(3), acquisition);
      errors++;
    end
  endtask

  // The settings that an update samples, moved while it runs to show that it kept its own.
  task automatic disturb_settings();
    ctrl_link.lim_clip = ~ctrl_link.lim_clip;
    ctrl_link.lim_activity = ~ctrl_link.lim_activity;
    ctrl_link.lim_locked = ctrl_link.lim_locked + 16'd1000;
    ctrl_link.lim_narrow = ~ctrl_link.lim_narrow;
    ctrl_link.lim_regular = ctrl_link.lim_regular ^ 16'h5A5A;
    ctrl_link.lim_converged = ctrl_link.lim_converged ^ 16'h00FF;
    ctrl_link.conv_blocks = ctrl_link.conv_blocks + 8'd3;
    ctrl_link.mu_acq = ~ctrl_link.mu_acq;
    ctrl_link.mu_track = ~ctrl_link.mu_track;
    ctrl_link.mu_bw = ctrl_link.mu_bw + 8'd77;
    ctrl_link.clamp_gain = ctrl_link.clamp_gain >> 2;
    ctrl_link.clamp_delay = ctrl_link.clamp_delay >> 3;
    ctrl_link.clamp_bw = ctrl_link.clamp_bw >> 1;
  endtask

  // One whole block: its end in the cycle after the last word, the statistics STATS_LATENCY cycles
  // after that word, then the result, or the abandonment by cause at offset cycles after the end.
  task automatic run_block(int block_log2, cause_e cause, int offset);
    int code;
    bit used;
    bit taken;
    longint unsigned end_cycle;

    code = model_run(block_log2);
    used = code == CODE_UPDATED || code == CODE_NARROWBAND;
    code_count[code]++;

    @(negedge clk);
    block_link.ending = 1'b1;
    end_cycle = cycle;
    expect_result = 1'b1;
    expect_cycle = end_cycle + RESULT_DELAY;
    expect_code = block_code_e'(code);
    expect_load = used;
    load_cycle = expect_cycle;

    // the end pulse and the statistics, STATS_LATENCY cycles after the last word, run beside the
    // causes so that a cause can meet the end in its own cycle
    fork
      begin
        @(negedge clk);
        block_link.ending = 1'b0;
        if ($urandom_range(1) == 0) begin
          disturb_settings();
        end
        while (cycle < end_cycle + STATS_LATENCY - 1) @(negedge clk);
        load_snapshot(block_log2);
        block_link.done = 1'b1;
        @(negedge clk);
        block_link.done = 1'b0;
      end
    join_none

    if (offset > 0) begin
      @(negedge clk);
    end

    // the update is busy from the end on
    while (cycle < end_cycle + offset && cycle < expect_cycle) begin
      if (!ctrl_link.update_busy) begin
        $error("cycle %0d: update not busy", cycle);
        errors++;
      end
      @(negedge clk);
    end

    taken = 1'b0;
    case (cause)
      CAUSE_ARMED: begin
        update_link.armed = 1'b1;
        expect_cycle = cycle;
        expect_code = CODE_DISCARDED;
        expect_load = 1'b0;
        repeat (3) @(negedge clk);
        update_link.armed = 1'b0;
      end
      CAUSE_RESTART, CAUSE_ADAPT, CAUSE_BYPASS: begin
        if (cause == CAUSE_RESTART) ctrl_link.restart = 1'b1;
        if (cause == CAUSE_ADAPT) ctrl_link.adapt = 1'b0;
        if (cause == CAUSE_BYPASS) ctrl_link.bypass = 1'b1;
        expect_cycle = cycle + 1;
        expect_code  = CODE_DISCARDED;
        expect_load  = 1'b0;
        if (cause == CAUSE_RESTART) model_restart();
        @(negedge clk);
        ctrl_link.restart = 1'b0;
        ctrl_link.adapt   = 1'b1;
        ctrl_link.bypass  = 1'b0;
        @(negedge clk);
      end
      // A host COMMIT or REVERT arms in this cycle, so the parameter unit refuses a load of the
      // same cycle and shows the commit armed from the next.
      CAUSE_HOST: begin
        update_link.host_arm = 1'b1;
        update_link.refused = update_link.load;
        expect_load = used && cycle == load_cycle;
        expect_cycle = cycle + 1;
        expect_code = CODE_DISCARDED;
        if (!used && cycle == load_cycle) host_held++;
        if (expect_load && !update_link.load) begin
          $error("cycle %0d: no load to refuse", cycle);
          errors++;
        end
        @(negedge clk);
        update_link.host_arm = 1'b0;
        update_link.refused = 1'b0;
        update_link.armed = 1'b1;
        repeat (3) @(negedge clk);
        update_link.armed = 1'b0;
      end
      CAUSE_RESET: begin
        rst_n = 1'b0;
        expect_result = 1'b0;
        expect_load = 1'b0;
        model_reset();
        follow_live();
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
      end
      default: begin
        while (cycle < expect_cycle) @(negedge clk);
        if (cause == CAUSE_REFUSED && used) begin
          update_link.refused = 1'b1;
          expect_cycle = cycle + 1;
          expect_code = CODE_DISCARDED;
        end else if (used) begin
          taken = 1'b1;
        end
        if (used) begin
          if (!update_link.load) begin
            $error("cycle %0d: no load for %s", cycle, expect_code.name());
            errors++;
          end
          for (int slot = 0; slot < SLOTS; slot++) begin
            if (update_link.gain[slot] !== 16'(model_next(
                    0, slot
                )) || update_link.delay[slot] !== 16'(model_next(
                    1, slot
                )) || update_link.bw[slot] !== 16'(model_next(
                    2, slot
                ))) begin
              $error("cycle %0d slot %0d: set %0d %0d %0d, model %0d %0d %0d", cycle, slot,
                     update_link.gain[slot], update_link.delay[slot], update_link.bw[slot],
                     model_next(0, slot), model_next(1, slot), model_next(2, slot));
              errors++;
            end
          end
          if (taken && (ctrl_link.clamp_event !== 1'(model_clamped_now())
              || ctrl_link.converged_event !== 1'(model_converged_rise()))) begin
            $error("cycle %0d: events clamp %0b converged %0b, model %0d %0d", cycle,
                   ctrl_link.clamp_event, ctrl_link.converged_event, model_clamped_now(),
                   model_converged_rise());
            errors++;
          end
        end
        @(negedge clk);
        update_link.refused = 1'b0;
        // a host command in the cycle after the result finds the update over
        update_link.host_arm = cause == CAUSE_HOST_LATE && !used;
        @(negedge clk);
        update_link.host_arm = 1'b0;
      end
    endcase

    apply_settings();
    if (taken) begin
      model_take();
      follow_live();
    end
    // statistics that arrive after an abandonment start nothing
    while (cycle <= end_cycle + STATS_LATENCY) @(negedge clk);
    if (expect_result) begin
      $error("cycle %0d: result %s never came", cycle, expect_code.name());
      errors++;
      expect_result = 1'b0;
    end
    if (ctrl_link.update_busy) begin
      $error("cycle %0d: update still busy", cycle);
      errors++;
    end
    check_flags(cause.name());
  endtask

  task automatic run_cut();
    @(negedge clk);
    block_link.done = 1'b1;
    block_link.cut = 1'b1;
    expect_result = 1'b1;
    expect_cycle = cycle;
    expect_code = CODE_DISCARDED;
    expect_load = 1'b0;
    @(negedge clk);
    block_link.done = 1'b0;
    block_link.cut  = 1'b0;
    @(negedge clk);
  endtask

  // The regularization and the bandwidth's loop gain drawn at random, a quarter of the draws with
  // no regularization and the bandwidth on the scheduled loop gain, which is the law without them.
  task automatic random_bandwidth_settings();
    int choice;
    choice = $urandom_range(3);
    unique case (choice)
      0: begin
        lim_regular = 0;
        mu_bw = (model_state(0) < acq_blocks) ? mu_acq : mu_track;
      end
      1: begin
        lim_regular = $urandom_range(16'hFFFF);
        mu_bw = $urandom_range(8'hFF);
      end
      2: begin
        lim_regular = $urandom_range(16'h2000);
        mu_bw = $urandom_range(16);
      end
      default: begin
        lim_regular = LIM_REGULAR_RESET;
        mu_bw = MU_BW_RESET;
      end
    endcase
    apply_settings();
  endtask

  // scenarios
  task automatic random_blocks(int count);
    for (int block_index = 0; block_index < count; block_index++) begin
      int block_log2;
      block_log2 = $urandom_range(BLOCK_LOG2_MAX, BLOCK_LOG2_MIN);
      random_bandwidth_settings();
      model_random_stats(block_log2, $urandom_range(20000, 2), $urandom_range(3000),
                         ($urandom_range(4) == 0) ? $urandom_range(40) : 0, ($urandom_range(4
                         ) == 0) ? $urandom_range(100000) : 0);
      if ($urandom_range(8) == 0) begin
        run_cut();
      end
      run_block(block_log2, CAUSE_NONE, 0);
    end
    default_settings();
  endtask

  task automatic abandon_blocks();
    int offsets[8] = '{
        0,
        1,
        2,
        STATS_LATENCY - 1,
        STATS_LATENCY,
        100,
        RESULT_DELAY - 1,
        RESULT_DELAY
    };
    for (int cause = CAUSE_ARMED; cause <= CAUSE_HOST; cause++) begin
      foreach (offsets[i]) begin
        model_random_stats(BLOCK_LOG2_MIN, 4000, 500, 0, 0);
        run_block(BLOCK_LOG2_MIN, cause_e'(cause), offsets[i]);
      end
    end
  endtask

  // Held blocks with a host command arming one cycle before the result cycle, in it, one cycle
  // after it and not at all, and used blocks with one in the result cycle.
  task automatic host_blocks();
    cause_e causes[4] = '{CAUSE_HOST, CAUSE_HOST, CAUSE_HOST_LATE, CAUSE_NONE};
    int offsets[4] = '{RESULT_DELAY - 1, RESULT_DELAY, 0, 0};
    for (int round = 0; round < 3; round++) begin
      foreach (causes[i]) begin
        int code;
        unique case (round)
          0: model_random_stats(BLOCK_LOG2_MIN, 40, 500, 0, 0);
          1: model_random_stats(BLOCK_LOG2_MIN, 4000, 500, 0, 60000);
          default: model_random_stats(BLOCK_LOG2_MIN, 4000, 500, 3000, 0);
        endcase
        code = model_run(BLOCK_LOG2_MIN);
        if (code == CODE_UPDATED || code == CODE_NARROWBAND) begin
          $error("round %0d: statistics meant to be held give %0d", round, code);
          errors++;
        end
        run_block(BLOCK_LOG2_MIN, causes[i], offsets[i]);
      end
    end
    for (int block_index = 0; block_index < 4; block_index++) begin
      model_random_stats(BLOCK_LOG2_MIN, 4000, 500, 0, 0);
      run_block(BLOCK_LOG2_MIN, CAUSE_HOST, RESULT_DELAY);
    end
  endtask

  task automatic clamp_blocks();
    int limits[4] = '{0, 1, 7, 300};
    for (int kind = 0; kind < 3; kind++) begin
      foreach (limits[i]) begin
        default_settings();
        clamp_limit[kind] = limits[i];
        apply_settings();
        random_live(400);
        model_random_stats(BLOCK_LOG2_MIN + 2, 6000, 3000, 0, 0);
        run_block(BLOCK_LOG2_MIN + 2, CAUSE_NONE, 0);
      end
    end
    default_settings();
  endtask

  // Two silent neighbours give a lag-1 divisor of zero, whose quotient the numerics fix at 0. Their
  // lag-0 errors are near -1, so the lag-0 bound holds every such block as LOCKED whatever the
  // quotient, and these blocks only show that the zero divisor does not stall the update.
  task automatic zero_divisor_blocks();
    for (int block_index = 0; block_index < 8; block_index++) begin
      default_settings();
      lim_narrow = 16'hFFFF;
      apply_settings();
      model_random_stats(BLOCK_LOG2_MIN, 4000, 500, 0, 0);
      for (int slot = SLOTS / 2 - 1; slot <= SLOTS / 2; slot++) begin
        model_set_stat(0, slot, 0);
        model_set_stat(3, slot, 0);
        model_set_stat(4, slot, 0);
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        model_set_stat(1, slot, 0);
      end
      if (model_run(BLOCK_LOG2_MIN) != CODE_LOCKED) begin
        $error("silent neighbours not held as LOCKED");
        errors++;
      end
      run_block(BLOCK_LOG2_MIN, CAUSE_NONE, 0);
    end
    default_settings();
  endtask

  task automatic schedule_blocks();
    acq_blocks = 3;
    conv_blocks = 2;
    lim_converged = 2000;
    mu_acq = 200;
    mu_track = 5;
    apply_settings();
    for (int block_index = 0; block_index < 12; block_index++) begin
      model_random_stats(BLOCK_LOG2_MIN, 3000, (block_index < 6) ? 2000 : 20, 0, 0);
      run_block(BLOCK_LOG2_MIN, (block_index == 8) ? CAUSE_RESTART : CAUSE_NONE, 50);
    end
    default_settings();
  endtask

  // blocks measured on the plant, the live set following each update taken
  task automatic plant_blocks(int seed);
    for (int input_kind = 0; input_kind < 6; input_kind++) begin
      model_plant_stats(input_kind, seed + input_kind, BLOCK_LOG2_MIN);
      run_block(BLOCK_LOG2_MIN, CAUSE_NONE, 0);
    end
    // a narrowband limit the acceptance input passes, and a short acquisition
    lim_narrow = 256;
    acq_blocks = 3;
    lim_converged = 400;
    conv_blocks = 2;
    apply_settings();
    for (int block_index = 0; block_index < PLANT_BLOCKS; block_index++) begin
      // every fourth block runs against tight clamps
      for (int kind = 0; kind < 3; kind++) begin
        clamp_limit[kind] = (block_index % 4 == 3) ? $urandom_range(60) : CLAMP_GAIN_RESET;
      end
      apply_settings();
      model_plant_stats((block_index % 5 == 4) ? 5 : 0, seed, BLOCK_LOG2_MIN + block_index % 3);
      run_block(BLOCK_LOG2_MIN + block_index % 3, CAUSE_NONE, 0);
    end
    default_settings();
  endtask

  // The regularization from none to its largest value and the bandwidth's loop gain from none to
  // its largest, on the acceptance input, with the bandwidth updated in at least one block.
  task automatic regular_blocks(int seed);
    int regular[4] = '{0, 1, LIM_REGULAR_RESET, 16'hFFFF};
    int gain[4] = '{-1, 0, MU_BW_RESET, 255};
    int updated;
    updated = 0;
    foreach (regular[i]) begin
      lim_narrow = 256;
      lim_regular = regular[i];
      mu_bw = (gain[i] < 0) ? ((model_state(0) < acq_blocks) ? mu_acq : mu_track) : gain[i];
      apply_settings();
      model_plant_stats(0, seed + 20 + i, BLOCK_LOG2_MIN);
      if (model_run(BLOCK_LOG2_MIN) == CODE_UPDATED) updated++;
      run_block(BLOCK_LOG2_MIN, CAUSE_NONE, 0);
    end
    if (updated == 0) begin
      $error("no regularized block updated the bandwidth");
      errors++;
    end
    default_settings();
  endtask

  // two equal tones at 0.1 and 0.4 fs on a matched plant, over the sum of their phases
  task automatic two_tone_blocks(int seed);
    int locked;
    locked = 0;
    for (int kind = 0; kind < 3; kind++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        set_live(kind, slot, 0);
      end
    end
    for (int phase_step = 0; phase_step < 8; phase_step++) begin
      model_two_tone_stats(seed + phase_step, BLOCK_LOG2_MIN, phase_step);
      if (model_run(BLOCK_LOG2_MIN) == CODE_LOCKED) locked++;
      run_block(BLOCK_LOG2_MIN, CAUSE_NONE, 0);
    end
    if (locked == 0) begin
      $error("two tones at 0.1 and 0.4 fs never held as LOCKED");
      errors++;
    end

    // At a phase sum of 0 the pattern lies in lag 0 and only the lag-0 bound holds the block.
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      int code;
      model_two_tone_stats(seed + 8 + repeat_index, BLOCK_LOG2_MIN, 0);
      code = model_run(BLOCK_LOG2_MIN);
      if (code != CODE_LOCKED || model_narrow() == 0 || model_lag0_peak() <= (64'sd1 << 21)) begin
        $error("two tones at phase sum 0: model code %0d, narrow %0d, lag-0 peak %0d", code,
               model_narrow(), model_lag0_peak());
        errors++;
      end
      run_block(BLOCK_LOG2_MIN, CAUSE_NONE, 0);
    end
  endtask

  // each bound of the residual test just below its limit and just past it, the lag-0 error on
  // NARROWBAND blocks
  task automatic limit_blocks();
    for (int kind = 0; kind < 3; kind++) begin
      for (int above = 0; above < 2; above++) begin
        int block_log2;
        int found;
        int code;
        lim_narrow = (kind == 2) ? 16'hFFFF : LIM_NARROW_RESET;
        apply_settings();
        block_log2 = BLOCK_LOG2_MIN + $urandom_range(2);
        found = model_limit_stats(kind, above, block_log2);
        code = model_run(block_log2);
        if (found != kind || (above != 0) != (code == CODE_LOCKED)
            || (kind == 2 && above == 0 && code != CODE_NARROWBAND)) begin
          $error("residual bound %0d above %0d: limit of bound %0d met, model code %0d", kind,
                 above, found, code);
          errors++;
        end
        run_block(block_log2, CAUSE_NONE, 0);
      end
    end
    default_settings();
  endtask

  // a tone locked at fs/SLOTS just below and just past the spread limit of LOCKED
  task automatic locked_tone_blocks(int seed);
    for (int above = 0; above < 2; above++) begin
      int code;
      if (model_locked_tone_stats(seed, above, BLOCK_LOG2_MIN) == 0) begin
        $error("locked tone: spread limit not met");
        errors++;
      end
      code = model_run(BLOCK_LOG2_MIN);
      if ((above != 0) && code != CODE_LOCKED) begin
        $error("locked tone past the spread limit: model code %0d", code);
        errors++;
      end
      run_block(BLOCK_LOG2_MIN, CAUSE_NONE, 0);
    end
  endtask

  // delay hold bounds of the update law, relative
  localparam longint HIGH_BAND_LAG1_MEAN = -(64'sd7 << 21);
  localparam longint WEAK_DELAY_SENSITIVITY = 64'sd1 << 18;

  // plant inputs of the model: a sine above the band of the filters and one just inside it
  localparam int INPUT_HIGH_BAND = 6;
  localparam int INPUT_BELOW_HIGH_BAND = 7;

  task automatic ramp_delays();
    for (int kind = 0; kind < 3; kind++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        set_live(kind, slot, (kind == 1) ? 7 * slot - 50 : 0);
      end
    end
  endtask

  // the model's run against the delay hold, before the block runs on the update
  task automatic check_delay_hold(string what, int block_log2, bit held, block_code_e code);
    int code_now;
    bit moved;
    code_now = model_run(block_log2);
    if (code_now != int'(code)) begin
      $error("%s: model code %0d, expected %s", what, code_now, code.name());
      errors++;
    end
    if (model_delay_hold() != int'(held) || (model_lag1_mean() < HIGH_BAND_LAG1_MEAN) != held) begin
      $error("%s: model hold %0d at m_1 %0d, expected %0b", what, model_delay_hold(),
             model_lag1_mean(), held);
      errors++;
    end
    if (model_delay_sensitivity() < WEAK_DELAY_SENSITIVITY
        && model_delay_sensitivity() > -WEAK_DELAY_SENSITIVITY) begin
      $error("%s: k_1 %0d holds the delay alone", what, model_delay_sensitivity());
      errors++;
    end

    moved = 1'b0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      bit gain_moved;
      bit bw_moved;
      gain_moved = model_next(0, slot) != model_get_live(0, slot);
      bw_moved   = model_next(2, slot) != model_get_live(2, slot);
      if (model_next(1, slot) != model_get_live(1, slot)) moved = 1'b1;
      if (held && (gain_moved || bw_moved)) begin
        $error("%s: slot %0d gain or bandwidth stepped with the delay held", what, slot);
        errors++;
      end
    end
    if (moved == held) begin
      $error("%s: delays moved %0b with the delay held %0b", what, moved, held);
      errors++;
    end
  endtask

  // A lag-1 mean below -7/8 holds the delay as a weak k_1 does, so the block is NARROWBAND with
  // every step zero. Blocks exactly at the bound and one below it, and sines on either side of
  // 0.42 fs, each from live delays on a ramp.
  task automatic high_band_blocks(int seed);
    for (int above = 0; above < 2; above++) begin
      int block_log2;
      block_log2 = $urandom_range(BLOCK_LOG2_MAX, BLOCK_LOG2_MIN + 1);
      ramp_delays();
      if (model_high_band_stats(above, block_log2) == 0) begin
        $error("m_1 bound less %0d: no block found", above);
        errors++;
      end
      check_delay_hold($sformatf("m_1 at the bound less %0d", above), block_log2, above != 0,
                       (above != 0) ? CODE_NARROWBAND : CODE_UPDATED);
      run_block(block_log2, CAUSE_NONE, 0);
    end

    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      ramp_delays();
      model_plant_stats(INPUT_HIGH_BAND, seed + 40 + repeat_index, BLOCK_LOG2_MIN);
      check_delay_hold("sine above 0.42 fs", BLOCK_LOG2_MIN, 1'b1, CODE_NARROWBAND);
      run_block(BLOCK_LOG2_MIN, CAUSE_NONE, 0);

      ramp_delays();
      model_plant_stats(INPUT_BELOW_HIGH_BAND, seed + 50 + repeat_index, BLOCK_LOG2_MIN);
      check_delay_hold("sine below 0.42 fs", BLOCK_LOG2_MIN, 1'b0, CODE_NARROWBAND);
      run_block(BLOCK_LOG2_MIN, CAUSE_NONE, 0);
    end
  endtask

  initial begin
    int seed;
    // the simulator's seed drives both sides
    seed = int'($urandom_range(1_000_000));
    model_configure(SLOTS, seed);

    block_link.done = 1'b0;
    block_link.cut = 1'b0;
    block_link.ending = 1'b0;
    block_link.running = 1'b0;
    ctrl_link.adapt = 1'b1;
    ctrl_link.bypass = 1'b0;
    update_link.armed = 1'b0;
    update_link.refused = 1'b0;
    update_link.host_arm = 1'b0;
    ctrl_link.restart = 1'b0;
    default_settings();
    follow_live();
    model_random_stats(BLOCK_LOG2_MIN, 1000, 100, 0, 0);
    load_snapshot(BLOCK_LOG2_MIN);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    plant_blocks(seed);
    regular_blocks(seed);
    two_tone_blocks(seed);
    limit_blocks();
    locked_tone_blocks(seed);
    high_band_blocks(seed);
    random_blocks(BLOCKS);
    abandon_blocks();
    host_blocks();
    clamp_blocks();
    zero_divisor_blocks();
    schedule_blocks();

    $display("update bench: %0d results, %0d loads, codes %p, longest engine run %0d cycles",
             results_seen, loads_seen, code_count, engine_longest);
    if (host_held < 3) begin
      $error("only %0d held blocks met a host command in their result cycle", host_held);
      errors++;
    end
    if (errors != 0 || loads_seen == 0) begin
      $error("update bench failed with %0d errors", errors);
    end else begin
      $display("update bench passed");
    end
    $finish;
  end

endmodule
