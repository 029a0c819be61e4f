task automatic expect_cmd_code(input int code, input string what);
  reg_expect(ADDR_STATUS, 32'h3000, 32'(code) << 12, what);
endtask

// the register map: reset values, fields, refusals, W1C, irq and counters
task automatic test_registers();
  register_field_t fields[16];
  logic [APB_ADDR_W-1:0] read_only[11];
  logic [APB_ADDR_W-1:0] unmapped[10];
  logic [31:0] data;
  longint commits;
  param_set_t zero;

  fields = '{
      '{ADDR_CTRL, 32'h0, 32'h103},
      '{ADDR_BOUNDARY_TIMEOUT, 32'h0, 32'hFFFF_FFFF},
      '{ADDR_BLOCK_LOG2, 32'd16, 32'h1F},
      '{ADDR_LOOP_GAIN, 32'h0002_0280, 32'hFF_FFFF},
      '{ADDR_ACQ_BLOCKS, 32'd64, 32'hFFFF},
      '{ADDR_CLIP_LEVELS, 32'hFFF0_000F, 32'hFFFF_FFFF},
      '{ADDR_OVR_CTRL, 32'h0, 32'h1FF},
      '{ADDR_LIM_CLIP, 32'h10, 32'hFFFF},
      '{ADDR_LIM_ACTIVITY, 32'd256, 32'hFFFF_FFFF},
      '{ADDR_LIM_LOCKED, 32'h500, 32'hFFFF},
      '{ADDR_LIM_NARROW, 32'h051F_0100, 32'hFFFF_FFFF},
      '{ADDR_LIM_CONVERGED, 32'h0008_0100, 32'hFF_FFFF},
      '{ADDR_CLAMP_GAIN, 32'h7FFF, 32'hFFFF},
      '{ADDR_CLAMP_DELAY, 32'h7FFF, 32'hFFFF},
      '{ADDR_CLAMP_BW, 32'h7FFF, 32'hFFFF},
      '{ADDR_IRQ_ENABLE, 32'h0, 32'hFF}
  };
  read_only = '{
      ADDR_ID,
      ADDR_STATUS,
      ADDR_GENERATION,
      ADDR_COMMIT_INDEX_LO,
      ADDR_COMMIT_INDEX_HI,
      ADDR_BLOCK_COUNT,
      ADDR_UPDATE_COUNT,
      ADDR_DISCARD_COUNT,
      ADDR_HOLD_COUNT,
      ADDR_IRQ_RAW,
      ADDR_STATS
  };
  unmapped = '{
      12'h04C,
      12'h068,
      12'h06C,
      12'h07C,
      12'h200,
      12'h3FC,
      12'h4C0,
      12'h5FC,
      12'h6E0,
      12'hAD0
  };

  // reset values
  reg_expect(ADDR_ID, 32'hFFFF_FFFF, 32'h4F53_4B57, "ID");
  reg_expect(ADDR_ID + 12'h3, 32'hFFFF_FFFF, 32'h4F53_4B57, "ID at an unaligned address");
  foreach (fields[i])
    reg_expect(fields[i].addr, 32'hFFFF_FFFF, fields[i].reset, $sformatf(
               "reset value of 0x%03h", fields[i].addr));
  foreach (read_only[i])
    if (read_only[i] != ADDR_ID && read_only[i] != ADDR_STATUS)
      reg_expect(read_only[i], 32'hFFFF_FFFF, 0, $sformatf("reset value of 0x%03h", read_only[i]));
  reg_expect(ADDR_STATUS, 32'hFFFF_FFDF, 0, "STATUS after reset");
  reg_expect(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 0, "IRQ_STATUS after reset");
  reg_expect(ADDR_CMD, 32'hFFFF_FFFF, 0, "CMD reads 0");
  zero_set(zero);
  expect_set(ADDR_LIVE, zero, "live after reset");
  expect_set(ADDR_PENDING, zero, "pending after reset");
  expect_set(ADDR_PREVIOUS, zero, "previous after reset");

  // every field, ones, zeros and a random value
  foreach (fields[i]) begin
    logic [31:0] value;
    if (fields[i].addr == ADDR_BLOCK_LOG2 || fields[i].addr == ADDR_CTRL) continue;
    reg_write(fields[i].addr, 32'hFFFF_FFFF);
    reg_expect(fields[i].addr, 32'hFFFF_FFFF, fields[i].mask, "all ones");
    reg_write(fields[i].addr, 0);
    reg_expect(fields[i].addr, 32'hFFFF_FFFF, 0, "zeros");
    value = skew_random_word();
    reg_write(fields[i].addr, value);
    reg_expect(fields[i].addr, 32'hFFFF_FFFF, value & fields[i].mask, "random value");
    reg_write(fields[i].addr, fields[i].reset);
  end
  reg_write(ADDR_CTRL, 32'hFFFF_FFF8);
  reg_expect(ADDR_CTRL, 32'hFFFF_FFFF, 32'h103 & 32'hFFFF_FFF8, "CTRL fields");
  reg_write(ADDR_CTRL, CTRL_RESTART | CTRL_BYPASS);
  reg_expect(ADDR_CTRL, 32'hFFFF_FFFF, CTRL_BYPASS, "RESTART reads 0");
  reg_write(ADDR_CTRL, 0);
  for (int value = 10; value <= 26; value++)
    reg_write_expect(ADDR_BLOCK_LOG2, value, value < 12 || value > 24, "BLOCK_LOG2 range");
  reg_write_expect(ADDR_BLOCK_LOG2, 0, 1'b1, "BLOCK_LOG2 zero");
  reg_write_expect(ADDR_BLOCK_LOG2, 31, 1'b1, "BLOCK_LOG2 31");
  reg_expect(ADDR_BLOCK_LOG2, 32'hFFFF_FFFF, 24, "BLOCK_LOG2 keeps the last taken value");
  reg_write(ADDR_BLOCK_LOG2, 16);

  // refusals
  foreach (read_only[i]) reg_write_expect(read_only[i], 32'h5A5A_5A5A, 1'b1, "read-only register");
  reg_write_expect(ADDR_LIVE + 12'h4, 32'h1234, 1'b1, "live window");
  reg_write_expect(ADDR_PREVIOUS + 12'h44, 32'h1234, 1'b1, "previous window");
  reg_write_expect(ADDR_STATS + 12'h8, 32'h1234, 1'b1, "statistics window");
  foreach (unmapped[i]) begin
    bit error;
    reg_write_expect(unmapped[i], 32'h1, 1'b1, "unmapped write");
    bus_access(1'b0, unmapped[i], '0, data, error);
    check(error, $sformatf("unmapped read 0x%03h not refused", unmapped[i]));
  end
  reg_expect(ADDR_ID, 32'hFFFF_FFFF, 32'h4F53_4B57, "ID after a refused write");
  expect_set(ADDR_LIVE, zero, "live after refused writes");

  // commands and their codes
  command(CMD_CANCEL);
  expect_cmd_code(CMD_NOT_ARMED, "cancel with nothing armed");
  reg_expect(ADDR_IRQ_STATUS, 32'hFF, 32'h10, "CMD_REFUSED event");
  command(CMD_COMMIT | CMD_CANCEL);
  expect_cmd_code(CMD_MULTIPLE, "two command bits");
  command(0);
  expect_cmd_code(CMD_MULTIPLE, "a write with no command bit changes nothing");

  // W1C and irq
  reg_write(ADDR_IRQ_ENABLE, 32'h10);
  wait_cycles(3);
  check(irq === 1'b1, "irq low with CMD_REFUSED enabled and set");
  reg_write(ADDR_IRQ_STATUS, 32'hEF);
  reg_expect(ADDR_IRQ_STATUS, 32'hFF, 32'h10, "W1C of other bits");
  reg_write(ADDR_IRQ_STATUS, 32'h10);
  reg_expect(ADDR_IRQ_STATUS, 32'hFF, 32'h00, "W1C");
  wait_cycles(3);
  check(irq === 1'b0, "irq high after the clear");

  // a commit with the stream running: COMMIT event, generation and index
  stream_on = 1'b1;
  source = SOURCE_RANDOM;
  wait_cycles(50);
  reg_write(ADDR_IRQ_ENABLE, 32'h04);
  commits = skew_model_query(QUERY_COMMITS);
  command(CMD_COMMIT);
  wait_commit(commits, 100);
  wait_cycles(3);
  expect_cmd_code(CMD_OK, "commit");
  reg_expect(ADDR_GENERATION, 32'hFFFF_FFFF, 1, "generation after a commit");
  reg_expect(ADDR_IRQ_STATUS, 32'hFF, 32'h04, "COMMIT event");
  check(irq === 1'b1, "irq low after an enabled COMMIT event");
  reg_read(ADDR_COMMIT_INDEX_LO, data);
  check(data > 40, "commit index too small");
  reg_expect(ADDR_COMMIT_INDEX_HI, 32'hFFFF_FFFF, 0, "commit index high word");

  // counters: a block cut by a gap
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_BLOCK_RUNNING, 1, 100, "a block");
  wait_cycles(100);
  gap_cycle = cycle + 1;
  wait_cycles(20);
  reg_write(ADDR_CTRL, 0);
  reg_expect(ADDR_BLOCK_COUNT, 32'hFFFF_FFFF, skew_model_reg(ADDR_BLOCK_COUNT), "block count");
  wait_cycles(10);
  reg_expect(ADDR_BLOCK_COUNT, 32'hFFFF_FFFF, skew_model_reg(ADDR_BLOCK_COUNT),
             "block count later");
  check(skew_model_reg(ADDR_DISCARD_COUNT) >= 1, "no discarded block counted");
  reg_expect(ADDR_DISCARD_COUNT, 32'hFFFF_FFFF, skew_model_reg(ADDR_BLOCK_COUNT),
             "every block discarded");
  reg_expect(ADDR_IRQ_STATUS, 32'h01, 32'h01, "BLOCK_DONE event");
  reg_expect(ADDR_STATUS, 32'h700, 32'(CODE_DISCARDED) << 8, "LAST_CODE");
endtask

// a commit arriving with a second one pending, and the fence after a selection
task automatic test_commit_pending();
  param_set_t first;
  param_set_t second;
  longint commits;
  stream_on = 1'b1;
  source = SOURCE_CODES;
  gap_permille = 50;
  gap_max = 4;
  random_set(first);
  load_pending(first);
  reg_write(ADDR_CTRL, CTRL_POLICY);
  commits = skew_model_query(QUERY_COMMITS);
  command(CMD_COMMIT);
  wait_cycles(200);
  reg_expect(ADDR_STATUS, 32'h2, 32'h2, "armed at the boundary policy");
  command(CMD_COMMIT);
  expect_cmd_code(CMD_ARMED, "second commit while armed");
  command(CMD_REVERT);
  expect_cmd_code(CMD_ARMED, "revert while armed");
  random_set(second);
  reg_write_expect(window_address(ADDR_PENDING, 0, 0), 32'h77, 1'b1, "pending write while armed");
  expect_set(ADDR_PENDING, first, "pending unchanged while armed");
  check(skew_model_query(QUERY_COMMITS) == commits, "committed without a boundary");
  boundary_cycle = cycle + 5;
  wait_commit(commits, 200);
  expect_set(ADDR_LIVE, first, "live after the boundary");

  // a revert straight after an immediate commit: the fence passes over the words after the
  // selection, so with no gap the second commit word comes exactly 10 words after the first
  load_pending(second);
  reg_write(ADDR_CTRL, 0);
  gap_permille = 0;
  wait_cycles(20);
  commits = skew_model_query(QUERY_COMMITS);
  command(CMD_COMMIT);
  command(CMD_REVERT);
  wait_commit(commits + 1, 200);
  wait_cycles(4);
  expect_set(ADDR_LIVE, first, "live after the revert");
  expect_set(ADDR_PREVIOUS, second, "previous after the revert");
  reg_expect(ADDR_GENERATION, 32'hFFFF, 3, "generation after three commits");
  wait_cycles(LATENCY + 2);
  check(marker_spacing == 10, $sformatf(
        "%0d words from one marker to the next, expected 10", marker_spacing));

  // A boundary commit armed 6 cycles after an immediate one, with its only pulse on a word that
  // the fence passes over: the pulse is remembered and selects the first word after the fence.
  commits = skew_model_query(QUERY_COMMITS);
  boundary_cycle = cycle + 10;
  command(CMD_COMMIT);
  reg_write(ADDR_CTRL, CTRL_POLICY);
  command(CMD_COMMIT);
  wait_commit(commits + 1, 100);
  wait_cycles(LATENCY + 2);
  check(marker_spacing == 10, $sformatf(
        "%0d words from one marker to the next after a fenced pulse, expected 10", marker_spacing));
  reg_write(ADDR_CTRL, 0);
endtask

// host writes while adaptation runs, while armed, and after an update that clearing ADAPT abandons
task automatic test_host_write_adapting();
  param_set_t loaded;
  longint results;
  acceptance_plant(skew_plant_dbfs(-12.0));
  stream_on = 1'b1;
  random_set(loaded);
  load_pending(loaded);
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  for (int i = 0; i < 8; i++)
    reg_write_expect(window_address(ADDR_PENDING, skew_random(3), skew_random(SLOTS)),
                     32'(random_param()), 1'b1, "pending write while adapting");
  expect_set(ADDR_PENDING, loaded, "pending unchanged while adapting");
  wait_model(QUERY_UPDATE_BUSY, 1, 3 * (1 << BLOCK_LOG2_MIN), "an update");
  reg_write_expect(window_address(ADDR_PENDING, 1, 2), 32'h55, 1'b1, "pending write in an update");
  results = skew_model_query(QUERY_RESULTS);
  reg_write(ADDR_CTRL, 0);
  wait_result(results, 4);
  check(skew_model_result_code(int'(results)) == CODE_DISCARDED, "ADAPT cleared in an update");
  reg_write_expect(window_address(ADDR_PENDING, 1, 2), 32'h55, 1'b0,
                   "pending write after the abandon");
  loaded[1][2] = 16'h55;

  // armed at the boundary policy with no pulse
  reg_write(ADDR_CTRL, CTRL_POLICY);
  command(CMD_COMMIT);
  reg_write_expect(window_address(ADDR_PENDING, 0, 1), 32'h66, 1'b1, "pending write while armed");
  command(CMD_CANCEL);
  reg_write_expect(window_address(ADDR_PENDING, 0, 1), 32'h66, 1'b0, "pending write when idle");
  loaded[0][1] = 16'h66;
  expect_set(ADDR_PENDING, loaded, "pending after the taken writes");
endtask

// bypass turned on and off in the middle of a block
task automatic test_bypass_mid_block();
  longint results;
  acceptance_plant(skew_plant_dbfs(-12.0));
  stream_on = 1'b1;
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_BLOCK_RUNNING, 1, 100, "a block");
  wait_cycles(1500);
  results = skew_model_query(QUERY_RESULTS);
  reg_write(ADDR_CTRL, CTRL_ADAPT | CTRL_BYPASS);
  wait_result(results, 10);
  check(skew_model_result_code(int'(results)) == CODE_DISCARDED, "bypass did not discard");
  reg_expect(ADDR_STATUS, 32'h1, 32'h0, "ADAPTING low in bypass");
  reg_expect(ADDR_CTRL, 32'h1, 32'h1, "ADAPT kept in bypass");
  wait_cycles(300);
  check(skew_model_query(QUERY_BLOCK_RUNNING) == 0, "a block runs in bypass");
  results = skew_model_query(QUERY_RESULTS);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_result(results, 2 * ((1 << BLOCK_LOG2_MIN) + UPDATE_LATENCY));
  check(skew_model_result_code(int'(results)) != CODE_DISCARDED,
        "whole block after bypass discarded");
  reg_write(ADDR_CTRL, 0);
  wait_model(QUERY_ARMED, 0, 1000, "no commit armed");
endtask

// restart in a block, in an update and while armed
task automatic test_restart_mid_block();
  longint results;
  longint commits;
  acceptance_plant(skew_plant_dbfs(-12.0));
  stream_on = 1'b1;
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_BLOCK_RUNNING, 1, 100, "a block");
  wait_cycles(1 + skew_random(3000));
  results = skew_model_query(QUERY_RESULTS);
  reg_write(ADDR_CTRL, CTRL_ADAPT | CTRL_RESTART);
  wait_result(results, 10);
  check(skew_model_result_code(int'(results)) == CODE_DISCARDED, "restart in a block");

  wait_model(QUERY_UPDATE_BUSY, 1, 3 * (1 << BLOCK_LOG2_MIN), "an update");
  wait_cycles(skew_random(UPDATE_LATENCY));
  results = skew_model_query(QUERY_RESULTS);
  reg_write(ADDR_CTRL, CTRL_ADAPT | CTRL_RESTART);
  wait_result(results, 10);
  check(skew_model_result_code(int'(results)) == CODE_DISCARDED, "restart in an update");
  reg_expect(ADDR_STATUS, 32'h2C, 32'h20, "restart clears CONVERGED and restarts acquisition");

  reg_write(ADDR_CTRL, CTRL_POLICY);
  commits = skew_model_query(QUERY_COMMITS);
  command(CMD_COMMIT);
  wait_cycles(50);
  reg_write(ADDR_CTRL, CTRL_POLICY | CTRL_RESTART);
  reg_expect(ADDR_STATUS, 32'h2, 32'h0, "restart disarms");
  boundary_permille = 50;
  wait_cycles(500);
  check(skew_model_query(QUERY_COMMITS) == commits, "a disarmed commit completed");
endtask

// the shortest block whole, the longest block run in part and cut
task automatic test_block_sizes();
  longint results;
  logic [31:0] data;
  acceptance_plant(skew_plant_dbfs(-12.0));
  stream_on = 1'b1;
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  results = skew_model_query(QUERY_RESULTS);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_BLOCK_RUNNING, 1, 100, "a block");
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MAX);
  wait_result(results, (1 << BLOCK_LOG2_MIN) + UPDATE_LATENCY + 100);
  reg_expect(ADDR_STATS + 12'h2C8, 32'hFFFF_FFFF, 1 << BLOCK_LOG2_MIN,
             "words of the shortest block");
  reg_expect(ADDR_STATS + 12'h2CC, 32'hFFFF_FFFF, 0, "word count high word");
  for (int offset = 0; offset < 'h2D0; offset += 4)
    reg_read(ADDR_STATS + APB_ADDR_W'(offset), data);
  wait_model(QUERY_ARMED, 0, 1000, "no commit armed");

  // 2^24 words take too long here: 2^16 of them are accumulated, then adaptation is stopped
  wait_model(QUERY_BLOCK_RUNNING, 1, 100, "a long block");
  wait_cycles(1 << 16);
  check(skew_model_query(QUERY_BLOCK_RUNNING) == 1, "the longest block ended early");
  results = skew_model_query(QUERY_RESULTS);
  reg_write(ADDR_CTRL, 0);
  wait_result(results, 10);
  check(skew_model_result_code(int'(results)) == CODE_DISCARDED, "cut long block");
  reg_expect(ADDR_STATS + 12'h2C8, 32'hFFFF_FFFF, 1 << BLOCK_LOG2_MIN,
             "a cut block leaves the window");
endtask

// boundary policy: no pulse with the timeout off and on, a pulse in the arming cycle
task automatic test_boundary();
  longint commits;
  logic [31:0] data;
  stream_on = 1'b1;
  source = SOURCE_CODES;
  gap_permille = 100;
  gap_max = 5;
  reg_write(ADDR_CTRL, CTRL_POLICY);

  // no pulse, no timeout: the commit waits
  commits = skew_model_query(QUERY_COMMITS);
  command(CMD_COMMIT);
  wait_cycles(3000);
  check(skew_model_query(QUERY_COMMITS) == commits, "committed without a boundary");
  command(CMD_CANCEL);
  expect_cmd_code(CMD_OK, "cancel");

  // timeout
  reg_write(ADDR_BOUNDARY_TIMEOUT, 700);
  reg_write(ADDR_IRQ_STATUS, 32'hFF);
  command(CMD_COMMIT);
  wait_commit(commits, 800);
  reg_expect(ADDR_IRQ_STATUS, 32'h0C, 32'h0C, "COMMIT and BOUNDARY_TIMEOUT events");

  // a pulse in the arming cycle, which is a gap
  reg_write(ADDR_BOUNDARY_TIMEOUT, 0);
  reg_write(ADDR_IRQ_STATUS, 32'hFF);
  commits = skew_model_query(QUERY_COMMITS);
  boundary_cycle = cycle + 3;
  gap_cycle = cycle + 3;
  command(CMD_COMMIT);
  wait_commit(commits, 50);
  reg_expect(ADDR_IRQ_STATUS, 32'h0C, 32'h04, "boundary commit without timeout");

  // a pulse the cycle before the arming cycle does not count
  wait_cycles(20);
  commits = skew_model_query(QUERY_COMMITS);
  boundary_cycle = cycle + 2;
  command(CMD_COMMIT);
  wait_cycles(1000);
  check(skew_model_query(QUERY_COMMITS) == commits, "a pulse before arming counted");

  // pulses in gaps select the next word
  boundary_in_gaps_only = 1'b1;
  boundary_permille = 30;
  wait_commit(commits, 5000);
  boundary_permille = 0;
  boundary_in_gaps_only = 1'b0;

  // the update's arming cycle
  acceptance_plant(skew_plant_dbfs(-12.0));
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  reg_write(ADDR_CTRL, CTRL_ADAPT | CTRL_POLICY);
  gap_permille = 0;
  wait_model(QUERY_UPDATE_BUSY, 1, 3 * (1 << BLOCK_LOG2_MIN), "an update");
  commits = skew_model_query(QUERY_COMMITS);
  boundary_cycle = cycle + skew_model_query(QUERY_TO_RESULT);
  wait_model(QUERY_UPDATE_BUSY, 0, UPDATE_LATENCY + 10, "the update's end");
  if (skew_model_query(
          QUERY_LAST_RESULT
      ) == CODE_UPDATED || skew_model_query(
          QUERY_LAST_RESULT
      ) == CODE_NARROWBAND)
    wait_commit(commits, 20);
  reg_write(ADDR_CTRL, 0);
endtask

// each reset alone in traffic, in a block, in an update and while armed, then an access in the
// first cycle after it
task automatic test_resets();
  logic [31:0] data;
  bit error;
  acceptance_plant(skew_plant_dbfs(-12.0));
  stream_on = 1'b1;
  gap_permille = 20;
  gap_max = 3;
  wait_cycles(300);
  reset_pulse(1);
  reg_read(ADDR_ID, data);
  check(data == 32'h4F53_4B57, "ID read in the first cycle after reset");
  gap_permille = 0;

  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_BLOCK_RUNNING, 1, 200, "a block");
  wait_cycles(skew_random(3000));
  reset_pulse(2);
  reg_write_expect(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN, 1'b0, "write in the first cycle after reset");

  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_UPDATE_BUSY, 1, 3 * (1 << BLOCK_LOG2_MIN), "an update");
  wait_cycles(skew_random(UPDATE_LATENCY));
  reset_pulse(1);
  reg_expect(ADDR_STATUS, 32'hFFFF_FFDF, 0, "status in the first cycle after reset");

  reg_write(ADDR_CTRL, CTRL_POLICY);
  command(CMD_COMMIT);
  wait_cycles(30);
  reset_pulse(1);
  reg_expect(ADDR_STATUS, 32'h2, 0, "not armed after reset");

  // reset in the access phase of a read, then a setup held through the end of a reset
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = ADDR_GENERATION;
  @(negedge clk);
  penable = 1'b1;
  rst_n   = 1'b0;
  @(negedge clk);
  penable = 1'b0;
  psel = 1'b1;
  paddr = ADDR_ID;
  @(negedge clk);
  rst_n = 1'b1;
  @(negedge clk);
  penable = 1'b1;
  repeat (2) @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  wait_cycles(200);
endtask
