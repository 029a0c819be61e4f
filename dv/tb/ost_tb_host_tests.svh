// a random permutation of the sub-ADCs, four bits a slot
task automatic random_order(output logic [31:0] pending[2]);
  int lanes[$];
  int pick;
  pending[0] = '0;
  pending[1] = '0;
  for (int lane = 0; lane < LANES; lane++) lanes.push_back(lane);
  for (int slot = 0; slot < LANES; slot++) begin
    pick = setup_draw(lanes.size());
    pending[slot/8][4*(slot%8)+:4] = 4'(lanes[pick]);
    lanes.delete(pick);
  end
endtask

// Arms a host commit or revert at a commit mode of commits_200 and waits for its marked word.
task automatic host_commit_at(input int kind, input int lane, input int mode, input string name);
  int commits;
  apply_commit_mode(mode);
  reg_write(REG_IRQ_STATUS, '1);
  commits = model_commits();
  host_command(kind, lane);
  if (model_command_result() != 0) fail($sformatf("%s: refused by the model", name));
  else await_commit(commits, AWAIT_POLLS, $sformatf("%s, %s", name, mode_name(mode)));
  quiet_traffic();
endtask

// Identity tables at the size under test, then factory loads committed at every mode, reverts to
// the previous generation and back, and a new sub-ADC order. Runs at LANES = 4, CODE_W = 6 too.
task automatic test_identity_commits();
  logic [31:0] pending[2];
  logic [31:0] order_mask;
  longint command_cycle;
  int stride;
  int lane;
  int spare;
  plant_raw_codes(20_000);
  valid_percent = 95;
  stride = TABLE_WORDS > 256 ? 16 : 1;
  order_mask = LANES >= 8 ? '1 : (32'd1 << (4 * LANES)) - 1;

  // sizes and reset state
  wait_cycles(2);
  reg_check(REG_PARAMS, {2'd0, 6'(BIN_W), 8'(LANES + 1), 8'(CODE_W), 8'(LANES)}, '1, "PARAMS");
  reg_check(REG_STATUS, {1'b0, 1'b1, 9'd0, 5'(LANES), 1'b0, 3'(SPARE_FREE), 12'd0}, 32'h401F_7000,
            "STATUS in the sweep");
  wait_init_done();
  if (first_output_cycle != SWEEP_CYCLES + OUTPUT_LATENCY)
    fail($sformatf(
         "first output in init cycle %0d, expected %0d",
         first_output_cycle,
         SWEEP_CYCLES + OUTPUT_LATENCY
         ));
  check_map();
  for (int table_index = 0; table_index <= int'(LANES); table_index++)
    check_table(table_index, stride);

  // live tables refuse writes, and so does a spare nobody claimed with a partial strobe
  reg_write(REG_TABLE_SEL, model_map(setup_draw(LANES)));
  reg_write_strobe(TABLE_WINDOW + 16'(4 * setup_draw(TABLE_WORDS)), 32'h1234_5678, 4'hF, 1'b1);
  reg_write(REG_TABLE_SEL, model_spare());
  reg_write_strobe(TABLE_WINDOW + 16'(4 * setup_draw(TABLE_WORDS)), 32'h1234_5678, 4'h7, 1'b1);
  reg_check(REG_STATUS, {17'd0, 3'(SPARE_FREE), 12'd0}, 32'h0000_7000,
            "STATUS after refused writes");

  // factory loads at every commit mode, each followed by a revert and a revert of the revert
  for (int mode = 0; mode < MODES; mode++) begin
    lane = setup_draw(LANES);
    host_command(KIND_CLAIM, 0);
    spare = model_spare();
    load_spare(TABLE_WORDS);
    check_table(spare, stride);
    host_commit_at(KIND_COMMIT, lane, mode, "factory load");
    check_table(model_map(lane), stride);
    host_commit_at(KIND_REVERT, 0, setup_draw(MODES), "revert");
    if (model_map(lane) == spare) fail("revert left the factory table in place");
    host_commit_at(KIND_REVERT, 0, setup_draw(MODES), "revert of the revert");
    if (model_map(lane) != spare) fail("second revert did not bring the factory table back");
    check_table(model_map(lane), stride);
  end

  // a partial load over a retired table, committed to another sub-ADC
  lane = setup_draw(LANES);
  load_spare(1 + setup_draw(8));
  host_commit_at(KIND_COMMIT, lane, setup_draw(MODES), "partial load");

  // a new order in mid-traffic
  random_order(pending);
  reg_write(REG_ORDER_PENDING0, pending[0]);
  reg_write(REG_ORDER_PENDING1, pending[1]);
  reg_write(REG_CMD, 1 << CMD_ORDER_APPLY);
  command_cycle = last_access_cycle + 1;
  if (model_order_apply(int'(pending[0]), int'(pending[1]), command_cycle) == 0)
    fail("model refused the permutation");
  reg_check(REG_CMD_STATUS, 0, 32'h10F, "CMD_STATUS after ORDER_APPLY");
  reg_check(REG_ORDER_ACTIVE0, pending[0], order_mask, "ORDER_ACTIVE0");
  if (LANES > 8) reg_check(REG_ORDER_ACTIVE1, pending[1], '1, "ORDER_ACTIVE1");
  wait_cycles(200);
  host_commit_at(KIND_REVERT, 0, setup_draw(MODES), "revert under the new order");
  check_map();
  for (int table_index = 0; table_index <= int'(LANES); table_index++)
    check_table(table_index, stride);
  wait_cycles(200);
endtask

// calibration phases at which reset_phases places its resets
localparam int PHASE_CLEAR = 0;
localparam int PHASE_ACCUMULATE = 1;
localparam int PHASE_STATS = 2;
localparam int PHASE_CLAIM = 3;
localparam int PHASE_SOLVE = 4;
localparam int PHASE_WAIT_IMMEDIATE = 5;
localparam int PHASE_WAIT_BOUNDARY = 6;
localparam int PHASE_SELECTION = 7;
localparam int PHASE_RECORD_LOG2 = 14;

// the access made in the first cycle after a reset
localparam int FIRST_REGISTER = 0;
localparam int FIRST_TABLE = 1;
localparam int FIRST_HIST = 2;
localparam int FIRST_COMMAND = 3;
localparam int FIRST_TABLE_WRITE = 4;
localparam int FIRST_KINDS = 5;

// cycles from a record's last word into STATS and SOLVE, and the cycles around the claim
longint stats_offset;
longint solve_offset;
longint claim_before;
longint claim_after;
bit claim_seen;
int first_kind_counts[FIRST_KINDS];

function automatic string phase_name(input int phase);
  case (phase)
    PHASE_CLEAR: return "CLEAR";
    PHASE_ACCUMULATE: return "ACCUMULATE";
    PHASE_STATS: return "STATS";
    PHASE_CLAIM: return "CLAIM";
    PHASE_SOLVE: return "SOLVE";
    PHASE_WAIT_IMMEDIATE: return "WAIT_COMMIT, immediate";
    PHASE_WAIT_BOUNDARY: return "WAIT_COMMIT, boundary";
    default: return "selection";
  endcase
endfunction

function automatic string first_name(input int kind);
  case (kind)
    FIRST_REGISTER: return "register read";
    FIRST_TABLE: return "table read";
    FIRST_HIST: return "histogram read";
    FIRST_COMMAND: return "command";
    default: return "table write";
  endcase
endfunction

// A near-identity factory table committed to a sub-ADC other than lane, so that the spare is
// PREVIOUS with a known content when the calibration starts.
task automatic spare_to_previous(input int lane);
  int commits;
  quiet_traffic();
  if (model_spare_state() == int'(SPARE_READY)) host_command(KIND_DISCARD, 0);
  host_command(KIND_CLAIM, 0);
  host_load(1'b1, 1'b0);
  set_policy(0, 0);
  commits = model_commits();
  host_command(KIND_COMMIT, (lane + 1 + setup_draw(LANES - 1)) % LANES);
  await_commit(commits, 40, "factory load ahead of the calibration");
  if (model_spare_state() != int'(SPARE_PREVIOUS)) fail("spare not PREVIOUS after the load");
endtask

// waits until the record's last word is taken and returns its cycle
task automatic await_record_end(input longint record_index, output longint last_cycle);
  longint last_word;
  last_word = record_index + (longint'(1) << PHASE_RECORD_LOG2) - 1;
  while (model_word_count() <= last_word) @(posedge clk);
  last_cycle = model_word_cycle(last_word);
endtask

// STATUS read back to back from the end of a record to WAIT_COMMIT, giving the phase offsets
task automatic profile_phases(input longint last_cycle);
  logic [31:0] status;
  bit error;
  longint sample;
  longint stats_first;
  longint build_first;
  longint wait_first;
  stats_first  = -1;
  build_first  = -1;
  wait_first   = -1;
  claim_before = -1;
  @(posedge clk);
  do begin
    apb_transfer(1'b0, REG_STATUS, '0, 4'h0, 1'b1, status, error);
    sample = last_access_cycle - 1 - last_cycle;
    if (status[3:0] == SEQ_STATS && stats_first < 0) stats_first = sample;
    if (status[14:12] != SPARE_BUILD && build_first < 0) claim_before = sample;
    if (status[14:12] == SPARE_BUILD && build_first < 0) build_first = sample;
    if (status[3:0] == SEQ_WAIT_COMMIT) wait_first = sample;
  end while (wait_first < 0 && sample < 40_000 && status[STATUS_BUSY]);
  if (stats_first < 0 || build_first < 0 || wait_first < 0) begin
    fail($sformatf(
         "phases not seen: STATS %0d, spare BUILD %0d, WAIT_COMMIT %0d",
         stats_first,
         build_first,
         wait_first
         ));
    stats_first = 4;
    build_first = 3000;
    wait_first  = 6000;
  end
  stats_offset = stats_first + (build_first - stats_first) / 2;
  solve_offset = build_first + (wait_first - build_first) / 2;
  claim_after  = build_first;
  note($sformatf(
       "from the record's last word: STATS at %0d, claim after %0d by %0d, WAIT_COMMIT at %0d",
       stats_first,
       claim_before,
       build_first,
       wait_first
       ));
endtask

// an APB transfer whose command cycle, for a write, or setup phase plus 2, for a read, is target
task automatic transfer_at(input longint target, input bit write, input logic [15:0] address,
                           input logic [31:0] data, output logic [31:0] read_data,
                           output bit error);
  if (cycle + 3 > target) fail($sformatf("cycle %0d already passed", target));
  do @(posedge clk); while (cycle + 3 < target);
  apb_transfer(write, address, data, 4'hF, 1'b1, read_data, error);
  if (last_access_cycle + 1 != target)
    fail($sformatf("transfer completed in cycle %0d, meant for %0d", last_access_cycle, target - 1
         ));
endtask

// The access made in the first cycle after a calibration reset whose command cycle was the last
// one. Its expected outcome comes from the model, or from the record for histogram reads.
task automatic first_access_after_cal_reset(input int kind, input int phase, input int table_index,
                                            input int word, input int bin,
                                            output logic [31:0] hist_value);
  logic [31:0] data;
  logic [31:0] value;
  bit error;
  longint command_cycle;
  int expected;
  hist_value = 'x;
  case (kind)
    FIRST_REGISTER: begin
      apb_transfer(1'b0, REG_LFSR_SEED, '0, 4'h0, 1'b1, data, error);
      if (error || last_waits != 0)
        fail($sformatf("LFSR_SEED read after the reset: %0d waits, pslverr %0d", last_waits, error
             ));
      reg_check(REG_STATUS, 32'h0, 32'h8000_000F, "STATUS after the calibration reset");
    end
    FIRST_TABLE: begin
      apb_transfer(1'b0, TABLE_WINDOW + 16'(4 * word), '0, 4'h0, 1'b1, data, error);
      if (error || data !== 32'(model_table_word(table_index, word)))
        fail($sformatf(
             "table %0d word %0d after the reset: 0x%08h, pslverr %0d, expected 0x%08h",
             table_index,
             word,
             data,
             error,
             model_table_word(
                 table_index, word
             )
             ));
    end
    FIRST_HIST: begin
      apb_transfer(1'b0, HIST_WINDOW + 16'(4 * bin), '0, 4'h0, 1'b1, data, error);
      if (error) fail("histogram read after the reset gave pslverr");
      if (phase > PHASE_ACCUMULATE && last_waits > HIST_READ_BOUND)
        fail($sformatf("histogram read after the reset took %0d wait states", last_waits));
      if (phase == PHASE_CLEAR && data !== 32'd0)
        fail($sformatf("histogram bin %0d read %0d across the clear", bin, data));
      if (phase > PHASE_ACCUMULATE && data !== 32'(model_hist_bin(0, bin)))
        fail($sformatf(
             "target bin %0d after the reset: %0d, expected %0d", bin, data, model_hist_bin(0, bin)
             ));
      hist_value = data;
    end
    FIRST_COMMAND: begin
      apb_transfer(1'b1, REG_CMD, 1 << CMD_RELEASE, 4'hF, 1'b1, data, error);
      command_cycle = last_access_cycle + 1;
      model_schedule_command(KIND_RELEASE, 0, commit_policy, boundary_timeout, command_cycle);
      if (error || last_waits != 0) fail("command after the reset: wait states or pslverr");
      reg_read(REG_CMD_STATUS, value);
      expected = model_command_result();
      if (int'(value[3:0]) != expected)
        fail($sformatf("RELEASE after the reset: CMD_STATUS 0x%03h, expected %0d", value, expected
             ));
    end
    default: begin
      value = {16'(32 * word + 16), 16'(32 * word)};
      apb_transfer(1'b1, TABLE_WINDOW + 16'(4 * word), value, 4'hF, 1'b1, data, error);
      @(negedge clk);
      expected = model_host_write(table_index, word, int'(value));
      if (error != (expected == 0))
        fail($sformatf(
             "spare write after the reset: pslverr %0d, the model %s it",
             error,
             expected != 0 ? "takes" : "refuses"
             ));
    end
  endcase
endtask

// The access made in the first cycle after rst_n, with its access phase in init cycle 0 (early)
// or its setup phase there. Registers and commands complete at once, windows after the sweep.
task automatic first_access_after_block_reset(input int kind, input bit early, input int word,
                                              input int bin);
  logic [15:0] address;
  logic [31:0] data;
  logic [31:0] value;
  bit write;
  bit error;
  int waits;
  longint done;
  case (kind)
    FIRST_REGISTER: address = REG_GENERATION;
    FIRST_TABLE: address = TABLE_WINDOW + 16'(4 * word);
    FIRST_HIST: address = HIST_WINDOW + 16'(4 * bin);
    FIRST_COMMAND: address = REG_CMD;
    default: address = TABLE_WINDOW + 16'(4 * word);
  endcase
  write = kind == FIRST_COMMAND || kind == FIRST_TABLE_WRITE;
  value = kind == FIRST_COMMAND ? 32'(1 << CMD_CLAIM) : 32'hDEAD_BEEF;
  if (early) begin
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > APB_WAIT_LIMIT) begin
        fail("APB access from init cycle 0 never completed");
        break;
      end
    end
    data = prdata;
    error = pslverr;
    last_access_cycle = cycle;
    last_waits = waits;
    transfers_ended <= transfers_started;
    penable <= 1'b0;
  end else begin
    apb_transfer(write, address, value, 4'hF, 1'b1, data, error);
  end
  done = last_access_cycle - init_zero;
  case (kind)
    FIRST_REGISTER: begin
      if (last_waits != 0 || error || data !== 32'd0)
        fail($sformatf(
             "GENERATION after rst_n: 0x%08h, %0d waits, pslverr %0d", data, last_waits, error));
    end
    FIRST_TABLE: begin
      if (error || data !== {16'(32 * word + 16), 16'(32 * word)})
        fail($sformatf("table 0 word %0d after rst_n: 0x%08h, pslverr %0d", word, data, error));
      if (done < SWEEP_CYCLES || done > SWEEP_CYCLES + longint'(TABLE_READ_BOUND))
        fail($sformatf("table read from init cycle 0 completed in init cycle %0d", done));
    end
    FIRST_HIST: begin
      if (error || data !== 32'd0)
        fail($sformatf("histogram bin %0d after rst_n: %0d, pslverr %0d", bin, data, error));
      if (done < SWEEP_CYCLES || done > SWEEP_CYCLES + longint'(HIST_READ_BOUND))
        fail($sformatf("histogram read from init cycle 0 completed in init cycle %0d", done));
    end
    FIRST_COMMAND: begin
      if (last_waits != 0 || error)
        fail($sformatf(
             "command from init cycle %0d: %0d wait states, pslverr %0d",
             early ? 0 : 1,
             last_waits,
             error
             ));
      reg_check(REG_CMD_STATUS, 32'h102, 32'h10F, "CMD_STATUS after CLAIM in the sweep");
    end
    default: begin
      if (!error) fail("write to live table 0 after rst_n without pslverr");
      if (done < SWEEP_CYCLES) fail($sformatf("table write completed in init cycle %0d", done));
    end
  endcase
endtask

// rst_n low from the next cycle, then an access with its setup phase in the last cycle of rst_n
// (early) or in init cycle 0, and the reset state checked after the sweep
task automatic block_reset_access(input int cycles, input int kind, input bit early, input int word,
                                  input int bin, input string name);
  note($sformatf("%s: rst_n low for %0d cycles from cycle %0d", name, cycles, cycle + 1));
  rst_n <= 1'b0;
  repeat (cycles - 1) @(posedge clk);
  if (early) begin
    transfers_started <= transfers_started + 1;
    penable <= 1'b0;
    pwrite <= kind == FIRST_COMMAND || kind == FIRST_TABLE_WRITE;
    paddr <= kind == FIRST_REGISTER ? REG_GENERATION : kind == FIRST_HIST ?
        HIST_WINDOW + 16'(4 * bin) : kind == FIRST_COMMAND ? REG_CMD : TABLE_WINDOW + 16'(4 * word);
    pwdata <= kind == FIRST_COMMAND ? 32'(1 << CMD_CLAIM) : 32'hDEAD_BEEF;
    pstrb <= 4'hF;
  end
  @(posedge clk);
  release_block_reset();
  valid_percent = 100;
  first_access_after_block_reset(kind, early, word, bin);
  first_kind_counts[kind]++;
  note($sformatf(
       "%s: access phase from init cycle %0d, completed in init cycle %0d",
       name,
       early ? 0 : 1,
       last_access_cycle - init_zero
       ));
  wait_init_done();
  wait_cycles(20);
  if (first_output_cycle != SWEEP_CYCLES + OUTPUT_LATENCY)
    fail($sformatf("%s: first output in init cycle %0d", name, first_output_cycle));
  reg_check(REG_STATUS, 32'(LANES) << 16, 32'hD01F_7FFF, "STATUS after rst_n");
  reg_check(REG_COMMIT_INDEX_LO, 0, '1, "COMMIT_INDEX after rst_n");
  reg_check(REG_ACCEPTED_LO, 0, '1, "ACCEPTED after rst_n");
  reg_check(REG_IRQ_STATUS, kind == FIRST_COMMAND ? 32'h10 : 32'h0, '1, "IRQ_STATUS after rst_n");
  check_map();
  check_table(setup_draw(LANES + 1), 16);
  check_hist_bins(0, bin, bin + 1);
  check_hist_bins(1, bin, bin + 1);
endtask

// One calibration with a reset in the given phase (offset moves it within the phase, or from the
// commit word for PHASE_SELECTION), then the given access in the first cycle after it. The reset
// is rst_n for 2 to 4 cycles (block) or the calibration reset.
task automatic reset_case(input bit block, input int phase, input longint offset, input int kind);
  int lane;
  int lfsr_seed;
  int result;
  int commits;
  int policy;
  int table_index;
  int word;
  int bin;
  bit early;
  longint record_index;
  longint last_cycle;
  longint target;
  longint word_cycle;
  logic [31:0] status;
  logic [31:0] data;
  logic [31:0] hist_value;
  bit error;
  bit survives;
  bit spare_known;
  int expected_result;
  string name;
  name = $sformatf(
      "%s in %s (%0d), then %s",
      block ? "rst_n" : "calibration reset",
      phase_name(
          phase
      ),
      offset,
      first_name(
          kind
      )
  );
  lane = setup_draw(LANES);
  spare_to_previous(lane);
  policy = phase == PHASE_WAIT_IMMEDIATE ? 0 : 1;
  set_policy(policy, 0);
  plant_uniform(1_000_000, 1_300_000);
  lfsr_seed = random_seed();
  commits = model_commits();
  table_index = kind == FIRST_TABLE_WRITE ? model_spare() : model_map(setup_draw(LANES));
  word = setup_draw(TABLE_WORDS);
  bin = 1000 + setup_draw(300);
  reg_write(REG_TABLE_SEL, table_index);
  reg_write(REG_HIST_SEL, 0);
  reg_write(REG_IRQ_STATUS, '1);
  result = -1;
  survives = 1'b0;
  spare_known = 1'b1;
  start_calibration(lane, PHASE_RECORD_LOG2, lfsr_seed, policy);

  // the reset cycle
  if (phase == PHASE_CLEAR) begin
    target = start_cycle + 40 + longint'(setup_draw(int'(CLEAR_CYCLES) - 80));
  end else begin
    poll_state(SEQ_ACCUMULATE, status);
    read_wide(REG_RECORD_INDEX_LO, record_index);
    if (phase == PHASE_ACCUMULATE) begin
      target = cycle + 8 + longint'(setup_draw(10_000));
    end else begin
      await_record_end(record_index, last_cycle);
      if (phase == PHASE_WAIT_IMMEDIATE) valid_percent = 0;
      result = model_calibrate(record_index, PHASE_RECORD_LOG2, lane, lfsr_seed, 1);
      if (result != int'(RESULT_OK))
        fail($sformatf("%s: the model refused the calibration with %0d", name, result));
      case (phase)
        PHASE_STATS: target = last_cycle + stats_offset + offset;
        PHASE_CLAIM: target = last_cycle + offset;
        PHASE_SOLVE: target = last_cycle + solve_offset + offset;
        default: begin
          poll_state(SEQ_WAIT_COMMIT, status);
          if (status[3:0] != SEQ_WAIT_COMMIT) fail($sformatf("%s: WAIT_COMMIT not seen", name));
          model_arm_build(lane, policy);
          target = cycle + 12 + longint'(setup_draw(200));
          if (phase == PHASE_SELECTION) begin
            word_cycle = target;
            target = word_cycle + offset;
            forced_inputs[word_cycle] = 2'(INPUTS_WORD_PULSE);
            survives = !block && offset >= 1;
          end
        end
      endcase
    end
  end

  if (block) begin
    early = setup_draw(2) != 0 && kind inside {FIRST_TABLE, FIRST_HIST, FIRST_TABLE_WRITE};
    if (cycle + 1 > target) fail($sformatf("%s: cycle %0d already passed", name, target));
    do @(posedge clk); while (cycle + 1 < target);
    block_reset_access(2 + setup_draw(3), kind, early, word, bin, name);
    return;
  end

  transfer_at(target, 1'b1, REG_CTRL, (1 << CTRL_CAL_RESET) | (policy << CTRL_COMMIT_POLICY), data,
              error);
  if (error) fail($sformatf("%s: CAL_RESET write gave pslverr", name));

  // the model's spare, once it has seen the cycle before the reset
  @(negedge clk);
  if (phase == PHASE_SOLVE) begin
    model_build_claim();
    spare_known = 1'b0;
  end
  if (!survives) model_calibration_reset();
  first_access_after_cal_reset(kind, phase, table_index, word, bin, hist_value);
  first_kind_counts[kind]++;

  // a claim met by the reset is either not made or undone
  if (phase == PHASE_CLAIM) begin
    reg_read(REG_STATUS, status);
    if (status[14:12] == SPARE_FREE && model_spare_state() == int'(SPARE_PREVIOUS)) begin
      note($sformatf("%s: the claim came first", name));
      model_build_claim();
      model_calibration_reset();
      spare_known = 1'b0;
      claim_seen  = 1'b1;
    end else if (int'(status[14:12]) != model_spare_state()) begin
      fail($sformatf("%s: SPARE_STATE %0d, expected %0d", name, status[14:12], model_spare_state()
           ));
    end else if (status[14:12] == SPARE_PREVIOUS && claim_seen) begin
      fail($sformatf(
           "%s: the spare kept its state, but a reset one cycle earlier came after the claim", name
           ));
    end
  end

  // outcome
  valid_percent   = 100;
  expected_result = survives ? int'(RESULT_OK) : int'(RESULT_RESET_ABORT);
  wait_idle(status);
  wait_cycles(4 * int'(OUTPUT_LATENCY));
  if (int'(status[11:8]) != expected_result)
    fail($sformatf("%s: STATUS.RESULT %0d, expected %0d", name, status[11:8], expected_result));
  if (status[STATUS_ARMED]) fail($sformatf("%s: a commit is still armed", name));
  reg_read(REG_IRQ_STATUS, data);
  if (!survives && (data[5] || !data[1] || data[0]))
    fail($sformatf("%s: IRQ_STATUS 0x%02h, expected CAL_REFUSED without ROUND_DONE", name, data));
  if (survives && !data[0]) fail($sformatf("%s: IRQ_STATUS 0x%02h without CAL_DONE", name, data));
  if (survives) await_commit(commits, 40, name);
  else if (model_commits() != commits) fail($sformatf("%s: a commit reached the output", name));
  check_map();
  if (phase == PHASE_SOLVE) begin
    // a reset during a table build leaves every live table as it was, bit for bit
    for (int other = 0; other < int'(LANES); other++) check_table(model_map(other), 1);
  end else begin
    check_table(model_map(lane), 8);
  end
  if (spare_known && model_spare_state() != int'(SPARE_FREE)) check_table(model_spare(), 8);

  // the histograms are frozen, and cleared when the clear had started
  if (kind == FIRST_HIST && phase == PHASE_ACCUMULATE) begin
    reg_check(HIST_WINDOW + 16'(4 * bin), hist_value, '1, "histogram bin after the reset");
  end else if (phase == PHASE_CLEAR) begin
    reg_check(HIST_WINDOW + 16'(4 * bin), 0, '1, "histogram bin after a reset clear");
    reg_check(REG_ACCEPTED_LO, 0, '1, "ACCEPTED after a reset in the clear");
  end else if (phase > PHASE_ACCUMULATE) begin
    check_hist_bins(0, bin, bin + 3);
    check_hist_bins(1, bin, bin + 3);
  end
  note($sformatf("%s: result %0d, spare state %0d", name, status[11:8], model_spare_state()));
endtask

// Each reset alone in every phase of a calibration, an access of every kind in the first cycle
// after it, and a calibration that still commits at the end.
task automatic test_reset_phases();
  int lane;
  int lfsr_seed;
  int result;
  int commits;
  int kind;
  longint record_index;
  longint last_cycle;
  logic [31:0] status;
  inl_plant(2000, 1'b0, 300);
  plant_uniform(1_000_000, 1_300_000);
  quiet_traffic();
  watchdog_limit = 8_000_000;
  foreach (first_kind_counts[i]) first_kind_counts[i] = 0;
  wait_init_done();

  // phase offsets from one calibration, whose result is then committed at a pulse
  lane = setup_draw(LANES);
  spare_to_previous(lane);
  set_policy(1, 0);
  lfsr_seed = random_seed();
  commits   = model_commits();
  start_calibration(lane, PHASE_RECORD_LOG2, lfsr_seed, 1);
  poll_state(SEQ_ACCUMULATE, status);
  read_wide(REG_RECORD_INDEX_LO, record_index);
  await_record_end(record_index, last_cycle);
  result = model_calibrate(record_index, PHASE_RECORD_LOG2, lane, lfsr_seed, 1);
  if (result != int'(RESULT_OK))
    fail($sformatf("the model refused the calibration with %0d", result));
  profile_phases(last_cycle);
  model_arm_build(lane, 1);
  boundary_permille = 5;
  check_calibration(lane, result, commits);
  quiet_traffic();

  // every phase for both resets, the access kinds taken in turn
  kind = setup_draw(FIRST_KINDS);
  for (int block = 0; block < 2; block++) begin
    for (int phase = PHASE_CLEAR; phase <= PHASE_WAIT_BOUNDARY; phase++) begin
      if (phase == PHASE_CLAIM) begin
        claim_seen = 1'b0;
        for (longint offset = claim_before - 1; offset <= claim_after + 1; offset++) begin
          reset_case(block != 0, phase, offset, kind);
          kind = (kind + 1) % FIRST_KINDS;
        end
      end else begin
        reset_case(block != 0, phase, 0, kind);
        kind = (kind + 1) % FIRST_KINDS;
      end
    end
    for (longint offset = -1; offset <= 2; offset++) begin
      reset_case(block != 0, PHASE_SELECTION, offset, kind);
      kind = (kind + 1) % FIRST_KINDS;
    end
  end
  for (int i = 0; i < FIRST_KINDS; i++)
    note($sformatf("first access after a reset, %s: %0d", first_name(i), first_kind_counts[i]));

  // and the engine still calibrates
  lane = setup_draw(LANES);
  spare_to_previous(lane);
  set_policy(0, 0);
  calibrate_lane(lane, PHASE_RECORD_LOG2, random_seed(), result);
  if (result != int'(RESULT_OK))
    fail($sformatf("the model refused the last calibration with %0d", result));
  wait_cycles(200);
endtask

// A window read left waiting for some cycles, then met by rst_n of 1 to 4 cycles, which abandons
// it. The master drops it after the first cycle of rst_n and starts it again after the reset.
task automatic abandoned_read(input logic [15:0] address, input int wait_before,
                              input logic [31:0] expected, input string name);
  logic [31:0] data;
  bit error;
  int cycles;
  longint done;
  cycles = 1 + setup_draw(4);
  @(posedge clk);
  transfers_started <= transfers_started + 1;
  penable <= 1'b0;
  pwrite <= 1'b0;
  paddr <= address;
  pstrb <= 4'h0;
  @(posedge clk);
  penable <= 1'b1;
  repeat (wait_before) begin
    @(posedge clk);
    if (pready) fail($sformatf("%s: completed before rst_n, the test expected it to wait", name));
  end
  note($sformatf(
       "%s: rst_n low for %0d cycles from cycle %0d, %0d cycles into the access phase",
       name,
       cycles,
       cycle + 1,
       wait_before
       ));
  rst_n <= 1'b0;
  @(posedge clk);
  transfers_ended <= transfers_started;
  penable <= 1'b0;
  repeat (cycles - 1) @(posedge clk);
  release_block_reset();
  apb_transfer(1'b0, address, '0, 4'h0, 1'b1, data, error);
  done = last_access_cycle - init_zero;
  if (error || data !== expected)
    fail($sformatf(
         "%s restarted after rst_n: 0x%08h, pslverr %0d, expected 0x%08h",
         name,
         data,
         error,
         expected
         ));
  if (done < SWEEP_CYCLES) fail($sformatf("%s restarted: completed in init cycle %0d", name, done));
  wait_init_done();
  check_map();
endtask

// rst_n of 1 to 4 cycles in mid-traffic, each access kind with its access phase in init cycle 0
// and in init cycle 1, and window reads abandoned by rst_n
task automatic test_reset_first_access();
  int word;
  int bin;
  logic [31:0] status;
  plant_raw_codes(20_000);
  quiet_traffic();
  check_first_reset_cycle = 1'b1;
  foreach (first_kind_counts[i]) first_kind_counts[i] = 0;
  wait_init_done();

  // a table read waiting in the sweep, and a histogram read waiting for a clear
  block_reset(1 + setup_draw(4));
  wait_cycles(2 + setup_draw(int'(SWEEP_CYCLES) / 4));
  word = setup_draw(TABLE_WORDS);
  abandoned_read(TABLE_WINDOW + 16'(4 * word), 2 + setup_draw(int'(SWEEP_CYCLES) / 4), {
                 16'(32 * word + 16), 16'(32 * word)}, "table read in the sweep");
  wait_cycles(300);
  bin = setup_draw(CODES);
  start_calibration(setup_draw(LANES), 10, random_seed(), 0);
  reg_write(REG_HIST_SEL, setup_draw(2));
  abandoned_read(HIST_WINDOW + 16'(4 * bin), 2 + setup_draw(int'(CLEAR_CYCLES) / 2), 0,
                 "histogram read in a clear");
  reg_read(REG_STATUS, status);
  if (status[STATUS_BUSY]) fail("a calibration runs after rst_n");
  for (int kind = 0; kind < FIRST_KINDS; kind++) begin
    for (int early = 1; early >= 0; early--) begin
      wait_cycles(100 + setup_draw(400));
      @(posedge clk);
      block_reset_access(1 + setup_draw(4), kind, early != 0, setup_draw(TABLE_WORDS), setup_draw(
                         CODES), $sformatf(
                         "%s from init cycle %0d", first_name(kind), early != 0 ? 0 : 1));
    end
  end
  wait_cycles(200);
endtask

// A full-strobe write of a random word into the spare, allowed or refused as the model decides,
// then the word read back: the new data where allowed, the model's content where refused.
task automatic spare_write(input string state_name);
  int spare;
  int word;
  logic [31:0] data;
  bit allowed;
  spare = model_spare();
  word  = setup_draw(TABLE_WORDS);
  data  = {16'(setup_draw(65536)), 16'(setup_draw(65536))};
  reg_write(REG_TABLE_SEL, spare);
  allowed = model_host_write(spare, word, int'(data)) != 0;
  reg_write_strobe(TABLE_WINDOW + 16'(4 * word), data, 4'hF, !allowed);
  reg_check(TABLE_WINDOW + 16'(4 * word), model_table_word(spare, word), '1, $sformatf(
            "spare word %0d after a write in %s", word, state_name));
  reg_check(REG_STATUS, {17'd0, 3'(model_spare_state()), 12'd0}, 32'h0000_7000, $sformatf(
            "STATUS.SPARE_STATE after a write in %s", state_name));
  note($sformatf("spare write in %s: %s", state_name, allowed ? "taken" : "refused"));
endtask

// host writes to the spare in every spare state, and reads of it while the build writes it
task automatic test_spare_access();
  int lane;
  int other;
  int lfsr_seed;
  int result;
  int commits;
  int spare;
  int word;
  int old_words;
  int new_words;
  logic [31:0] previous[];
  logic [31:0] data;
  logic [31:0] status;
  bit error;
  longint command_cycle;
  inl_plant(2000, 1'b0, 300);
  plant_uniform(1_000_000, 1_500_000);
  valid_percent = 95;
  wait_init_done();
  lane  = setup_draw(LANES);
  other = (lane + 1 + setup_draw(LANES - 1)) % LANES;
  set_policy(1, 0);

  // FREE, with a partial strobe and to a live table first, then HOST
  reg_write(REG_TABLE_SEL, model_spare());
  reg_write_strobe(TABLE_WINDOW + 16'(4 * setup_draw(TABLE_WORDS)), 32'h5555_AAAA,
                   4'(1 + setup_draw(14)), 1'b1);
  reg_write(REG_TABLE_SEL, model_map(lane));
  reg_write_strobe(TABLE_WINDOW + 16'(4 * setup_draw(TABLE_WORDS)), 32'h5555_AAAA, 4'hF, 1'b1);
  check_table(model_map(lane), 8);
  check_table(model_spare(), 8);
  spare_write("FREE");
  spare_write("HOST");

  // ARMED by a host commit, then HOST again after the cancel
  host_load(1'b1, 1'b0);
  host_command(KIND_COMMIT, other);
  spare_write("ARMED, host commit");
  host_command(KIND_CANCEL, 0);
  commits = model_commits();
  set_policy(0, 0);
  host_command(KIND_COMMIT, other);
  await_commit(commits, 40, "factory load");

  // ARMED by a revert, then PREVIOUS after the cancel, and HOST from PREVIOUS
  set_policy(1, 0);
  host_command(KIND_REVERT, 0);
  spare_write("ARMED, revert");
  host_command(KIND_CANCEL, 0);
  spare_write("PREVIOUS");
  host_command(KIND_REVERT, 0);
  host_command(KIND_RELEASE, 0);

  // BUILD: every spare read is the old word or the built one, and writes are refused
  spare = model_spare();
  previous = new[TABLE_WORDS];
  foreach (previous[m]) previous[m] = model_table_word(spare, m);
  lfsr_seed = random_seed();
  commits   = model_commits();
  start_calibration(lane, 15, lfsr_seed, 1);
  predict_calibration(lane, 15, lfsr_seed, result);
  if (result != int'(RESULT_OK))
    fail($sformatf("the model refused the calibration with %0d", result));
  poll_state(SEQ_SOLVE, status);
  if (status[3:0] != SEQ_SOLVE) fail("solve not seen");
  reg_write(REG_TABLE_SEL, spare);
  reg_check(REG_STATUS, {11'd0, 5'(spare), 1'b0, 3'(SPARE_BUILD), 12'd0}, 32'h001F_7000,
            "STATUS spare in BUILD");
  old_words = 0;
  new_words = 0;
  do begin
    word = setup_draw(TABLE_WORDS);
    apb_transfer(1'b0, TABLE_WINDOW + 16'(4 * word), '0, 4'h0, 1'b0, data, error);
    if (error) fail("spare read during the build gave pslverr");
    if (data === previous[word] && data !== 32'(model_table_word(spare, word))) old_words++;
    else if (data === 32'(model_table_word(spare, word))) new_words++;
    else
      fail($sformatf(
           "spare word %0d during the build: 0x%08h, neither 0x%08h nor 0x%08h",
           word,
           data,
           previous[word],
           model_table_word(
               spare, word
           )
           ));
    if (setup_draw(16) == 0) begin
      reg_write_strobe(TABLE_WINDOW + 16'(4 * word), 32'h0BAD_0BAD, 4'hF, 1'b1);
      command(1 << CMD_CLAIM, 1, command_cycle);
    end
    reg_read(REG_STATUS, status);
  end while (status[3:0] == SEQ_SOLVE);
  note($sformatf("spare reads during the build: %0d old words, %0d built", old_words, new_words));
  if (old_words == 0 || new_words == 0) note("the reads did not see both contents");

  // ARMED by the scheduler, READY after the cancel, then FREE
  poll_state(SEQ_WAIT_COMMIT, status);
  spare_write("ARMED, build result");
  check_table(spare, 1);
  host_command(KIND_CANCEL, 0);
  spare_write("READY");
  command(1 << CMD_CLAIM, 1, command_cycle);
  check_table(spare, 1);
  check_calibration(lane, int'(RESULT_CANCELLED), commits);
  host_command(KIND_DISCARD, 0);
  spare_write("FREE after DISCARD");
  check_map();
  for (int live = 0; live < LANES; live++) check_table(model_map(live), 32);
endtask

// end of the last clear that an ACK_TIMEOUT left running
longint previous_clear_end;

task automatic timeout_without_record(input string name, input logic [31:0] status,
                                      input int timeout, output int result);
  longint count;
  result = int'(RESULT_ACK_TIMEOUT);
  if (int'(status[11:8]) != result)
    fail($sformatf("%s: RESULT %0d, expected ACK_TIMEOUT", name, status[11:8]));
  if (u_responder.request_fall != u_responder.request_rise + longint'(timeout) + 1)
    fail($sformatf(
         "%s: cal_req from cycle %0d to %0d",
         name,
         u_responder.request_rise,
         u_responder.request_fall
         ));
  read_wide(REG_ELIGIBLE_LO, count);
  if (count != 0) fail($sformatf("%s: ELIGIBLE %0d with no record", name, count));
  check_map();
  event_counts[EVENT_ACK_TIMEOUT]++;
endtask

// An absolute calibration of one random sub-ADC at a random commit mode. The front end's delay
// from cal_req to the sine, its ack lead and release delay are drawn at random, and one calibration
// in three has a pause in cal_ack. One in three runs with a short ACK_TIMEOUT: below the clear, so
// that the progress timer ends it before the record opens, or above it with a pause about as long,
// which ends it or not as the model's timer decides.
task automatic op_absolute_calibration();
  int lane;
  int record_log2;
  int lfsr_seed;
  int result;
  int commits;
  int mode;
  int timeout;
  int interrupt;
  bit pulses;
  longint failure;
  longint reset_cycle;
  longint start_words;
  longint clear_start;
  bit no_record;
  logic [31:0] status;
  string name;
  mode = setup_draw(MODES);
  apply_commit_mode(mode);
  pulses = boundary_permille != 0;
  free_spare_for_record();
  lane = setup_draw(LANES);
  record_log2 = 16 + setup_draw(2);

  // front end
  responder_on();
  u_responder.rise_delay = longint'(setup_draw(400)) + 1;
  u_responder.fall_delay = longint'(setup_draw(100)) + 1;
  u_responder.lead = longint'(setup_draw(17));
  if (setup_draw(3) == 0) begin
    u_responder.drop_after  = longint'(setup_draw(40_000)) + 200;
    u_responder.drop_length = longint'(setup_draw(3000)) + 40;
  end
  case (setup_draw(
      6
  ))
    0: timeout = 200 + setup_draw(int'(CLEAR_CYCLES) - 400);
    1: begin
      timeout = int'(CLEAR_CYCLES) + 200 + setup_draw(1500);
      u_responder.drop_after = longint'(setup_draw(40_000)) + 200;
      u_responder.drop_length = longint'(timeout) - 300 + longint'(setup_draw(600));
    end
    default: timeout = ABS_TIMEOUT;
  endcase
  interrupt = timeout == ABS_TIMEOUT ? setup_draw(8) : 8;
  name = $sformatf(
      "absolute lane %0d, ack after %0d, lead %0d, pause %0d, timeout %0d",
      lane,
      u_responder.rise_delay,
      u_responder.lead,
      u_responder.drop_length,
      timeout
  );
  set_limit(REG_LIM_CLIP, ABS_LIM_CLIP);

  reg_write(REG_IRQ_STATUS, '1);
  commits = model_commits();
  lfsr_seed = random_seed();
  hist_known = 1'b0;
  event_counts[EVENT_ABSOLUTE]++;
  start_absolute(16'(1 << lane), record_log2, lfsr_seed, commit_policy, timeout);
  start_words = model_word_count();
  clear_start = start_cycle > previous_clear_end ? start_cycle : previous_clear_end;
  previous_clear_end = 0;
  if (mode == MODE_TIMEOUT) commit_policy = 0;

  // the calibration reset or rst_n in the accumulation
  if (interrupt < 2) begin
    poll_state(SEQ_ACCUMULATE, status);
    wait_cycles(setup_draw(20_000));
    if (interrupt == 0) begin
      reg_write(REG_CTRL, (1 << CTRL_CAL_RESET) | (1 << CTRL_MODE));
      reset_cycle = last_access_cycle + 1;
      model_calibration_reset();
      wait_cycles(8);
      if (u_responder.request_fall < u_responder.request_rise ||
          u_responder.request_fall > reset_cycle + 2)
        fail($sformatf(
             "%s: cal_req low from cycle %0d, CAL_RESET in cycle %0d",
             name,
             u_responder.request_fall,
             reset_cycle
             ));
      wait_idle(status);
      if (status[11:8] != RESULT_RESET_ABORT)
        fail($sformatf("%s: RESULT %0d after the calibration reset", name, status[11:8]));
      reg_check(REG_IRQ_STATUS, 32'h02, 32'h27, $sformatf("%s: IRQ_STATUS after the reset", name));
      event_counts[EVENT_CALIBRATION_RESET]++;
      check_map();
    end else begin
      epoch_commits += longint'(model_commits());
      block_reset(1 + setup_draw(4));
      last_commit_revert = 1'b0;
      wait_init_done();
      check_map();
      acceptance_limits();
      event_counts[EVENT_BLOCK_RESET]++;
    end
    note($sformatf(
         "%s: %s in the accumulation", name, interrupt == 0 ? "calibration reset" : "rst_n"));
    set_limit(REG_LIM_CLIP, 'h10);
    commit_policy = mode == MODE_IMMEDIATE ? 0 : 1;
    reg_write(REG_CTRL, commit_policy << CTRL_COMMIT_POLICY);
    quiet_traffic();
    return;
  end

  no_record = 1'b0;
  if (timeout < int'(CLEAR_CYCLES)) begin
    // the timer runs out in the clear
    wait_idle(status);
    timeout_without_record(name, status, timeout, result);
    no_record = 1'b1;
  end else begin
    wait_record_closed(status);
    read_wide(REG_RECORD_INDEX_LO, abs_record_index);
    if (abs_record_index < start_words) begin
      no_record = 1'b1;

      // A clear left running by an earlier ACK_TIMEOUT holds this calibration's clear back, and
      // the timer can run out before the record opens. Otherwise the test ends here, because the
      // model cannot follow a calibration whose record never opened.
      if (u_responder.request_rise + longint'(timeout) < clear_start + CLEAR_CYCLES + 16) begin
        timeout_without_record(name, status, timeout, result);
      end else begin
        fail($sformatf("%s: STATUS %h, no record opened since the start in cycle %0d (RECORD_INDEX %0d)",
                       name, status, start_cycle, abs_record_index));
        finish_test();
      end
    end else begin
      failure =
          model_progress_failure(u_responder.request_rise, timeout, abs_record_index, record_log2);
      if (failure >= 0) begin
        expect_ack_timeout(lane, record_log2, lfsr_seed, 1'b0, name);
        result = int'(RESULT_ACK_TIMEOUT);
        event_counts[EVENT_ACK_TIMEOUT]++;
      end else begin
        predict_absolute(lane, record_log2, lfsr_seed, 1'b1, result);
        check_calibration(lane, result, commits);
        check_curve_valid(name);
        hist_known  = 1'b1;
        record_low  = 4;
        record_high = 4091;
      end
    end
  end

  // a clear cut short by ACK_TIMEOUT runs on to its end
  if (no_record)
    previous_clear_end = clear_start <= u_responder.request_fall ? clear_start + CLEAR_CYCLES : clear_start;
  note($sformatf("%s: result %0d", name, result));
  check_calibration_events(result, mode, pulses);
  if (result == int'(RESULT_OK) && model_commits() == commits + 1)
    count_commit(ORIGIN_ABSOLUTE, mode);
  else if (result != int'(RESULT_OK)) event_counts[EVENT_REFUSED_CALIBRATION]++;
  set_limit(REG_LIM_CLIP, 'h10);
  commit_policy = mode == MODE_IMMEDIATE ? 0 : 1;
  reg_write(REG_CTRL, commit_policy << CTRL_COMMIT_POLICY);
  quiet_traffic();
endtask
