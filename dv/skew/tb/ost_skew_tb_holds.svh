function automatic int last_code_of(input logic [31:0] status);
  return int'(status[10:8]);
endfunction

task automatic commit_live(input param_set_t live);
  longint commits;
  load_pending(live);
  reg_write(ADDR_CTRL, 0);
  commits = skew_model_query(QUERY_COMMITS);
  command(CMD_COMMIT);
  wait_commit(commits, 4000);
  wait_cycles(4);
endtask

// a nonzero live set, so that a hold that touched it would show
task automatic commit_random_live(output param_set_t live);
  for (int kind = 0; kind < PARAM_KINDS; kind++)
    for (int slot = 0; slot < SLOTS; slot++) live[kind][slot] = PARAM_W'(skew_random(801) - 400);
  commit_live(live);
endtask

// one block at the shortest length, adaptation stopped at its result
task automatic run_one_block(output int code);
  longint results;
  logic [31:0] status;
  // words of the previous input must leave the pipeline before the block starts
  wait_cycles(2 * LATENCY);
  results = skew_model_query(QUERY_RESULTS);
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_result(results, 4 * ((1 << BLOCK_LOG2_MIN) + UPDATE_LATENCY));
  reg_write(ADDR_CTRL, 0);
  wait_model(QUERY_ARMED, 0, 2000, "no commit armed");
  reg_read(ADDR_STATUS, status);
  code = skew_model_result_code(int'(results));
  if (last_code_of(status) != code && skew_model_query(QUERY_RESULTS) == results + 1)
    fail($sformatf("STATUS.LAST_CODE %0d after result %0d", last_code_of(status), code));
endtask

task automatic expect_hold(input int expected, input param_set_t live, input bit delay_free,
                           input string what);
  int code;
  param_set_t after;
  run_one_block(code);
  if (code != expected)
    fail($sformatf("%s: result %s, expected %s", what, code_name(code), code_name(expected)));
  read_set(ADDR_LIVE, after);
  for (int kind = 0; kind < PARAM_KINDS; kind++)
    for (int slot = 0; slot < SLOTS; slot++)
      if (after[kind][slot] !== live[kind][slot] && !(delay_free && kind == PARAM_DELAY))
        fail($sformatf(
             "%s: live kind %0d slot %0d changed from %0d to %0d",
             what,
             kind,
             slot,
             live[kind][slot],
             after[kind][slot]
             ));
  note($sformatf("%s: %s", what, code_name(code)));
endtask

// blocks cut by a gap, a reset, a restart and a commit
task automatic test_hold_discarded();
  param_set_t live;
  longint results;
  longint commits;
  logic [31:0] data;
  acceptance_plant(skew_plant_dbfs(-12.0));
  stream_on = 1'b1;
  commit_random_live(live);
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);

  // gap
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_BLOCK_RUNNING, 1, 100, "a block");
  wait_cycles(1000);
  results   = skew_model_query(QUERY_RESULTS);
  gap_cycle = cycle + 1;
  wait_result(results, 100);
  reg_write(ADDR_CTRL, 0);
  reg_expect(ADDR_STATUS, 32'h700, 32'(CODE_DISCARDED) << 8, "block cut by a gap");
  reg_expect(ADDR_DISCARD_COUNT, 32'hFFFF_FFFF, skew_model_reg(ADDR_DISCARD_COUNT), "discards");
  check(skew_model_reg(ADDR_DISCARD_COUNT) >= 1, "no discard counted");
  expect_set(ADDR_LIVE, live, "live after a gap cut");

  // restart
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_BLOCK_RUNNING, 1, 100, "a block");
  wait_cycles(2000);
  results = skew_model_query(QUERY_RESULTS);
  reg_write(ADDR_CTRL, CTRL_ADAPT | CTRL_RESTART);
  wait_result(results, 10);
  reg_write(ADDR_CTRL, 0);
  check(skew_model_result_code(int'(results)) == CODE_DISCARDED, "restart did not discard");
  expect_set(ADDR_LIVE, live, "live after a restart");

  // commit of the same set armed mid-block
  load_pending(live);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_BLOCK_RUNNING, 1, 100, "a block");
  wait_cycles(500);
  results = skew_model_query(QUERY_RESULTS);
  commits = skew_model_query(QUERY_COMMITS);
  command(CMD_COMMIT);
  wait_result(results, 10);
  check(skew_model_result_code(int'(results)) == CODE_DISCARDED, "a commit did not discard");
  wait_commit(commits, 100);
  reg_write(ADDR_CTRL, 0);
  expect_set(ADDR_LIVE, live, "live after a commit of the same set");

  // commit while the update works on a whole block
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_UPDATE_BUSY, 1, 3 * (1 << BLOCK_LOG2_MIN), "an update");
  wait_cycles(skew_random(1000));
  results = skew_model_query(QUERY_RESULTS);
  commits = skew_model_query(QUERY_COMMITS);
  command(CMD_COMMIT);
  wait_result(results, 10);
  check(skew_model_result_code(int'(results)) == CODE_DISCARDED, "an update was not abandoned");
  wait_commit(commits, 100);
  results = skew_model_query(QUERY_RESULTS);
  reg_write(ADDR_CTRL, 0);
  expect_set(ADDR_LIVE, live, "live after an abandoned update");

  // ADAPT cleared while the update works
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_UPDATE_BUSY, 1, 3 * (1 << BLOCK_LOG2_MIN), "an update");
  wait_cycles(skew_random(1000));
  results = skew_model_query(QUERY_RESULTS);
  reg_write(ADDR_CTRL, 0);
  wait_result(results, 10);
  check(skew_model_result_code(int'(results)) == CODE_DISCARDED, "ADAPT cleared in an update");
  wait_cycles(UPDATE_LATENCY);
  expect_set(ADDR_LIVE, live, "live after an update abandoned by ADAPT");

  // reset mid-block: everything returns to its reset value
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_BLOCK_RUNNING, 1, 100, "a block");
  wait_cycles(700);
  reset_pulse(2);
  reg_expect(ADDR_STATUS, 32'h0000_3F07, 32'h0000_0000, "status after a reset mid-block");
  reg_expect(ADDR_BLOCK_COUNT, 32'hFFFF_FFFF, 0, "block count after reset");
  zero_set(live);
  expect_set(ADDR_LIVE, live, "live after reset");
endtask

// an overdriven sine in the INL engine's output format with overrange flags
task automatic test_hold_clipping();
  param_set_t live;
  stream_on = 1'b1;
  source = SOURCE_CODES;
  commit_random_live(live);
  skew_plant_noise(0.5);
  skew_plant_clear_tones();
  skew_plant_add_tone(0.1234, skew_plant_dbfs(1.0), 0.2);
  skew_plant_inl_format(1);
  skew_plant_start();
  source = SOURCE_PLANT;
  plant_overrange_in_user = 1'b1;
  reg_write(ADDR_OVR_CTRL, 32'h100 | INL_OVERRANGE_POSITION);
  expect_hold(CODE_CLIPPING, live, 1'b0, "overdriven sine");
  reg_expect(ADDR_HOLD_COUNT, 32'hFFFF_FFFF, 1, "hold count");
  reg_expect(ADDR_IRQ_STATUS, 32'h21, 32'h21, "BLOCK_DONE and HOLD events");

  // samples exactly at the thresholds, flags off: every sample counts
  plant_overrange_in_user = 1'b0;
  reg_write(ADDR_OVR_CTRL, 0);
  reg_write(ADDR_CLIP_LEVELS, 32'hC000_4000);
  source = SOURCE_CONSTANT;
  constant_sample = 16'hC000;
  expect_hold(CODE_CLIPPING, live, 1'b0, "samples at CLIP_HI");
  reg_expect(ADDR_STATS + 12'h2C0, 32'hFFFF_FFFF, SLOTS << BLOCK_LOG2_MIN, "clip count at CLIP_HI");
  constant_sample = 16'h4001;
  expect_hold(CODE_LOW_ACTIVITY, live, 1'b0, "samples just above CLIP_LO");
  reg_expect(ADDR_STATS + 12'h2C0, 32'hFFFF_FFFF, 0, "clip count above CLIP_LO");
endtask

// a small amplitude and DC
task automatic test_hold_low_activity();
  param_set_t live;
  stream_on = 1'b1;
  source = SOURCE_CODES;
  commit_random_live(live);
  skew_plant_noise(0.5);
  skew_plant_clear_tones();
  skew_plant_add_multitone(0.02, 0.4, 2.0, 16);
  skew_plant_start();
  source = SOURCE_PLANT;
  expect_hold(CODE_LOW_ACTIVITY, live, 1'b0, "small amplitude");
  skew_plant_clear_tones();
  skew_plant_offset(700.0);
  skew_plant_start();
  expect_hold(CODE_LOW_ACTIVITY, live, 1'b0, "DC");
  skew_plant_offset(0.0);
endtask

// tones locked to the sub-ADC rate, alone and under the signal
task automatic test_hold_locked();
  param_set_t live;
  real locked[3];
  locked = '{1.0 / 16.0, 1.0 / 8.0, 0.5};
  stream_on = 1'b1;
  source = SOURCE_CODES;
  commit_random_live(live);
  skew_plant_noise(0.5);
  foreach (locked[i]) begin
    skew_plant_clear_tones();
    skew_plant_add_tone(locked[i], skew_plant_dbfs(-6.0), 0.7);
    skew_plant_start();
    source = SOURCE_PLANT;
    expect_hold(CODE_LOCKED, live, 1'b0, $sformatf("tone at %.4f fs alone", locked[i]));
    skew_plant_clear_tones();
    skew_plant_add_multitone(0.02, 0.4, skew_plant_dbfs(-12.0), 48);
    skew_plant_add_tone(locked[i], skew_plant_dbfs(-12.0 - 27.0) * 1.41421356, 0.7);
    skew_plant_start();
    expect_hold(CODE_LOCKED, live, 1'b0, $sformatf("tone at %.4f fs under the signal", locked[i]));
  end
endtask

// 0.25 ps in delay LSB (2^-18 Ts at 108.7 ps)
localparam int DELAY_DRIFT_LSB = 603;
localparam real NARROWBAND_SPUR_DBC = -60.0;

// below the multitone's smallest pattern response (about 0x0148), the reset value
localparam logic [31:0] LIM_NARROW_MULTITONE = 32'h0100;

// the acceptance plant adapted as in the convergence test, adaptation then stopped
task automatic converge_briefly(input logic [31:0] lim_narrow, output param_set_t converged);
  reg_write(ADDR_LIM_NARROW, lim_narrow);
  acceptance_plant(skew_plant_dbfs(-12.0));
  stream_on = 1'b1;
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_cycles(64'd1 << 21);
  reg_write(ADDR_CTRL, 0);
  wait_model(QUERY_UPDATE_BUSY, 0, UPDATE_LATENCY + 16, "the update to end");
  wait_model(QUERY_ARMED, 0, 1000, "the last commit");
  read_set(ADDR_LIVE, converged);
endtask

task automatic check_delay_drift(input param_set_t converged, input string what);
  param_set_t live;
  int largest;
  int drift;
  read_set(ADDR_LIVE, live);
  largest = 0;
  for (int slot = 0; slot < SLOTS; slot++) begin
    drift = int'(live[PARAM_DELAY][slot]) - int'(converged[PARAM_DELAY][slot]);
    if (drift < 0) drift = -drift;
    if (drift > largest) largest = drift;
  end
  note($sformatf("%s: largest delay drift %0d LSB", what, largest));
  if (largest > DELAY_DRIFT_LSB)
    fail($sformatf(
         "%s: delay drifted %0d LSB from its converged value, limit %0d",
         what,
         largest,
         DELAY_DRIFT_LSB
         ));
endtask

task automatic check_spurs_held(input string what, input bit enforce);
  real level;
  foreach (SPUR_FREQUENCIES[i]) begin
    measure_spurs(SPUR_FREQUENCIES[i], 1'b0, "", level);
    note($sformatf("%s: sine at %.4f fs, worst spur %.1f dBc", what, SPUR_FREQUENCIES[i], level));
    if (enforce && level > NARROWBAND_SPUR_DBC)
      fail($sformatf("%s: spur %.1f dBc at %.4f fs", what, level, SPUR_FREQUENCIES[i]));
  end
endtask

// Narrowband input after a short convergence: gain and bandwidth hold, the delay stays close. The
// adapted run lowers LIM_NARROW so that gain and bandwidth have moved before the hold.
task automatic test_hold_narrowband(input bit adapted);
  param_set_t converged;
  converge_briefly(adapted ? LIM_NARROW_MULTITONE : 32'(LIM_NARROW_RESET), converged);
  check_spurs_held("after convergence", 1'b0);

  // low-frequency sine
  skew_plant_clear_tones();
  skew_plant_add_tone(0.05, skew_plant_dbfs(-1.0), 0.1);
  skew_plant_start();
  for (int block = 0; block < 4; block++) begin
    expect_hold(CODE_NARROWBAND, converged, 1'b1, "sine at 0.05 fs");
    check_delay_drift(converged, "sine at 0.05 fs");
  end
  check_spurs_held("after the sine at 0.05 fs", 1'b1);

  // Two equal tones off the exact pair. Their sum (510/1024 fs) and difference (303.2/1024 fs)
  // are not multiples of fs/16, and neither tone is a multiple of fs/32.
  skew_plant_clear_tones();
  skew_plant_add_tone(0.1 + 1.0 / 1024.0, skew_plant_dbfs(-7.0), 0.1);
  skew_plant_add_tone(0.4 - 3.0 / 1024.0, skew_plant_dbfs(-7.0), 1.3);
  skew_plant_start();
  for (int block = 0; block < 4; block++) begin
    expect_hold(CODE_NARROWBAND, converged, 1'b1, "two tones near 0.1 and 0.4 fs");
    check_delay_drift(converged, "two tones near 0.1 and 0.4 fs");
  end
  check_spurs_held("after the two tones", 1'b1);
endtask

// The exact pair sums to fs/2, second-order locked content, which the residual test holds as
// LOCKED whatever the phase sum.
task automatic test_hold_locked_pair();
  param_set_t live;
  real phases[4][2];
  phases = '{'{0.1, 1.3}, '{0.0, 0.0}, '{0.9, 1.6}, '{2.0, 2.7}};
  stream_on = 1'b1;
  source = SOURCE_CODES;
  commit_random_live(live);
  skew_plant_noise(0.5);
  foreach (phases[i]) begin
    skew_plant_clear_tones();
    skew_plant_add_tone(0.1, skew_plant_dbfs(-7.0), phases[i][0]);
    skew_plant_add_tone(0.4, skew_plant_dbfs(-7.0), phases[i][1]);
    skew_plant_start();
    source = SOURCE_PLANT;
    expect_hold(CODE_LOCKED, live, 1'b0, $sformatf(
                "tones at 0.1 and 0.4 fs, phase sum %.1f", phases[i][0] + phases[i][1]));
  end
endtask

// delay hold bounds of the update law, relative
localparam longint HIGH_BAND_LAG1_MEAN = -(64'sd7 << 21);
localparam longint WEAK_DELAY_SENSITIVITY = 64'sd1 << 18;

localparam real HIGH_BAND_TONES[2] = '{0.43, 0.451};
localparam real BELOW_HIGH_BAND_TONE = 0.415;
localparam real HIGH_BAND_AMPLITUDE_LSB = 1500.0;
localparam int HIGH_BAND_BLOCKS = 3;
localparam int DELAY_RAMP_START = -50;
localparam int DELAY_RAMP_STEP = 7;

// m_1 and k_1 of the last whole block, from its statistics window
task automatic delay_hold_terms(output longint lag1_mean, output longint sensitivity);
  longint power[SLOTS];
  longint lag1;
  longint total;
  longint sum;
  longint products;
  total = 0;
  for (int slot = 0; slot < SLOTS; slot++) begin
    read_statistic(8 * slot, power[slot]);
    total += power[slot];
  end

  sum = 0;
  for (int slot = 0; slot < SLOTS; slot++) begin
    read_statistic(STATS_LAG1 + 8 * slot, lag1);
    sum += skew_law_signed_ratio(lag1, (power[slot] + power[(slot+SLOTS-1)%SLOTS]) >>> 1);
  end
  lag1_mean = sum >>> $clog2(SLOTS);

  read_statistic(STATS_K1, products);
  sensitivity = skew_law_signed_ratio(products, 2 * (total >>> $clog2(SLOTS)));
endtask

// A single tone above 0.42 fs gives a lag-1 mean below -7/8, which holds the delay, so the block is
// NARROWBAND with every step zero. The live delays lie on a ramp, which a delay step would move.
task automatic test_hold_high_band();
  param_set_t live;
  param_set_t after;
  longint lag1_mean;
  longint sensitivity;
  string what;
  int step;
  int largest;

  // gain and bandwidth at zero, delays on a ramp
  zero_set(live);
  for (int slot = 0; slot < SLOTS; slot++)
    live[PARAM_DELAY][slot] = PARAM_W'(DELAY_RAMP_START + DELAY_RAMP_STEP * slot);
  stream_on = 1'b1;
  source = SOURCE_CODES;
  commit_live(live);

  // tones above the bound
  foreach (HIGH_BAND_TONES[i]) begin
    skew_plant_clear_tones();
    skew_plant_add_tone(HIGH_BAND_TONES[i], HIGH_BAND_AMPLITUDE_LSB, 0.4);
    skew_plant_start();
    source = SOURCE_PLANT;
    what   = $sformatf("tone at %.3f fs", HIGH_BAND_TONES[i]);
    for (int block = 0; block < HIGH_BAND_BLOCKS; block++) begin
      expect_hold(CODE_NARROWBAND, live, 1'b0, what);
      expect_set(ADDR_PENDING, live, {what, ", new set"});
      delay_hold_terms(lag1_mean, sensitivity);
      note($sformatf("%s: m_1 %0d, k_1 %0d", what, lag1_mean, sensitivity));
      if (lag1_mean >= HIGH_BAND_LAG1_MEAN)
        fail($sformatf("%s: m_1 %0d not below %0d", what, lag1_mean, HIGH_BAND_LAG1_MEAN));
      if (sensitivity < WEAK_DELAY_SENSITIVITY && sensitivity > -WEAK_DELAY_SENSITIVITY)
        fail($sformatf("%s: k_1 %0d holds the delay as well", what, sensitivity));
    end
  end

  // a tone just below the bound moves the delays
  skew_plant_clear_tones();
  skew_plant_add_tone(BELOW_HIGH_BAND_TONE, HIGH_BAND_AMPLITUDE_LSB, 0.4);
  skew_plant_start();
  what = $sformatf("tone at %.3f fs", BELOW_HIGH_BAND_TONE);
  expect_hold(CODE_NARROWBAND, live, 1'b1, what);
  delay_hold_terms(lag1_mean, sensitivity);
  note($sformatf("%s: m_1 %0d, k_1 %0d", what, lag1_mean, sensitivity));
  if (lag1_mean < HIGH_BAND_LAG1_MEAN)
    fail($sformatf("%s: m_1 %0d below %0d", what, lag1_mean, HIGH_BAND_LAG1_MEAN));
  read_set(ADDR_LIVE, after);
  largest = 0;
  for (int slot = 0; slot < SLOTS; slot++) begin
    step = int'(after[PARAM_DELAY][slot]) - int'(live[PARAM_DELAY][slot]);
    if (step < 0) step = -step;
    if (step > largest) largest = step;
  end
  note($sformatf("%s: largest delay step %0d LSB", what, largest));
  check(largest > 0, {what, ": no delay moved"});
endtask
