localparam real BANDWIDTH_ERROR = 0.03;
localparam real BANDWIDTH_GAIN_DB = 10.0;

function automatic real magnitude(input real value);
  return value < 0.0 ? -value : value;
endfunction

// Bandwidth errors alone, alternating over the slots, adapted for 2^22 words of 2^16-word blocks.
// Shorter blocks leave single bandwidth estimates too noisy for the per-slot check.
localparam int BANDWIDTH_BLOCK_LOG2 = 16;
localparam int BANDWIDTH_WORDS_LOG2 = 22;

task automatic test_bandwidth_mismatch();
  param_set_t live;
  real level_off;
  real level_on;
  real worst_before;
  real worst_after;
  real target;
  real error;
  real projection;
  real pattern;
  pattern = BANDWIDTH_ERROR * real'(1 << 17);
  for (int slot = 0; slot < SLOTS; slot++)
    skew_plant_set_lane(slot, 0.0, slot % 2 == 0 ? BANDWIDTH_ERROR : -BANDWIDTH_ERROR, 0.0);
  // The bandwidth steps on the acquisition gain without regularization (REGULAR cleared by this
  // write), because the case checks where the bandwidth settles on the multitone, not how fast the
  // reset gains take it there.
  reg_write(ADDR_LIM_NARROW, LIM_NARROW_MULTITONE);
  reg_write(ADDR_LOOP_GAIN, 32'h0080_0280);
  skew_plant_noise(0.5);
  skew_plant_clear_tones();
  skew_plant_add_multitone(0.02, 0.4, skew_plant_dbfs(-12.0), 48);
  skew_plant_start();
  source = SOURCE_PLANT;
  stream_on = 1'b1;
  reg_write(ADDR_BLOCK_LOG2, BANDWIDTH_BLOCK_LOG2);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_cycles(64'd1 << BANDWIDTH_WORDS_LOG2);
  reg_write(ADDR_CTRL, 0);
  wait_model(QUERY_UPDATE_BUSY, 0, UPDATE_LATENCY + 16, "the update to end");
  wait_model(QUERY_ARMED, 0, 1000, "the last commit");
  progress_note((64'd1 << BANDWIDTH_WORDS_LOG2) - PROGRESS_WORDS);

  read_set(ADDR_LIVE, live);
  projection = 0.0;
  for (int slot = 0; slot < SLOTS; slot++) begin
    target = -skew_plant_bandwidth_fraction(slot) * real'(1 << 17);
    error  = real'(live[PARAM_BW][slot]) - target;
    projection += real'(live[PARAM_BW][slot]) * (target < 0.0 ? -1.0 : 1.0) / real'(SLOTS);
    note($sformatf(
         "slot %0d: bandwidth %0d LSB for %.0f LSB, gain %0d, delay %0d",
         slot,
         live[PARAM_BW][slot],
         target,
         live[PARAM_GAIN][slot],
         live[PARAM_DELAY][slot]
         ));
    if (magnitude(error) >= magnitude(target))
      fail($sformatf(
           "slot %0d: bandwidth %0d LSB no nearer to %.0f than the identity",
           slot,
           live[PARAM_BW][slot],
           target
           ));
  end

  // the alternating pattern of the bandwidths, against its size in the plant
  note($sformatf("alternating bandwidth pattern %.0f LSB for %.0f", projection, pattern));
  if (magnitude(projection - pattern) > 0.25 * pattern)
    fail($sformatf("alternating bandwidth pattern %.0f LSB, more than 25%% off", projection));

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
  if (worst_after > worst_before - BANDWIDTH_GAIN_DB)
    fail($sformatf(
         "worst spur %.1f dBc, %.1f dBc with correction off, less than %.0f dB better",
         worst_after,
         worst_before,
         BANDWIDTH_GAIN_DB
         ));
endtask

localparam int CLAMP_GAIN_SMALL = 40;
localparam int CLAMP_DELAY_SMALL = 60;
localparam int CLAMP_BW_SMALL = 100;
localparam int STATUS_CLAMPED = 4;
localparam int CLAMP_BLOCK_LOG2 = 16;

function automatic int clamp_of(input int kind);
  case (kind)
    PARAM_GAIN: return CLAMP_GAIN_SMALL;
    PARAM_DELAY: return CLAMP_DELAY_SMALL;
    default: return CLAMP_BW_SMALL;
  endcase
endfunction

// Updates with small clamps on the acceptance plant, whose mismatches are far beyond them. Blocks
// of 2^16 words, because at 2^12 the bandwidth estimate is noisy enough to trip the residual test
// of LOCKED on most blocks.
task automatic test_clamp_limits();
  param_set_t live;
  longint results;
  int at_limit[PARAM_KINDS];
  int used;
  logic [31:0] status;
  reg_write(ADDR_CLAMP_GAIN, CLAMP_GAIN_SMALL);
  reg_write(ADDR_CLAMP_DELAY, CLAMP_DELAY_SMALL);
  reg_write(ADDR_CLAMP_BW, CLAMP_BW_SMALL);
  reg_write(ADDR_IRQ_ENABLE, 32'h1 << IRQ_CLAMP);
  reg_write(ADDR_LIM_NARROW, LIM_NARROW_MULTITONE);
  acceptance_plant(skew_plant_dbfs(-12.0));
  stream_on = 1'b1;
  reg_write(ADDR_BLOCK_LOG2, CLAMP_BLOCK_LOG2);
  reg_write(ADDR_CTRL, CTRL_ADAPT);

  // every live value within its clamp after each result
  used = 0;
  for (int kind = 0; kind < PARAM_KINDS; kind++) at_limit[kind] = 0;
  for (int block = 0; block < 6; block++) begin
    results = skew_model_query(QUERY_RESULTS);
    wait_result(results, 4 * ((1 << CLAMP_BLOCK_LOG2) + UPDATE_LATENCY));
    if (skew_model_result_code(int'(results)) inside {CODE_UPDATED, CODE_NARROWBAND}) used++;
    wait_model(QUERY_ARMED, 0, 2000, "the commit of the update");
    read_set(ADDR_LIVE, live);
    note($sformatf(
         "%s: slot 0 gain %0d, delay %0d, bandwidth %0d",
         code_name(
             skew_model_result_code(int'(results))
         ),
         live[PARAM_GAIN][0],
         live[PARAM_DELAY][0],
         live[PARAM_BW][0]
         ));
    for (int kind = 0; kind < PARAM_KINDS; kind++)
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (live[kind][slot] > clamp_of(kind) || live[kind][slot] < -clamp_of(kind))
        fail($sformatf(
             "kind %0d slot %0d is %0d, clamp %0d", kind, slot, live[kind][slot], clamp_of(kind)));
      if (live[kind][slot] == clamp_of(kind) || live[kind][slot] == -clamp_of(kind))
        at_limit[kind]++;
    end
  end
  reg_write(ADDR_CTRL, 0);
  wait_model(QUERY_UPDATE_BUSY, 0, UPDATE_LATENCY + 16, "the update to end");
  wait_model(QUERY_ARMED, 0, 1000, "the last commit");
  note($sformatf(
       "%0d used blocks, parameters at their limit: gain %0d, delay %0d, bandwidth %0d",
       used,
       at_limit[PARAM_GAIN],
       at_limit[PARAM_DELAY],
       at_limit[PARAM_BW]
       ));
  check(used > 0, "no used block");
  for (int kind = 0; kind < PARAM_KINDS; kind++)
    check(at_limit[kind] > 0, $sformatf("no parameter of kind %0d reached its clamp", kind));
  reg_expect(ADDR_STATUS, 32'h1 << STATUS_CLAMPED, 32'h1 << STATUS_CLAMPED, "CLAMPED after clamps");
  reg_expect(ADDR_IRQ_STATUS, 32'h1 << IRQ_CLAMP, 32'h1 << IRQ_CLAMP, "CLAMP event");
  check(irq === 1'b1, "irq low with CLAMP pending and enabled");

  // CLAMPED stays set through updates that clamp nothing, and the cleared event stays clear
  reg_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_CLAMP);
  reg_write(ADDR_CLAMP_GAIN, 16'h7FFF);
  reg_write(ADDR_CLAMP_DELAY, 16'h7FFF);
  reg_write(ADDR_CLAMP_BW, 16'h7FFF);
  skew_plant_random_lanes(0.0, 0.0, 0.0);
  skew_plant_start();
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  for (int block = 0; block < 4; block++) begin
    results = skew_model_query(QUERY_RESULTS);
    wait_result(results, 4 * ((1 << CLAMP_BLOCK_LOG2) + UPDATE_LATENCY));
  end
  reg_write(ADDR_CTRL, 0);
  wait_model(QUERY_UPDATE_BUSY, 0, UPDATE_LATENCY + 16, "the update to end");
  wait_model(QUERY_ARMED, 0, 1000, "the last commit");
  check(skew_model_reg(ADDR_UPDATE_COUNT) > used, "no used block with the clamps open");
  reg_read(ADDR_STATUS, status);
  check(status[STATUS_CLAMPED] === 1'b1, "CLAMPED not sticky");
  reg_expect(ADDR_IRQ_STATUS, 32'h1 << IRQ_CLAMP, 0, "CLAMP event after unclamped updates");
  check(irq === 1'b0, "irq high with no CLAMP event");

  reset_pulse(2);
  reg_expect(ADDR_STATUS, 32'h1 << STATUS_CLAMPED, 0, "CLAMPED after rst_n");
endtask
