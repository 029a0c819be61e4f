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
    fail($sformatf("first output in init cycle %0d, expected %0d", first_output_cycle,
                   SWEEP_CYCLES + OUTPUT_LATENCY));
  check_map();
  for (int table_index = 0; table_index <= int'(LANES); table_index++)
    check_table(table_index, stride);

  // live tables refuse writes, and so does a spare nobody claimed with a partial strobe
  reg_write(REG_TABLE_SEL, model_map(setup_draw(LANES)));
  reg_write_strobe(TABLE_WINDOW + 16'(4 * setup_draw(TABLE_WORDS)), 32'h1234_5678, 4'hF, 1'b1);
  reg_write(REG_TABLE_SEL, model_spare());
  reg_write_strobe(TABLE_WINDOW + 16'(4 * setup_draw(TABLE_WORDS)), 32'h1234_5678, 4'h7, 1'b1);
  reg_check(REG_STATUS, {17'd0, 3'(SPARE_FREE), 12'd0}, 32'h0000_7000, "STATUS after refused writes");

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
