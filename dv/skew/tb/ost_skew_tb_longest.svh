// A sine 0.3 dB over full scale at 0.4087 fs rides on an offset of -1024 LSB, so a third of the
// samples sit on the lower rail, where v v takes its largest value (2^22), and every slot sum grows
// towards -2^34. The lanes differ in skew alone, because unequal gains or bandwidths would give the
// clipped slots unequal means and LOCKED would hold the block. The reset clip levels flag the rail
// samples, and LIM_CLIP is raised above their share so that the update runs.
localparam int LONGEST_LOG2 = BLOCK_LOG2_MAX;
localparam real LONGEST_FREQUENCY = 0.4087;
localparam real LONGEST_OFFSET_LSB = -1024.0;
localparam logic [31:0] LONGEST_LIM_CLIP = 32'h6000;

// the lanes' one-pole response takes 0.4 dB off at this frequency
localparam real LONGEST_LEVEL_DB = 0.7;

// lowest top bits that show the block at full scale
localparam int LONGEST_LAG_BIT = LONGEST_LOG2 + 20;
localparam int LONGEST_SUM_BIT = LONGEST_LOG2 + 9;
localparam int LONGEST_SENS_BIT = LONGEST_LOG2 + 22;
localparam longint LONGEST_CLIPS = 64'd1 << (LONGEST_LOG2 + 2);

localparam logic [APB_ADDR_W-1:0] SET_WINDOWS[3] = '{ADDR_LIVE, ADDR_PENDING, ADDR_PREVIOUS};

function automatic string statistic_name(input int offset);
  if (offset < STATS_SUM) return $sformatf("r%0d(%0d)", offset / 'h80, (offset % 'h80) / 8);
  if (offset < STATS_PARITY) return $sformatf("S(%0d)", (offset - STATS_SUM) / 8);
  if (offset < STATS_SENS) return $sformatf("P(%0d)", (offset - STATS_PARITY) / 8);
  if (offset < STATS_CLIP) return $sformatf("Q_%0d", (offset - STATS_SENS) / 8);
  if (offset == STATS_CLIP) return "clip count";
  return "word count";
endfunction

// index of the highest set bit of the magnitude, -1 for zero
function automatic int top_bit(input longint value);
  longint size;
  size = value < 0 ? -value : value;
  for (int index = 63; index >= 0; index--) if (size[index]) return index;
  return -1;
endfunction

task automatic test_longest_block();
  longint results;
  longint commits;
  int code;
  logic [31:0] status;
  logic [31:0] data;
  logic [63:0] value;
  logic [63:0] expected;
  logic [APB_ADDR_W-1:0] base;
  logic [APB_ADDR_W-1:0] addr;
  int lag_bit;
  int sum_bit;
  int parity_bit;
  int sens_bit;
  bit sums_negative;
  longint clips;
  bit moved;

  // plant
  for (int slot = 0; slot < SLOTS; slot++)
    skew_plant_set_lane(slot, real'(skew_random(2001) - 1000) / 1000.0, 0.0, 0.0);
  skew_plant_noise(0.5);
  skew_plant_offset(LONGEST_OFFSET_LSB);
  skew_plant_clear_tones();
  skew_plant_add_tone(LONGEST_FREQUENCY, skew_plant_dbfs(LONGEST_LEVEL_DB), 0.3);
  skew_plant_start();
  source = SOURCE_PLANT;

  // one whole block from the first output word
  reg_write(ADDR_BLOCK_LOG2, LONGEST_LOG2);
  reg_write(ADDR_LIM_CLIP, LONGEST_LIM_CLIP);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  results = skew_model_query(QUERY_RESULTS);
  commits = skew_model_query(QUERY_COMMITS);
  stream_on = 1'b1;
  wait_model(QUERY_BLOCK_RUNNING, 1, 4 * LATENCY, "the primer");
  for (longint done = PROGRESS_WORDS; done < 64'd1 << LONGEST_LOG2; done += PROGRESS_WORDS) begin
    wait_cycles(PROGRESS_WORDS);
    note($sformatf("%0d words of the block", done));
  end
  wait_model(QUERY_RESULTS, results + 1, PROGRESS_WORDS + UPDATE_LATENCY + 64, "the block result");

  // result code
  code = skew_model_result_code(int'(results));
  if (code != CODE_UPDATED && code != CODE_NARROWBAND)
    fail($sformatf("the model does not use the block (%s)", code_name(code)));
  reg_read(ADDR_STATUS, status);
  if (last_code_of(status) != code)
    fail($sformatf(
         "STATUS.LAST_CODE %s, the model's result %s",
         code_name(last_code_of(status)),
         code_name(code)
         ));

  // statistics window
  lag_bit = 64;
  sum_bit = 64;
  parity_bit = -1;
  sens_bit = -1;
  sums_negative = 1'b1;
  clips = 0;
  for (int offset = 0; offset <= STATS_WORDS; offset += 8) begin
    addr = ADDR_STATS + APB_ADDR_W'(offset);
    read_statistic(offset, value);
    expected = {32'(skew_model_reg(addr + 4)), 32'(skew_model_reg(addr))};
    if (value !== expected)
      fail($sformatf(
           "%s reads 0x%016h, the model's 0x%016h", statistic_name(offset), value, expected));
    if (offset < 'h80 && offset / 8 < SLOTS && top_bit(value) < lag_bit) lag_bit = top_bit(value);
    if (offset >= STATS_SUM && offset < STATS_PARITY && (offset - STATS_SUM) / 8 < SLOTS) begin
      if (top_bit(value) < sum_bit) sum_bit = top_bit(value);
      if (!value[63]) sums_negative = 1'b0;
    end
    if (offset >= STATS_PARITY && offset < STATS_SENS && top_bit(value) > parity_bit)
      parity_bit = top_bit(value);
    if (offset >= STATS_SENS && offset < STATS_CLIP && top_bit(value) > sens_bit)
      sens_bit = top_bit(value);
    if (offset == STATS_CLIP) clips = longint'(value);
    if (offset == STATS_WORDS && value !== (64'd1 << LONGEST_LOG2))
      fail($sformatf("word count %0d for a block of 2^%0d", value, LONGEST_LOG2));
  end
  note($sformatf(
       "%s; top bits: r_0 %0d or more, S %0d or more, P %0d, Q_k %0d; clip count %0d",
       code_name(code),
       lag_bit,
       sum_bit,
       parity_bit,
       sens_bit,
       clips
       ));

  // full scale reached
  if (lag_bit < LONGEST_LAG_BIT)
    fail($sformatf("a lag-0 sum below 2^%0d: top bit %0d", LONGEST_LAG_BIT, lag_bit));
  if (!sums_negative || sum_bit < LONGEST_SUM_BIT)
    fail($sformatf("a slot sum above -2^%0d: top bit %0d", LONGEST_SUM_BIT, sum_bit));
  if (sens_bit < LONGEST_SENS_BIT)
    fail($sformatf("every sensitivity sum below 2^%0d: top bit %0d", LONGEST_SENS_BIT, sens_bit));
  if (clips < LONGEST_CLIPS) fail($sformatf("clip count %0d below %0d", clips, LONGEST_CLIPS));

  // the new set is committed at once, then every set against the model
  wait_model(QUERY_COMMITS, commits + 1, 1000, "the commit of the update");
  moved = 1'b0;
  foreach (SET_WINDOWS[window]) begin
    base = SET_WINDOWS[window];
    for (int kind = 0; kind < PARAM_KINDS; kind++)
      for (int slot = 0; slot < SLOTS; slot++) begin
        addr = window_address(base, kind, slot);
        reg_read(addr, data);
        if (data !== 32'(skew_model_reg(addr)))
          fail($sformatf(
               "window 0x%03h kind %0d slot %0d reads 0x%08h, the model's 0x%08h",
               base,
               kind,
               slot,
               data,
               skew_model_reg(addr)
               ));
        if (base == ADDR_LIVE && data != 0) moved = 1'b1;
      end
  end
  check(moved, "the update left the live set at the identity");
endtask
