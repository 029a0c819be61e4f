// absolute mode: statistics with the prepass, table pass, curve pass, resets and the budget

typedef enum int {
  LEVELS_NONE = 0,
  LEVELS_TARGET = 1,
  LEVELS_REFERENCE = 2
} level_source_e;

longint target_level[CODES];
longint reference_level[CODES];
int curve_point[CODES];
level_source_e level_source;
int level_beats;
int solve_curve_done_count;
int build_curve_done_count;
int curve_valid_seen;
int busy_dropped;
int last_budget;

// levels on the match interface against the model
always @(posedge clk) begin
  if (match.valid && match.ready && level_source != LEVELS_NONE) begin
    longint expected;
    level_beats = level_beats + 1;
    expected = level_source == LEVELS_TARGET ? target_level[match.code]
        : reference_level[match.code];
    if (longint'(signed'(match.level)) != expected) begin
      if (errors < 40) begin
        $error("%s level k=%0d got %0d, model %0d",
               level_source == LEVELS_TARGET ? "table" : "curve", match.code, signed'(match.level),
               expected);
      end
      errors++;
    end
    if (match.last != (match.code == CODE_W'(CODES - 1))) begin
      $error("level k=%0d with last %0b", match.code, match.last);
      errors++;
    end
  end
  if (solve_ctrl.curve_done) begin
    solve_curve_done_count = solve_curve_done_count + 1;
  end
  if (build_ctrl.curve_done) begin
    build_curve_done_count = build_curve_done_count + 1;
  end
end

task automatic absolute_limits(input int lim_end);
  set_limits(16'h1400, 256, 16'h0800, 1, 16'h0080, 16'h0004);
  cfg.limit_tail = 16'h0040;
  cfg.limit_end  = LIMIT_W'(lim_end);
endtask

// the curve memories as the build left them
task automatic check_curve_memories(input string name);
  int wrong;
  logic [CURVE_W-1:0] even;
  logic [CURVE_W-1:0] odd;
  wrong = 0;
  for (int m = 0; m < WORDS; m++) begin
    even = u_build.u_entry.u_curve_even.g_macro.u_macro.mem[m][CURVE_W-1:0];
    odd  = u_build.u_entry.u_curve_odd.g_macro.u_macro.mem[m][CURVE_W-1:0];
    if (int'(signed'(even)) != curve_point[2*m] || int'(signed'(odd)) != curve_point[2*m+1]) begin
      if (wrong < 10) begin
        $error("%s: curve word %0d holds %0d %0d, model %0d %0d", name, m, signed'(even),
               signed'(odd), curve_point[2*m], curve_point[2*m+1]);
      end
      wrong++;
    end
  end
  errors += wrong;
  checks++;
endtask

// one absolute calibration through both units as the scheduler runs it; reset_at counts cycles
// from the start of the table pass (reset_pass 1) or of the curve pass (reset_pass 2)
task automatic run_absolute(input string name, input longint accepted, input longint overrange,
                            input int expect_stats, input int expect_build, input int reset_pass,
                            input int reset_at);
  int   model_result;
  int   model_build_result;
  int   start_cycle;
  int   build_cycle;
  int   timeout;
  int   table_index;
  int   writes_before;
  bit   curve_run;
  logic curve_valid_before;

  load_memories();
  model_result = model_stats_absolute(
      accepted,
      overrange,
      int'(cfg.limit_clip),
      int'(limit_min_span),
      int'(cfg.limit_dist),
      longint'(cfg.limit_min_bin),
      int'(cfg.limit_tail),
      int'(cfg.limit_end)
  );
  if (expect_stats >= 0 && model_result != expect_stats) begin
    $error("%s: scenario gives %0d in the model, meant %0d", name, model_result, expect_stats);
    errors++;
  end
  model_build_result = -1;
  if (model_result == 0) begin
    model_build_result = model_build_absolute(int'(cfg.limit_inl), int'(cfg.limit_clamp));
    for (int k = 1; k < CODES; k++) begin
      target_level[k] = model_level(k);
    end
    if (expect_build >= 0 && model_build_result != expect_build) begin
      $error("%s: scenario builds %0d in the model, meant %0d", name, model_build_result,
             expect_build);
      errors++;
    end
    model_curve_absolute();
    for (int j = 1; j < CODES; j++) begin
      reference_level[j] = model_level(j);
    end
    for (int j = 0; j < CODES; j++) begin
      curve_point[j] = model_curve_point(j);
    end
  end

  // statistics and prepass
  table_index = $urandom_range(16);
  expected_table = 5'(table_index);
  solve_ctrl.mode <= MODE_ABSOLUTE;
  build_ctrl.mode <= MODE_ABSOLUTE;
  @(posedge clk);
  start_cycle = int'(cycle);
  solve_ctrl.accepted <= COUNT_W'(accepted);
  solve_ctrl.overrange <= COUNT_W'(overrange);
  solve_ctrl.stats_start <= 1'b1;
  @(posedge clk);
  solve_ctrl.stats_start <= 1'b0;
  timeout = 0;
  while (!solve_ctrl.stats_done && timeout < BUDGET) begin
    @(posedge clk);
    timeout++;
  end
  check({name, " stats done"}, longint'(solve_ctrl.stats_done), 1);
  check({name, " stats result"}, longint'(solve_ctrl.stats_result), longint'(model_result));
  if (model_result == 0) begin
    check({name, " span low"}, longint'(solve_ctrl.span_low), longint'(model_span_low()));
    check({name, " span high"}, longint'(solve_ctrl.span_high), longint'(model_span_high()));
    check({name, " u1"}, longint'(u_solve.u_sine.first_unit), model_first_unit());
    check({name, " gain"}, longint'(u_solve.u_sine.gain), model_gain());
  end
  if (model_result != 0 || solve_ctrl.stats_result != RESULT_OK) begin
    $display("%-28s stats %0d (model %0d) after %0d cycles, D %0d", name, solve_ctrl.stats_result,
             model_result, int'(cycle) - start_cycle, model_endpoint_span());
    solve_ctrl.mode <= MODE_RELATIVE;
    build_ctrl.mode <= MODE_RELATIVE;
    @(posedge clk);
    return;
  end

  // table pass after the one-cycle claim
  @(posedge clk);
  write_count  = 0;
  level_beats  = 0;
  level_source = LEVELS_TARGET;
  match_check  = 1'b0;
  solve_ctrl.match_start <= 1'b1;
  build_ctrl.start <= 1'b1;
  build_ctrl.current_table <= 5'(table_index);
  build_ctrl.span_low <= solve_ctrl.span_low;
  build_ctrl.span_high <= solve_ctrl.span_high;
  @(posedge clk);
  solve_ctrl.match_start <= 1'b0;
  build_ctrl.start <= 1'b0;
  timeout = 0;
  while (!build_ctrl.done && timeout < 2 * BUDGET) begin
    if (reset_pass == 1 && timeout == reset_at) begin
      pulse_reset();
      @(negedge clk);
      writes_before = write_count;
      check({name, " solve idle after reset"}, longint'(solve_ctrl.busy), 0);
      check({name, " build idle after reset"}, longint'(build_ctrl.busy), 0);
      check({name, " no hist reads after reset"},
            longint'(hist_read.target_valid || hist_read.reference_valid), 0);
      repeat (64) @(posedge clk);
      check({name, " no writes after reset"}, longint'(write_count), longint'(writes_before));
      check({name, " no levels after reset"}, longint'(match.valid), 0);
      $display("%-28s reset %0d cycles into the table pass, %0d words written", name, reset_at,
               writes_before);
      level_source = LEVELS_NONE;
      match_check  = 1'b1;
      solve_ctrl.mode <= MODE_RELATIVE;
      build_ctrl.mode <= MODE_RELATIVE;
      @(posedge clk);
      return;
    end
    @(posedge clk);
    timeout++;
  end
  build_cycle = int'(cycle) - start_cycle;
  check({name, " build done"}, longint'(build_ctrl.done), 1);
  check({name, " build result"}, longint'(build_ctrl.result), longint'(model_build_result));
  check({name, " words written"}, longint'(write_count), longint'(WORDS));
  check({name, " table levels"}, longint'(level_beats), longint'(CODES - 1));
  for (int m = 0; m < WORDS; m++) begin
    if (written_words[m] !== 32'(model_word(m))) begin
      if (errors < 40) begin
        $error("%s: word %0d got %08h expected %08h", name, m, written_words[m], 32'(model_word(m
               )));
      end
      errors++;
    end
  end
  checks++;

  // curve pass after an accepted build, as the scheduler starts it
  curve_run = build_ctrl.result == RESULT_OK;
  if (curve_run) begin
    @(posedge clk);
    level_beats = 0;
    level_source = LEVELS_REFERENCE;
    solve_curve_done_count = 0;
    build_curve_done_count = 0;
    busy_dropped = 0;
    curve_valid_seen = 0;
    solve_ctrl.curve_start <= 1'b1;
    build_ctrl.curve_start <= 1'b1;
    if (reset_pass == 2 && reset_at == 0) begin
      solve_ctrl.cal_reset <= 1'b1;
      build_ctrl.cal_reset <= 1'b1;
    end
    curve_valid_before = build_ctrl.curve_valid;
    @(posedge clk);
    solve_ctrl.curve_start <= 1'b0;
    build_ctrl.curve_start <= 1'b0;
    solve_ctrl.cal_reset   <= 1'b0;
    build_ctrl.cal_reset   <= 1'b0;

    // a reset in the start cycle wins, and no pass starts
    if (reset_pass == 2 && reset_at == 0) begin
      repeat (64) begin
        @(negedge clk);
        busy_dropped += int'(solve_ctrl.busy) + int'(build_ctrl.busy);
      end
      check({name, " no pass after a reset at its start"}, longint'(busy_dropped), 0);
      check({name, " no curve done"}, longint'(solve_curve_done_count + build_curve_done_count), 0);
      check({name, " no levels"}, longint'(level_beats), 0);
      check({name, " curve valid kept"}, longint'(build_ctrl.curve_valid),
            longint'(curve_valid_before));
      $display("%-28s reset in the cycle of the curve start, no pass", name);
      level_source = LEVELS_NONE;
      match_check  = 1'b1;
      solve_ctrl.mode <= MODE_RELATIVE;
      build_ctrl.mode <= MODE_RELATIVE;
      @(posedge clk);
      return;
    end

    timeout = 0;
    while ((solve_curve_done_count == 0 || build_curve_done_count == 0) && timeout < BUDGET) begin
      if (reset_pass == 2 && reset_at != 0 && timeout == reset_at) begin
        pulse_reset();
        timeout++;
        continue;
      end
      @(negedge clk);
      if (solve_curve_done_count == 0 && !solve_ctrl.curve_done && !solve_ctrl.busy) begin
        busy_dropped++;
      end
      if (build_curve_done_count == 0 && !build_ctrl.curve_done && !build_ctrl.busy) begin
        busy_dropped++;
      end
      if (build_curve_done_count == 0 && build_ctrl.curve_valid && !build_ctrl.curve_done) begin
        curve_valid_seen++;
      end
      @(posedge clk);
      timeout++;
    end
    last_budget = int'(cycle) - start_cycle;
    check({name, " solve curve done"}, longint'(solve_curve_done_count), 1);
    check({name, " build curve done"}, longint'(build_curve_done_count), 1);
    check({name, " curve levels"}, longint'(level_beats), longint'(CODES - 1));
    check({name, " busy through the curve pass"}, longint'(busy_dropped), 0);
    check({name, " curve invalid in the pass"}, longint'(curve_valid_seen), 0);
    @(negedge clk);
    check({name, " curve valid after the pass"}, longint'(build_ctrl.curve_valid), 1);
    check_curve_memories(name);
    if (hist_stall_percent <= 30 && table_stall_percent <= 30) begin
      check({name, " within the budget"}, longint'(last_budget <= int'(BUDGET)), 1);
    end
  end else begin
    last_budget = build_cycle;
  end
  level_source = LEVELS_NONE;
  match_check  = 1'b1;
  $display("%-28s stats %0d build %0d (model %0d) span %0d..%0d, D %0d g %0d, build at %0d, %s %0d",
           name, solve_ctrl.stats_result, build_ctrl.result, model_build_result,
           solve_ctrl.span_low, solve_ctrl.span_high, model_endpoint_span(), model_gain(),
           build_cycle, curve_run ? "curve end at" : "no curve pass,", last_budget);
  repeat (8) @(posedge clk);
  check({name, " solve idle"}, longint'(solve_ctrl.busy), 0);
  check({name, " build idle"}, longint'(build_ctrl.busy), 0);
  solve_ctrl.mode <= MODE_RELATIVE;
  build_ctrl.mode <= MODE_RELATIVE;
  @(posedge clk);
endtask

task automatic pulse_reset();
  solve_ctrl.cal_reset <= 1'b1;
  build_ctrl.cal_reset <= 1'b1;
  @(posedge clk);
  solve_ctrl.cal_reset <= 1'b0;
  build_ctrl.cal_reset <= 1'b0;
endtask

// move counts between an end bin and its neighbour, keeping N
task automatic set_end_bin(input int which, input int code, input longint value);
  int neighbour;
  neighbour = code == 0 ? 1 : CODES - 2;
  model_set_bin(which, neighbour, model_get_bin(which, neighbour) + model_get_bin(which, code
                ) - value);
  model_set_bin(which, code, value);
endtask

// bins of which the cumulative count passes through the given values, N = 2^20
task automatic uniform_with_steps(input int which, input int code, input longint cumulative[3]);
  longint sum;
  flat_histograms(64'd256, 0, CODES - 1, which);
  sum = 256 * code;
  for (int i = 0; i < 3; i++) begin
    model_set_bin(which, code + i, cumulative[i] - sum);
    sum = cumulative[i];
  end
  model_set_bin(which, code + 3, model_get_bin(which, code + 3) + 256 * (code + 3) - sum);
endtask

task automatic absolute_cases();
  longint n;
  longint limit;
  longint steps[3];
  int first_bin;
  int second_bin;

  // sine code density, the target off the ensemble by offset and gain
  for (int i = 0; i < 4; i++) begin
    real offsets[4] = '{0.2, -1.5, 0.8, 0.0};
    real gains  [4] = '{0.1, 0.3, -0.6, 0.0};
    model_clear();
    plant_sine(2000 + i, 20, 1.005, offsets[i], gains[i]);
    plant_old_table(1, 2000 + i, 0, 0);
    absolute_limits(16'h0140);
    hist_stall_percent  = 10 * i;
    table_stall_percent = 10 * i;
    run_absolute($sformatf("sine %0d offset %.1f", i, offsets[i]), model_accepted(),
                 model_overrange(), 0, 0, 0, 0);
    if (i == 1) begin
      check("lane below: first level negative", longint'(target_level[1] < 0), 1);
      check("lane below: code 0 clamped", longint'(model_raw_entry(0) < 0), 1);
      check("lane below: entry 0", longint'(written_words[0][15:0]), 0);
    end
  end
  hist_stall_percent  = 0;
  table_stall_percent = 0;

  // a relative calibration through the curve the last pass wrote
  for (int j = 0; j < CODES; j++) begin
    model_set_curve(j, curve_point[j]);
  end
  plant_histograms(0, 2100, 20, -8.0, 4103.0);
  plant_old_table(1, 2100, 0, 0);
  set_limits(16'hFFFF, 256, 16'hFFFF, 1, 16'hFFFF, 16'h0040);
  run_case("relative on written curve", model_accepted(), model_overrange(), 0, -1, 1);

  // a lane high at the top, clamped to 65535
  model_clear();
  plant_sine(2010, 20, 1.005, 1.0, 1.5);
  absolute_limits(16'h0140);
  run_absolute("lane high at the top", model_accepted(), model_overrange(), 0, -1, 0, 0);
  check("lane high: code 4095 clamped", longint'(model_raw_entry(CODES - 1) > 65535), 1);
  check("lane high: entry 4095", longint'(written_words[WORDS-1][31:16]), 65535);

  // a bowed lane against a tight INL limit
  model_clear();
  plant_sine(2011, 20, 1.005, 0.5, 0.0);
  absolute_limits(16'h0140);
  cfg.limit_inl = 16'h0004;
  run_absolute("inl limit", model_accepted(), model_overrange(), 0, int'(RESULT_INL_LIMIT), 0, 0);

  // N = 2^32: the same sine scaled by 2^12 gives the same levels
  model_clear();
  plant_sine(2020, 20, 1.005, 0.5, 0.2);
  for (int k = 0; k < CODES; k++) begin
    model_set_bin(0, k, model_get_bin(0, k) << 12);
    model_set_bin(1, k, model_get_bin(1, k) << 12);
  end
  absolute_limits(16'h0140);
  run_absolute("sine at N = 2^32", 64'd1 << 32, 0, 0, 0, 0, 0);

  // every end bin just short of LIM_END of N, and just at it
  for (int i = 0; i < 8; i++) begin
    int which;
    int code;
    model_clear();
    plant_sine(2030, 20, 1.005, 0.0, 0.0);
    absolute_limits(16'h0140);
    which = (i / 2) % 2;
    code = i / 4 == 0 ? 0 : CODES - 1;
    n = model_accepted();
    limit = (longint'(16'h0140) * n + 65535) >> 16;
    set_end_bin(which, code, i % 2 == 0 ? limit - 1 : limit);
    run_absolute($sformatf(
                 "%s bin %0d at %s",
                 which == 0 ? "target" : "reference",
                 code,
                 i % 2 == 0 ? "limit - 1" : "limit"
                 ), n, model_overrange(), i % 2 == 0 ? int'(RESULT_AMPLITUDE_LOW) : 0, -1, 0, 0);
  end

  // overrange clipping comes before the end bins
  model_clear();
  plant_sine(2031, 20, 1.005, 0.0, 0.0);
  absolute_limits(16'h0140);
  cfg.limit_clip = 16'h0100;
  set_end_bin(0, 0, 1);
  run_absolute("overrange clipping", model_accepted(), model_overrange(), int'(RESULT_CLIPPING), -1,
               0, 0);

  // reference end codes that leave D one below, at and one above one unit, with N = 2^20 so that
  // q = C(k-1). The model confirms each D. The target copies the reference.
  for (int gap = -1; gap <= 1; gap++) begin
    int first_bins [3] = '{340000, 349506, 349522};
    int second_bins[3] = '{358897, 349545, 349529};
    string gap_text;
    first_bin  = first_bins[gap+1];
    second_bin = second_bins[gap+1];
    model_clear();
    plant_sine(2040, 20, 1.005, 0.0, 0.0);
    flat_histograms(0, 0, CODES - 1, 1);
    model_set_bin(1, 0, first_bin);
    model_set_bin(1, CODES - 1, second_bin);
    for (int k = 1; k < CODES - 1; k++) begin
      model_set_bin(1, k, 0);
    end
    n = (64'd1 << 20) - first_bin - second_bin;
    for (int k = 1; k < CODES - 1; k++) begin
      model_set_bin(1, k, n / (CODES - 2) + (k <= n % (CODES - 2) ? 1 : 0));
    end
    for (int k = 0; k < CODES; k++) begin
      model_set_bin(0, k, model_get_bin(1, k));
    end
    absolute_limits(16'h0140);
    gap_text = $sformatf("%s%0d", gap < 0 ? "-" : "+", gap < 0 ? -gap : gap);
    run_absolute({"D = 2^20 ", gap_text}, 64'd1 << 20, 0,
                 gap <= 0 ? int'(RESULT_CLIPPING) : 0, -1, 0, 0);
    check({"D = 2^20 ", gap_text, " in the model"}, model_endpoint_span(),
          longint'(1 << 20) + longint'(gap));
  end

  // D = 2^21 with empty reference end bins (LIM_END 0), q = 2^20 where C(k-1) = N for the
  // reference, and q at 2^19 and either side of it in the target (i = 1023 and 1024)
  model_clear();
  steps = '{(64'd1 << 19) - 1, 64'd1 << 19, (64'd1 << 19) + 1};
  uniform_with_steps(0, 2045, steps);
  steps = '{(64'd1 << 19) - 512, (64'd1 << 19) - 511, 64'd1 << 19};
  uniform_with_steps(1, 2045, steps);
  model_set_bin(1, 1, model_get_bin(1, 1) + model_get_bin(1, 0));
  model_set_bin(1, 0, 0);
  model_set_bin(1, CODES - 2, model_get_bin(1, CODES - 2) + model_get_bin(1, CODES - 1));
  model_set_bin(1, CODES - 1, 0);
  absolute_limits(16'h0000);
  cfg.limit_inl = 16'hFFFF;
  run_absolute("D = 2^21", 64'd1 << 20, 0, 0, 0, 0, 0);
  check("D = 2^21 in the model", model_endpoint_span(), 64'd1 << 21);
  check("D = 2^21 gain", model_gain(), 64'd1 << 19);
  check("q = 2^19 in the table pass", model_phase_quotient(
        model_get_bin(0, 2045) + 256 * 2045 + 1, 64'd1 << 20), 64'd1 << 19);

  // calibration reset in the table pass aborts, in the curve pass it is ignored
  model_clear();
  plant_sine(2050, 20, 1.005, 0.3, 0.0);
  absolute_limits(16'h0140);
  for (int delay = 5; delay < 4000; delay += 1700) begin
    run_absolute($sformatf("reset in table pass %0d", delay), model_accepted(), model_overrange(),
                 0, 0, 1, delay);
  end
  for (int delay = 0; delay < 4500; delay += 1500) begin
    run_absolute($sformatf("reset in curve pass %0d", delay), model_accepted(), model_overrange(),
                 0, 0, 2, delay);
  end

  // budget: from the end of the record to the end of the curve pass, with the host slot taken
  model_clear();
  plant_sine(2060, 20, 1.005, 0.0, 0.0);
  absolute_limits(16'h0140);
  run_absolute("budget", model_accepted(), model_overrange(), 0, 0, 0, 0);
  $display("absolute budget: %0d cycles from the end of the record to the end of the curve pass",
           last_budget);
  check("absolute budget within 16384", longint'(last_budget <= int'(BUDGET)), 1);
endtask
