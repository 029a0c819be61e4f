// absolute mode
import "DPI-C" function void plant_calibration_sine(
  input int center_milli,
  input int amplitude_milli,
  input int golden_multiple
);
import "DPI-C" function void plant_calibration_tone(
  input int center_milli,
  input int amplitude_milli,
  input int whole,
  input int drift
);
import "DPI-C" function void plant_gain(
  input int lane,
  input int gain_ppm
);
import "DPI-C" function real plant_input_level(
  input int lane,
  input int k
);
import "DPI-C" function int model_ack_level(input longint cycle);
import "DPI-C" function int model_calibrate_absolute(
  input longint record_index,
  input int record_log2,
  input int target,
  input int seed,
  input int claim_ok,
  input int curve_pass
);
import "DPI-C" function int model_accumulate_absolute(
  input longint record_index,
  input int record_log2,
  input int target,
  input int seed,
  input longint stop_cycle
);
import "DPI-C" function longint model_progress_failure(
  input longint request_cycle,
  input int timeout,
  input longint record_index,
  input int record_log2
);
import "DPI-C" function int model_solve_loaded_absolute();
import "DPI-C" function longint model_record_words();
import "DPI-C" function longint model_last_eligible_cycle();
import "DPI-C" function longint model_eligible_cycle(input int n);
import "DPI-C" function int model_curve_valid();
import "DPI-C" function int model_curve_clear(input int running);
import "DPI-C" function void model_abort_build(input int written);
import "DPI-C" function void model_forget_before(input longint index);
import "DPI-C" function longint model_endpoint_span();
import "DPI-C" function int model_gain();
import "DPI-C" function int run_command(input string command);
import "DPI-C" function int model_review_offset(input int quantity);

localparam logic [15:0] REG_LIM_END = 16'h005C;
localparam int unsigned STATUS_CURVE_VALID = 29;
localparam int ABS_LIM_CLIP = 'h3000;
localparam int ABS_LIM_INL = 'h100;
localparam int REL_LIM_INL = 'h400;
localparam int ABS_TIMEOUT = 200_000;
localparam int OVERDRIVE_MILLI = 2_068_000;
localparam longint CAL_REQ_FALL_BOUND = 32;
localparam longint SOLVE_BUDGET = 16_384;

int abs_timeout;
longint abs_record_index;
longint abs_irq_rise;
bit abs_irq_seen;
int abs_saved_entries[4096];

always @(posedge clk) begin
  if (irq && !abs_irq_seen) begin
    abs_irq_seen = 1'b1;
    abs_irq_rise = cycle;
  end
end

// front end that answers every request with the sine in one window
task automatic responder_on();
  u_responder.defaults();
  u_responder.enabled = 1'b1;
  u_responder.ack = 1'b0;
  cal_ack = 1'b0;
endtask

// every sub-ADC with its own bow and steps, offset and gain, and a sine 1% over full scale
int golden_multiple;

task automatic abs_plant(input int peak_milli, input int offset_milli, input int gain_ppm,
                         input int noise_milli);
  for (int lane = 0; lane < LANES; lane++) begin
    plant_random_inl(lane, peak_milli, 1);
    if (offset_milli > 0) plant_offset(lane, setup_draw(2 * offset_milli + 1) - offset_milli);
    if (gain_ppm > 0) plant_gain(lane, setup_draw(2 * gain_ppm + 1) - gain_ppm);
  end
  plant_noise(noise_milli);
  plant_uniform(300_000, 3_800_000);
  golden_multiple = 1000 + setup_draw(1000);
  void'($value$plusargs("golden_multiple=%d", golden_multiple));
  plant_calibration_sine(2_047_500, OVERDRIVE_MILLI, golden_multiple);
  note($sformatf("calibration sine at frac(%0d x golden ratio) cycles a word", golden_multiple));
endtask

task automatic abs_limits();
  set_limit(REG_LIM_CLIP, ABS_LIM_CLIP);
  set_limit(REG_LIM_INL, ABS_LIM_INL);
  set_limit(REG_LIM_END, 'h140);
endtask

task automatic start_absolute(input logic [15:0] mask, input int record_log2, input int lfsr_seed,
                              input int policy, input int timeout);
  reg_write(REG_RECORD_LOG2, record_log2);
  reg_write(REG_LFSR_SEED, lfsr_seed);
  reg_write(REG_LANE_MASK, 32'(mask));
  reg_write(REG_ACK_TIMEOUT, timeout);
  reg_write(REG_CTRL, (1 << CTRL_START) | (1 << CTRL_MODE) | (policy << CTRL_COMMIT_POLICY));
  start_cycle = last_access_cycle + 1;
  commit_policy = policy;
  abs_timeout = timeout;
endtask

// cal_req falls within 32 cycles of the record's last eligible word
task automatic check_request_fall(input string name);
  longint last;
  last = model_last_eligible_cycle();
  repeat (int'(CAL_REQ_FALL_BOUND) + 8) @(posedge clk);
  if (u_responder.request_fall < u_responder.request_rise)
    fail($sformatf("%s: cal_req still high %0d cycles after the last eligible word", name,
                   cycle - last));
  else if (u_responder.request_fall - last > CAL_REQ_FALL_BOUND || u_responder.request_fall <= last)
    fail($sformatf("%s: cal_req fell in cycle %0d, last eligible word in cycle %0d", name,
                   u_responder.request_fall, last));
endtask

// after the record closes the model predicts the result, and the table when it is accepted
task automatic predict_absolute(input int lane, input int record_log2, input int lfsr_seed,
                                input bit curve_pass, output int result);
  logic [31:0] status;
  longint failure;
  wait_record_closed(status);
  read_wide(REG_RECORD_INDEX_LO, abs_record_index);
  result = model_calibrate_absolute(abs_record_index, record_log2, lane, lfsr_seed,
                                    int'(!claim_blocked), int'(curve_pass));
  if (result < 0) begin
    fail($sformatf("RECORD_INDEX %0d: record not complete in the taken words", abs_record_index));
    result = int'(RESULT_OK);
    return;
  end
  failure = model_progress_failure(u_responder.request_rise, abs_timeout, abs_record_index,
                                   record_log2);
  if (failure != -1)
    fail($sformatf("the model's progress timer fails in cycle %0d but the record closed", failure));
  if (result == int'(RESULT_OK) && curve_pass) model_arm_build(lane, commit_policy);
  note($sformatf(
       "lane %0d record at word %0d, %0d words for 2^%0d eligible, D %0d, g %0d, result %0d",
       lane,
       abs_record_index,
       model_record_words(),
       record_log2,
       model_endpoint_span(),
       model_gain(),
       result
       ));
  check_request_fall($sformatf("lane %0d", lane));
endtask

task automatic check_curve_valid(input string name);
  logic [31:0] status;
  reg_read(REG_STATUS, status);
  if (int'(status[STATUS_CURVE_VALID]) != model_curve_valid())
    fail($sformatf("%s: CURVE_VALID %0d, expected %0d", name, status[STATUS_CURVE_VALID],
                   model_curve_valid()));
endtask

// +live_table_stride=N reads every Nth word, for the coverage run
task automatic check_live_tables();
  int stride;
  if (!$value$plusargs("live_table_stride=%d", stride) || stride < 1) stride = 1;
  check_map();
  for (int lane = 0; lane < LANES; lane++) check_table(model_map(lane), stride);
endtask

task automatic calibrate_absolute(input int lane, input int record_log2, output int result);
  int lfsr_seed;
  int commits;
  lfsr_seed = random_seed();
  commits = model_commits();
  start_absolute(16'(1 << lane), record_log2, lfsr_seed, 0, ABS_TIMEOUT);
  predict_absolute(lane, record_log2, lfsr_seed, 1'b1, result);
  check_calibration(lane, result, commits);
  check_curve_valid($sformatf("lane %0d", lane));
endtask

// a refusal leaves the map, every live table and the curve as they were
task automatic abs_refusal(input int lane, input int record_log2, input int expected,
                           input string name);
  int result;
  calibrate_absolute(lane, record_log2, result);
  if (result != expected)
    fail($sformatf("%s: the model gave result %0d, not %0d", name, result, expected));
  note($sformatf("%s: result %0d", name, result));
  check_live_tables();
endtask

task automatic check_histograms(input string name);
  logic [31:0] data;
  bit error;
  int mismatches;
  mismatches = 0;
  for (int select = 0; select < 2; select++) begin
    reg_write(REG_HIST_SEL, select);
    for (int bin = 0; bin < 4096; bin++) begin
      apb_transfer(1'b0, HIST_WINDOW + 16'(4 * bin), '0, 4'h0, 1'b0, data, error);
      if (error || data !== 32'(model_hist_bin(select, bin))) begin
        mismatches++;
        if (mismatches <= 6)
          fail($sformatf("%s: histogram %0d bin %0d holds %0d, expected %0d", name, select, bin,
                         data, model_hist_bin(select, bin)));
      end
    end
  end
  if (mismatches > 6) fail($sformatf("%s: %0d bins differ", name, mismatches));
endtask

task automatic check_counts(input string name);
  longint count;
  read_wide(REG_ACCEPTED_LO, count);
  if (count != model_accepted())
    fail($sformatf("%s: ACCEPTED %0d, model %0d", name, count, model_accepted()));
  read_wide(REG_ELIGIBLE_LO, count);
  if (count != model_eligible())
    fail($sformatf("%s: ELIGIBLE %0d, model %0d", name, count, model_eligible()));
endtask

// one absolute calibration of one sub-ADC from the registers
task automatic test_abs_one_lane();
  int lane;
  int result;
  int lfsr_seed;
  int commits;
  logic [31:0] status;
  abs_plant(3000, 2000, 1000, 500);
  abs_limits();
  responder_on();
  wait_init_done();
  check_curve_valid("after reset");
  lane = setup_draw(LANES);
  calibrate_absolute(lane, 16, result);
  if (result != int'(RESULT_OK)) fail($sformatf("the model refused with %0d", result));
  check_histograms("one lane");
  reg_check(REG_FRONT_END, 32'h0, 32'h3, "FRONT_END after the calibration");

  // cal_req and the synchronized cal_ack during a second record of the same sub-ADC
  lfsr_seed = random_seed();
  commits = model_commits();
  start_absolute(16'(1 << lane), 16, lfsr_seed, 0, ABS_TIMEOUT);
  poll_state(SEQ_ACCUMULATE, status);
  reg_check(REG_FRONT_END, 32'h3, 32'h3, "FRONT_END in the accumulation");
  predict_absolute(lane, 16, lfsr_seed, 1'b1, result);
  check_calibration(lane, result, commits);
  wait_cycles(2000);
endtask

// curve pass, CURVE_VALID and CURVE_CLEAR, and relative calibrations after them, sub-ADC 0 2 LSB up
task automatic test_abs_curve();
  int result;
  int lfsr_seed;
  int difference;
  longint sum;
  longint square;
  longint command_cycle;
  logic [31:0] status;
  bit seen_curve;
  int commits;
  abs_plant(1000, 0, 0, 500);
  plant_offset(0, 2000);
  plant_sine(2_047_500, 1_900_000, 38_627);
  abs_limits();
  responder_on();
  wait_init_done();

  lfsr_seed = random_seed();
  commits = model_commits();
  start_absolute(16'h0001, 17, lfsr_seed, 0, ABS_TIMEOUT);
  predict_absolute(0, 17, lfsr_seed, 1'b1, result);
  if (result != int'(RESULT_OK)) fail($sformatf("sub-ADC 0: model result %0d", result));
  seen_curve = 1'b0;
  do begin
    reg_read(REG_STATUS, status);
    if (status[3:0] == SEQ_CURVE && !seen_curve) begin
      seen_curve = 1'b1;
      if (status[STATUS_CURVE_VALID]) fail("CURVE_VALID high during the curve pass");
      command(1 << CMD_CURVE_CLEAR, 1, command_cycle);
    end
  end while (status[STATUS_BUSY] && status[3:0] != SEQ_IDLE);
  if (!seen_curve) fail("SEQ_STATE CURVE never seen");
  check_calibration(0, result, commits);
  check_curve_valid("after the curve pass");
  for (int code = 0; code < 4096; code++) abs_saved_entries[code] = model_entry(model_map(0), code);
  calibrate_absolute(1, 17, result);

  // Relative calibration of sub-ADC 0 through the new curve. At 2^17 words the reference's own
  // sampling leaves several LSB of noise, so the limit is opened and only the bits are compared.
  set_limit(REG_LIM_INL, REL_LIM_INL);
  calibrate_lane(0, 17, random_seed(), result);
  if (result != int'(RESULT_OK)) fail($sformatf("relative calibration: model result %0d", result));
  sum = 0;
  square = 0;
  for (int code = 200; code < 3900; code++) begin
    difference = model_entry(model_map(0), code) - abs_saved_entries[code];
    sum += longint'(difference);
    square += longint'(difference * difference);
  end
  note($sformatf("relative minus absolute table of sub-ADC 0: mean %0.3f LSB, rms %0.3f LSB",
                 real'(sum) / 3700.0 / 16.0, $sqrt(real'(square) / 3700.0) / 16.0));

  // the same case on exact histograms through the model, which the tables above follow bit for bit
  if (model_review_offset(4) != int'(RESULT_OK))
    fail($sformatf("review case: result %0d", model_review_offset(4)));
  note($sformatf({"review case: sub-ADCs 0 and 1 differ by %0d mLSB at equal inputs, relative ",
                  "minus absolute %0d mLSB (peak %0d) through the curve, %0d through the identity"},
                 model_review_offset(0), model_review_offset(1), model_review_offset(3),
                 model_review_offset(2)));
  if (model_review_offset(0) > 100 || model_review_offset(0) < -100)
    fail("review case: absolute tables of sub-ADCs 0 and 1 differ at equal inputs");
  if (model_review_offset(3) > 250)
    fail("review case: the relative round moved sub-ADC 0 off its absolute table");

  // CURVE_CLEAR while idle, then the identity curve
  command(1 << CMD_CURVE_CLEAR, 0, command_cycle);
  void'(model_curve_clear(0));
  check_curve_valid("after CURVE_CLEAR");
  calibrate_lane(0, 17, random_seed(), result);
endtask

// calibration reset in the curve pass, optionally with a relative START right after it
int relative_seed;

task automatic curve_reset_case(input int lane, input bit start_relative);
  int result;
  int lfsr_seed;
  int wrong;
  longint reset_cycle;
  logic [31:0] status;
  logic [31:0] first_wrong;
  lfsr_seed = random_seed();
  start_absolute(16'(1 << lane), 17, lfsr_seed, 0, ABS_TIMEOUT);
  predict_absolute(lane, 17, lfsr_seed, 1'b1, result);
  if (result != int'(RESULT_OK)) fail($sformatf("reset in the curve pass: model result %0d", result));
  do reg_read(REG_STATUS, status); while (status[3:0] != SEQ_CURVE && status[STATUS_BUSY]);
  if (status[3:0] != SEQ_CURVE) fail("SEQ_STATE CURVE never seen");
  reg_write(REG_CTRL, (1 << CTRL_CAL_RESET) | (1 << CTRL_MODE));
  reset_cycle = last_access_cycle + 1;
  if (result == int'(RESULT_OK)) model_abort_build(1);
  if (start_relative) begin
    relative_seed = random_seed();
    start_calibration(lane, 16, relative_seed, 0);
  end

  wrong = 0;
  first_wrong = '0;
  do begin
    reg_read(REG_STATUS, status);
    if (!status[STATUS_CURVE_VALID] &&
        (status[3:0] != (start_relative ? SEQ_CLEAR : SEQ_CURVE) || !status[STATUS_BUSY])) begin
      if (wrong == 0) first_wrong = status;
      wrong++;
    end
  end while (!status[STATUS_CURVE_VALID] && cycle < reset_cycle + SOLVE_BUDGET);
  note($sformatf("CAL_RESET command cycle %0d, CURVE_VALID %0d %0d cycles later", reset_cycle,
                 status[STATUS_CURVE_VALID], cycle - reset_cycle));
  if (wrong > 0)
    fail($sformatf("in the curve pass after the reset STATUS read 0x%08h (SEQ_STATE %0d, BUSY %0d), expected SEQ_STATE %0d and BUSY",
                   first_wrong, first_wrong[3:0], first_wrong[STATUS_BUSY],
                   start_relative ? SEQ_CLEAR : SEQ_CURVE));
  if (!start_relative) begin
    wait_idle(status);
    if (status[11:8] != RESULT_RESET_ABORT)
      fail($sformatf("reset in the curve pass: RESULT %0d", status[11:8]));
    check_curve_valid("reset in the curve pass");
    check_live_tables();
  end
endtask

// refusals in absolute mode after an accepted calibration, so that the curve is valid throughout
task automatic test_abs_refusals();
  longint reset_cycle;
  int lane;
  int result;
  int lfsr_seed;
  logic [31:0] status;
  abs_plant(1500, 0, 0, 500);
  abs_limits();
  responder_on();
  wait_init_done();
  lane = setup_draw(LANES);
  calibrate_absolute(lane, 16, result);
  if (result != int'(RESULT_OK)) fail($sformatf("first calibration: model result %0d", result));

  plant_calibration_tone(2_047_500, OVERDRIVE_MILLI, 1, 3 << 13);
  abs_refusal(lane, 16, int'(RESULT_TONE_LOCKED), "tone at fs/16 drifting 1.5 cycles a record");
  // Held under full scale, because at the calibration amplitude a target that sits within about
  // 8 degrees of a peak sees nothing but overrange and is refused with CLIPPING, which is checked first.
  plant_calibration_tone(2_047_500, 2_000_000, 1, 0);
  abs_refusal(lane, 16, int'(RESULT_AMPLITUDE_LOW), "tone exactly at fs/16");

  plant_calibration_sine(2_047_500, 1_000_000, 1234);
  abs_refusal(lane, 16, int'(RESULT_AMPLITUDE_LOW), "sine at half scale");

  plant_calibration_sine(2_047_500, 2_046_000, 1234);
  abs_refusal(lane, 16, int'(RESULT_AMPLITUDE_LOW), "sine 1.5 LSB short of full scale");

  plant_calibration_sine(2_047_500, 6_000_000, 1234);
  abs_refusal(lane, 16, int'(RESULT_CLIPPING), "hard clipping, overrange count");
  set_limit(REG_LIM_CLIP, 'hFFFF);
  abs_refusal(lane, 16, int'(RESULT_CLIPPING), "hard clipping, end levels");
  set_limit(REG_LIM_CLIP, ABS_LIM_CLIP);

  plant_calibration_sine(2_047_500, OVERDRIVE_MILLI, 1234);
  plant_missing_code(lane, 1300);
  abs_refusal(lane, 16, int'(RESULT_MISSING_CODE), "missing code");
  plant_random_inl(lane, 1500, 1);

  // calibration reset in the accumulation: cal_req falls at once
  start_absolute(16'(1 << lane), 16, random_seed(), 0, ABS_TIMEOUT);
  poll_state(SEQ_ACCUMULATE, status);
  reg_write(REG_CTRL, (1 << CTRL_CAL_RESET) | (1 << CTRL_MODE));
  reset_cycle = last_access_cycle + 1;
  wait_cycles(8);
  if (u_responder.request_fall < u_responder.request_rise || u_responder.request_fall > reset_cycle + 2)
    fail($sformatf("cal_req low from cycle %0d, the CAL_RESET command cycle is %0d",
                   u_responder.request_fall, reset_cycle));
  wait_idle(status);
  if (status[11:8] != RESULT_RESET_ABORT)
    fail($sformatf("reset in the accumulation: RESULT %0d", status[11:8]));
  check_live_tables();

  // calibration reset in the build: the spare is freed with unknown content
  lfsr_seed = random_seed();
  start_absolute(16'(1 << lane), 17, lfsr_seed, 0, ABS_TIMEOUT);
  predict_absolute(lane, 17, lfsr_seed, 1'b0, result);
  if (result != int'(RESULT_OK)) fail($sformatf("reset in the build: model result %0d", result));
  do reg_read(REG_STATUS, status); while (status[3:0] != SEQ_SOLVE && status[STATUS_BUSY]);
  if (status[3:0] != SEQ_SOLVE) fail("SEQ_STATE SOLVE never seen");
  reg_write(REG_CTRL, (1 << CTRL_CAL_RESET) | (1 << CTRL_MODE));
  if (result == int'(RESULT_OK)) model_abort_build(0);
  wait_idle(status);
  if (status[11:8] != RESULT_RESET_ABORT)
    fail($sformatf("reset in the build: RESULT %0d", status[11:8]));
  check_live_tables();
  check_curve_valid("reset in the build");

endtask

// calibration reset in the curve pass, alone and with a START taken during the pass
task automatic test_abs_curve_reset();
  int lane;
  int result;
  abs_plant(1500, 0, 0, 500);
  abs_limits();
  responder_on();
  wait_init_done();
  lane = setup_draw(LANES);
  curve_reset_case(lane, 1'b0);
  check_table(model_spare(), 1);

  plant_sine(2_047_500, 1_900_000, 38_627);
  set_limit(REG_LIM_INL, REL_LIM_INL);
  curve_reset_case(lane, 1'b1);
  finish_calibration(lane, 16, relative_seed, result);
  if (result != int'(RESULT_OK)) check_table(model_spare(), 1);
endtask

// a calibration that the progress timer or step 1 ends, checked against the model's record
task automatic expect_ack_timeout(input int lane, input int record_log2, input int lfsr_seed,
                                  input bit step_one, input string name);
  logic [31:0] status;
  longint failure;
  wait_idle(status);
  if (status[11:8] != RESULT_ACK_TIMEOUT)
    fail($sformatf("%s: RESULT %0d, expected ACK_TIMEOUT", name, status[11:8]));
  if (step_one) begin
    if (u_responder.request_rise >= start_cycle)
      fail($sformatf("%s: cal_req rose in cycle %0d with ack still high", name,
                     u_responder.request_rise));
    return;
  end
  read_wide(REG_RECORD_INDEX_LO, abs_record_index);
  failure = model_progress_failure(u_responder.request_rise, abs_timeout, abs_record_index,
                                   record_log2);
  if (failure < 0) begin
    fail($sformatf("%s: the model's progress timer never fails (%0d)", name, failure));
    return;
  end
  if (u_responder.request_fall != failure + 1)
    fail($sformatf("%s: cal_req low from cycle %0d, the timer fails in cycle %0d", name,
                   u_responder.request_fall, failure));
  if (model_accumulate_absolute(abs_record_index, record_log2, lane, lfsr_seed, failure) == 0)
    fail($sformatf("%s: the record up to the failure is not in the taken words", name));
  note($sformatf("%s: request in cycle %0d, timer fails in cycle %0d, cal_req low from cycle %0d, %0d words eligible",
                 name, u_responder.request_rise, failure, u_responder.request_fall, model_eligible()));
  check_counts(name);
  check_histograms(name);
  check_live_tables();
endtask

// a record with a gap in cal_ack, against the model's histograms
task automatic ack_record(input int lane, input int record_log2, input int timeout,
                          input string name);
  int result;
  int lfsr_seed;
  int commits;
  lfsr_seed = random_seed();
  commits = model_commits();
  start_absolute(16'(1 << lane), record_log2, lfsr_seed, 0, timeout);
  predict_absolute(lane, record_log2, lfsr_seed, 1'b1, result);
  note($sformatf("%s: %0d words for the record, result %0d", name, model_record_words(), result));
  check_calibration(lane, result, commits);
  check_histograms(name);
endtask

task automatic handshake_setup(output int lane);
  abs_plant(1500, 1000, 500, 500);
  abs_limits();
  responder_on();
  wait_init_done();
  lane = setup_draw(LANES);
endtask

task automatic test_abs_ack_glitch();
  int lane;
  handshake_setup(lane);
  u_responder.glitch_after = 3000;
  ack_record(lane, 16, 20_000, "one-cycle glitch");
  if (model_record_words() != 65536 + 33)
    fail($sformatf("the glitch cost %0d words, not 33", model_record_words() - 65536));
endtask

// early drop and return, with histogram reads in the pause
task automatic test_abs_ack_drop_return();
  int lane;
  int result;
  int lfsr_seed;
  int commits;
  longint drop;
  logic [31:0] data;
  bit error;
  handshake_setup(lane);
  valid_percent = 93;
  u_responder.drop_after = 4000;
  u_responder.drop_length = 3000;
  lfsr_seed = random_seed();
  commits = model_commits();
  start_absolute(16'(1 << lane), 16, lfsr_seed, 0, 20_000);
  while (u_responder.request_rise < start_cycle) @(posedge clk);
  drop = u_responder.request_rise + u_responder.rise_delay + u_responder.drop_after;
  while (cycle < drop + 100) @(posedge clk);
  repeat (20) begin
    apb_transfer(1'b0, HIST_WINDOW + 16'(4 * setup_draw(4096)), '0, 4'h0, 1'b0, data, error);
    if (error || last_waits > HIST_READ_BOUND)
      fail($sformatf("histogram read in a pause: %0d wait states, pslverr %0d", last_waits, error));
  end
  if (cycle > drop + u_responder.drop_length - 40) fail("the reads ran past the pause");
  predict_absolute(lane, 16, lfsr_seed, 1'b1, result);
  note($sformatf("early drop and return: %0d words for the record, result %0d",
                 model_record_words(), result));
  check_calibration(lane, result, commits);
  check_histograms("early drop and return");
endtask

task automatic test_abs_ack_drop();
  int lane;
  int lfsr_seed;
  handshake_setup(lane);
  u_responder.drop_after = 4000;
  lfsr_seed = random_seed();
  start_absolute(16'(1 << lane), 16, lfsr_seed, 0, 6000);
  expect_ack_timeout(lane, 16, lfsr_seed, 1'b0, "early drop");
endtask

task automatic test_abs_ack_toggle();
  int lane;
  int lfsr_seed;
  handshake_setup(lane);
  u_responder.toggle_half = 20;
  u_responder.toggle_count = 2000;
  lfsr_seed = random_seed();
  start_absolute(16'(1 << lane), 16, lfsr_seed, 0, 5000);
  expect_ack_timeout(lane, 16, lfsr_seed, 1'b0, "cal_ack toggling every 20 cycles");
  if (model_eligible() != 0) fail("the model let a word through a 20-cycle window");
endtask

task automatic test_abs_ack_in_clear();
  int lane;
  int lfsr_seed;
  handshake_setup(lane);
  u_responder.pulse_length = 1000;
  lfsr_seed = random_seed();
  start_absolute(16'(1 << lane), 16, lfsr_seed, 0, 8000);
  expect_ack_timeout(lane, 16, lfsr_seed, 1'b0, "cal_ack up and down within the clear");
endtask

// slow fall of cal_ack after the first calibration of a round
task automatic test_abs_ack_slow_fall();
  int lanes[2];
  int result;
  int lfsr_seed;
  int commits;
  int requests;
  longint fall;
  logic [31:0] status;
  abs_two_lanes(lanes[0], lanes[1]);
  u_responder.fall_delay = 30_000;
  lfsr_seed = random_seed();
  start_absolute(16'((1 << lanes[0]) | (1 << lanes[1])), 16, lfsr_seed, 0, 100_000);
  predict_absolute(lanes[0], 16, lfsr_seed, 1'b1, result);
  fall = u_responder.request_fall + 30_000;
  abs_next_lane(lanes[1], result, "first of two");
  if (model_ack_level(cycle) == 0) fail("cal_ack already low at the second calibration's start");
  wait_cycles(4 * int'(OUTPUT_LATENCY));
  commits = model_commits();
  predict_absolute(lanes[1], 16, lfsr_seed, 1'b1, result);
  if (u_responder.request_rise < fall + 2)
    fail($sformatf("cal_req rose in cycle %0d, ack fell at the port in cycle %0d",
                   u_responder.request_rise, fall));
  check_calibration(lanes[1], result, commits);
  check_histograms("second after a slow fall");

  // the same with a timeout shorter than the fall
  while (model_ack_level(cycle - 1) != 0) @(posedge clk);
  lfsr_seed = random_seed();
  start_absolute(16'((1 << lanes[0]) | (1 << lanes[1])), 16, lfsr_seed, 0, 8000);
  predict_absolute(lanes[0], 16, lfsr_seed, 1'b1, result);
  abs_next_lane(lanes[1], result, "first of two");
  requests = u_responder.requests;
  start_cycle = cycle;
  wait_idle(status);
  if (status[11:8] != RESULT_ACK_TIMEOUT)
    fail($sformatf("step 1 with ack high: RESULT %0d, expected ACK_TIMEOUT", status[11:8]));
  if (u_responder.requests != requests) fail("cal_req rose with ack still high");
  wait_cycles(100);
  check_live_tables();
endtask

// ACK_TIMEOUT and CTRL.MODE written during a calibration apply from the next one
task automatic abs_two_lanes(output int first, output int second);
  handshake_setup(first);
  first = setup_draw(LANES - 1);
  second = first + 1 + setup_draw(LANES - 1 - first);
endtask

// waits for the scheduler to move on to the second lane of a round and checks the first's result
task automatic abs_next_lane(input int lane, input int result, input string name);
  logic [31:0] status;
  do reg_read(REG_STATUS, status); while (status[7:4] != 4'(lane) && status[STATUS_BUSY]);
  if (status[11:8] != 4'(result))
    fail($sformatf("%s: RESULT %0d, expected %0d", name, status[11:8], result));
endtask

task automatic test_abs_sampled();
  int lanes[2];
  int result;
  int lfsr_seed;
  int requests;
  logic [31:0] status;
  longint failure;
  abs_two_lanes(lanes[0], lanes[1]);
  valid_percent = 90;

  // both calibrations pause for 5,000 cycles and only the first has the long timeout
  u_responder.drop_after = 4000;
  u_responder.drop_length = 5000;
  lfsr_seed = random_seed();
  start_absolute(16'((1 << lanes[0]) | (1 << lanes[1])), 16, lfsr_seed, 0, 20_000);
  poll_state(SEQ_ACCUMULATE, status);
  reg_write(REG_ACK_TIMEOUT, 3000);
  predict_absolute(lanes[0], 16, lfsr_seed, 1'b1, result);
  abs_next_lane(lanes[1], result, "first of two");
  abs_timeout = 3000;
  wait_idle(status);
  read_wide(REG_RECORD_INDEX_LO, abs_record_index);
  failure = model_progress_failure(u_responder.request_rise, 3000, abs_record_index, 16);
  if (status[11:8] != RESULT_ACK_TIMEOUT || failure < 0)
    fail($sformatf("second of two: RESULT %0d, model failure cycle %0d", status[11:8], failure));

  // the mode written during the first calibration makes the second relative
  u_responder.defaults();
  lfsr_seed = random_seed();
  start_absolute(16'((1 << lanes[0]) | (1 << lanes[1])), 16, lfsr_seed, 0, ABS_TIMEOUT);
  poll_state(SEQ_ACCUMULATE, status);
  reg_write(REG_CTRL, 0);
  predict_absolute(lanes[0], 16, lfsr_seed, 1'b1, result);
  abs_next_lane(lanes[1], result, "absolute first");
  requests = u_responder.requests;
  predict_calibration(lanes[1], 16, lfsr_seed, result);
  wait_idle(status);
  if (u_responder.requests != requests) fail("cal_req rose in the relative calibration");
  if (status[11:8] != 4'(result))
    fail($sformatf("relative second: RESULT %0d, expected %0d", status[11:8], result));
  wait_cycles(100);
  check_live_tables();
  if (result != int'(RESULT_OK)) check_table(model_spare(), 1);
endtask

// a round of three absolute calibrations, each followed by its curve pass and commit
task automatic test_abs_round();
  int lanes[3];
  int results[3];
  int lfsr_seed;
  int commits;
  logic [15:0] mask;
  logic [31:0] status;
  handshake_setup(lanes[0]);
  valid_percent = 96;
  lanes[0] = setup_draw(LANES - 2);
  lanes[1] = lanes[0] + 1 + setup_draw(LANES - 2 - lanes[0]);
  lanes[2] = lanes[1] + 1 + setup_draw(LANES - 1 - lanes[1]);
  mask = 16'((1 << lanes[0]) | (1 << lanes[1]) | (1 << lanes[2]));
  reg_write(REG_IRQ_STATUS, '1);
  lfsr_seed = random_seed();
  commits = model_commits();
  start_absolute(mask, 16, lfsr_seed, 0, ABS_TIMEOUT);
  for (int i = 0; i < 3; i++) begin
    predict_absolute(lanes[i], 16, lfsr_seed, 1'b1, results[i]);
    if (i < 2) abs_next_lane(lanes[i+1], results[i], $sformatf("lane %0d of the round", lanes[i]));
  end
  wait_idle(status);
  if (status[11:8] != 4'(results[2]))
    fail($sformatf("last of the round: RESULT %0d, expected %0d", status[11:8], results[2]));
  wait_cycles(4 * int'(OUTPUT_LATENCY));
  for (int i = 0; i < 3; i++) commits += int'(results[i] == int'(RESULT_OK));
  if (model_commits() != commits)
    fail($sformatf("%0d commits reached the output, expected %0d", model_commits(), commits));
  reg_check(REG_IRQ_STATUS, 32'h20, 32'h20, "IRQ_STATUS.ROUND_DONE after the round");
  check_curve_valid("after the round");
  check_live_tables();
  check_histograms("last of the round");
endtask

// a front end with 24 cycles of latency, compensated and then not, with a constant user signal
task automatic test_abs_latency();
  int lane;
  int result;
  int user_words;
  int worst;
  int difference;
  handshake_setup(lane);
  plant_constant(2000);
  u_responder.latency = 24;
  u_responder.drop_after = 5000;
  u_responder.drop_length = 2000;
  ack_record(lane, 16, 20_000, "latency 24, cal_ack delayed to match");
  user_words = 0;
  for (int n = 0; n < 65536; n++) user_words += int'(!u_responder.sine_word(model_eligible_cycle(n)));
  if (user_words != 0) fail($sformatf("%0d user words in a compliant record", user_words));
  for (int code = 0; code < 4096; code++) abs_saved_entries[code] = model_entry(model_map(lane), code);

  // cal_ack 24 cycles early at each window's start breaks the 16-cycle rule
  u_responder.compensate = 1'b0;
  u_responder.lead = 0;
  ack_record(lane, 16, 20_000, "latency 24, cal_ack not delayed");
  user_words = 0;
  for (int n = 0; n < 65536; n++) user_words += int'(!u_responder.sine_word(model_eligible_cycle(n)));
  worst = 0;
  for (int code = 100; code < 3996; code++) begin
    difference = model_entry(model_map(lane), code) - abs_saved_entries[code];
    if (difference < 0) difference = -difference;
    if (difference > worst) worst = difference;
  end
  note($sformatf("broken front end: %0d user words in the record, table moved up to %0.2f LSB",
                 user_words, real'(worst) / 16.0));
  if (user_words != 8)
    fail($sformatf("%0d user words, expected 8 at the window that opens in the record", user_words));
endtask

// from the last eligible word to arming, or to a refusal, with histogram reads back to back
task automatic budget_case(input int lane, input bit refuse, output longint elapsed);
  logic [31:0] status;
  logic [31:0] data;
  bit error;
  longint count;
  longint last;
  int reads;
  int result;
  int lfsr_seed;
  int commits;
  commits = model_commits();
  lfsr_seed = random_seed();
  reg_write(REG_IRQ_STATUS, '1);
  reg_write(REG_IRQ_ENABLE, refuse ? 32'h2 : 32'h4);
  start_absolute(16'(1 << lane), 16, lfsr_seed, 0, ABS_TIMEOUT);
  poll_state(SEQ_ACCUMULATE, status);
  do read_wide(REG_ELIGIBLE_LO, count); while (count < 65536);

  // the last words reach the histograms 18 cycles after they are presented
  wait_cycles(24);
  abs_irq_seen = 1'b0;
  read_wide(REG_RECORD_INDEX_LO, abs_record_index);
  result = model_calibrate_absolute(abs_record_index, 16, lane, lfsr_seed, 1, 1);
  if (result == int'(RESULT_OK)) model_arm_build(lane, 0);
  else if (!refuse) fail($sformatf("the model refused with %0d", result));
  last = model_last_eligible_cycle();
  reads = 0;
  while (!abs_irq_seen) begin
    apb_transfer(1'b0, HIST_WINDOW + 16'(4 * setup_draw(4096)), '0, 4'h0, 1'b0, data, error);
    reads++;
    if (reads > 8000) break;
  end
  if (refuse) begin
    elapsed = abs_irq_rise - 1 - last;
  end else begin
    wait_cycles(20);
    read_wide(REG_COMMIT_INDEX_LO, count);
    elapsed = model_word_cycle(count) - last;
  end
  note($sformatf("%s: %0d cycles from the last eligible word, %0d histogram reads",
                 refuse ? "refusal" : "arming", elapsed, reads));
  if (elapsed > SOLVE_BUDGET || elapsed <= 0)
    fail($sformatf("%0d cycles from the record's end, budget %0d", elapsed, SOLVE_BUDGET));
  reg_write(REG_IRQ_ENABLE, 0);
  check_calibration(lane, result, commits);
endtask

task automatic test_abs_budget();
  int lane;
  longint elapsed;
  handshake_setup(lane);
  budget_case(lane, 1'b0, elapsed);
  set_limit(REG_LIM_INL, 4);
  budget_case(lane, 1'b1, elapsed);
  set_limit(REG_LIM_INL, ABS_LIM_INL);
endtask

// rst_n from the cycle in which cal_req rises, under full traffic, with irq high and an APB access
// phase in that cycle, then rst_n while cal_req is high, and an absolute calibration after each
task automatic test_reset_cal_req();
  int lane;
  int result;
  int cycles;
  int requests;
  longint rise;
  longint reset_start;
  logic [31:0] status;
  handshake_setup(lane);
  check_first_reset_cycle = 1'b1;
  reg_write(REG_IRQ_ENABLE, 32'h10);
  host_command(KIND_RELEASE, 0);

  // START, a setup phase in the first cycle of the calibration, then the access phase and rst_n
  // from the next cycle, in which cal_req rises
  cycles   = 2 + setup_draw(3);
  requests = u_responder.requests;
  start_absolute(16'(1 << lane), 16, random_seed(), 0, ABS_TIMEOUT);
  rise = start_cycle + 2;
  note($sformatf(
       "START in cycle %0d, rst_n low for %0d cycles from cycle %0d", start_cycle, cycles, rise));
  @(posedge clk);
  transfers_started <= transfers_started + 1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= REG_STATUS;
  pstrb <= 4'h0;
  @(posedge clk);
  if (cal_req) fail("cal_req high in the first cycle of the calibration");
  if (!irq) fail("irq low after a refused command");
  if (!m_axis_tvalid) fail("m_axis_tvalid low under full traffic");
  reset_at_request_rise = 1'b1;
  penable <= 1'b1;
  rst_n   <= 1'b0;
  @(posedge clk);
  if (cal_req !== 1'b1) fail("cal_req low in the first cycle of rst_n, the cycle of its rise");
  transfers_ended <= transfers_started;
  penable <= 1'b0;
  for (int i = 1; i < cycles; i++) begin
    @(posedge clk);
    if (cal_req !== 1'b0) fail($sformatf("cal_req high in cycle %0d of rst_n", i + 1));
  end
  release_block_reset();
  if (u_responder.requests != requests + 1)
    fail($sformatf(
         "%0d rises of cal_req seen, expected one in cycle %0d",
         u_responder.requests - requests,
         rise
         ));
  else if (u_responder.request_rise != rise || u_responder.request_fall != rise + 1)
    fail($sformatf(
         "cal_req high from cycle %0d to %0d, expected in cycle %0d only",
         u_responder.request_rise,
         u_responder.request_fall - 1,
         rise
         ));

  // the block as the init sweep leaves it
  wait_init_done();
  if (first_output_cycle != SWEEP_CYCLES + OUTPUT_LATENCY)
    fail($sformatf("first output after rst_n in init cycle %0d", first_output_cycle));
  reg_read(REG_STATUS, status);
  if (status[STATUS_BUSY]) fail("a calibration runs after rst_n");
  reg_check(REG_FRONT_END, 32'h0, 32'h3, "FRONT_END after rst_n");
  check_curve_valid("after rst_n");
  check_map();
  abs_limits();

  // rst_n while cal_req is high, in the clear or the record
  start_absolute(16'(1 << lane), 16, random_seed(), 0, ABS_TIMEOUT);
  wait_cycles(4);
  if (u_responder.request_rise != start_cycle + 2)
    fail($sformatf(
         "after rst_n cal_req rose in cycle %0d, START in cycle %0d",
         u_responder.request_rise,
         start_cycle
         ));
  wait_cycles(1 + setup_draw(4000));
  if (!cal_req) fail("cal_req low before the second rst_n");
  cycles = 1 + setup_draw(4);
  block_reset(cycles);
  reset_start = init_zero - longint'(cycles);
  if (u_responder.request_fall != reset_start + 1)
    fail($sformatf(
         "cal_req low from cycle %0d, rst_n low from cycle %0d",
         u_responder.request_fall,
         reset_start
         ));
  wait_init_done();
  abs_limits();

  // a whole calibration after rst_n
  calibrate_absolute(lane, 16, result);
  if (result != int'(RESULT_OK)) fail($sformatf("the model refused with %0d", result));
  if (u_responder.request_rise != start_cycle + 2)
    fail($sformatf(
         "cal_req rose in cycle %0d, START in cycle %0d", u_responder.request_rise, start_cycle));
endtask

// mean difference of two sub-ADCs' tables at equal plant inputs, in LSB
function automatic real equal_input_difference(input int first, input int second,
                                               input int first_entries[4096],
                                               input int second_entries[4096]);
  int code[2];
  int lanes[2];
  int count;
  real sum;
  real input_level;
  lanes = '{first, second};
  code = '{0, 0};
  sum = 0.0;
  count = 0;
  for (int step = 0; 150.0 + 0.37 * step < 3945.0; step++) begin
    input_level = 150.0 + 0.37 * step;
    for (int i = 0; i < 2; i++)
      while (code[i] < 4095 && plant_input_level(lanes[i], code[i] + 1) <= input_level) code[i]++;
    sum += real'(first_entries[code[0]] - second_entries[code[1]]) / 16.0;
    count++;
  end
  return sum / real'(count);
endfunction

// The offset case of the absolute review on the RTL: sub-ADC 0 is 2 LSB up, and its absolute and
// relative tables must agree with sub-ADC 1 and with each other. The relative record takes one
// period of a slow sine, so that the target samples every phase once. The reference histograms of both records still sample a random sub-ADC each word, which moves
// single entries by over 1 LSB at 2^20 words, so only the mean shift is held to half an LSB,
// against the 1.9 LSB of the fault.
task automatic test_abs_review_offset();
  int record_log2;
  int result;
  int difference;
  int peak;
  longint sum;
  real equal_input;
  int absolute_entries[2][4096];
  int relative_entries[4096];
  if (!$value$plusargs("record_log2=%d", record_log2)) record_log2 = 20;
  watchdog_limit = cycle + 3 * ((64'd9 << record_log2) / 8 + 400_000);
  abs_plant(3000, 0, 0, 500);
  plant_offset(0, 2000);
  abs_limits();
  responder_on();
  wait_init_done();

  for (int lane = 0; lane < 2; lane++) begin
    calibrate_absolute(lane, record_log2, result);
    if (result != int'(RESULT_OK)) fail($sformatf("sub-ADC %0d: model result %0d", lane, result));
    for (int code = 0; code < 4096; code++)
      absolute_entries[lane][code] = model_entry(model_map(lane), code);
  end
  equal_input = equal_input_difference(0, 1, absolute_entries[0], absolute_entries[1]);

  // relative round of sub-ADC 0 through the written curve
  plant_sine_bin(2_047_500, 1_900_000, 1, 16 << record_log2);
  set_limit(REG_LIM_INL, REL_LIM_INL);
  calibrate_lane(0, record_log2, random_seed(), result);
  if (result != int'(RESULT_OK)) fail($sformatf("relative calibration: model result %0d", result));
  for (int code = 0; code < 4096; code++) relative_entries[code] = model_entry(model_map(0), code);
  sum = 0;
  peak = 0;
  for (int code = 250; code < 3850; code++) begin
    difference = relative_entries[code] - absolute_entries[0][code];
    sum += longint'(difference);
    if (difference < 0) difference = -difference;
    if (difference > peak) peak = difference;
  end
  note($sformatf({"offset case, 2^%0d words: sub-ADCs 0 and 1 differ by %0.3f LSB at equal inputs, ",
                  "relative minus absolute table of sub-ADC 0 %0.3f LSB mean, %0.3f LSB peak"},
                 record_log2, equal_input, real'(sum) / 3600.0 / 16.0, real'(peak) / 16.0));
  if (equal_input > 0.1 || equal_input < -0.1)
    fail("absolute tables of sub-ADCs 0 and 1 differ at equal inputs");
  if (sum > 3600 * 8 || sum < -3600 * 8)
    fail("the relative round moved sub-ADC 0 off its absolute table");
endtask

// A gated record must span many windows and take no word without the sine. Every eligible word
// is checked directly up to the model's list of 2^22 cycles, and every window by its ack edges.
task automatic check_gated_record(input int lane);
  longint first;
  longint last;
  longint words;
  int windows;
  int user_words;
  int sine_window;
  longint word_cycle;
  first = model_eligible_cycle(0);
  last = model_last_eligible_cycle();
  windows = 0;
  foreach (u_responder.ack_rise[i])
    if (u_responder.ack_rise[i] <= last && (i >= u_responder.ack_fall.size() ||
                                            u_responder.ack_fall[i] > first))
      windows++;

  words = model_eligible();
  if (words > 64'd1 << 22) words = 64'd1 << 22;
  user_words = 0;
  sine_window = 0;
  for (longint n = 0; n < words; n++) begin
    word_cycle = model_eligible_cycle(int'(n));
    while (sine_window < u_responder.sine_last.size() &&
           u_responder.sine_last[sine_window] < word_cycle)
      sine_window++;
    if (sine_window >= u_responder.sine_first.size() ||
        u_responder.sine_first[sine_window] > word_cycle)
      user_words++;
  end
  note($sformatf("lane %0d gated record: %0d cal_ack windows from cycle %0d to %0d, %0d user words in the first %0d eligible",
                 lane, windows, first, last, user_words, words));
  if (user_words != 0) fail($sformatf("lane %0d: %0d user words in the record", lane, user_words));
  if (u_responder.unguarded_windows() != 0)
    fail($sformatf("%0d cal_ack windows break the 16-cycle rule", u_responder.unguarded_windows()));
  if (windows < int'(model_eligible() / u_responder.gate_window_max))
    fail($sformatf("lane %0d: the record spans only %0d windows", lane, windows));
endtask

// residual INL and the floating-point model, through dv/scripts/absolute_levels.py
task automatic test_abs_acceptance();
  int lanes;
  int first_lane;
  int record_log2;
  int gated;
  int result;
  int file;
  int status;
  string path;
  logic [31:0] data;
  bit error;
  int entries[4096];
  if (!$value$plusargs("lanes=%d", lanes)) lanes = 2;
  if (!$value$plusargs("first_lane=%d", first_lane)) first_lane = 0;
  if (!$value$plusargs("record_log2=%d", record_log2)) record_log2 = 20;
  if (!$value$plusargs("gated=%d", gated)) gated = int'(test_name == "abs_gated");
  if (!$value$plusargs("dump=%s", path)) path = $sformatf("build/dv/%s/levels.txt", test_name);
  watchdog_limit = cycle + 64'(lanes) * ((64'(gated ? 24 : 9) << record_log2) / 8 + 400_000) + 100_000;
  note($sformatf("sub-ADCs %0d to %0d, 2^%0d words a record%s%s", first_lane,
                 first_lane + lanes - 1, record_log2, gated ? ", sine gated" : "",
                 record_log2 < 24 ? ", shorter than the 2^24 of make absolute-acceptance" : ""));
  abs_plant(3000, 2000, 1000, 500);
  abs_limits();
  responder_on();

  // Windows of 2,000 to 6,000 cycles, with 500 to 4,500 cycles of user signal between them. Each
  // sub-ADC gets windows of its own, as in a round, whether it runs alone or with others.
  if (gated) begin
    u_responder.gate_window_min = 2000;
    u_responder.gate_window_max = 6000;
    u_responder.gate_gap_min = 500;
    u_responder.gate_gap_max = 4500;
  end
  wait_init_done();
  file = $fopen(path, "w");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  for (int lane = first_lane; lane < first_lane + lanes; lane++) begin
    u_responder.gate_state = {32'(seed), 32'(lane)};
    calibrate_absolute(lane, record_log2, result);
    if (result != int'(RESULT_OK)) fail($sformatf("lane %0d: model result %0d", lane, result));
    if (gated) check_gated_record(lane);
    check_histograms($sformatf("lane %0d", lane));
    reg_write(REG_TABLE_SEL, model_map(lane));
    for (int word = 0; word < int'(TABLE_WORDS); word++) begin
      apb_transfer(1'b0, TABLE_WINDOW + 16'(4 * word), '0, 4'h0, 1'b0, data, error);
      entries[2*word] = int'(data[15:0]);
      entries[2*word+1] = int'(data[31:16]);
    end
    $fwrite(file, "lane %0d %0d\n", lane, model_accepted());
    for (int k = 0; k < 4096; k++)
      $fwrite(file, "%0d %0d %0d %0d %.9f\n", k, model_hist_bin(0, k), model_hist_bin(1, k),
              entries[k], k == 0 ? 0.0 : plant_input_level(lane, k));
    model_forget_before(abs_record_index + model_record_words());
  end
  $fclose(file);
  status = run_command($sformatf("python3 dv/scripts/absolute_levels.py %s", path));
  if (status != 0) fail($sformatf("absolute_levels.py exited with %0d", status));
endtask

function automatic bit absolute_test(input string name);
  case (name)
    "abs_one_lane", "abs_curve", "abs_refusals", "abs_ack_glitch", "abs_ack_drop_return",
        "abs_ack_drop", "abs_ack_toggle", "abs_ack_in_clear", "abs_ack_slow_fall",
        "abs_sampled", "abs_latency", "abs_budget", "abs_acceptance", "abs_gated", "abs_curve_reset",
        "abs_round", "abs_review_offset", "reset_cal_req":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_absolute_test();
  watchdog_limit = 30_000_000;
  case (test_name)
    "abs_one_lane": test_abs_one_lane();
    "abs_curve": test_abs_curve();
    "abs_refusals": test_abs_refusals();
    "abs_curve_reset": test_abs_curve_reset();
    "abs_round": test_abs_round();
    "abs_ack_glitch": test_abs_ack_glitch();
    "abs_ack_drop_return": test_abs_ack_drop_return();
    "abs_ack_drop": test_abs_ack_drop();
    "abs_ack_toggle": test_abs_ack_toggle();
    "abs_ack_in_clear": test_abs_ack_in_clear();
    "abs_ack_slow_fall": test_abs_ack_slow_fall();
    "abs_sampled": test_abs_sampled();
    "abs_latency": test_abs_latency();
    "abs_budget": test_abs_budget();
    "abs_review_offset": test_abs_review_offset();
    "reset_cal_req": test_reset_cal_req();
    default: test_abs_acceptance();
  endcase
endtask
