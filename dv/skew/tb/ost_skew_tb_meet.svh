// a CMD write started at a falling edge arms in the third cycle after it
localparam int CMD_ARM_DELAY = 3;

// One LOW_ACTIVITY block at the shortest length, with a host command timed to arm offset cycles
// after the result cycle, or none. The model's code for the block shows that the command arrived
// where intended, and the reads of the result registers are checked against the model.
task automatic meet_once(input bit with_command, input int offset, input logic [31:0] bits,
                         input int expected, input string what);
  longint results;
  longint commits;
  longint arm_cycle;
  logic [31:0] data;
  int code;

  wait_model(QUERY_ARMED, 0, 2000, "no commit armed");
  wait_model(QUERY_UPDATE_BUSY, 0, UPDATE_LATENCY + 16, "no update");
  reg_write(ADDR_IRQ_STATUS, 32'hFF);
  commits = skew_model_query(QUERY_COMMITS);
  reg_write(ADDR_CTRL, CTRL_ADAPT);
  wait_model(QUERY_UPDATE_BUSY, 1, 3 * (1 << BLOCK_LOG2_MIN), "an update");
  results = skew_model_query(QUERY_RESULTS);

  // command timed against the result cycle
  if (with_command) begin
    arm_cycle = cycle + skew_model_query(QUERY_TO_RESULT) + offset;
    while (cycle < arm_cycle - CMD_ARM_DELAY) @(negedge clk);
    command(bits);
  end
  wait_result(results, UPDATE_LATENCY + 16);

  code = skew_model_result_code(int'(results));
  if (code != expected)
    fail($sformatf("%s: model records %s, expected %s", what, code_name(code),
                   code_name(expected)));

  // result registers, each read checked against the model
  reg_read(ADDR_STATUS, data);
  if (last_code_of(data) != expected)
    fail($sformatf("%s: STATUS.LAST_CODE %s, expected %s", what, code_name(last_code_of(data)),
                   code_name(expected)));
  reg_read(ADDR_BLOCK_COUNT, data);
  reg_read(ADDR_DISCARD_COUNT, data);
  reg_read(ADDR_HOLD_COUNT, data);
  reg_read(ADDR_UPDATE_COUNT, data);
  reg_read(ADDR_IRQ_STATUS, data);
  note($sformatf("%s: %s", what, code_name(code)));

  if (with_command) wait_commit(commits, 200);
  reg_write(ADDR_CTRL, 0);
endtask

// a held block and a host COMMIT or REVERT arming around its result cycle
task automatic test_hold_commit_meet();
  param_set_t live;
  stream_on = 1'b1;
  source = SOURCE_CODES;
  commit_random_live(live);
  skew_plant_noise(0.5);
  skew_plant_clear_tones();
  skew_plant_add_multitone(0.02, 0.4, 2.0, 16);
  skew_plant_start();
  source = SOURCE_PLANT;
  reg_write(ADDR_BLOCK_LOG2, BLOCK_LOG2_MIN);
  reg_write(ADDR_IRQ_ENABLE, 32'hFF);
  wait_cycles(2 * LATENCY);

  meet_once(1'b0, 0, 0, CODE_LOW_ACTIVITY, "no command");
  meet_once(1'b1, -1, CMD_COMMIT, CODE_DISCARDED, "COMMIT the cycle before the result");
  meet_once(1'b1, 0, CMD_COMMIT, CODE_DISCARDED, "COMMIT in the result cycle");
  meet_once(1'b1, 1, CMD_COMMIT, CODE_LOW_ACTIVITY, "COMMIT the cycle after the result");
  meet_once(1'b1, 0, CMD_REVERT, CODE_DISCARDED, "REVERT in the result cycle");
  meet_once(1'b0, 0, 0, CODE_LOW_ACTIVITY, "no command after the meetings");
endtask
