// parameter sets as the testbench expects them, 3 x SLOTS entries
typedef logic signed [PARAM_W-1:0] param_set_t[PARAM_KINDS][SLOTS];

function automatic logic [APB_ADDR_W-1:0] window_address(input logic [APB_ADDR_W-1:0] base,
                                                         input int kind, input int slot);
  return base + APB_ADDR_W'(kind * 'h40 + slot * 4);
endfunction

function automatic logic signed [PARAM_W-1:0] random_param();
  int choice;
  choice = skew_random(4);
  case (choice)
    0: return PARAM_W'(skew_random_word());
    1: return PARAM_W'(skew_random(64) - 32);
    default: return PARAM_W'(skew_random(4096) - 2048);
  endcase
endfunction

task automatic read_set(input logic [APB_ADDR_W-1:0] base, output param_set_t set);
  logic [31:0] data;
  for (int kind = 0; kind < PARAM_KINDS; kind++)
    for (int slot = 0; slot < SLOTS; slot++) begin
      reg_read(window_address(base, kind, slot), data);
      set[kind][slot] = data[PARAM_W-1:0];
      if (data[31:PARAM_W] !== {(32 - PARAM_W) {data[PARAM_W-1]}})
        fail($sformatf("window 0x%03h entry not sign-extended: 0x%08h", base, data));
    end
endtask

// one 64-bit statistic, low word first
task automatic read_statistic(input int offset, output longint value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(ADDR_STATS + APB_ADDR_W'(offset), low);
  reg_read(ADDR_STATS + APB_ADDR_W'(offset + 4), high);
  value = {high, low};
endtask

task automatic expect_set(input logic [APB_ADDR_W-1:0] base, input param_set_t expected,
                          input string what);
  param_set_t got;
  read_set(base, got);
  for (int kind = 0; kind < PARAM_KINDS; kind++)
    for (int slot = 0; slot < SLOTS; slot++)
      if (got[kind][slot] !== expected[kind][slot])
        fail($sformatf(
             "%s: kind %0d slot %0d is %0d, expected %0d",
             what,
             kind,
             slot,
             got[kind][slot],
             expected[kind][slot]
             ));
endtask

task automatic load_pending(input param_set_t set);
  for (int kind = 0; kind < PARAM_KINDS; kind++)
    for (int slot = 0; slot < SLOTS; slot++)
      reg_write_expect(window_address(ADDR_PENDING, kind, slot),
                       32'(set[kind][slot]) | 32'hABCD_0000, 1'b0, "pending load while stopped");
endtask

function automatic void random_set(output param_set_t set);
  for (int kind = 0; kind < PARAM_KINDS; kind++)
  for (int slot = 0; slot < SLOTS; slot++) set[kind][slot] = random_param();
endfunction

function automatic void zero_set(output param_set_t set);
  for (int kind = 0; kind < PARAM_KINDS; kind++)
  for (int slot = 0; slot < SLOTS; slot++) set[kind][slot] = '0;
endfunction

// sine frequencies of the spur captures, in fs, and the spur limit
localparam real SPUR_FREQUENCIES[4] = '{0.05, 0.15, 0.25, 0.35};
localparam int unsigned CAPTURE_WORDS = 4096;
localparam real SPUR_LIMIT_DBC = -60.0;

// Coherent capture of a sine near -1 dBFS through the plant and the block, adaptation stopped.
// Returns the worst spur at k fs/SLOTS +/- fin in dBc, and saves the capture when a folder is
// given, named as the spur script expects.
task automatic measure_spurs(input real frequency, input bit correction_off, input string folder,
                             output real worst_dbc);
  int bin;
  bin = int'(frequency * CAPTURE_WORDS * SLOTS);
  if (bin % 2 == 0) bin++;
  skew_plant_clear_tones();
  skew_plant_add_tone(real'(bin) / real'(CAPTURE_WORDS * SLOTS), skew_plant_dbfs(-1.0), 0.3);
  skew_plant_start();
  gap_permille = 0;
  reg_write(ADDR_CTRL, correction_off ? CTRL_BYPASS : 0);
  wait_cycles(2 * LATENCY);
  skew_spur_clear();
  capture_left = CAPTURE_WORDS;
  wait_model(QUERY_CYCLE, skew_model_query(QUERY_CYCLE) + CAPTURE_WORDS + 2, CAPTURE_WORDS + 4,
             "the capture");
  check(capture_left == 0, "capture incomplete");
  worst_dbc = skew_spur_worst(bin, CAPTURE_WORDS * SLOTS);
  if (folder != "" && skew_spur_save(
          $sformatf("%s/capture_%0d_%s.u16", folder, bin, correction_off ? "off" : "on")
      ) == 0)
    fail({"cannot write a capture into ", folder});
  reg_write(ADDR_CTRL, 0);
endtask

task automatic command(input logic [31:0] bits);
  reg_write(ADDR_CMD, bits);
endtask

task automatic wait_commit(input longint count, input longint limit);
  wait_model(QUERY_COMMITS, count + 1, limit, "a commit word");
endtask

task automatic wait_result(input longint count, input longint limit);
  wait_model(QUERY_RESULTS, count + 1, limit, "a block result");
endtask

// the acceptance plant: skews within +/-1 ps, bandwidths within 3 %, gains within 0.2 %
task automatic acceptance_plant(input real rms_lsb);
  skew_plant_random_lanes(1.0, 0.03, 0.002);
  skew_plant_noise(0.5);
  skew_plant_clear_tones();
  skew_plant_add_multitone(0.02, 0.4, rms_lsb, 48);
  skew_plant_start();
  source = SOURCE_PLANT;
endtask

// identity and bypass words, gaps of one and many cycles, words after a reset
task automatic test_identity();
  logic [31:0] data;
  identity_expected = 1'b1;
  stream_on = 1'b1;
  source = SOURCE_RANDOM;
  wait_cycles(400);
  gap_permille = 150;
  gap_max = 1;
  wait_cycles(1500);
  gap_max = 40;
  wait_cycles(2000);
  source = SOURCE_CODES;
  gap_permille = 20;
  gap_max = 3;
  wait_cycles(800);

  // bypass on and off under traffic
  reg_write(ADDR_CTRL, CTRL_BYPASS);
  wait_cycles(300);
  reg_expect(ADDR_CTRL, 32'hFFFF_FFFF, CTRL_BYPASS, "bypass set");
  reg_write(ADDR_CTRL, 0);
  wait_cycles(300);

  // reset under traffic, then words straight after it
  reset_pulse(3);
  wait_cycles(600);
  reset_pulse(1);
  source = SOURCE_RANDOM;
  gap_permille = 300;
  gap_max = 6;
  wait_cycles(1500);
  reg_expect(ADDR_GENERATION, 32'hFFFF_FFFF, 0, "generation after reset");
  check(words_checked > 4000, "too few words checked");
endtask

// random sets from the host, committed at both policies, read back through the windows
task automatic test_params_host();
  param_set_t loaded;
  param_set_t live;
  param_set_t previous;
  longint commits;
  int generation;
  logic [31:0] data;
  stream_on = 1'b1;
  source = SOURCE_CODES;
  gap_permille = 60;
  gap_max = 20;
  boundary_permille = 4;
  zero_set(live);
  zero_set(previous);
  generation = 0;
  for (int round = 0; round < 14; round++) begin
    bit revert;
    bit boundary;
    revert   = round > 2 && skew_random(4) == 0;
    boundary = skew_random(2) == 1;
    if (!revert) begin
      random_set(loaded);
      load_pending(loaded);
      expect_set(ADDR_PENDING, loaded, "pending after load");
    end
    reg_write(ADDR_CTRL, boundary ? CTRL_POLICY : 0);
    commits = skew_model_query(QUERY_COMMITS);
    command(revert ? CMD_REVERT : CMD_COMMIT);
    wait_commit(commits, 20000);
    wait_cycles(2 + skew_random(20));
    generation++;
    if (revert) begin
      param_set_t swap;
      swap = live;
      live = previous;
      previous = swap;
    end else begin
      previous = live;
      live = loaded;
    end
    expect_set(ADDR_LIVE, live, "live after commit");
    expect_set(ADDR_PREVIOUS, previous, "previous after commit");
    reg_expect(ADDR_GENERATION, 32'hFFFF_FFFF, generation, "generation");
    wait_cycles(200 + skew_random(400));
  end
  check(markers_seen == 14, $sformatf("%0d markers for 14 commits", markers_seen));
endtask

// sets from the update, on plant input with the shortest block
task automatic test_params_update();
  longint commits;
  acceptance_plant(skew_plant_dbfs(-12.0));
  stream_on = 1'b1;
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  reg_write(ADDR_LOOP_GAIN, 32'h0080_8080);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  commits = skew_model_query(QUERY_COMMITS);
  wait_model(QUERY_COMMITS, commits + 4, 4 * ((1 << BLOCK_LOG2_MIN) + UPDATE_LATENCY + 64),
             "four commits from the update");
  reg_expect(ADDR_UPDATE_COUNT, 32'hFFFF_FFFF, 4, "update count");
  reg_expect(ADDR_GENERATION, 32'hFFFF_FFFF, 4, "generation");

  // the same with a gap now and then, which discards blocks, and boundary commits
  gap_permille = 1;
  gap_max = 3;
  boundary_permille = 2;
  reg_write(ADDR_CTRL, CTRL_ADAPT | CTRL_POLICY);
  commits = skew_model_query(QUERY_COMMITS);
  wait_model(QUERY_COMMITS, commits + 2, 30 * ((1 << BLOCK_LOG2_MIN) + UPDATE_LATENCY),
             "two commits from the update with gaps");
  reg_write(ADDR_CTRL, 0);
endtask

// one random step of the host in commits_200
task automatic random_host_action(inout bit adapt, inout bit policy);
  logic [31:0] data;
  int choice;
  choice = skew_random(100);
  if (choice < 30) begin
    logic [APB_ADDR_W-1:0] addr;
    int region;
    region = skew_random(5);
    case (region)
      0: addr = APB_ADDR_W'(skew_random(31) * 4);
      1: addr = ADDR_LIVE + APB_ADDR_W'(skew_random(48) * 4);
      2: addr = ADDR_PENDING + APB_ADDR_W'(skew_random(48) * 4);
      3: addr = ADDR_STATS + APB_ADDR_W'(skew_random(180) * 4);
      default: addr = ADDR_STATUS;
    endcase
    // the two low address bits are ignored
    if (skew_random(8) == 0) addr = addr | APB_ADDR_W'(1 + skew_random(3));
    reg_read(addr, data);
  end else if (choice < 40) begin
    reg_write(ADDR_IRQ_ENABLE, 32'(skew_random(256)));
    reg_write(ADDR_IRQ_STATUS, 32'(skew_random(256)));
  end else if (choice < 62) begin
    // a host commit or revert, its policy and timeout, a pulse in its arming cycle now and then
    policy = skew_random(2) == 1;
    reg_write(ADDR_CTRL, (adapt ? CTRL_ADAPT : 0) | (policy ? CTRL_POLICY : 0));
    reg_write(ADDR_BOUNDARY_TIMEOUT, skew_random(2) == 1 ? 0 : 32'(1 + skew_random(300)));
    if (skew_random(4) == 0) boundary_cycle = cycle + 3;
    command(skew_random(4) == 0 ? CMD_REVERT : CMD_COMMIT);
    if (skew_random(5) == 0) begin
      wait_cycles(skew_random(12));
      command(CMD_CANCEL);
    end
  end else if (choice < 70) begin
    reg_write(window_address(ADDR_PENDING, skew_random(PARAM_KINDS), skew_random(SLOTS)),
              32'(random_param()));
  end else if (choice < 76) begin
    adapt = !adapt;
    reg_write(ADDR_CTRL, (adapt ? CTRL_ADAPT : 0) | (policy ? CTRL_POLICY : 0));
  end else if (choice < 79) begin
    reg_write(ADDR_CTRL, CTRL_BYPASS | (adapt ? CTRL_ADAPT : 0) | (policy ? CTRL_POLICY : 0));
    wait_cycles(skew_random(40));
    reg_write(ADDR_CTRL, (adapt ? CTRL_ADAPT : 0) | (policy ? CTRL_POLICY : 0));
  end else if (choice < 82) begin
    reg_write(ADDR_CTRL, CTRL_RESTART | (adapt ? CTRL_ADAPT : 0) | (policy ? CTRL_POLICY : 0));
  end else if (choice < 83) begin
    reset_pulse(1 + skew_random(3));
    adapt  = 1'b0;
    policy = 1'b0;
    reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  end else begin
    wait_cycles(1 + skew_random(skew_random(4) == 0 ? 2000 : 100));
  end
endtask

// 200 commits at both policies under traffic, with the update running on plant input
task automatic test_commits_200();
  bit adapt;
  bit policy;
  longint phase_end;
  acceptance_plant(skew_plant_dbfs(-12.0));
  stream_on = 1'b1;
  gap_permille = 3;
  gap_max = 30;
  boundary_permille = 3;
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  adapt  = 1'b1;
  policy = 1'b0;
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  while (skew_model_query(
      QUERY_COMMITS
  ) < 200) begin
    // quiet phases let whole blocks reach the update
    if (skew_random(8) == 0) begin
      adapt = 1'b1;
      reg_write(ADDR_CTRL, CTRL_ADAPT | (policy ? CTRL_POLICY : 0));
      reg_write(ADDR_BOUNDARY_TIMEOUT, skew_random(2) == 1 ? 0 : 32'(500 + skew_random(3000)));
      // no gaps, so that whole blocks reach the update and arm commits of their own
      gap_permille = 0;
      phase_end = cycle + 2 * ((1 << BLOCK_LOG2_MIN) + UPDATE_LATENCY);
      while (cycle < phase_end) begin
        logic [31:0] data;
        longint to_result;
        // now and then a pulse in the update's arming cycle
        to_result = skew_model_query(QUERY_TO_RESULT);
        if (to_result > 0 && to_result < 40 && skew_random(2) == 1)
          boundary_cycle = cycle + to_result;
        reg_read(skew_random(2) == 1 ? ADDR_STATUS : ADDR_STATS + APB_ADDR_W'(skew_random(180) * 4),
                 data);
        wait_cycles(skew_random(30));
      end
      gap_permille = 3;
    end else begin
      random_host_action(adapt, policy);
    end
  end
  reg_write(ADDR_CTRL, 0);
  check(skew_model_query(QUERY_COMMITS) >= 200, "fewer than 200 commits");
  check(used_blocks_seen >= 5, $sformatf("only %0d used blocks", used_blocks_seen));
endtask

localparam longint PROGRESS_WORDS = 64'd1 << 22;

function automatic void progress_note(input longint done);
  int updates;
  int status;
  updates = skew_model_reg(ADDR_UPDATE_COUNT);
  status  = skew_model_reg(ADDR_STATUS);
  note($sformatf("%0d words on, %0d updates, STATUS 0x%04h", done + PROGRESS_WORDS, updates, status
       ));
endfunction

// band noise of the plant, applied at once and left on until turned off with an rms of 0
import "DPI-C" function void skew_plant_band_noise(
  input real low,
  input real high,
  input real rms_lsb
);

// The acceptance plant under the adaptation input that +input selects: the multitone (default) or
// band-limited Gaussian noise, either flat from 0.02 to 0.4 fs at -12 dBFS rms.
task automatic adaptation_plant();
  string input_name;
  real rms;
  if (!$value$plusargs("input=%s", input_name)) input_name = "multitone";
  rms = skew_plant_dbfs(-12.0) / $sqrt(2.0);
  case (input_name)
    "multitone": acceptance_plant(rms);
    "noise": begin
      acceptance_plant(0.0);
      skew_plant_clear_tones();
      skew_plant_band_noise(0.02, 0.4, rms);
      skew_plant_start();
    end
    default: fail({"unknown input ", input_name});
  endcase
  note({"adaptation input ", input_name});
endtask

// Shortened acceptance: by default 2^21 words instead of 2^26, in blocks of 2^12 words instead of
// the default 2^16; +words and +block_log2 change both. The spurs must still meet the limit. On
// band-limited noise the information a word carries about the bandwidth is fixed by the input, so
// its run keeps the default blocks and takes 2^24 words.
task automatic test_convergence();
  longint words;
  real level_off;
  real level_on;
  real worst_before;
  real worst_after;
  int block_log2;
  if (!$value$plusargs("words=%d", words)) words = 1 << 21;
  if (!$value$plusargs("block_log2=%d", block_log2)) block_log2 = BLOCK_LOG2_MIN;
  adaptation_plant();
  stream_on = 1'b1;
  reg_write(ADDR_BLOCK_LOG2, 32'(block_log2));
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_cycles(words);
  reg_write(ADDR_CTRL, 0);
  wait_model(QUERY_UPDATE_BUSY, 0, UPDATE_LATENCY + 16, "the update to end");
  wait_model(QUERY_ARMED, 0, 1000, "the last commit");
  progress_note(words - PROGRESS_WORDS);
  skew_plant_band_noise(0.0, 0.0, 0.0);
  worst_before = -200.0;
  worst_after  = -200.0;
  foreach (SPUR_FREQUENCIES[i]) begin
    measure_spurs(SPUR_FREQUENCIES[i], 1'b1, "", level_off);
    measure_spurs(SPUR_FREQUENCIES[i], 1'b0, "", level_on);
    note($sformatf(
         "sine at %.4f fs: worst spur %.1f dBc corrected, %.1f dBc with correction off",
         SPUR_FREQUENCIES[i],
         level_on,
         level_off
         ));
    if (level_off > worst_before) worst_before = level_off;
    if (level_on > worst_after) worst_after = level_on;
  end
  if (worst_after > SPUR_LIMIT_DBC)
    fail($sformatf(
         "worst spur %.1f dBc after %0d words, %.1f dBc with correction off, limit %.0f dBc",
         worst_after,
         words,
         worst_before,
         SPUR_LIMIT_DBC
         ));
endtask

// full acceptance: 2^26 words from the identity at the default settings, then captures
task automatic test_acceptance();
  longint words;
  string prefix;
  real level;
  real worst;
  if (!$value$plusargs("words=%d", words)) words = 64'd1 << 26;
  if (!$value$plusargs("capture=%s", prefix)) prefix = ".";
  adaptation_plant();
  stream_on = 1'b1;
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  for (longint done = 0; done < words; done += PROGRESS_WORDS) begin
    wait_cycles(words - done < PROGRESS_WORDS ? words - done : PROGRESS_WORDS);
    progress_note(done);
  end
  reg_write(ADDR_CTRL, 0);
  wait_model(QUERY_UPDATE_BUSY, 0, UPDATE_LATENCY + 16, "the update to end");
  wait_model(QUERY_ARMED, 0, 1000, "the last commit");
  skew_plant_band_noise(0.0, 0.0, 0.0);
  worst = -200.0;
  foreach (SPUR_FREQUENCIES[i]) begin
    measure_spurs(SPUR_FREQUENCIES[i], 1'b1, prefix, level);
    note($sformatf(
         "sine at %.4f fs, correction off: worst spur %.1f dBc", SPUR_FREQUENCIES[i], level));
    measure_spurs(SPUR_FREQUENCIES[i], 1'b0, prefix, level);
    note($sformatf("sine at %.4f fs, corrected: worst spur %.1f dBc", SPUR_FREQUENCIES[i], level));
    if (level > worst) worst = level;
  end
  note($sformatf("worst corrected spur %.1f dBc", worst));
endtask

task automatic run_test(input string name);
  case (name)
    "identity": test_identity();
    "params_host": test_params_host();
    "params_update": test_params_update();
    "commits_200": test_commits_200();
    "convergence": test_convergence();
    "acceptance": test_acceptance();
    "registers": test_registers();
    "hold_discarded": test_hold_discarded();
    "hold_clipping": test_hold_clipping();
    "hold_low_activity": test_hold_low_activity();
    "hold_locked": test_hold_locked();
    "hold_narrowband": test_hold_narrowband(1'b0);
    "hold_narrowband_adapted": test_hold_narrowband(1'b1);
    "hold_locked_pair": test_hold_locked_pair();
    "hold_high_band": test_hold_high_band();
    "bandwidth_mismatch": test_bandwidth_mismatch();
    "clamp_limits": test_clamp_limits();
    "commit_pending": test_commit_pending();
    "host_write_adapting": test_host_write_adapting();
    "bypass_mid_block": test_bypass_mid_block();
    "restart_mid_block": test_restart_mid_block();
    "block_sizes": test_block_sizes();
    "boundary": test_boundary();
    "resets": test_resets();
    "longest_block": test_longest_block();
    "hold_commit_meet": test_hold_commit_meet();
    "rail_blocks": test_rail_blocks();
    default: fail({"unknown test ", name});
  endcase
endtask
