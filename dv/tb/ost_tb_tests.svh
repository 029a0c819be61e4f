// identity tables, latency 6 and the first word taken in init cycle 2048
task automatic test_identity();
  longint command_cycle;
  int mode;
  logic [31:0] status;
  longint count;
  mode = seed & 1;
  plant_raw_codes(50_000);
  valid_percent = 100;

  // register accesses complete at once during the init sweep
  wait_cycles(2);
  reg_check(REG_ID, 32'h4F53_5443, '1, "ID");
  reg_check(REG_PARAMS, {2'd0, 6'(BIN_W), 8'(LANES + 1), 8'(CODE_W), 8'(LANES)}, '1, "PARAMS");
  reg_read(REG_STATUS, status);
  if (!status[STATUS_INIT_BUSY]) fail("STATUS.INIT_BUSY low during the init sweep");
  reg_write(REG_OVR_CTRL, mode);
  model_set_overrange_mode(mode);
  reg_check(REG_ORDER_ACTIVE0, 32'h7654_3210, '1, "ORDER_ACTIVE0");
  reg_check(REG_ORDER_ACTIVE1, 32'hFEDC_BA98, '1, "ORDER_ACTIVE1");
  reg_check(REG_ORDER_PENDING0, 32'h7654_3210, '1, "ORDER_PENDING0");
  reg_check(REG_LANE_MASK, 32'hFFFF, '1, "LANE_MASK");
  reg_check(REG_RECORD_LOG2, 32, '1, "RECORD_LOG2");
  reg_check(REG_LIM_TAIL, 32'h40, '1, "LIM_TAIL");
  reg_check(REG_LFSR_SEED, 32'hACE1, '1, "LFSR_SEED");
  reg_check(REG_ACK_TIMEOUT, 32'h0100_0000, '1, "ACK_TIMEOUT");
  reg_check(REG_LIM_MIN_SPAN, 256, '1, "LIM_MIN_SPAN");
  check_map();

  // spare commands wait for the end of the sweep
  command(1 << CMD_CLAIM, 2, command_cycle);
  command(1 << CMD_RELEASE, 2, command_cycle);
  reg_check(REG_STATUS, 32'h4010_0000, 32'h401F_7000, "STATUS after commands in the sweep");

  while (init_cycle() < SWEEP_CYCLES + 200) @(posedge clk);
  reg_read(REG_STATUS, status);
  if (status[STATUS_INIT_BUSY]) fail("STATUS.INIT_BUSY high after the init sweep");
  if (first_output_cycle != SWEEP_CYCLES + OUTPUT_LATENCY)
    fail($sformatf(
         "first output in init cycle %0d, expected %0d",
         first_output_cycle,
         SWEEP_CYCLES + OUTPUT_LATENCY
         ));

  // gaps in the traffic
  valid_percent = 85;
  wait_cycles(3000);
  valid_percent = 0;
  wait_cycles(2 * int'(OUTPUT_LATENCY));
  read_wide(REG_WORD_INDEX_LO, count);
  if (count != model_word_count())
    fail($sformatf("WORD_INDEX %0d, words taken %0d", count, model_word_count()));
  check_map();
  valid_percent = 100;
  wait_cycles(500);
endtask

// relative calibration of one sub-ADC under broadband input, with a 2^17-word record
task automatic test_relcal_one_lane();
  int lane;
  int result;
  inl_plant(3000, 1'b1, 300);
  plant_uniform(1_000_000, 1_800_000);
  valid_percent = 97;
  wait_init_done();
  lane = setup_draw(LANES);

  // The INL limit is opened, because a 3 LSB plant and the sampling spread of the record can
  // together reach it, and the calibration must be accepted.
  set_limit(REG_LIM_INL, 'h400);
  calibrate_lane(lane, 17, random_seed(), result);
  if (result != int'(RESULT_OK))
    fail($sformatf("the model refused the calibration with %0d", result));
  wait_cycles(2000);
endtask

// the same code on every clock, 2^12-word record
task automatic test_same_code();
  int code;
  int lane;
  int result;
  longint count;
  code = 1 + setup_draw(4094);
  plant_constant(code);
  wait_init_done();
  lane = setup_draw(LANES);
  calibrate_lane(lane, 12, random_seed(), result);
  if (result != int'(RESULT_AMPLITUDE_LOW))
    fail($sformatf("model result %0d, expected AMPLITUDE_LOW", result));
  if (model_hist_bin(0, code) != 4096 || model_hist_bin(1, code) != 4096)
    fail("model histograms do not hold 2^12 in the bin");
  check_hist_bins(0, code - 2, code + 2);
  check_hist_bins(1, code - 2, code + 2);
  check_hist_bins(0, 0, 0);
  check_hist_bins(1, 4095, 4095);
  read_wide(REG_ACCEPTED_LO, count);
  if (count != 4096) fail($sformatf("ACCEPTED %0d", count));
endtask

// order change during accumulation, 2^14-word record
task automatic test_order_change();
  int lane;
  int lfsr_seed;
  int result;
  longint command_cycle;
  logic [31:0] status;
  logic [3:0] order[LANES];
  logic [31:0] pending[2];
  inl_plant(2000, 1'b0, 300);
  plant_uniform(1_500_000, 1_900_000);
  valid_percent = 95;
  wait_init_done();
  lane = setup_draw(LANES);
  lfsr_seed = random_seed();
  start_calibration(lane, 14, lfsr_seed, 0);
  poll_state(SEQ_ACCUMULATE, status);
  if (status[3:0] != SEQ_ACCUMULATE) fail("accumulation not seen");
  wait_cycles(1000);

  // a repeated sub-ADC is refused
  reg_write(REG_ORDER_PENDING0, 32'h7654_3211);
  command(1 << CMD_ORDER_APPLY, 3, command_cycle);
  reg_check(REG_ORDER_ACTIVE0, 32'h7654_3210, '1, "ORDER_ACTIVE0 after refusal");

  // random permutation
  for (int slot = 0; slot < LANES; slot++) order[slot] = 4'(slot);
  for (int slot = LANES - 1; slot > 0; slot--) begin
    int other;
    logic [3:0] swap;
    other = setup_draw(slot + 1);
    swap = order[slot];
    order[slot] = order[other];
    order[other] = swap;
  end
  pending[0] = '0;
  pending[1] = '0;
  for (int slot = 0; slot < 8; slot++) begin
    pending[0][4*slot+:4] = order[slot];
    pending[1][4*slot+:4] = order[slot+8];
  end
  reg_write(REG_ORDER_PENDING0, pending[0]);
  reg_write(REG_ORDER_PENDING1, pending[1]);
  // the model must hear of the order before the word of the command cycle is taken
  reg_write(REG_CMD, 1 << CMD_ORDER_APPLY);
  command_cycle = last_access_cycle + 1;
  if (model_order_apply(int'(pending[0]), int'(pending[1]), command_cycle) == 0)
    fail("model refused the permutation");
  note($sformatf("ORDER_APPLY command cycle %0d", command_cycle));
  trace_words = 8;
  reg_check(REG_CMD_STATUS, 32'h0, 32'h10f, "CMD_STATUS after ORDER_APPLY");
  reg_check(REG_ORDER_ACTIVE0, pending[0], '1, "ORDER_ACTIVE0");
  reg_check(REG_ORDER_ACTIVE1, pending[1], '1, "ORDER_ACTIVE1");

  finish_calibration(lane, 14, lfsr_seed, result);
  note($sformatf("calibration across the order change gave result %0d", result));
  check_hist_bins(0, 1490, 1910);
  check_hist_bins(1, 1490, 1910);
  for (int i = 0; i < 16; i++) begin
    int bin;
    bin = setup_draw(4096);
    check_hist_bins(i & 1, bin, bin);
  end
endtask

// a sub-ADC 2 LSB off the others, on a span that leaves out both ends, with a 2^17-word record
task automatic test_seams();
  int lane;
  int result;
  int low;
  int high;
  int step;
  inl_plant(1000, 1'b0, 300);
  plant_uniform(1_000_000, 1_800_000);
  lane = setup_draw(LANES);
  plant_offset(lane, setup_draw(2) != 0 ? 2000 : -2000);
  valid_percent = 100;
  wait_init_done();
  calibrate_lane(lane, 17, random_seed(), result);
  if (result != int'(RESULT_OK))
    fail($sformatf("the model refused the calibration with %0d", result));
  low  = model_span_low();
  high = model_span_high();
  if (low < 990 || high > 1810) fail($sformatf("span %0d to %0d", low, high));
  step = model_entry(model_map(lane), low) - model_entry(model_map(lane), low - 1);
  if (step < 0 || step > 32) fail($sformatf("low seam step %0d", step));
  step = model_entry(model_map(lane), high + 1) - model_entry(model_map(lane), high);
  if (step < 0 || step > 32) fail($sformatf("high seam step %0d", step));
  wait_cycles(1000);
endtask

// reset to first output, window access during the sweep and the histogram clear
task automatic test_clear_timing();
  logic [31:0] data;
  bit error;
  longint record_index;
  longint record_cycle;
  longint done_cycle;
  int lanes[2];
  int codes[2];
  int lfsr_seed;
  int result;
  codes[0] = 1 + setup_draw(2000);
  codes[1] = 2100 + setup_draw(1990);
  lanes[0] = setup_draw(LANES);
  lanes[1] = (lanes[0] + 1 + setup_draw(LANES - 1)) % LANES;
  plant_constant(codes[0]);
  valid_percent = 100;

  // a window read waits for the sweep
  wait_cycles(20);
  reg_write(REG_TABLE_SEL, 5);
  apb_transfer(1'b0, TABLE_WINDOW + 16'h0004, '0, 4'h0, 1'b0, data, error);
  done_cycle = init_cycle();
  if (error) fail("window read in the sweep gave pslverr");
  if (done_cycle < SWEEP_CYCLES || done_cycle > SWEEP_CYCLES + longint'(TABLE_READ_BOUND))
    fail($sformatf("window read in the sweep completed in init cycle %0d", done_cycle));
  if (data !== 32'h0030_0020) fail($sformatf("table 5 word 1 = 0x%08h after the sweep", data));
  note($sformatf("window read during the sweep completed in init cycle %0d", done_cycle));
  wait_init_done();
  if (first_output_cycle != SWEEP_CYCLES + OUTPUT_LATENCY)
    fail($sformatf("first output in init cycle %0d", first_output_cycle));

  for (int run = 0; run < 2; run++) begin
    plant_constant(codes[run]);
    wait_cycles(20);
    lfsr_seed = random_seed();
    start_calibration(lanes[run], 10, lfsr_seed, 0);

    // a histogram read during the clear
    reg_write(REG_HIST_SEL, 0);
    apb_transfer(1'b0, HIST_WINDOW + 16'(4 * codes[run]), '0, 4'h0, 1'b0, data, error);
    if (longint'(last_waits) > CLEAR_CYCLES + longint'(HIST_READ_BOUND))
      fail($sformatf("histogram read during the clear took %0d wait states", last_waits));
    finish_calibration(lanes[run], 10, lfsr_seed, result);
    if (result != int'(RESULT_AMPLITUDE_LOW))
      fail($sformatf("constant code: model result %0d, expected AMPLITUDE_LOW", result));
    read_wide(REG_RECORD_INDEX_LO, record_index);
    record_cycle = model_word_cycle(record_index);
    note($sformatf(
         "record opened %0d cycles after the START command cycle", record_cycle - start_cycle));
    if (record_cycle - start_cycle < CLEAR_CYCLES || record_cycle - start_cycle > CLEAR_CYCLES + 16)
      fail($sformatf("record opened %0d cycles after START", record_cycle - start_cycle));
    check_hist_bins(0, codes[run], codes[run]);
    check_hist_bins(1, codes[run], codes[run]);
    check_hist_bins(0, codes[0], codes[0]);
    check_hist_bins(1, codes[0], codes[0]);
  end
endtask

// rst_n alone in mid-traffic and in calibrations, then accesses in init cycle 0
task automatic test_reset_mid_traffic();
  logic [31:0] data;
  logic [31:0] status;
  bit error;
  longint done_cycle;
  int result;
  int lane;
  inl_plant(2000, 1'b0, 300);
  plant_uniform(1_000_000, 1_300_000);
  valid_percent = 90;
  wait_init_done();

  lane = setup_draw(LANES);
  calibrate_lane(lane, 14, random_seed(), result);
  if (result != int'(RESULT_OK))
    fail($sformatf("the model refused the calibration with %0d", result));
  wait_cycles(300);

  // rst_n during accumulation, register access in init cycle 0
  start_calibration((lane + 1) % LANES, 14, random_seed(), 0);
  poll_state(SEQ_ACCUMULATE, status);
  wait_cycles(500 + setup_draw(500));
  block_reset(1 + setup_draw(4));
  apb_transfer(1'b0, REG_GENERATION, '0, 4'h0, 1'b1, data, error);
  if (last_waits != 0 || error)
    fail($sformatf("register read in init cycle 0: %0d wait states, pslverr %0d", last_waits, error
         ));
  if (data !== 32'd0) fail($sformatf("GENERATION 0x%08h after rst_n", data));
  reg_check(REG_STATUS, 32'h4010_0000, 32'hCF1F_7FFF, "STATUS after rst_n");
  check_map();
  wait_init_done();
  wait_cycles(1000);

  // rst_n during the solve, window access in init cycle 0. The boundary policy without pulses
  // keeps a finished build from committing before the reset.
  start_calibration((lane + 2) % LANES, 14, random_seed(), 1);
  poll_state(SEQ_SOLVE, status);
  if (status[3:0] != SEQ_SOLVE) note("solve not seen, reset after the calibration");
  block_reset(1 + setup_draw(4));
  apb_transfer(1'b0, TABLE_WINDOW + 16'h0008, '0, 4'h0, 1'b1, data, error);
  done_cycle = init_cycle();
  if (done_cycle < SWEEP_CYCLES || done_cycle > SWEEP_CYCLES + longint'(TABLE_READ_BOUND))
    fail($sformatf("window read from init cycle 0 completed in init cycle %0d", done_cycle));
  if (error || data !== 32'h0050_0040)
    fail($sformatf("table 0 word 2 = 0x%08h, pslverr %0d after rst_n", data, error));
  check_map();
  wait_cycles(1000);

  // calibration reset during accumulation
  start_calibration(lane, 14, random_seed(), 0);
  poll_state(SEQ_ACCUMULATE, status);
  wait_cycles(200 + setup_draw(500));
  reg_write(REG_CTRL, 1 << CTRL_CAL_RESET);
  wait_idle(status);
  if (status[11:8] != RESULT_RESET_ABORT)
    fail($sformatf("STATUS.RESULT %0d after CAL_RESET, expected RESET_ABORT", status[11:8]));
  check_map();
  wait_cycles(1000);

  // and the engine still calibrates
  calibrate_lane(lane, 14, random_seed(), result);
  if (result != int'(RESULT_OK))
    fail($sformatf("the model refused the calibration with %0d", result));
  wait_cycles(500);
endtask

// host load of the spare, immediate and boundary commits, revert and cancel
task automatic test_host_commit();
  logic [31:0] status;
  longint index;
  int lane;
  int spare;
  int commits;
  plant_raw_codes(10_000);
  valid_percent = 90;
  wait_init_done();
  lane = setup_draw(LANES);

  // load a random table into the spare
  host_command(KIND_RELEASE, 0);
  host_command(KIND_CLAIM, 0);
  spare = model_spare();
  reg_write(REG_TABLE_SEL, 0);
  reg_write_strobe(TABLE_WINDOW, 32'h1234_5678, 4'hF, 1'b1);
  reg_write(REG_TABLE_SEL, spare);
  reg_write_strobe(TABLE_WINDOW, 32'h1234_5678, 4'h3, 1'b1);
  load_spare(TABLE_WORDS);
  check_table(spare, 1);
  check_map();

  // immediate commit
  set_policy(0, 0);
  host_command(KIND_COMMIT, lane);
  wait_cycles(100);
  if (model_commits() != 1) fail("host commit not seen on the output");
  check_map();
  read_wide(REG_COMMIT_INDEX_LO, index);
  if (index != model_commit_index()) fail("COMMIT_INDEX after host commit");

  // revert at a boundary pulse
  set_policy(1, 0);
  boundary_permille = 4;
  commits = model_commits();
  host_command(KIND_REVERT, 0);
  for (int i = 0; i < 100 && model_commits() == commits; i++) wait_cycles(100);
  if (model_commits() == commits) fail("revert never committed");
  check_map();

  // boundary timeout without pulses
  boundary_permille = 0;
  set_policy(1, 100);
  host_command(KIND_CLAIM, 0);
  load_spare(8);
  reg_write(REG_IRQ_STATUS, '1);
  host_command(KIND_COMMIT, (lane + 3) % LANES);
  wait_cycles(200);
  if (model_commits() != 3) fail("timeout commit not seen");
  reg_read(REG_IRQ_STATUS, status);
  if (!status[3]) fail("IRQ_STATUS.BOUNDARY_TIMEOUT not set");
  check_map();

  // revert armed and cancelled
  set_policy(1, 0);
  host_command(KIND_REVERT, 0);
  wait_cycles(50);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_ARMED]) fail("STATUS.ARMED low with a revert armed");
  host_command(KIND_CANCEL, 0);
  reg_read(REG_STATUS, status);
  if (status[STATUS_ARMED]) fail("STATUS.ARMED high after the cancel");
  host_command(KIND_CANCEL, 0);
  reg_write(REG_CMD, (1 << CMD_CLAIM) | (1 << CMD_RELEASE));
  reg_check(REG_CMD_STATUS, 32'h104, 32'h10F, "CMD_STATUS after two command bits");
  check_map();
  wait_cycles(500);
endtask

// every refusal of the statistics pass and the build, each leaving the map and tables alone
task automatic refusal_case(input int lane, input int record_log2, input int expected,
                            input string name);
  int result;
  calibrate_lane(lane, record_log2, random_seed(), result);
  if (result != expected)
    fail($sformatf("%s: the model gave result %0d, not %0d", name, result, expected));
  note($sformatf("%s: result %0d", name, result));
endtask

task automatic test_refusals();
  int lane;
  int result;
  int commits;
  int lfsr_seed;
  logic [31:0] status;
  inl_plant(1500, 1'b0, 300);
  plant_uniform(1_000_000, 1_600_000);
  valid_percent = 95;
  wait_init_done();
  lane = setup_draw(LANES);

  plant_uniform(-30_000, 600_000);
  refusal_case(lane, 12, int'(RESULT_CLIPPING), "clipping");

  plant_uniform(1_000_000, 1_100_000);
  refusal_case(lane, 12, int'(RESULT_AMPLITUDE_LOW), "small amplitude");

  plant_sine(2_048_000, 1_000_000, 62_500);
  plant_noise(1000);
  refusal_case(lane, 12, int'(RESULT_TONE_LOCKED), "tone locked to fs/16");
  plant_noise(300);

  plant_uniform(1_000_000, 1_600_000);
  plant_missing_code(lane, 1300);
  refusal_case(lane, 13, int'(RESULT_MISSING_CODE), "missing code");
  plant_random_inl(lane, 1500, 0);

  set_limit(REG_LIM_MIN_BIN, 1000);
  refusal_case(lane, 15, int'(RESULT_LOW_BIN_COUNT), "low bin count");
  set_limit(REG_LIM_MIN_BIN, 1);

  set_limit(REG_LIM_INL, 4);
  refusal_case(lane, 15, int'(RESULT_INL_LIMIT), "INL limit");
  set_limit(REG_LIM_INL, 'h80);

  // the host claims the spare during the record
  lfsr_seed = random_seed();
  start_calibration(lane, 15, lfsr_seed, 0);
  poll_state(SEQ_ACCUMULATE, status);
  if (status[3:0] != SEQ_ACCUMULATE) fail("accumulation not seen");
  host_command(KIND_CLAIM, 0);
  claim_blocked = 1'b1;
  finish_calibration(lane, 15, lfsr_seed, result);
  claim_blocked = 1'b0;
  if (result != int'(RESULT_SPARE_BUSY)) fail($sformatf("spare busy: model result %0d", result));
  host_command(KIND_RELEASE, 0);

  // a dip one step deeper than LIM_CLAMP in the current table, outside the span. The INL limit is
  // opened so that the record's own spread cannot decide the outcome.
  set_limit(REG_LIM_INL, 'h100);
  host_command(KIND_CLAIM, 0);
  load_spare_dip(3501, 5);
  set_policy(0, 0);
  commits = model_commits();
  host_command(KIND_COMMIT, lane);
  wait_cycles(50);
  if (model_commits() != commits + 1) fail("dip table not committed");
  refusal_case(lane, 15, int'(RESULT_NON_MONOTONIC), "non-monotonic");
  set_limit(REG_LIM_CLAMP, 5);
  refusal_case(lane, 15, int'(RESULT_OK), "dip within the clamp");
  if (model_entry(model_map(lane), 3501) != model_entry(model_map(lane), 3500))
    fail("dip not clamped");
  wait_cycles(500);
endtask

// follows a round as the scheduler runs it, predicting each record as it closes, and writes STOP
// after stop_after calibrations when that is nonzero
task automatic follow_round(input int record_log2, input int lfsr_seed, input int stop_after,
                            output int lanes_seen[$], output int accepted);
  logic [31:0] status;
  longint record_index;
  longint last_record;
  int lane;
  int result;
  last_record = -1;
  accepted = 0;
  lanes_seen = {};
  do begin
    wait_cycles(POLL_GAP);
    reg_read(REG_STATUS, status);
    if (status[3:0] inside {SEQ_STATS, SEQ_CLAIM, SEQ_SOLVE, SEQ_WAIT_COMMIT}) begin
      read_wide(REG_RECORD_INDEX_LO, record_index);
      if (record_index != last_record) begin
        last_record = record_index;
        lane = int'(status[7:4]);
        lanes_seen.push_back(lane);
        result = model_calibrate(record_index, record_log2, lane, lfsr_seed, 1);
        if (result == int'(RESULT_OK)) begin
          model_arm_build(lane, 0);
          accepted++;
        end
        note($sformatf("lane %0d record at word %0d, result %0d", lane, record_index, result));
        if (stop_after != 0 && lanes_seen.size() == stop_after) reg_write(REG_CTRL, 1 << CTRL_STOP);
      end
    end
  end while (status[STATUS_BUSY]);
  wait_cycles(4 * int'(OUTPUT_LATENCY));
  if (int'(status[11:8]) != result)
    fail($sformatf("last result %0d, model %0d", status[11:8], result));
endtask

// a round over four sub-ADCs with 2^16-word records
task automatic test_round();
  logic [15:0] mask;
  logic [31:0] status;
  int lanes_seen[$];
  int accepted;
  int lfsr_seed;
  inl_plant(3000, 1'b1, 300);
  plant_uniform(1_000_000, 1_600_000);
  valid_percent = 97;
  wait_init_done();
  mask = '0;
  while ($countones(mask) < 4) mask[setup_draw(LANES)] = 1'b1;
  lfsr_seed = random_seed();
  reg_write(REG_IRQ_ENABLE, 32'h3F);
  reg_write(REG_RECORD_LOG2, 16);
  reg_write(REG_LFSR_SEED, lfsr_seed);
  reg_write(REG_LANE_MASK, 32'(mask));
  reg_write(REG_CTRL, 1 << CTRL_START);
  follow_round(16, lfsr_seed, 0, lanes_seen, accepted);

  if (lanes_seen.size() != 4) fail($sformatf("%0d calibrations in the round", lanes_seen.size()));
  for (int i = 0, int next = 0; i < lanes_seen.size(); i++) begin
    while (next < LANES && !mask[next]) next++;
    if (lanes_seen[i] != next)
      fail($sformatf("calibration %0d on lane %0d, expected %0d", i, lanes_seen[i], next));
    next++;
  end
  if (accepted != 4) fail($sformatf("the model accepted %0d of 4", accepted));
  if (model_commits() != accepted)
    fail($sformatf("%0d commits reached the output", model_commits()));
  reg_read(REG_IRQ_STATUS, status);
  if ((status & 32'h25) != 32'h25)
    fail($sformatf(
         "IRQ_STATUS 0x%02h after the round, CAL_DONE, COMMIT, ROUND_DONE expected", status));
  if (!irq) fail("irq low with events enabled");
  reg_write(REG_IRQ_STATUS, '1);
  wait_cycles(2);
  if (irq) fail("irq still high after IRQ_STATUS was cleared");
  check_map();
  foreach (lanes_seen[i]) check_table(model_map(lanes_seen[i]), 1);
endtask

// continuous rounds over two sub-ADCs with 2^12-word records, stopped in the fifth calibration
task automatic test_continuous();
  logic [15:0] mask;
  int lanes_seen[$];
  int accepted;
  int lfsr_seed;
  inl_plant(1000, 1'b0, 300);
  plant_uniform(1_000_000, 1_300_000);
  valid_percent = 97;
  wait_init_done();
  mask = '0;
  while ($countones(mask) < 2) mask[setup_draw(LANES)] = 1'b1;
  lfsr_seed = random_seed();
  reg_write(REG_RECORD_LOG2, 12);
  reg_write(REG_LFSR_SEED, lfsr_seed);
  reg_write(REG_LANE_MASK, 32'(mask));
  reg_write(REG_CTRL, (1 << CTRL_START) | (1 << CTRL_CONTINUOUS));
  follow_round(12, lfsr_seed, 5, lanes_seen, accepted);
  if (lanes_seen.size() != 5)
    fail($sformatf("%0d calibrations before STOP took effect, expected 5", lanes_seen.size()));
  if (model_commits() != accepted)
    fail($sformatf(
         "%0d commits reached the output, the model accepted %0d", model_commits(), accepted));
  check_map();
  wait_cycles(3000);
  reg_check(REG_STATUS, 0, 32'h8000_000F, "STATUS after STOP");
endtask

// build commits at a boundary pulse, at the boundary timeout, and a cancelled one
task automatic test_build_boundary();
  int lane;
  int result;
  int commits;
  int lfsr_seed;
  logic [31:0] status;
  inl_plant(3000, 1'b1, 300);
  plant_uniform(1_000_000, 1_600_000);
  valid_percent = 90;
  wait_init_done();
  lane = setup_draw(LANES);

  // The INL limit is opened, because the sampling spread of the 2^14-word record can reach it and
  // every build here must be accepted.
  set_limit(REG_LIM_INL, 'h400);

  // boundary pulses a few hundred cycles apart, with and without words
  boundary_permille = 3;
  lfsr_seed = random_seed();
  start_calibration(lane, 16, lfsr_seed, 1);
  finish_calibration(lane, 16, lfsr_seed, result);
  if (result != int'(RESULT_OK)) fail($sformatf("the model refused with %0d", result));

  // no pulses, the timeout selects the word
  boundary_permille = 0;
  reg_write(REG_BOUNDARY_TIMEOUT, 300);
  reg_write(REG_IRQ_STATUS, '1);
  arm_loose = 1'b1;
  lfsr_seed = random_seed();
  start_calibration((lane + 5) % LANES, 16, lfsr_seed, 1);
  finish_calibration((lane + 5) % LANES, 16, lfsr_seed, result);
  arm_loose = 1'b0;
  reg_read(REG_IRQ_STATUS, status);
  if (!status[3]) fail("IRQ_STATUS.BOUNDARY_TIMEOUT not set");

  // no pulses, no timeout, and the host cancels
  reg_write(REG_BOUNDARY_TIMEOUT, 0);
  commits   = model_commits();
  lfsr_seed = random_seed();
  start_calibration(lane, 16, lfsr_seed, 1);
  predict_calibration(lane, 16, lfsr_seed, result);
  if (result != int'(RESULT_OK)) fail($sformatf("the model refused with %0d", result));
  poll_state(SEQ_WAIT_COMMIT, status);
  if (status[3:0] != SEQ_WAIT_COMMIT) fail("WAIT_COMMIT not seen");
  wait_cycles(200);
  host_command(KIND_CANCEL, 0);
  check_calibration(lane, int'(RESULT_CANCELLED), commits);
  host_command(KIND_DISCARD, 0);
  check_map();

  // host commands while the build's commit is armed, then the calibration reset
  lfsr_seed = random_seed();
  start_calibration((lane + 9) % LANES, 14, lfsr_seed, 1);
  predict_calibration((lane + 9) % LANES, 14, lfsr_seed, result);
  if (result != int'(RESULT_OK)) fail($sformatf("the model refused with %0d", result));
  poll_state(SEQ_WAIT_COMMIT, status);
  if (status[3:0] != SEQ_WAIT_COMMIT) fail("WAIT_COMMIT not seen");
  host_command(KIND_COMMIT, setup_draw(LANES));
  host_command(KIND_REVERT, 0);
  host_command(KIND_CLAIM, 0);
  reg_write(REG_CTRL, 1 << CTRL_CAL_RESET);
  commit_policy = 0;
  model_calibration_reset();
  wait_idle(status);
  note($sformatf("calibration reset in WAIT_COMMIT left STATUS.RESULT %0d", status[11:8]));
  check_map();
  wait_cycles(500);
endtask

// host commits of partly loaded tables under full traffic, with resets and register traffic
task automatic test_random_commits();
  int operations;
  int table_index;
  int word;
  logic [31:0] data;
  bit error;
  plant_raw_codes(20_000);
  valid_percent = 100;
  wait_init_done();
  operations = 0;
  repeat (240) begin
    while (model_armed_selected() != 0) wait_cycles(2 * int'(OUTPUT_LATENCY));
    operations++;
    case (setup_draw(
        13
    ))
      0, 1: host_command(KIND_CLAIM, 0);
      2, 3: load_spare(1 + setup_draw(16));
      4, 5: begin
        set_policy(setup_draw(2), setup_draw(2) != 0 ? 0 : 20 + setup_draw(300));
        boundary_permille = setup_draw(3) * 5;
        host_command(KIND_COMMIT, setup_draw(LANES));
      end
      6: host_command(KIND_REVERT, 0);
      7: host_command(KIND_CANCEL, 0);
      8: host_command(KIND_RELEASE, 0);
      9: host_command(KIND_DISCARD, 0);
      10: begin
        table_index = setup_draw(LANES + 1);
        word = setup_draw(TABLE_WORDS);
        reg_write(REG_TABLE_SEL, table_index);
        apb_transfer(1'b0, TABLE_WINDOW + 16'(4 * word), '0, 4'h0, 1'b0, data, error);
        if (error || data !== 32'(model_table_word(table_index, word)))
          fail($sformatf(
               "table %0d word %0d read 0x%08h during streaming, expected 0x%08h",
               table_index,
               word,
               data,
               model_table_word(
                   table_index, word
               )
               ));
        cal_ack <= setup_draw(2) != 0;
      end
      11: wait_cycles(setup_draw(400));
      default: begin
        if (setup_draw(8) == 0) begin
          block_reset(1 + setup_draw(3));
          wait_init_done();
        end else begin
          check_map();
        end
      end
    endcase
  end
  wait_cycles(400);
  note($sformatf("%0d operations, %0d commits", operations, model_commits()));
  if (model_armed_selected() == 0 && model_armed() != 0) host_command(KIND_CANCEL, 0);
  check_map();
  wait_cycles(200);
endtask

// PSLVERR cases, byte strobes, reset values and the interrupt pin
task automatic test_apb_errors();
  longint command_cycle;
  logic [31:0] data;
  logic [31:0] status;
  bit error;
  wait_init_done();

  reg_write_strobe(16'h0038, 32'h1, 4'hF, 1'b1);
  apb_transfer(1'b0, 16'h0108, '0, 4'h0, 1'b0, data, error);
  if (!error) fail($sformatf("read of 0x0108 returned 0x%08h without pslverr", data));
  apb_transfer(1'b0, 16'h3FFC, '0, 4'h0, 1'b0, data, error);
  if (!error) fail("read of 0x3FFC without pslverr");
  reg_write_strobe(REG_ID, 32'h0, 4'hF, 1'b1);
  reg_write_strobe(REG_STATUS, 32'h0, 4'hF, 1'b1);
  reg_write_strobe(REG_GENERATION, 32'h5, 4'hF, 1'b1);
  reg_write_strobe(HIST_WINDOW + 16'h0100, 32'h5, 4'hF, 1'b1);
  reg_check(REG_ID, 32'h4F53_5443, '1, "ID after a write");
  reg_check(REG_GENERATION, 0, '1, "GENERATION after a write");

  reg_write_strobe(REG_RECORD_LOG2, 9, 4'hF, 1'b1);
  reg_write_strobe(REG_RECORD_LOG2, 33, 4'hF, 1'b1);
  reg_check(REG_RECORD_LOG2, 32, '1, "RECORD_LOG2 after refused writes");
  reg_write(REG_RECORD_LOG2, 32);
  reg_check(REG_RECORD_LOG2, 32, '1, "RECORD_LOG2");
  reg_write(REG_RECORD_LOG2, 10);
  reg_write_strobe(REG_LFSR_SEED, 0, 4'hF, 1'b1);
  reg_check(REG_LFSR_SEED, 32'hACE1, '1, "LFSR_SEED after a zero write");
  reg_write_strobe(REG_TABLE_SEL, 17, 4'hF, 1'b1);
  reg_check(REG_TABLE_SEL, 0, '1, "TABLE_SEL after a refused write");
  reg_write_strobe(REG_CTRL, 1 << CTRL_MODE, 4'hF, 1'b0);
  reg_check(REG_CTRL, 1 << CTRL_MODE, '1, "CTRL.MODE absolute");
  reg_write(REG_CTRL, 0);
  reg_write_strobe(REG_CTRL, (1 << CTRL_START) | (1 << CTRL_CAL_RESET), 4'hF, 1'b1);
  reg_check(REG_STATUS, 0, 32'h8000_000F, "STATUS after refused starts");

  // byte strobes
  reg_write_strobe(REG_LIM_MIN_BIN, 32'hAABB_CCDD, 4'b0101, 1'b0);
  reg_check(REG_LIM_MIN_BIN, 32'h00BB_00DD, '1, "LIM_MIN_BIN after a strobed write");
  reg_write(REG_LIM_MIN_BIN, 1);

  // START while a calibration runs, then the calibration reset
  plant_uniform(1_000_000, 1_600_000);
  start_calibration(3, 10, 5, 0);
  reg_write_strobe(REG_CTRL, 1 << CTRL_START, 4'hF, 1'b1);
  command(1 << CMD_CURVE_CLEAR, 1, command_cycle);
  reg_write(REG_CTRL, 1 << CTRL_CAL_RESET);
  wait_idle(status);
  if (status[11:8] != RESULT_RESET_ABORT)
    fail($sformatf("STATUS.RESULT %0d after CAL_RESET, expected RESET_ABORT", status[11:8]));

  command(1 << CMD_CURVE_CLEAR, 0, command_cycle);
  reg_check(REG_STATUS, 0, 32'h2000_0000, "STATUS.CURVE_VALID");

  // interrupt on a refused command, one cycle after its status bit
  reg_write(REG_IRQ_STATUS, '1);
  reg_write(REG_IRQ_ENABLE, 1 << 4);
  if (irq) fail("irq high before any event");
  host_command(KIND_RELEASE, 0);
  if (!irq) fail("irq low after a refused command");
  reg_check(REG_IRQ_STATUS, 32'h10, 32'h10, "IRQ_STATUS.CMD_REFUSED");
  reg_write(REG_IRQ_STATUS, 32'h10);
  wait_cycles(2);
  if (irq) fail("irq high after the clear");

  // cal_ack through its synchronizer
  cal_ack <= 1'b1;
  wait_cycles(4);
  reg_check(REG_FRONT_END, 32'h2, 32'h3, "FRONT_END with cal_ack high");
  cal_ack <= 1'b0;
  wait_cycles(4);
  reg_check(REG_FRONT_END, 32'h0, 32'h3, "FRONT_END with cal_ack low");
endtask

// host histogram reads during accumulation, with a word in every cycle, so each read costs one
// word. The model then solves from the histograms read back, and the commit waits for a boundary
// pulse meanwhile.
task automatic test_hist_reads();
  int lane;
  int lfsr_seed;
  int result;
  longint reads;
  int commits;
  int bin;
  longint record_index;
  longint accepted;
  longint count;
  longint sum[2];
  longint deficit[2];
  int hist_select;
  int low;
  int high;
  longint words_early;
  longint words_late;
  logic [31:0] data;
  logic [31:0] status;
  bit error;
  inl_plant(2000, 1'b0, 300);
  plant_uniform(1_000_000, 1_400_000);
  valid_percent = 95;
  wait_init_done();
  lane = setup_draw(LANES);
  lfsr_seed = random_seed();
  commits = model_commits();
  start_calibration(lane, 14, lfsr_seed, 1);
  poll_state(SEQ_ACCUMULATE, status);
  reads = 0;
  valid_percent = 100;
  read_wide(REG_RECORD_INDEX_LO, record_index);

  // Each read sees every word presented more than 24 cycles before it completes, less the words
  // earlier reads took, and no word presented after it.
  repeat (20) begin
    hist_select = setup_draw(2);
    reg_write(REG_HIST_SEL, hist_select);
    bin = 990 + setup_draw(420);
    apb_transfer(1'b0, HIST_WINDOW + 16'(4 * bin), '0, 4'h0, 1'b0, data, error);
    if (error || last_waits > HIST_READ_BOUND)
      fail($sformatf(
           "histogram read in accumulation: %0d wait states, pslverr %0d", last_waits, error));
    words_late = model_words_before(last_access_cycle) - record_index;
    words_early = model_words_before(last_access_cycle - longint'(HIST_READ_BOUND)) - record_index;
    high = model_hist_count(hist_select, bin, record_index, words_late, lane, lfsr_seed);
    low = model_hist_count(hist_select, bin, record_index, words_early, lane, lfsr_seed) -
        int'(reads);
    if (int'(data) < low || int'(data) > high)
      fail($sformatf(
           "histogram %0d bin %0d read %0d in accumulation, expected %0d to %0d",
           hist_select,
           bin,
           data,
           low,
           high
           ));
    reads++;
    wait_cycles(setup_draw(600));
  end
  valid_percent = 95;
  reg_read(REG_STATUS, status);
  if (status[3:0] != SEQ_ACCUMULATE) fail("reads did not all fall in the accumulation");

  poll_state(SEQ_WAIT_COMMIT, status);
  if (status[3:0] != SEQ_WAIT_COMMIT) fail("WAIT_COMMIT not seen");
  read_wide(REG_ELIGIBLE_LO, count);
  if (count != longint'(1 << 14)) fail($sformatf("ELIGIBLE %0d", count));
  read_wide(REG_ACCEPTED_LO, accepted);
  if (accepted != 16384 - reads)
    fail($sformatf("ACCEPTED %0d after %0d reads in the record", accepted, reads));
  read_wide(REG_RECORD_INDEX_LO, record_index);
  if (model_calibrate(record_index, 14, lane, lfsr_seed, 1) < 0) fail("record not taken");

  // every bin against the full record, then into the model
  for (int select = 0; select < 2; select++) begin
    sum[select] = 0;
    deficit[select] = 0;
    reg_write(REG_HIST_SEL, select);
    for (int b = 0; b < 4096; b++) begin
      apb_transfer(1'b0, HIST_WINDOW + 16'(4 * b), '0, 4'h0, 1'b0, data, error);
      if (int'(data) > model_hist_bin(select, b))
        fail($sformatf(
             "histogram %0d bin %0d: %0d, more than the record's %0d",
             select,
             b,
             data,
             model_hist_bin(
                 select, b
             )
             ));
      sum[select] += longint'(data);
      deficit[select] += longint'(model_hist_bin(select, b)) - longint'(data);
      model_set_hist(select, b, int'(data));
    end
    if (sum[select] != accepted)
      fail($sformatf("histogram %0d sums to %0d, ACCEPTED %0d", select, sum[select], accepted));
    if (deficit[select] != reads)
      fail($sformatf("histogram %0d lost %0d samples to %0d reads", select, deficit[select], reads
           ));
  end
  read_wide(REG_OVERRANGE_LO, count);
  model_set_counts(accepted, count);
  result = model_solve_loaded(lane);
  if (result == int'(RESULT_OK)) model_arm_build(lane, 1);
  note($sformatf("solved from the read-back histograms: result %0d", result));
  boundary_permille = 5;
  check_calibration(lane, result, commits);
  boundary_permille = 0;
endtask

// overrange handling mode 1 in a record that clips at both ends, with the clipping limit opened
task automatic test_overrange_cal();
  int lane;
  int result;
  inl_plant(1500, 1'b0, 300);
  plant_uniform(-20_000, 700_000);
  valid_percent = 95;
  wait_cycles(10);
  reg_write(REG_OVR_CTRL, 1);
  model_set_overrange_mode(1);
  wait_init_done();
  lane = setup_draw(LANES);
  set_limit(REG_LIM_CLIP, 'hFFFF);
  calibrate_lane(lane, 15, random_seed(), result);
  note($sformatf("low end: result %0d, overrange count %0d", result, model_overrange_count()));
  if (model_overrange_count() == 0) fail("no overrange sample in the record");
  plant_uniform(3_400_000, 4_115_000);
  calibrate_lane((lane + 1) % LANES, 15, random_seed(), result);
  note($sformatf("high end: result %0d, overrange count %0d", result, model_overrange_count()));
  set_limit(REG_LIM_CLIP, 'h10);
  calibrate_lane((lane + 2) % LANES, 12, random_seed(), result);
  if (result != int'(RESULT_CLIPPING))
    fail($sformatf("model result %0d, expected CLIPPING", result));
  wait_cycles(500);
endtask

// One round over the sub-ADCs with coherent sine captures of 4,096 words before and after it
// (+capture=PREFIX). +lanes=N (16) and +record_log2=L (16) size the round. +input=comb (the default)
// gives a slow comb of 8 odd harmonics carrying the amplitude, about 16 periods a record, plus a
// 2 LSB comb with its harmonics spread up to 0.45 fs and none at a multiple of fs/16. The reference
// draws one of the 16 samples of a word, so any input that moves within a word fills it like a
// random input, with its sampling noise. +input=uniform gives random broadband input.
task automatic test_spurs();
  int lanes;
  int record_log2;
  string input_kind;
  int lanes_seen  [$];
  int accepted;
  int lfsr_seed;
  if (!$value$plusargs("lanes=%d", lanes)) lanes = 16;
  if (!$value$plusargs("record_log2=%d", record_log2)) record_log2 = 16;
  if (!$value$plusargs("input=%s", input_kind)) input_kind = "comb";
  watchdog_limit = 64'd1 << 40;
  inl_plant(3000, 1'b1, 500);
  valid_percent = 100;
  plant_sine_bin(2_047_500, 1_950_000, 6007, 65536);
  wait_init_done();
  capture("before", 4096);

  if (input_kind == "uniform") begin
    plant_uniform(50_000, 4_045_000);
  end else if (input_kind == "comb") begin
    plant_comb(2_047_500);
    plant_comb_add(int'(16.37e9 / 2.0 ** (record_log2 + 4)), 8, 1_998_000);
    plant_comb_add(29_950_000, 8, 2_000);
  end else begin
    fail($sformatf("unknown input %s", input_kind));
    return;
  end
  lfsr_seed = random_seed();
  set_limit(REG_LIM_INL, 'hFFFF);
  reg_write(REG_RECORD_LOG2, record_log2);
  reg_write(REG_LFSR_SEED, lfsr_seed);
  reg_write(REG_LANE_MASK, (1 << lanes) - 1);
  reg_write(REG_CTRL, 1 << CTRL_START);
  follow_round(record_log2, lfsr_seed, 0, lanes_seen, accepted);
  note($sformatf("%s input, %0d of %0d calibrations accepted", input_kind, accepted,
                 lanes_seen.size()));
  if (lanes_seen.size() != lanes)
    fail($sformatf("%0d calibrations in a round of %0d", lanes_seen.size(), lanes));
  if (model_commits() != accepted)
    fail($sformatf(
         "%0d commits reached the output, the model accepted %0d", model_commits(), accepted));
  for (int lane = 0; lane < lanes; lane++) check_table(model_map(lane), 1);

  plant_sine_bin(2_047_500, 1_950_000, 6007, 65536);
  wait_cycles(100);
  capture("after", 4096);
endtask

// Waits for the next commit to reach the output and checks its index and its interrupt bits
// against the model. IRQ_STATUS is cleared afterwards, so the next check sees only its own commit.
task automatic await_commit(input int commits_before, input int limit, input string name);
  logic [31:0] status;
  longint index;
  for (int i = 0; i < limit && model_commits() == commits_before; i++) wait_cycles(POLL_GAP);
  if (model_commits() == commits_before) begin
    fail($sformatf("%s: no commit within %0d cycles", name, limit * int'(POLL_GAP)));
    return;
  end
  read_wide(REG_COMMIT_INDEX_LO, index);
  if (index != model_commit_index())
    fail($sformatf("%s: COMMIT_INDEX %0d, marked word %0d", name, index, model_commit_index()));
  reg_read(REG_IRQ_STATUS, status);
  if (!status[2]) fail($sformatf("%s: IRQ_STATUS.COMMIT not set", name));
  if (int'(status[3]) != model_timeout_alone())
    fail($sformatf(
         "%s: IRQ_STATUS.BOUNDARY_TIMEOUT %0d, expected %0d", name, status[3], model_timeout_alone()
         ));
  note($sformatf("%s: word %0d marked, timeout alone %0d", name, index, model_timeout_alone()));
  reg_write(REG_IRQ_STATUS, '1);
  check_map();
endtask

// ADC inputs of a set cycle, bit 1 adc_valid and bit 0 acq_boundary
localparam int INPUTS_RANDOM = -1;
localparam int INPUTS_GAP = 0;
localparam int INPUTS_GAP_PULSE = 1;
localparam int INPUTS_WORD = 2;
localparam int INPUTS_WORD_PULSE = 3;

// A host commit or revert at a known arming cycle, with the ADC inputs of chosen cycles around it
// set (INPUTS_RANDOM leaves the cycle to the traffic): before_inputs in the cycle
// before the arming cycle, arm_inputs in it, then quiet_cycles cycles without a word, of which
// the one at pulse_offset carries a pulse.
task automatic timed_commit(input int kind, input int lane, input int before_inputs,
                            input int arm_inputs, input int quiet_cycles, input int pulse_offset,
                            output longint command_cycle);
  longint arm_cycle;
  reg_write(REG_IRQ_STATUS, '1);
  @(posedge clk);
  arm_cycle = cycle + 3;
  if (before_inputs >= 0) forced_inputs[arm_cycle-1] = 2'(before_inputs);
  if (arm_inputs >= 0) forced_inputs[arm_cycle] = 2'(arm_inputs);
  for (int offset = 1; offset <= quiet_cycles; offset++) begin
    int inputs;
    inputs = offset == pulse_offset ? INPUTS_GAP_PULSE : INPUTS_GAP;
    forced_inputs[arm_cycle+longint'(offset)] = 2'(inputs);
  end
  aligned_command(kind, lane, command_cycle);
  if (command_cycle != arm_cycle)
    fail($sformatf("command cycle %0d, the test expected %0d", command_cycle, arm_cycle));
endtask

// boundary policy with pulses only in cycles without a word, a pulse in the arming cycle, and the
// boundary timeout at T nonzero and at 0
task automatic test_boundary_gap();
  int lane;
  int commits;
  int timeout;
  longint command_cycle;
  logic [31:0] status;
  plant_raw_codes(10_000);
  valid_percent = 60;
  wait_init_done();
  lane = setup_draw(LANES);
  host_command(KIND_CLAIM, 0);
  load_spare(32);

  // pulses between words only, no timeout
  boundary_in_gaps  = 1'b1;
  boundary_permille = 25;
  set_policy(1, 0);
  for (int i = 0; i < 8; i++) begin
    commits = model_commits();
    timed_commit(i == 0 ? KIND_COMMIT : KIND_REVERT, lane, INPUTS_RANDOM, INPUTS_RANDOM, 0, 0,
                 command_cycle);
    await_commit(commits, 400, $sformatf("gap pulse %0d", i));
  end

  // a pulse without a word in the cycle before the arming cycle is not remembered
  boundary_permille = 0;
  commits = model_commits();
  timed_commit(KIND_REVERT, 0, INPUTS_GAP_PULSE, INPUTS_GAP, 0, 0, command_cycle);
  wait_cycles(600);
  if (model_commits() != commits) fail("a pulse before the arming cycle selected a word");
  reg_read(REG_STATUS, status);
  if (!status[STATUS_ARMED]) fail("STATUS.ARMED low with the revert waiting for a pulse");
  forced_inputs[cycle+4] = 2'(INPUTS_GAP_PULSE);
  await_commit(commits, 100, "gap pulse after a waiting revert");

  // a pulse in the arming cycle, without a word and with one
  for (int i = 0; i < 4; i++) begin
    commits = model_commits();
    timed_commit(KIND_REVERT, 0, INPUTS_GAP, (i & 1) != 0 ? INPUTS_WORD_PULSE : INPUTS_GAP_PULSE, 0,
                 0, command_cycle);
    await_commit(commits, 100, $sformatf("pulse in the arming cycle, word %0d", i & 1));
  end

  // timeout alone, then a gap pulse before the timeout, then a gap pulse and the timeout reached
  // by the same word
  boundary_in_gaps = 1'b0;
  for (int i = 0; i < 3; i++) begin
    timeout = i == 2 ? 6 : 40 + setup_draw(200);
    set_policy(1, timeout);
    commits = model_commits();
    case (i)
      0: timed_commit(KIND_REVERT, 0, INPUTS_GAP, INPUTS_GAP, 0, 0, command_cycle);
      1:
      timed_commit(KIND_REVERT, 0, INPUTS_GAP, INPUTS_GAP, timeout / 2, timeout / 2, command_cycle);
      default: timed_commit(KIND_REVERT, 0, INPUTS_GAP, INPUTS_GAP, timeout + 2, 2, command_cycle);
    endcase
    await_commit(commits, 40, $sformatf("timeout %0d case %0d", timeout, i));
  end

  // T = 0 never selects without a pulse, and a later write of T waits for the next commit
  set_policy(1, 0);
  commits = model_commits();
  timed_commit(KIND_REVERT, 0, INPUTS_GAP, INPUTS_WORD, 0, 0, command_cycle);
  wait_cycles(3000);
  reg_write(REG_BOUNDARY_TIMEOUT, 20);
  wait_cycles(1000);
  if (model_commits() != commits) fail("a commit without a pulse at T = 0");
  reg_read(REG_STATUS, status);
  if (!status[STATUS_ARMED]) fail("STATUS.ARMED low at T = 0 without a pulse");
  host_command(KIND_CANCEL, 0);
  check_map();
  boundary_timeout = 20;
  commits = model_commits();
  timed_commit(KIND_REVERT, 0, INPUTS_GAP, INPUTS_GAP, 0, 0, command_cycle);
  await_commit(commits, 40, "timeout written while the previous commit was armed");
  wait_cycles(200);
endtask

// starts a round over the sub-ADCs of mask at the given commit policy
task automatic start_round(input logic [15:0] mask, input int record_log2, input int lfsr_seed,
                           input int policy);
  reg_write(REG_RECORD_LOG2, record_log2);
  reg_write(REG_LFSR_SEED, lfsr_seed);
  reg_write(REG_LANE_MASK, 32'(mask));
  reg_write(REG_CTRL, (1 << CTRL_START) | (policy << CTRL_COMMIT_POLICY));
  start_cycle   = last_access_cycle + 1;
  commit_policy = policy;
endtask

// The build result of lane waits in WAIT_COMMIT, then the host cancels it. STATUS.LANE is checked
// only when no further calibration of the round can have taken it over.
task automatic cancel_build(input int lane, input int record_log2, input int lfsr_seed,
                            input bit last_in_round);
  logic [31:0] status;
  int result;
  predict_calibration(lane, record_log2, lfsr_seed, result);
  if (result != int'(RESULT_OK))
    fail($sformatf("lane %0d: the model refused with %0d", lane, result));
  poll_state(SEQ_WAIT_COMMIT, status);
  if (status[3:0] != SEQ_WAIT_COMMIT) fail("WAIT_COMMIT not seen");
  host_command(KIND_CANCEL, 0);
  wait_cycles(8);
  reg_read(REG_STATUS, status);
  if (status[11:8] != RESULT_CANCELLED || (last_in_round && int'(status[7:4]) != lane))
    fail($sformatf("after the cancel: STATUS.RESULT %0d lane %0d", status[11:8], status[7:4]));
  if (status[14:12] != SPARE_READY || int'(status[27:24]) != lane)
    fail($sformatf(
         "after the cancel: STATUS.SPARE_STATE %0d SPARE_LANE %0d, expected READY (4) and %0d",
         status[14:12],
         status[27:24],
         lane
         ));
  check_map();
endtask

// with the spare in READY the next record must not start
task automatic check_no_record(input int cycles, input longint record_before);
  logic [31:0] status;
  longint record_index;
  bit seen[4];
  for (int waited = 0; waited < cycles; waited += 200) begin
    wait_cycles(200);
    reg_read(REG_STATUS, status);
    if (!status[STATUS_BUSY]) fail("STATUS.BUSY low while the round waits for the spare");
    if (status[3:0] inside {SEQ_ACCUMULATE, SEQ_STATS, SEQ_CLAIM, SEQ_SOLVE, SEQ_WAIT_COMMIT})
      fail($sformatf("SEQ_STATE %0d with the spare in READY", status[3:0]));
    if (status[14:12] != SPARE_READY)
      fail($sformatf("SPARE_STATE %0d while waiting", status[14:12]));
    if (status[3:0] < 4) seen[status[1:0]] = 1'b1;
  end
  read_wide(REG_RECORD_INDEX_LO, record_index);
  if (record_index != record_before)
    fail($sformatf(
         "RECORD_INDEX moved from %0d to %0d with the spare in READY", record_before, record_index
         ));
  note($sformatf("waiting for the spare, SEQ_STATE seen: IDLE %0d CLEAR %0d", seen[0], seen[1]));
endtask

// the next calibration of the round opens its record after the given cycle
task automatic check_record_after(input longint after_cycle);
  logic [31:0] status;
  longint record_index;
  poll_state(SEQ_ACCUMULATE, status);
  wait_record_closed(status);
  read_wide(REG_RECORD_INDEX_LO, record_index);
  if (model_word_cycle(record_index) <= after_cycle)
    fail($sformatf(
         "record opened in cycle %0d, before the spare was released in cycle %0d",
         model_word_cycle(
             record_index
         ),
         after_cycle
         ));
endtask

// spare states around cancelled commits and the calibration reset
task automatic test_spare_states();
  int lanes[6];
  int result;
  int commits;
  int lfsr_seed;
  longint record_index;
  longint command_cycle;
  logic [31:0] status;
  inl_plant(2000, 1'b0, 300);
  plant_uniform(1_000_000, 1_500_000);
  valid_percent  = 95;
  watchdog_limit = 6_000_000;
  wait_init_done();

  // The INL limit is opened, because the sampling spread of a short record can reach it and
  // every build here must be accepted.
  set_limit(REG_LIM_INL, 'h400);

  // the two pairs in increasing order, because a round takes its sub-ADCs that way
  lanes[0] = setup_draw(LANES);
  for (int i = 1; i < 6; i++) lanes[i] = (lanes[0] + 2 * i + 1) % LANES;
  for (int i = 0; i < 4; i += 2)
    if (lanes[i] > lanes[i+1]) begin
      int swap;
      swap = lanes[i];
      lanes[i] = lanes[i+1];
      lanes[i+1] = swap;
    end
  reg_write(REG_BOUNDARY_TIMEOUT, 0);

  // a cancelled build result blocks the next record until DISCARD
  lfsr_seed = random_seed();
  start_round((16'd1 << lanes[0]) | (16'd1 << lanes[1]), 14, lfsr_seed, 1);
  cancel_build(lanes[0], 14, lfsr_seed, 1'b0);
  read_wide(REG_RECORD_INDEX_LO, record_index);
  check_no_record(6000, record_index);
  @(posedge clk);
  aligned_command(KIND_DISCARD, 0, command_cycle);
  reg_check(REG_STATUS, {17'd0, 3'(SPARE_FREE), 12'd0}, 32'h0000_7000, "STATUS after DISCARD");
  boundary_permille = 5;
  commits = model_commits();
  check_record_after(command_cycle);
  read_wide(REG_RECORD_INDEX_LO, record_index);
  result = model_calibrate(record_index, 14, lanes[1], lfsr_seed, 1);
  if (result != int'(RESULT_OK))
    fail($sformatf("model refused lane %0d with %0d", lanes[1], result));
  model_arm_build(lanes[1], 1);
  check_calibration(lanes[1], result, commits);
  boundary_permille = 0;

  // a cancelled build result blocks the next record until a host COMMIT to its own lane
  lfsr_seed = random_seed();
  start_round((16'd1 << lanes[2]) | (16'd1 << lanes[3]), 14, lfsr_seed, 1);
  cancel_build(lanes[2], 14, lfsr_seed, 1'b0);
  read_wide(REG_RECORD_INDEX_LO, record_index);
  check_no_record(4000, record_index);
  set_policy(0, 0);
  host_command(KIND_COMMIT, (lanes[2] + 1) % LANES);
  commits = model_commits();
  @(posedge clk);
  aligned_command(KIND_COMMIT, lanes[2], command_cycle);
  await_commit(commits, 20, "host commit of a READY build result");
  commits = model_commits();
  check_record_after(command_cycle);
  read_wide(REG_RECORD_INDEX_LO, record_index);
  result = model_calibrate(record_index, 14, lanes[3], lfsr_seed, 1);
  if (result != int'(RESULT_OK))
    fail($sformatf("model refused lane %0d with %0d", lanes[3], result));
  model_arm_build(lanes[3], 0);
  check_calibration(lanes[3], result, commits);
  check_table(model_map(lanes[2]), 1);

  // a cancelled revert returns to PREVIOUS, and a new REVERT is allowed
  set_policy(1, 0);
  host_command(KIND_REVERT, 0);
  reg_check(REG_STATUS, {4'd0, 4'(lanes[3]), 9'd0, 3'(SPARE_ARMED), 12'd0}, 32'h0F00_7000,
            "STATUS with the revert armed");
  host_command(KIND_CANCEL, 0);
  reg_check(REG_STATUS, {4'd0, 4'(lanes[3]), 9'd0, 3'(SPARE_PREVIOUS), 12'd0}, 32'h0F00_7000,
            "STATUS after the cancelled revert");
  check_map();
  commits = model_commits();
  timed_commit(KIND_REVERT, 0, INPUTS_GAP, INPUTS_GAP, 20, 20, command_cycle);
  await_commit(commits, 20, "revert after a cancelled revert");

  // the calibration reset with a build result armed frees the spare
  lfsr_seed = random_seed();
  start_calibration(lanes[4], 14, lfsr_seed, 1);
  commits = model_commits();
  predict_calibration(lanes[4], 14, lfsr_seed, result);
  if (result != int'(RESULT_OK))
    fail($sformatf("model refused lane %0d with %0d", lanes[4], result));
  poll_state(SEQ_WAIT_COMMIT, status);
  if (status[3:0] != SEQ_WAIT_COMMIT) fail("WAIT_COMMIT not seen");
  reg_write(REG_CTRL, (1 << CTRL_CAL_RESET) | (1 << CTRL_COMMIT_POLICY));
  model_calibration_reset();
  check_calibration(lanes[4], int'(RESULT_RESET_ABORT), commits);
  reg_read(REG_STATUS, status);
  if (status[STATUS_ARMED]) fail("STATUS.ARMED high after the calibration reset");

  // a host COMMIT of a READY build result, hit by the calibration reset, leaves the spare FREE
  lfsr_seed = random_seed();
  start_calibration(lanes[5], 14, lfsr_seed, 1);
  commits = model_commits();
  cancel_build(lanes[5], 14, lfsr_seed, 1'b1);
  host_command(KIND_COMMIT, lanes[5]);
  reg_check(REG_STATUS, {17'd0, 3'(SPARE_ARMED), 12'd0}, 32'h0000_7000,
            "STATUS with the host commit of a READY result armed");
  wait_cycles(100);
  reg_write(REG_CTRL, (1 << CTRL_CAL_RESET) | (1 << CTRL_COMMIT_POLICY));
  model_calibration_reset();
  wait_cycles(8);
  check_calibration(lanes[5], int'(RESULT_CANCELLED), commits);
  host_command(KIND_DISCARD, 0);
  wait_cycles(200);
endtask

// one calibration with a host access to the spare during its accumulation
task automatic spare_busy_case(input int lane, input int action, input string name);
  int lfsr_seed;
  int result;
  int commits;
  logic [31:0] status;
  lfsr_seed = random_seed();
  start_calibration(lane, 14, lfsr_seed, 0);
  poll_state(SEQ_ACCUMULATE, status);
  if (status[3:0] != SEQ_ACCUMULATE) fail($sformatf("%s: accumulation not seen", name));
  wait_cycles(200 + setup_draw(2000));
  case (action)
    0: begin
      host_command(KIND_CLAIM, 0);
      host_command(KIND_RELEASE, 0);
    end
    1: begin
      load_spare(1);
      host_command(KIND_RELEASE, 0);
    end
    2: begin
      commits = model_commits();
      host_command(KIND_REVERT, 0);
      await_commit(commits, 20, name);
    end
    default: begin
      host_command(KIND_CLAIM, 0);
      load_spare(4);
      commits = model_commits();
      host_command(KIND_COMMIT, (lane + 1) % LANES);
      await_commit(commits, 20, name);
    end
  endcase
  reg_read(REG_STATUS, status);
  if (status[3:0] != SEQ_ACCUMULATE)
    fail($sformatf("%s: the access fell outside the record", name));
  claim_blocked = 1'b1;
  finish_calibration(lane, 14, lfsr_seed, result);
  claim_blocked = 1'b0;
  if (result != int'(RESULT_SPARE_BUSY))
    fail($sformatf("%s: the model gave %0d, the statistics pass must succeed", name, result));
  for (int other = 0; other < LANES; other++) check_table(model_map(other), 1);
  note($sformatf("%s: map and live tables checked", name));
endtask

// host spare access during an accumulation ends the calibration with SPARE_BUSY
task automatic test_spare_busy();
  int lane;
  int commits;
  inl_plant(2000, 1'b0, 300);
  plant_uniform(1_000_000, 1_500_000);
  valid_percent  = 95;
  watchdog_limit = 8_000_000;
  wait_init_done();
  lane = setup_draw(LANES);
  set_policy(0, 0);
  reg_write(REG_CTRL, 0);

  spare_busy_case(lane, 0, "claim and release");
  spare_busy_case((lane + 1) % LANES, 1, "table write and release");

  // a host load committed ahead of the record, so that the spare is PREVIOUS when it opens
  host_command(KIND_CLAIM, 0);
  load_spare(8);
  commits = model_commits();
  host_command(KIND_COMMIT, (lane + 5) % LANES);
  await_commit(commits, 20, "host load before the revert case");
  spare_busy_case((lane + 2) % LANES, 2, "revert");
  spare_busy_case((lane + 3) % LANES, 3, "claim, load and commit");
endtask

// A new init sweep when fewer than the given cycles of this one are left. At the small size a
// sweep is too short for every command, so the test takes several.
task automatic sweep_room(input int cycles);
  if (init_cycle() + longint'(cycles) > SWEEP_CYCLES) begin
    block_reset(2);
    wait_cycles(2);
  end
endtask

function automatic void check_in_sweep(input longint command_cycle, input string name);
  if (command_cycle - init_zero >= SWEEP_CYCLES)
    fail($sformatf("%s in init cycle %0d, after the sweep", name, command_cycle - init_zero));
endfunction

// commands in the init sweep
task automatic test_init_commands();
  // a register access takes three cycles, a command its write and a read of CMD_STATUS
  localparam int ACCESS_CYCLES = 3;
  localparam int COMMAND_CYCLES = 2 * ACCESS_CYCLES;
  int refused[6];
  longint command_cycle;
  longint done_cycle;
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] pending[2];
  logic [31:0] order_mask;
  bit error;
  refused = '{
      1 << CMD_REVERT,
      1 << CMD_CANCEL,
      1 << CMD_CLAIM,
      1 << CMD_RELEASE,
      1 << CMD_DISCARD,
      1 << CMD_CURVE_CLEAR
  };
  plant_raw_codes(20_000);
  valid_percent = 90;
  order_mask = LANES >= 8 ? '1 : (32'd1 << (4 * LANES)) - 1;
  wait_cycles(2);
  reg_read(REG_STATUS, status);
  if (!status[STATUS_INIT_BUSY]) fail("STATUS.INIT_BUSY low in the init sweep");
  reg_write(REG_IRQ_STATUS, '1);
  reg_write(REG_IRQ_ENABLE, 32'h10);
  reg_check(REG_IRQ_ENABLE, 32'h10, '1, "IRQ_ENABLE written in the sweep");

  // every command but ORDER_APPLY is refused with BUSY
  command((1 << CMD_COMMIT) | (3 << CMD_LANE_LSB), 2, command_cycle);
  check_in_sweep(command_cycle, "COMMIT");
  reg_check(REG_IRQ_STATUS, 32'h10, 32'h10, "IRQ_STATUS.CMD_REFUSED in the sweep");
  foreach (refused[index]) begin
    sweep_room(COMMAND_CYCLES + 2);
    command(refused[index], 2, command_cycle);
    check_in_sweep(command_cycle, $sformatf("command 0x%03h", refused[index]));
  end
  reg_check(REG_STATUS, {17'd0, 3'(SPARE_FREE), 12'd0}, 32'h1000_7000, "STATUS after the refusals");

  // ORDER_APPLY is carried out, the order reversed
  sweep_room(ACCESS_CYCLES + COMMAND_CYCLES + 2);
  reg_write(REG_ORDER_PENDING0, 32'h7654_3210 & ~32'hF0);
  command(1 << CMD_ORDER_APPLY, 3, command_cycle);
  check_in_sweep(command_cycle, "ORDER_APPLY of a repeated sub-ADC");
  pending[0] = '0;
  pending[1] = '0;
  for (int slot = 0; slot < LANES; slot++) pending[slot/8][4*(slot%8)+:4] = 4'(LANES - 1 - slot);
  sweep_room(2 * ACCESS_CYCLES + COMMAND_CYCLES + 2);
  reg_write(REG_ORDER_PENDING0, pending[0]);
  reg_write(REG_ORDER_PENDING1, pending[1]);
  command(1 << CMD_ORDER_APPLY, 0, command_cycle);
  check_in_sweep(command_cycle, "ORDER_APPLY");
  if (model_order_apply(int'(pending[0]), int'(pending[1]), command_cycle) == 0)
    fail("model refused the permutation");
  reg_check(REG_ORDER_ACTIVE0, pending[0], order_mask, "ORDER_ACTIVE0 after ORDER_APPLY in the sweep");
  if (LANES > 8)
    reg_check(REG_ORDER_ACTIVE1, pending[1], '1, "ORDER_ACTIVE1 after ORDER_APPLY in the sweep");

  // a table window read waits for the end of the sweep
  sweep_room(2 * ACCESS_CYCLES + 2);
  reg_write(REG_TABLE_SEL, LANES / 2 + 1);
  apb_transfer(1'b0, TABLE_WINDOW + 16'h0010, '0, 4'h0, 1'b0, data, error);
  done_cycle = init_cycle();
  check_in_sweep(last_access_cycle - longint'(last_waits), "table read");
  if (error || data !== 32'h0090_0080)
    fail($sformatf("table %0d word 4 = 0x%08h, pslverr %0d", LANES / 2 + 1, data, error));
  if (done_cycle < SWEEP_CYCLES || done_cycle > SWEEP_CYCLES + longint'(TABLE_READ_BOUND))
    fail($sformatf("table read from the sweep completed in init cycle %0d", done_cycle));
  wait_cycles(500);
  command(1 << CMD_CLAIM, 0, command_cycle);
  command(1 << CMD_RELEASE, 0, command_cycle);
  check_map();

  // a histogram window read waits for the end of the sweep
  block_reset(2);
  wait_cycles(2);
  reg_write(REG_HIST_SEL, 1);
  apb_transfer(1'b0, HIST_WINDOW + 16'(4 * CODES / 8), '0, 4'h0, 1'b0, data, error);
  done_cycle = init_cycle();
  check_in_sweep(last_access_cycle - longint'(last_waits), "histogram read");
  if (error || data !== 32'd0)
    fail($sformatf("histogram bin %0d = %0d, pslverr %0d", CODES / 8, data, error));
  if (done_cycle < SWEEP_CYCLES || done_cycle > SWEEP_CYCLES + longint'(HIST_READ_BOUND))
    fail($sformatf("histogram read from the sweep completed in init cycle %0d", done_cycle));
  note($sformatf("histogram read from the sweep completed in init cycle %0d", done_cycle));

  // a table window write to the spare waits for the end of the sweep and lands after it
  block_reset(3);
  wait_cycles(setup_draw(int'(SWEEP_CYCLES) - 6 * ACCESS_CYCLES));
  reg_write(REG_TABLE_SEL, LANES);
  command(1 << CMD_CLAIM, 2, command_cycle);
  check_in_sweep(command_cycle, "CLAIM");
  apb_transfer(1'b1, TABLE_WINDOW + 16'h0020, 32'hBEEF_1234, 4'hF, 1'b0, data, error);
  done_cycle = init_cycle();
  check_in_sweep(last_access_cycle - longint'(last_waits), "table write");
  if (error) fail("table write from the sweep gave pslverr");
  if (done_cycle < SWEEP_CYCLES || done_cycle > SWEEP_CYCLES + longint'(TABLE_READ_BOUND))
    fail($sformatf("table write from the sweep completed in init cycle %0d", done_cycle));
  if (model_host_write(LANES, 8, 32'hBEEF_1234) == 0) fail("model refused the spare write");
  check_map();
  check_table(LANES, 1);
  wait_cycles(500);
endtask

// outputs from the first cycle of rst_n low, with words streaming, irq high and an APB access
// phase in that cycle
task automatic test_reset_outputs();
  int cycles;
  plant_raw_codes(20_000);
  valid_percent = 100;
  check_first_reset_cycle = 1'b1;
  for (int run = 0; run < 6; run++) begin
    wait_init_done();
    wait_cycles(100 + setup_draw(400));
    reg_write(REG_IRQ_ENABLE, 32'h10);
    host_command(KIND_RELEASE, 0);
    wait_cycles(2);
    if (!irq) fail("irq low after a refused command");
    if (!m_axis_tvalid) fail("m_axis_tvalid low under full traffic");
    cycles = 2 + setup_draw(3);
    note(
        $sformatf(
        "rst_n low for %0d cycles from cycle %0d, APB access phase in that cycle", cycles, cycle + 3
        ));

    // setup phase next cycle, then the access phase and rst_n low together
    @(posedge clk);
    transfers_started <= transfers_started + 1;
    penable <= 1'b0;
    pwrite <= (run & 1) != 0;
    paddr <= (run & 1) != 0 ? REG_LIM_MIN_BIN : REG_GENERATION;
    pwdata <= 32'd77;
    pstrb <= 4'hF;
    @(posedge clk);
    penable <= 1'b1;
    rst_n   <= 1'b0;
    @(posedge clk);
    transfers_ended <= transfers_started;
    penable <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    release_block_reset();
    wait_cycles(2);
    reg_check(REG_LIM_MIN_BIN, 1, '1, "LIM_MIN_BIN after rst_n");
  end
  wait_init_done();
  wait_cycles(500);
endtask

// origins and selection modes of the commits in commits_200
localparam int COMMIT_TARGET = 200;
localparam int OPERATION_LIMIT = 4000;
localparam int AWAIT_POLLS = 600;
localparam int ORIGINS = 9;
localparam int ORIGIN_HOST_FULL = 0;
localparam int ORIGIN_HOST_PARTIAL = 1;
localparam int ORIGIN_REVERT = 2;
localparam int ORIGIN_REVERT_OF_REVERT = 3;
localparam int ORIGIN_RECOMMIT_HOST = 4;
localparam int ORIGIN_RECOMMIT_REVERT = 5;
localparam int ORIGIN_RECOMMIT_BUILD = 6;
localparam int ORIGIN_CALIBRATION = 7;
localparam int ORIGIN_ABSOLUTE = 8;
localparam int MODES = 4;
localparam int MODE_IMMEDIATE = 0;
localparam int MODE_WORD_PULSE = 1;
localparam int MODE_GAP_PULSE = 2;
localparam int MODE_TIMEOUT = 3;
localparam int EVENTS = 14;
localparam int EVENT_FULL_LOAD = 0;
localparam int EVENT_PARTIAL_LOAD = 1;
localparam int EVENT_CANCEL = 2;
localparam int EVENT_CANCEL_LOST = 3;
localparam int EVENT_DISCARD = 4;
localparam int EVENT_RELEASE = 5;
localparam int EVENT_REFUSED_CALIBRATION = 6;
localparam int EVENT_BLOCK_RESET = 7;
localparam int EVENT_CALIBRATION_RESET = 8;
localparam int EVENT_REGISTER_ACCESS = 9;
localparam int EVENT_TABLE_READ = 10;
localparam int EVENT_HIST_READ = 11;
localparam int EVENT_ACK_TIMEOUT = 12;
localparam int EVENT_ABSOLUTE = 13;

int commit_counts[ORIGINS][MODES];
int event_counts[EVENTS];
longint epoch_commits;
bit last_commit_revert;
bit hist_known;
int record_low;
int record_high;

function automatic string origin_name(input int origin);
  case (origin)
    ORIGIN_HOST_FULL: return "host load, full";
    ORIGIN_HOST_PARTIAL: return "host load, partial";
    ORIGIN_REVERT: return "revert";
    ORIGIN_REVERT_OF_REVERT: return "revert of a revert";
    ORIGIN_RECOMMIT_HOST: return "host load, re-commit after cancel";
    ORIGIN_RECOMMIT_REVERT: return "revert, re-commit after cancel";
    ORIGIN_RECOMMIT_BUILD: return "cancelled build, host commit";
    ORIGIN_CALIBRATION: return "relative calibration";
    default: return "absolute calibration";
  endcase
endfunction

function automatic string mode_name(input int mode);
  case (mode)
    MODE_IMMEDIATE: return "immediate";
    MODE_WORD_PULSE: return "boundary, pulses on words";
    MODE_GAP_PULSE: return "boundary, pulses between words";
    default: return "boundary timeout";
  endcase
endfunction

function automatic longint total_commits();
  return epoch_commits + longint'(model_commits());
endfunction

// limits that let records of 2^10 to 2^12 words on a narrow input pass the statistics pass
task automatic acceptance_limits();
  set_limit(REG_LIM_MIN_SPAN, 48);
  set_limit(REG_LIM_DIST, 'h2000);
  set_limit(REG_LIM_TAIL, 'h0800);
endtask

task automatic quiet_traffic();
  boundary_permille = 0;
  boundary_in_gaps = 1'b0;
  valid_percent = 100;
endtask

task automatic apply_commit_mode(input int mode);
  quiet_traffic();
  case (mode)
    MODE_IMMEDIATE: set_policy(0, setup_draw(2) != 0 ? 0 : 8 + setup_draw(200));
    MODE_WORD_PULSE: begin
      set_policy(1, 0);
      boundary_permille = 4 + setup_draw(16);
    end
    MODE_GAP_PULSE: begin
      set_policy(1, 0);
      valid_percent = 85 + setup_draw(11);
      boundary_in_gaps = 1'b1;
      boundary_permille = 30 + setup_draw(40);
    end
    default: begin
      set_policy(1, 8 + setup_draw(300));
      boundary_permille = setup_draw(3) == 0 ? 2 : 0;
    end
  endcase
endtask

function automatic void count_commit(input int origin, input int mode);
  commit_counts[origin][mode]++;
  last_commit_revert = origin inside {ORIGIN_REVERT, ORIGIN_REVERT_OF_REVERT, ORIGIN_RECOMMIT_REVERT};
endfunction

function automatic int revert_origin();
  return last_commit_revert ? ORIGIN_REVERT_OF_REVERT : ORIGIN_REVERT;
endfunction

// arms a host commit or revert at the given mode and waits for it on the output
task automatic commit_and_count(input int kind, input int lane, input int origin, input int mode);
  int commits;
  apply_commit_mode(mode);
  reg_write(REG_IRQ_STATUS, '1);
  commits = model_commits();
  host_command(kind, lane);
  if (model_command_result() != 0) begin
    note($sformatf("%s refused with code %0d", origin_name(origin), model_command_result()));
    quiet_traffic();
    return;
  end
  await_commit(commits, AWAIT_POLLS, $sformatf("%s, %s", origin_name(origin), mode_name(mode)));
  if (model_commits() == commits + 1) count_commit(origin, mode);
  quiet_traffic();
endtask

// Words into the spare, near identity or random. The model decides whether each write is allowed.
task automatic host_load(input bit full, input bit random_data);
  int spare;
  int word;
  int words;
  int low;
  logic [31:0] data;
  bit allowed;
  spare = model_spare();
  if (setup_draw(2) != 0) host_command(KIND_CLAIM, 0);
  reg_write(REG_TABLE_SEL, spare);
  words = full ? int'(TABLE_WORDS) : 1 + setup_draw(64);
  for (int i = 0; i < words; i++) begin
    word = full ? i : setup_draw(TABLE_WORDS);
    if (random_data) begin
      data = {16'(setup_draw(65536)), 16'(setup_draw(65536))};
    end else begin
      low = 32 * word + setup_draw(7) - 3;
      if (low < 0) low = 0;
      data = {16'(32 * word + 13 + setup_draw(7)), 16'(low)};
    end
    allowed = model_host_write(spare, word, int'(data)) != 0;
    reg_write_strobe(TABLE_WINDOW + 16'(4 * word), data, 4'hF, !allowed);
  end
  event_counts[full?EVENT_FULL_LOAD : EVENT_PARTIAL_LOAD]++;
endtask

// a record can open only with the spare in FREE or PREVIOUS
task automatic free_spare_for_record();
  case (model_spare_state())
    int'(SPARE_HOST): begin
      host_command(KIND_RELEASE, 0);
      event_counts[EVENT_RELEASE]++;
    end
    int'(SPARE_READY): begin
      host_command(KIND_DISCARD, 0);
      event_counts[EVENT_DISCARD]++;
    end
    int'(SPARE_FREE), int'(SPARE_PREVIOUS): ;
    default: fail($sformatf("spare in state %0d between operations", model_spare_state()));
  endcase
endtask

// table reads of any table, and histogram reads once the model holds the record
task automatic window_reads(input bit skip_spare);
  int table_index;
  int word;
  int bin;
  int reads;
  logic [31:0] data;
  bit error;
  reads = 2 + setup_draw(10);
  for (int i = 0; i < reads; i++) begin
    table_index = setup_draw(LANES + 1);
    if (skip_spare && table_index == model_spare()) continue;
    word = setup_draw(TABLE_WORDS);
    reg_write(REG_TABLE_SEL, table_index);
    apb_transfer(1'b0, TABLE_WINDOW + 16'(4 * word), '0, 4'h0, 1'b0, data, error);
    if (error || last_waits > TABLE_READ_BOUND)
      fail($sformatf("table read: %0d wait states, pslverr %0d", last_waits, error));
    if (data !== 32'(model_table_word(table_index, word)))
      fail($sformatf(
           "table %0d word %0d read 0x%08h while streaming, expected 0x%08h",
           table_index,
           word,
           data,
           model_table_word(
               table_index, word
           )
           ));
    event_counts[EVENT_TABLE_READ]++;
  end
  if (!hist_known) return;
  reads = 2 + setup_draw(10);
  for (int i = 0; i < reads; i++) begin
    bin = setup_draw(4) == 0 ? setup_draw(4096) :
        record_low - 4 + setup_draw(record_high - record_low + 9);
    check_hist_bins(setup_draw(2), bin, bin);
    event_counts[EVENT_HIST_READ]++;
  end
endtask

task automatic op_host_commit();
  bit full;
  if (!(model_spare_state() inside {int'(SPARE_FREE), int'(SPARE_PREVIOUS), int'(SPARE_HOST)}))
    free_spare_for_record();
  full = setup_draw(100) < 30;
  host_load(full, setup_draw(4) == 0);
  commit_and_count(KIND_COMMIT, setup_draw(LANES), full ? ORIGIN_HOST_FULL : ORIGIN_HOST_PARTIAL,
                   setup_draw(MODES));
endtask

task automatic op_revert();
  if (model_spare_state() != int'(SPARE_PREVIOUS)) begin
    op_host_commit();
    return;
  end
  commit_and_count(KIND_REVERT, 0, revert_origin(), setup_draw(MODES));
endtask

// A host commit or revert armed at a boundary that never comes, then cancelled. One cancel in four
// meets a burst of pulses, and the model decides whether the selection or the cancel wins.
task automatic op_cancel();
  int kind;
  int origin;
  int commits;
  logic [31:0] status;
  if (model_spare_state() == int'(SPARE_PREVIOUS) && setup_draw(2) != 0) begin
    kind   = KIND_REVERT;
    origin = revert_origin();
  end else begin
    kind   = KIND_COMMIT;
    origin = ORIGIN_HOST_PARTIAL;
    if (model_spare_state() != int'(SPARE_HOST)) begin
      free_spare_for_record();
      host_load(1'b0, 1'b0);
    end
  end
  quiet_traffic();
  set_policy(1, 0);
  reg_write(REG_IRQ_STATUS, '1);
  commits = model_commits();
  host_command(kind, setup_draw(LANES));
  if (model_armed() == 0) begin
    note("cancel case: nothing armed");
    return;
  end
  wait_cycles(setup_draw(300));
  reg_read(REG_STATUS, status);
  if (!status[STATUS_ARMED]) fail("STATUS.ARMED low with a commit waiting for a pulse");
  if (setup_draw(4) == 0) boundary_permille = 200;
  host_command(KIND_CANCEL, 0);
  boundary_permille = 0;
  if (model_command_result() != 0) begin
    event_counts[EVENT_CANCEL_LOST]++;
    await_commit(commits, AWAIT_POLLS, "commit selected ahead of its cancel");
    if (model_commits() == commits + 1) count_commit(origin, MODE_WORD_PULSE);
    return;
  end
  event_counts[EVENT_CANCEL]++;
  check_map();
  if (kind == KIND_COMMIT && setup_draw(5) == 0) begin
    host_command(KIND_DISCARD, 0);
    host_command(KIND_RELEASE, 0);
    event_counts[EVENT_RELEASE]++;
    return;
  end
  if (kind == KIND_COMMIT && setup_draw(2) != 0) host_load(1'b0, 1'b0);
  commit_and_count(kind, setup_draw(LANES),
                   kind == KIND_REVERT ? ORIGIN_RECOMMIT_REVERT : ORIGIN_RECOMMIT_HOST, setup_draw(
                   MODES));
endtask

// the interrupt bits that a single-lane round leaves behind
task automatic check_calibration_events(input int result, input int mode, input bit pulses);
  logic [31:0] status;
  logic [31:0] expected;
  logic [31:0] mask;
  reg_read(REG_IRQ_STATUS, status);
  mask = 32'h27;
  expected = 32'h20;
  if (result == int'(RESULT_OK)) expected |= 32'h05;
  else expected |= 32'h02;
  if (result == int'(RESULT_OK) && mode == MODE_TIMEOUT && !pulses) begin
    mask |= 32'h08;
    expected |= 32'h08;
  end else if (mode != MODE_TIMEOUT) begin
    mask |= 32'h08;
  end
  if ((status & mask) != expected)
    fail($sformatf(
         "IRQ_STATUS 0x%02h after a calibration with result %0d, expected 0x%02h (mask 0x%02h)",
         status,
         result,
         expected,
         mask
         ));
  reg_write(REG_IRQ_STATUS, '1);
endtask

// starts a relative calibration of one random lane on a narrow uniform input, and waits for its
// record to close, with the model's prediction made
task automatic start_short_calibration(output int lane, output int record_log2,
                                       output int lfsr_seed, output int result, output int commits);
  int width;
  free_spare_for_record();
  record_log2 = 10 + setup_draw(3);
  lane = setup_draw(LANES);
  width = (1 << record_log2) / 14;
  record_low = 64 + setup_draw(4096 - 128 - width);
  record_high = record_low + width;
  plant_uniform(1000 * record_low, 1000 * record_high);
  reg_write(REG_IRQ_STATUS, '1);
  commits = model_commits();
  lfsr_seed = random_seed();
  hist_known = 1'b0;
  start_calibration(lane, record_log2, lfsr_seed, commit_policy);
  predict_calibration(lane, record_log2, lfsr_seed, result);
  plant_raw_codes(20_000);
  hist_known = 1'b1;
endtask

// A relative calibration at a random mode, or one whose build result is cancelled and then
// discarded or committed by the host.
task automatic op_calibration(input bit cancel_result);
  int lane;
  int record_log2;
  int lfsr_seed;
  int result;
  int commits;
  int mode;
  bit pulses;
  logic [31:0] status;
  if (cancel_result) begin
    quiet_traffic();
    set_policy(1, 0);
    mode = MODE_WORD_PULSE;
  end else begin
    mode = setup_draw(MODES);
    apply_commit_mode(mode);
  end
  pulses = boundary_permille != 0;
  arm_loose = mode == MODE_TIMEOUT;
  start_short_calibration(lane, record_log2, lfsr_seed, result, commits);
  arm_loose = 1'b0;
  if (setup_draw(2) != 0) window_reads(1'b1);
  if (cancel_result && result == int'(RESULT_OK)) begin
    poll_state(SEQ_WAIT_COMMIT, status);
    if (status[3:0] != SEQ_WAIT_COMMIT) fail("WAIT_COMMIT not seen");
    host_command(KIND_CANCEL, 0);
    check_calibration(lane, int'(RESULT_CANCELLED), commits);
    check_calibration_events(int'(RESULT_CANCELLED), mode, pulses);
    event_counts[EVENT_CANCEL]++;
    if (setup_draw(2) != 0) begin
      host_command(KIND_DISCARD, 0);
      event_counts[EVENT_DISCARD]++;
      check_map();
    end else begin
      if (setup_draw(3) == 0) host_command(KIND_COMMIT, (lane + 1 + setup_draw(LANES - 1)) % LANES);
      commit_and_count(KIND_COMMIT, lane, ORIGIN_RECOMMIT_BUILD, setup_draw(MODES));
    end
  end else begin
    check_calibration(lane, result, commits);
    check_calibration_events(result, mode, pulses);
    if (result == int'(RESULT_OK) && model_commits() == commits + 1)
      count_commit(ORIGIN_CALIBRATION, mode);
    if (result != int'(RESULT_OK)) event_counts[EVENT_REFUSED_CALIBRATION]++;
  end
  quiet_traffic();
endtask

// The calibration reset when idle, in an accumulation, with a build result armed, and with a host
// commit armed. Nothing armed here can be selected, because no pulse comes and T = 0.
task automatic op_calibration_reset();
  int lane;
  int record_log2;
  int lfsr_seed;
  int result;
  int commits;
  logic [31:0] earlier;
  logic [31:0] status;
  quiet_traffic();
  set_policy(1, 0);
  case (setup_draw(
      4
  ))
    0: begin
      reg_read(REG_STATUS, earlier);
      reg_write(REG_CTRL, (1 << CTRL_CAL_RESET) | (1 << CTRL_COMMIT_POLICY));
      model_calibration_reset();
      reg_read(REG_STATUS, status);
      if (status[11:8] != earlier[11:8])
        fail($sformatf(
             "STATUS.RESULT %0d after an idle calibration reset, was %0d",
             status[11:8],
             earlier[11:8]
             ));
      check_map();
    end
    1: begin
      free_spare_for_record();
      record_low  = 1000 + setup_draw(2000);
      record_high = record_low + 250;
      plant_uniform(1000 * record_low, 1000 * record_high);
      lane = setup_draw(LANES);
      start_calibration(lane, 12, random_seed(), 1);
      hist_known = 1'b0;
      poll_state(SEQ_ACCUMULATE, status);
      if (status[3:0] != SEQ_ACCUMULATE) fail("accumulation not seen");
      wait_cycles(setup_draw(1500));
      reg_write(REG_CTRL, (1 << CTRL_CAL_RESET) | (1 << CTRL_COMMIT_POLICY));
      model_calibration_reset();
      plant_raw_codes(20_000);
      wait_idle(status);
      if (status[11:8] != RESULT_RESET_ABORT)
        fail($sformatf("STATUS.RESULT %0d after CAL_RESET in accumulation", status[11:8]));
      check_map();
    end
    2: begin
      start_short_calibration(lane, record_log2, lfsr_seed, result, commits);
      if (result == int'(RESULT_OK)) begin
        poll_state(SEQ_WAIT_COMMIT, status);
        if (status[3:0] != SEQ_WAIT_COMMIT) fail("WAIT_COMMIT not seen");
        reg_write(REG_CTRL, (1 << CTRL_CAL_RESET) | (1 << CTRL_COMMIT_POLICY));
        model_calibration_reset();
        check_calibration(lane, int'(RESULT_RESET_ABORT), commits);
      end else begin
        check_calibration(lane, result, commits);
        event_counts[EVENT_REFUSED_CALIBRATION]++;
      end
      reg_write(REG_IRQ_STATUS, '1);
    end
    default: begin
      if (model_spare_state() != int'(SPARE_PREVIOUS)) begin
        if (model_spare_state() != int'(SPARE_HOST)) free_spare_for_record();
        host_load(1'b0, 1'b0);
        host_command(KIND_COMMIT, setup_draw(LANES));
      end else begin
        host_command(KIND_REVERT, 0);
      end
      wait_cycles(setup_draw(200));
      reg_write(REG_CTRL, (1 << CTRL_CAL_RESET) | (1 << CTRL_COMMIT_POLICY));
      model_calibration_reset();
      reg_read(REG_STATUS, status);
      if (status[STATUS_ARMED]) fail("STATUS.ARMED high after the calibration reset");
      check_map();
    end
  endcase
  event_counts[EVENT_CALIBRATION_RESET]++;
endtask

// rst_n when idle, in an accumulation, after a record, with a host commit armed, or in the middle
// of a host load
task automatic op_block_reset();
  logic [31:0] status;
  int lane;
  int record_log2;
  int lfsr_seed;
  int result;
  int commits;
  quiet_traffic();
  case (setup_draw(
      5
  ))
    0: ;
    1: begin
      free_spare_for_record();
      plant_uniform(1_000_000, 1_300_000);
      start_calibration(setup_draw(LANES), 12, random_seed(), 0);
      poll_state(SEQ_ACCUMULATE, status);
      wait_cycles(setup_draw(1000));
    end
    2: begin
      set_policy(1, 0);
      if (model_spare_state() == int'(SPARE_PREVIOUS)) begin
        host_command(KIND_REVERT, 0);
      end else begin
        free_spare_for_record();
        host_load(1'b0, 1'b0);
        host_command(KIND_COMMIT, setup_draw(LANES));
      end
      wait_cycles(setup_draw(100));
    end
    3: begin
      // after the record, in the statistics pass, the solve or with the result armed
      set_policy(1, 0);
      start_short_calibration(lane, record_log2, lfsr_seed, result, commits);
      wait_cycles(setup_draw(4000));
    end
    default: begin
      free_spare_for_record();
      host_load(1'b0, 1'b1);
    end
  endcase
  epoch_commits += longint'(model_commits());
  block_reset(1 + setup_draw(4));
  plant_raw_codes(20_000);
  last_commit_revert = 1'b0;
  hist_known = 1'b0;
  wait_init_done();
  if (first_output_cycle != SWEEP_CYCLES + OUTPUT_LATENCY)
    fail($sformatf("first output after rst_n in init cycle %0d", first_output_cycle));
  check_map();
  acceptance_limits();
  event_counts[EVENT_BLOCK_RESET]++;
endtask

// random register traffic: writes read back, refused writes, read-only registers, the interrupt pin
// and the front-end synchronizer
task automatic op_registers();
  logic [15:0] address;
  logic [31:0] mask;
  logic [31:0] old_value;
  logic [31:0] value;
  logic [31:0] data;
  logic [3:0] strobe;
  int table_index;
  int word;
  event_counts[EVENT_REGISTER_ACCESS]++;
  case (setup_draw(
      8
  ))
    0: begin
      case (setup_draw(
          12
      ))
        0: begin
          address = REG_LANE_MASK;
          mask = 32'hFFFF;
        end
        1: begin
          address = REG_ORDER_PENDING0;
          mask = '1;
        end
        2: begin
          address = REG_ORDER_PENDING1;
          mask = '1;
        end
        3: begin
          address = REG_ACK_TIMEOUT;
          mask = '1;
        end
        4: begin
          address = REG_LIM_CLIP;
          mask = 32'hFFFF;
        end
        5: begin
          address = REG_LIM_MIN_SPAN;
          mask = 32'h1FFF;
        end
        6: begin
          address = REG_LIM_DIST;
          mask = 32'hFFFF;
        end
        7: begin
          address = REG_LIM_MIN_BIN;
          mask = '1;
        end
        8: begin
          address = REG_LIM_INL;
          mask = 32'hFFFF;
        end
        9: begin
          address = REG_LIM_CLAMP;
          mask = 32'hFFFF;
        end
        10: begin
          address = REG_LIM_TAIL;
          mask = 32'hFFFF;
        end
        default: begin
          address = REG_IRQ_ENABLE;
          mask = 32'h3F;
        end
      endcase
      reg_read(address, old_value);
      value = {16'(setup_draw(65536)), 16'(setup_draw(65536))};
      reg_write(address, value);
      reg_check(address, value, mask, $sformatf("register 0x%03h", address));
      reg_write(address, old_value);
    end
    1: begin
      reg_read(REG_ACK_TIMEOUT, old_value);
      value  = {16'(setup_draw(65536)), 16'(setup_draw(65536))};
      strobe = 4'(setup_draw(16));
      reg_write_strobe(REG_ACK_TIMEOUT, value, strobe, 1'b0);
      for (int b = 0; b < 4; b++) if (!strobe[b]) value[8*b+:8] = old_value[8*b+:8];
      reg_check(REG_ACK_TIMEOUT, value, '1, "ACK_TIMEOUT after a strobed write");
    end
    2: begin
      case (setup_draw(
          5
      ))
        0: begin
          reg_write_strobe(REG_CTRL,
                           (1 << CTRL_START) | (1 << CTRL_CAL_RESET) | (1 << CTRL_MODE) |
                           (commit_policy << CTRL_COMMIT_POLICY),
                           4'hF, 1'b1);
          reg_check(REG_CTRL, commit_policy << CTRL_COMMIT_POLICY, 32'h0000_011F,
                    "CTRL after a refused start with the calibration reset");
        end
        1: begin
          reg_read(REG_RECORD_LOG2, old_value);
          reg_write_strobe(REG_RECORD_LOG2, setup_draw(2) != 0 ? 9 - setup_draw(10
                           ) : 33 + setup_draw(31), 4'hF, 1'b1);
          reg_check(REG_RECORD_LOG2, old_value, '1, "RECORD_LOG2 after a refused write");
        end
        2: begin
          reg_read(REG_LFSR_SEED, old_value);
          reg_write_strobe(REG_LFSR_SEED, 0, 4'hF, 1'b1);
          reg_check(REG_LFSR_SEED, old_value, '1, "LFSR_SEED after a zero write");
        end
        3: begin
          reg_read(REG_TABLE_SEL, old_value);
          reg_write_strobe(REG_TABLE_SEL, 17 + setup_draw(15), 4'hF, 1'b1);
          reg_check(REG_TABLE_SEL, old_value, '1, "TABLE_SEL after a refused write");
        end
        default: begin
          reg_write_strobe(REG_GENERATION, setup_draw(65536), 4'hF, 1'b1);
          check_map();
        end
      endcase
    end
    3: begin
      // a live table and a strobed spare write both end with PSLVERR and change nothing
      table_index = setup_draw(2) != 0 ? model_map(setup_draw(LANES)) : model_spare();
      word = setup_draw(TABLE_WORDS);
      reg_write(REG_TABLE_SEL, table_index);
      if (table_index == model_spare())
        reg_write_strobe(TABLE_WINDOW + 16'(4 * word), setup_draw(1 << 30), 4'(1 + setup_draw(14)),
                         1'b1);
      else reg_write_strobe(TABLE_WINDOW + 16'(4 * word), setup_draw(1 << 30), 4'hF, 1'b1);
      reg_check(TABLE_WINDOW + 16'(4 * word), model_table_word(table_index, word), '1, $sformatf(
                "table %0d word %0d after a refused write", table_index, word));
      check_map();
    end
    4: begin
      reg_check(REG_ID, 32'h4F53_5443, '1, "ID");
      reg_check(REG_PARAMS, {2'd0, 6'(BIN_W), 8'(LANES + 1), 8'(CODE_W), 8'(LANES)}, '1, "PARAMS");
      reg_check(REG_ORDER_ACTIVE0, 32'h7654_3210, '1, "ORDER_ACTIVE0");
      reg_check(REG_ORDER_ACTIVE1, 32'hFEDC_BA98, '1, "ORDER_ACTIVE1");
      reg_check(REG_CTRL, commit_policy << CTRL_COMMIT_POLICY, 32'h0000_011F, "CTRL");
    end
    5: check_map();
    6: begin
      // cal_ack is only synchronized and shown, because relative mode never waits for it
      cal_ack <= setup_draw(2) != 0;
      wait_cycles(4);
      reg_check(REG_FRONT_END, {30'd0, cal_ack, 1'b0}, 32'h3, "FRONT_END");
    end
    default: begin
      value = 32'(setup_draw(64));
      reg_write(REG_IRQ_ENABLE, value);
      reg_read(REG_IRQ_STATUS, data);
      wait_cycles(2);
      if (irq != |(data & value))
        fail($sformatf("irq %0d with IRQ_STATUS 0x%02h and IRQ_ENABLE 0x%02h", irq, data, value));
    end
  endcase
endtask

// The first acceptance of the requirements, at least 200 commits that take effect under full
// traffic. Each is drawn at random from host loads of the spare (full and partial), reverts and
// reverts of reverts, cancels followed by a re-commit, relative calibrations of random sub-ADCs
// with records of 2^10 to 2^12 words, whose built tables the model predicts from RECORD_INDEX, and
// absolute calibrations with records of 2^16 or 2^17 words behind a front end whose delays are drawn
// at random. A cancelled build result is discarded or committed by the host. Each commit takes the
// immediate policy, the boundary policy with pulses on words or between them, or the boundary
// timeout. Register traffic, window reads of live tables and histograms, rst_n pulses of 1 to 4
// cycles and calibration resets come in between. Every output word is checked against the model,
// with latency 6.
task automatic test_commits_200();
  int reset_points[$];
  int resets;
  int operations;
  int draw;
  longint total;
  longint counted;
  watchdog_limit = 100_000_000;
  check_first_reset_cycle = 1'b1;
  epoch_commits = 0;
  last_commit_revert = 1'b0;
  hist_known = 1'b0;
  foreach (commit_counts[origin, mode]) commit_counts[origin][mode] = 0;
  foreach (event_counts[i]) event_counts[i] = 0;
  inl_plant(1000, 1'b0, 300);
  plant_raw_codes(20_000);
  plant_calibration_sine(2_047_500, OVERDRIVE_MILLI, 1000 + setup_draw(1000));
  quiet_traffic();
  wait_init_done();
  acceptance_limits();
  resets = 3 + setup_draw(3);
  for (int i = 0; i < resets; i++) reset_points.push_back(10 + setup_draw(180));
  reset_points.sort();

  operations = 0;
  while (total_commits() < longint'(COMMIT_TARGET) && operations < OPERATION_LIMIT) begin
    operations++;
    if (reset_points.size() > 0 && total_commits() >= longint'(reset_points[0])) begin
      void'(reset_points.pop_front());
      op_block_reset();
      continue;
    end
    draw = setup_draw(100);
    if (draw < 24) op_host_commit();
    else if (draw < 38) op_revert();
    else if (draw < 50) op_cancel();
    else if (draw < 62) op_calibration(setup_draw(5) == 0);
    else if (draw < 68) op_absolute_calibration();
    else if (draw < 80) op_registers();
    else if (draw < 90) window_reads(1'b0);
    else if (draw < 95) op_calibration_reset();
    else wait_cycles(setup_draw(500));
  end

  quiet_traffic();
  wait_cycles(100);
  check_map();
  if (model_armed() != 0) fail("a commit is still armed at the end of the run");
  total   = total_commits();
  counted = 0;
  foreach (commit_counts[origin, mode]) counted += longint'(commit_counts[origin][mode]);
  $display("SUMMARY %0d operations, %0d commits, %0d counted by kind", operations, total, counted);
  for (int origin = 0; origin < ORIGINS; origin++)
    $display(
        "SUMMARY %-34s immediate %3d  word pulse %3d  gap pulse %3d  timeout %3d",
        origin_name(
            origin
        ),
        commit_counts[origin][MODE_IMMEDIATE],
        commit_counts[origin][MODE_WORD_PULSE],
        commit_counts[origin][MODE_GAP_PULSE],
        commit_counts[origin][MODE_TIMEOUT]
    );
  $display(
      "SUMMARY loads full %0d partial %0d, cancels %0d (lost to a pulse %0d), discards %0d, releases %0d",
      event_counts[EVENT_FULL_LOAD], event_counts[EVENT_PARTIAL_LOAD], event_counts[EVENT_CANCEL],
      event_counts[EVENT_CANCEL_LOST], event_counts[EVENT_DISCARD], event_counts[EVENT_RELEASE]);
  $display(
      "SUMMARY absolute calibrations %0d, refused calibrations %0d (ACK_TIMEOUT %0d), rst_n pulses %0d, calibration resets %0d, register operations %0d, table reads %0d, histogram reads %0d",
      event_counts[EVENT_ABSOLUTE], event_counts[EVENT_REFUSED_CALIBRATION],
      event_counts[EVENT_ACK_TIMEOUT], event_counts[EVENT_BLOCK_RESET],
      event_counts[EVENT_CALIBRATION_RESET], event_counts[EVENT_REGISTER_ACCESS],
      event_counts[EVENT_TABLE_READ], event_counts[EVENT_HIST_READ]);
  if (counted != total)
    fail($sformatf("%0d commits reached the output, %0d were counted by kind", total, counted));
  if (total < longint'(COMMIT_TARGET))
    fail($sformatf(
         "%0d commits took effect in %0d operations, %0d needed", total, operations, COMMIT_TARGET
         ));
  if (event_counts[EVENT_BLOCK_RESET] < 3)
    fail($sformatf("%0d rst_n pulses in the run", event_counts[EVENT_BLOCK_RESET]));
  if (event_counts[EVENT_ABSOLUTE] == 0) fail("no absolute calibration in the run");
  if (words_checked == 0 || latency_min != OUTPUT_LATENCY || latency_max != OUTPUT_LATENCY)
    fail($sformatf("latency %0d to %0d over %0d words", latency_min, latency_max, words_checked));
endtask

task automatic run_test();
  case (test_name)
    "identity": test_identity();
    "relcal_one_lane": test_relcal_one_lane();
    "same_code": test_same_code();
    "order_change": test_order_change();
    "seams": test_seams();
    "clear_timing": test_clear_timing();
    "reset_mid_traffic": test_reset_mid_traffic();
    "host_commit": test_host_commit();
    "refusals": test_refusals();
    "round": test_round();
    "continuous": test_continuous();
    "hist_reads": test_hist_reads();
    "overrange_cal": test_overrange_cal();
    "spare_access": test_spare_access();
    "spurs": test_spurs();
    "build_boundary": test_build_boundary();
    "random_commits": test_random_commits();
    "apb_errors": test_apb_errors();
    "boundary_gap": test_boundary_gap();
    "spare_states": test_spare_states();
    "spare_busy": test_spare_busy();
    "init_commands": test_init_commands();
    "reset_outputs": test_reset_outputs();
    "commits_200": test_commits_200();
    "identity_commits": test_identity_commits();
    "reset_phases": test_reset_phases();
    "reset_first_access": test_reset_first_access();
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask
