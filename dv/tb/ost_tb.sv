// verilator lint_off UNUSEDSIGNAL
// Register reads return whole words and each test checks only the fields it is about.
module ost_tb #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned BIN_W  = ost_pkg::BIN_W
);
  import ost_pkg::*;
  import ost_tb_pkg::*;

  localparam int unsigned CODES = 1 << CODE_W;
  localparam int unsigned TABLE_WORDS = CODES / 2;

  // the init sweep and the histogram clear take one cycle a table word
  localparam longint SWEEP_CYCLES = longint'(TABLE_WORDS);
  localparam longint CLEAR_CYCLES = longint'(TABLE_WORDS);
  localparam int unsigned USER_W = 1 + GEN_W + LANES;
  localparam int unsigned MESSAGE_LIMIT = 24;
  localparam int unsigned APB_WAIT_LIMIT = 2200;
  localparam int unsigned POLL_GAP = 16;

  `include "ost_tb_dut.svh"

  // The nonblocking assignments of a process are committed by Verilator in statement order, not
  // in the order they ran, so releasing psel at the end of a transfer and selecting the next one in
  // the same time step left psel low. Starts and ends are counted apart instead, and each count
  // takes one assignment a time step.
  int unsigned transfers_started;
  int unsigned transfers_ended;
  assign psel = transfers_started != transfers_ended;

  // run state
  string test_name;
  int seed;
  int errors;
  longint cycle;
  longint init_zero;
  longint watchdog_limit;
  longint last_access_cycle;
  longint start_cycle;
  int last_waits;
  bit checking;
  bit in_reset;
  int valid_percent;
  int trace_words;
  int commit_policy;
  int boundary_timeout;
  bit claim_blocked;
  bit arm_loose;
  int boundary_permille;
  bit boundary_in_gaps;
  bit check_first_reset_cycle;
  logic [1:0] forced_inputs[longint];

  // cal_req leaves its register with no rst_n gate, so in the first cycle of rst_n it keeps the
  // value it took at the edge before. That is its value in the cycle before, or high when a test
  // starts rst_n in the cycle in which cal_req rises.
  logic cal_req_before;
  bit reset_at_request_rise;

  // output statistics since the last block reset
  longint first_output_cycle;
  longint words_checked;
  longint latency_min;
  longint latency_max;
  bit have_last;
  int capture_file;
  int capture_left;
  logic [LANES*ENTRY_W-1:0] last_tdata;
  logic [USER_W-1:0] last_tuser;

  // calibration front end
  logic responder_ack;
  ost_cal_responder u_responder (
      .clk    (clk),
      .cycle  (cycle),
      .cal_req(cal_req),
      .cal_ack(cal_ack),
      .ack    (responder_ack)
  );
  always @(responder_ack) if (u_responder.enabled) cal_ack = responder_ack;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MESSAGE_LIMIT) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void note(input string message);
    $display("NOTE cycle %0d: %s", cycle, message);
  endfunction

  function automatic longint init_cycle();
    return cycle - init_zero;
  endfunction

  task automatic finish_test();
    $display("RESULT words checked %0d, latency %0d to %0d, first output in init cycle %0d",
             words_checked, latency_min, latency_max, first_output_cycle);
    if (errors == 0) begin
      $display("PASS test=%s seed=%0d", test_name, seed);
    end else begin
      $display("FAIL test=%s seed=%0d errors=%0d", test_name, seed, errors);
      $error("test %s failed", test_name);
    end
    $finish;
  endtask

  // output check of one valid word
  function automatic void check_output();
    int status;
    int expected;
    logic [ENTRY_W-1:0] observed;
    longint latency;
    status = model_output(cycle, int'(m_axis_tuser[0]));
    if (trace_words > 0) begin
      trace_words--;
      $display("TRACE cycle %0d word %0d taken in cycle %0d slot0 0x%04h expected 0x%04h", cycle,
               model_out_index(), cycle - model_out_latency(), m_axis_tdata[ENTRY_W-1:0],
               model_out_slot(0));
    end
    if (status == 1) begin
      fail($sformatf("valid output word with no word taken %0d cycles earlier", OUTPUT_LATENCY));
      return;
    end
    case (status)
      2: fail($sformatf("commit marker on word %0d with no commit armed", model_out_index()));
      3: fail($sformatf("commit marker on word %0d, not the selected word", model_out_index()));
      4: fail($sformatf("no commit marker on selected word %0d", model_out_index()));
      default: ;
    endcase
    latency = model_out_latency();
    if (words_checked == 0 || latency < latency_min) latency_min = latency;
    if (words_checked == 0 || latency > latency_max) latency_max = latency;
    if (latency != OUTPUT_LATENCY)
      fail($sformatf("word %0d latency %0d", model_out_index(), latency));
    for (int slot = 0; slot < LANES; slot++) begin
      expected = model_out_slot(slot);
      observed = m_axis_tdata[slot*ENTRY_W+:ENTRY_W];
      if (int'(observed) != expected)
        fail($sformatf(
             "word %0d slot %0d: 0x%04h, expected 0x%04h",
             model_out_index(),
             slot,
             observed,
             expected
             ));
      if (int'(m_axis_tuser[1+GEN_W+slot]) != model_out_overrange(slot))
        fail($sformatf("word %0d slot %0d overrange bit wrong", model_out_index(), slot));
    end
    if (int'(m_axis_tuser[GEN_W:1]) != model_out_generation())
      fail($sformatf(
           "word %0d generation %0d, expected %0d",
           model_out_index(),
           m_axis_tuser[GEN_W:1],
           model_out_generation()
           ));
    words_checked++;
  endfunction

  // sample at every edge, then drive the next cycle
  initial begin : monitor
    logic [LANES*CODE_W-1:0] code_next;
    logic [LANES-1:0] overrange_next;
    logic valid_next;
    logic boundary_next;
    forever begin
      @(posedge clk);

      if (!rst_n) begin
        if (!in_reset) begin
          if (check_first_reset_cycle) begin
            if (m_axis_tvalid) fail("m_axis_tvalid high in the first cycle of rst_n");
            if (psel && penable && pready)
              fail("an APB transfer completed in the first cycle of rst_n");
            if (cal_req !== (reset_at_request_rise ? 1'b1 : cal_req_before))
              fail($sformatf(
                   "cal_req %b in the first cycle of rst_n, %b in the cycle before, expected %b",
                   cal_req,
                   cal_req_before,
                   reset_at_request_rise ? 1'b1 : cal_req_before
                   ));
            if (irq) fail("irq high in the first cycle of rst_n");
          end
          reset_at_request_rise = 1'b0;
          model_reset();
          in_reset = 1'b1;
          checking = 1'b1;
          have_last = 1'b0;
          first_output_cycle = -1;
        end else begin
          if (m_axis_tvalid) fail("m_axis_tvalid high during rst_n");
          if (pready) fail("pready high during rst_n");
          if (cal_req !== 1'b0) fail("cal_req high after the first cycle of rst_n");
          if (irq) fail("irq high during rst_n");
        end
      end else begin
        in_reset = 1'b0;
        if (checking) begin
          if (m_axis_tvalid) begin
            check_output();
            if (capture_left > 0) begin
              for (int slot = 0; slot < LANES; slot++)
              $fwrite(
                  capture_file,
                  "%0d%s",
                  m_axis_tdata[slot*ENTRY_W+:ENTRY_W],
                  slot == LANES - 1 ? "\n" : " "
              );
              capture_left--;
            end
            if (first_output_cycle < 0) first_output_cycle = init_cycle();
            have_last  = 1'b1;
            last_tdata = m_axis_tdata;
            last_tuser = m_axis_tuser;
          end else begin
            if (model_pending() > 0 && model_oldest_cycle() + OUTPUT_LATENCY <= cycle) begin
              fail($sformatf("no output for the word taken in cycle %0d", model_oldest_cycle()));
              void'(model_output(cycle, 0));
            end
            if (have_last && (m_axis_tdata !== last_tdata || m_axis_tuser !== last_tuser))
              fail("output not held while m_axis_tvalid is low");
          end
          if (psel && penable && pslverr && !pready) fail("pslverr without pready");

          if (init_cycle() >= SWEEP_CYCLES) begin
            if (adc_valid) begin
              for (int lane = 0; lane < LANES; lane++)
              model_sample_lane(lane, int'(adc_code[lane*CODE_W+:CODE_W]),
                                int'(adc_overrange[lane]));
              model_take(cycle, int'(acq_boundary));
            end else begin
              model_idle(cycle, int'(acq_boundary));
            end
          end
        end
      end
      cal_req_before = cal_req;

      plant_step();
      for (int lane = 0; lane < LANES; lane++) begin
        code_next[lane*CODE_W+:CODE_W] = CODE_W'(plant_code(lane));
        overrange_next[lane] = plant_overrange(lane) != 0;
      end
      adc_code <= code_next;
      adc_overrange <= overrange_next;
      valid_next = traffic_draw(100) < valid_percent;
      boundary_next = traffic_draw(1000) < boundary_permille;
      if (boundary_in_gaps && valid_next) boundary_next = 1'b0;
      if (forced_inputs.exists(cycle + 1)) begin
        {valid_next, boundary_next} = forced_inputs[cycle+1];
        forced_inputs.delete(cycle + 1);
      end
      adc_valid <= valid_next;
      acq_boundary <= boundary_next;
      cycle <= cycle + 1;

      if (cycle == watchdog_limit) begin
        fail($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
        finish_test();
      end
    end
  end

  // APB4 master
  task automatic apb_transfer(input bit write, input logic [APB_ADDR_W-1:0] address,
                              input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe,
                              input bit aligned, output logic [APB_DATA_W-1:0] read_data,
                              output bit error);
    int waits;
    logic ready_seen;
    logic [APB_DATA_W-1:0] data_seen;
    logic error_seen;
    if (!aligned) @(posedge clk);
    transfers_started <= transfers_started + 1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= write ? data : APB_DATA_W'(traffic_draw(1 << 30));
    pstrb <= write ? strobe : 4'h0;
    pprot <= 3'(traffic_draw(8));
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    // the slave's outputs are sampled mid-cycle, so no simulator can order them after the edge
    forever begin
      @(negedge clk);
      ready_seen = pready;
      data_seen  = prdata;
      error_seen = pslverr;
      @(posedge clk);
      if (ready_seen) break;
      waits++;
      if (waits > APB_WAIT_LIMIT) begin
        fail($sformatf("APB access to 0x%04h never completed", address));
        break;
      end
    end
    read_data = data_seen;
    error = error_seen;
    last_access_cycle = cycle;
    last_waits = waits;
    transfers_ended <= transfers_started;
    penable <= 1'b0;

    // bounded window reads, a clear allowed for in the histogram bound
    if (!write && address >= TABLE_WINDOW)
      window_wait_check(longint'(TABLE_READ_BOUND), "table", address);
    else if (!write && address >= HIST_WINDOW)
      window_wait_check(CLEAR_CYCLES + longint'(HIST_READ_BOUND), "histogram", address);
  endtask

  // A window access met by the init sweep completes as if it had started in its last cycle.
  function automatic void window_wait_check(input longint bound, input string window,
                                            input logic [APB_ADDR_W-1:0] address);
    longint start;
    start = last_access_cycle - longint'(last_waits) - init_zero;
    if (start < SWEEP_CYCLES) begin
      if (last_access_cycle - init_zero > SWEEP_CYCLES + bound)
        fail($sformatf(
             "%s read of 0x%04h from init cycle %0d completed in init cycle %0d",
             window,
             address,
             start,
             last_access_cycle - init_zero
             ));
    end else if (longint'(last_waits) > bound) begin
      fail($sformatf("%s read of 0x%04h took %0d wait states", window, address, last_waits));
    end
  endfunction

  task automatic reg_write_strobe(input logic [APB_ADDR_W-1:0] address,
                                  input logic [APB_DATA_W-1:0] data, input logic [3:0] strobe,
                                  input bit expect_error);
    logic [APB_DATA_W-1:0] unused;
    bit error;
    apb_transfer(1'b1, address, data, strobe, 1'b0, unused, error);
    if (error != expect_error)
      fail($sformatf(
           "write 0x%08h to 0x%04h: pslverr %0d, expected %0d", data, address, error, expect_error
           ));
    if (address < HIST_WINDOW && last_waits != 0)
      fail($sformatf("register write to 0x%04h took %0d wait states", address, last_waits));
  endtask

  task automatic reg_write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data);
    reg_write_strobe(address, data, 4'hF, 1'b0);
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data);
    bit error;
    apb_transfer(1'b0, address, '0, 4'h0, 1'b0, data, error);
    if (error) fail($sformatf("read of 0x%04h gave pslverr", address));
    if (address < HIST_WINDOW && last_waits != 0)
      fail($sformatf("register read of 0x%04h took %0d wait states", address, last_waits));
  endtask

  task automatic reg_check(input logic [APB_ADDR_W-1:0] address, input logic [31:0] expected,
                           input logic [31:0] mask, input string name);
    logic [31:0] data;
    reg_read(address, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf("%s = 0x%08h, expected 0x%08h (mask 0x%08h)", name, data, expected, mask));
  endtask

  // a register check whose setup phase is the next rising edge
  task automatic reg_check_aligned(input logic [APB_ADDR_W-1:0] address,
                                   input logic [31:0] expected, input logic [31:0] mask,
                                   input string name);
    logic [31:0] data;
    bit error;
    apb_transfer(1'b0, address, '0, 4'h0, 1'b1, data, error);
    if (error) fail($sformatf("read of 0x%04h gave pslverr", address));
    if (last_waits != 0)
      fail($sformatf("register read of 0x%04h took %0d wait states", address, last_waits));
    if ((data & mask) !== (expected & mask))
      fail($sformatf("%s = 0x%08h, expected 0x%08h (mask 0x%08h)", name, data, expected, mask));
  endtask

  // write CMD and check CMD_STATUS, returning the command cycle
  task automatic command(input logic [31:0] bits, input int expected_code,
                         output longint command_cycle);
    logic [31:0] status;
    reg_write(REG_CMD, bits);
    command_cycle = last_access_cycle + 1;
    reg_read(REG_CMD_STATUS, status);
    if (int'(status[3:0]) != expected_code || status[8] != (expected_code != 0))
      fail($sformatf("CMD 0x%03h: CMD_STATUS 0x%03h, expected code %0d", bits, status, expected_code
           ));
  endtask

  function automatic int command_bit(input int kind);
    case (kind)
      KIND_CLAIM: return 1 << CMD_CLAIM;
      KIND_RELEASE: return 1 << CMD_RELEASE;
      KIND_DISCARD: return 1 << CMD_DISCARD;
      KIND_COMMIT: return 1 << CMD_COMMIT;
      KIND_REVERT: return 1 << CMD_REVERT;
      default: return 1 << CMD_CANCEL;
    endcase
  endfunction

  // a spare command, its outcome taken from the model in the command cycle
  task automatic host_command(input int kind, input int lane);
    logic [31:0] status;
    int expected;
    reg_write(REG_CMD, command_bit(kind) | (lane << CMD_LANE_LSB));
    model_schedule_command(kind, lane, commit_policy, boundary_timeout, last_access_cycle + 1);
    reg_read(REG_CMD_STATUS, status);
    expected = model_command_result();
    if (expected < 0) begin
      fail($sformatf("command %0d: the model never reached its command cycle", kind));
    end else if (int'(status[3:0]) != expected || status[8] != (expected != 0)) begin
      fail(
          $sformatf(
          "command %0d lane %0d: CMD_STATUS 0x%03h, expected code %0d", kind, lane, status, expected
          ));
    end
  endtask

  // A spare command whose APB setup phase follows the edge the caller has just waited for, so its
  // command cycle is three cycles after that edge.
  task automatic aligned_command(input int kind, input int lane, output longint command_cycle);
    logic [31:0] unused;
    logic [31:0] status;
    bit error;
    int expected;
    apb_transfer(1'b1, REG_CMD, command_bit(kind) | (lane << CMD_LANE_LSB), 4'hF, 1'b1, unused,
                 error);
    command_cycle = last_access_cycle + 1;
    model_schedule_command(kind, lane, commit_policy, boundary_timeout, command_cycle);
    if (error) fail($sformatf("command %0d gave pslverr", kind));
    reg_read(REG_CMD_STATUS, status);
    expected = model_command_result();
    if (expected < 0)
      fail($sformatf("command %0d: the model never reached its command cycle", kind));
    else if (int'(status[3:0]) != expected || status[8] != (expected != 0))
      fail(
          $sformatf(
          "command %0d lane %0d: CMD_STATUS 0x%03h, expected code %0d", kind, lane, status, expected
          ));
  endtask

  task automatic set_policy(input int policy, input int timeout);
    reg_write(REG_CTRL, policy << CTRL_COMMIT_POLICY);
    reg_write(REG_BOUNDARY_TIMEOUT, timeout);
    commit_policy = policy;
    boundary_timeout = timeout;
  endtask

  task automatic block_reset(input int cycles);
    @(posedge clk);
    if (checking) note($sformatf("rst_n low for %0d cycles from cycle %0d", cycles, cycle + 1));
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    release_block_reset();
  endtask

  // rst_n high from the next edge, and the host's settings as a block reset leaves them
  task automatic release_block_reset();
    rst_n <= 1'b1;
    init_zero = cycle + 1;
    commit_policy = 0;
    boundary_timeout = 0;
  endtask

  task automatic wait_init_done();
    while (init_cycle() < SWEEP_CYCLES + 8) @(posedge clk);
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic set_limit(input logic [APB_ADDR_W-1:0] address, input int value);
    reg_write(address, value);
    model_set_limit(int'(address), value);
  endtask

  // table and histogram windows against the model
  task automatic check_table(input int table_index, input int stride);
    logic [31:0] data;
    bit error;
    int mismatches;
    mismatches = 0;
    reg_write(REG_TABLE_SEL, table_index);
    for (int word = 0; word < TABLE_WORDS; word += stride) begin
      apb_transfer(1'b0, TABLE_WINDOW + 16'(4 * word), '0, 4'h0, 1'b0, data, error);
      if (error) fail($sformatf("table %0d word %0d read gave pslverr", table_index, word));
      if (last_waits > TABLE_READ_BOUND)
        fail($sformatf("table read took %0d wait states", last_waits));
      if (data !== 32'(model_table_word(table_index, word))) begin
        mismatches++;
        if (mismatches <= 8)
          fail($sformatf(
               "table %0d word %0d: 0x%08h, expected 0x%08h",
               table_index,
               word,
               data,
               model_table_word(
                   table_index, word
               )
               ));
      end
    end
    if (mismatches > 8) fail($sformatf("table %0d: %0d words differ", table_index, mismatches));
  endtask

  task automatic check_hist_bins(input int select, input int first, input int last);
    logic [31:0] data;
    bit error;
    reg_write(REG_HIST_SEL, select);
    for (int bin = first; bin <= last; bin++) begin
      if (bin < 0 || bin >= int'(CODES)) continue;
      apb_transfer(1'b0, HIST_WINDOW + 16'(4 * bin), '0, 4'h0, 1'b0, data, error);
      if (error) fail($sformatf("histogram %0d bin %0d read gave pslverr", select, bin));
      if (last_waits > HIST_READ_BOUND)
        fail($sformatf("histogram read took %0d wait states", last_waits));
      if (data !== 32'(model_hist_bin(select, bin)))
        fail($sformatf(
             "histogram %0d bin %0d: %0d, expected %0d",
             select,
             bin,
             data,
             model_hist_bin(
                 select, bin
             )
             ));
    end
  endtask

  // A commit can land between two of these reads, so each expected value is taken at the falling
  // edge before its setup phase, after the model has seen the last rising edge.
  task automatic check_map();
    logic [31:0] expected;
    for (int r = 0; r < LANES / 4; r++) begin
      @(negedge clk);
      expected = '0;
      for (int j = 0; j < 4; j++) expected[8*j+:5] = 5'(model_map(4 * r + j));
      reg_check_aligned(REG_MAP0 + 16'(4 * r), expected, 32'h1F1F_1F1F, $sformatf("MAP%0d", r));
    end
    @(negedge clk);
    reg_check_aligned(REG_GENERATION, model_generation(), 32'hFFFF, "GENERATION");
    for (int r = 0; r < LANES / 2; r++) begin
      @(negedge clk);
      reg_check_aligned(REG_LANE_GEN0 + 16'(4 * r), {
                        16'(model_lane_generation(2 * r + 1)), 16'(model_lane_generation(2 * r))},
                        32'hFFFF_FFFF, $sformatf("LANE_GEN%0d", r));
    end
    @(negedge clk);
    reg_check_aligned(REG_STATUS, {11'd0, 5'(model_spare()), 1'b0, 3'(model_spare_state()), 12'd0},
                      32'h001F_7000, "STATUS spare table and state");
  endtask

  // output words as text, one word of 12.4 samples a line, for the spur measurement
  task automatic capture(input string name, input int words);
    string path;
    if (!$value$plusargs("capture=%s", path)) return;
    path = {path, ".", name, ".txt"};
    capture_file = $fopen(path, "w");
    if (capture_file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    capture_left = words;
    while (capture_left > 0) @(posedge clk);
    $fclose(capture_file);
    note($sformatf("%0d words captured in %s", words, path));
  endtask

  // random words into the spare through the table window, the model deciding each outcome
  task automatic load_spare(input int words);
    int spare;
    int word;
    logic [31:0] data;
    bit allowed;
    spare = model_spare();
    reg_write(REG_TABLE_SEL, spare);
    for (int i = 0; i < words; i++) begin
      word = words >= int'(TABLE_WORDS) ? i : setup_draw(TABLE_WORDS);
      data = {16'(setup_draw(65536)), 16'(setup_draw(65536))};
      allowed = model_host_write(spare, word, int'(data)) != 0;
      reg_write_strobe(TABLE_WINDOW + 16'(4 * word), data, 4'hF, !allowed);
    end
  endtask

  // identity with entry `code` placed `dip` below the entry before it
  task automatic load_spare_dip(input int code, input int dip);
    int spare;
    logic [31:0] data;
    spare = model_spare();
    reg_write(REG_TABLE_SEL, spare);
    for (int word = 0; word < int'(TABLE_WORDS); word++) begin
      data = {16'(32 * word + 16), 16'(32 * word)};
      if (2 * word == code) data[15:0] = 16'(16 * (code - 1) - dip);
      if (2 * word + 1 == code) data[31:16] = 16'(16 * (code - 1) - dip);
      if (model_host_write(spare, word, int'(data)) == 0) fail("spare not writable");
      reg_write(TABLE_WINDOW + 16'(4 * word), data);
    end
  endtask

  // calibration of one sub-ADC
  task automatic start_calibration(input int lane, input int record_log2, input int lfsr_seed,
                                   input int policy);
    reg_write(REG_RECORD_LOG2, record_log2);
    reg_write(REG_LFSR_SEED, lfsr_seed);
    reg_write(REG_LANE_MASK, 1 << lane);
    reg_write(REG_CTRL, (1 << CTRL_START) | (policy << CTRL_COMMIT_POLICY));
    start_cycle   = last_access_cycle + 1;
    commit_policy = policy;
  endtask

  task automatic poll_state(input seq_state_e state, output logic [31:0] status);
    do begin
      wait_cycles(POLL_GAP);
      reg_read(REG_STATUS, status);
    end while (status[3:0] != state && status[STATUS_BUSY]);
  endtask

  task automatic wait_record_closed(output logic [31:0] status);
    do begin
      wait_cycles(POLL_GAP);
      reg_read(REG_STATUS, status);
    end while (status[3:0] == SEQ_CLEAR || status[3:0] == SEQ_ACCUMULATE);
  endtask

  task automatic wait_idle(output logic [31:0] status);
    do begin
      wait_cycles(POLL_GAP);
      reg_read(REG_STATUS, status);
    end while (status[STATUS_BUSY]);
  endtask

  task automatic read_wide(input logic [APB_ADDR_W-1:0] address, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    reg_read(address, low);
    reg_read(address + 16'd4, high);
    value = {high, low};
  endtask

  // after the record is full, the model predicts the result and the table
  task automatic predict_calibration(input int lane, input int record_log2, input int lfsr_seed,
                                     output int result);
    logic [31:0] status;
    longint record_index;
    wait_record_closed(status);
    if (status[3:0] == SEQ_IDLE && !status[STATUS_BUSY] && status[11:8] == RESULT_OK)
      fail("calibration ended before its statistics pass was seen");
    read_wide(REG_RECORD_INDEX_LO, record_index);
    result = model_calibrate(record_index, record_log2, lane, lfsr_seed, int'(!claim_blocked));
    if (result < 0) begin
      fail($sformatf("RECORD_INDEX %0d: the record is not among the taken words", record_index));
      result = int'(RESULT_OK);
      return;
    end
    if (result == int'(RESULT_OK)) model_arm_build(lane, arm_loose ? 0 : commit_policy);
    note($sformatf(
         "lane %0d record at word %0d, span %0d to %0d, result %0d, peak |b(k) - 16k| %0d",
         lane,
         record_index,
         model_span_low(),
         model_span_high(),
         result,
         model_inl_peak()
         ));
  endtask

  task automatic check_calibration(input int lane, input int result, input int commits_before);
    logic [31:0] status;
    longint count;
    wait_idle(status);
    if (int'(status[11:8]) != result)
      fail($sformatf("lane %0d: STATUS.RESULT %0d, expected %0d", lane, status[11:8], result));
    if (int'(status[7:4]) != lane)
      fail($sformatf("STATUS.LANE %0d, expected %0d", status[7:4], lane));
    read_wide(REG_ACCEPTED_LO, count);
    if (count != model_accepted())
      fail($sformatf("ACCEPTED %0d, model %0d", count, model_accepted()));
    read_wide(REG_ELIGIBLE_LO, count);
    if (count != model_eligible())
      fail($sformatf("ELIGIBLE %0d, model %0d", count, model_eligible()));
    read_wide(REG_OVERRANGE_LO, count);
    if (count != model_overrange_count())
      fail($sformatf("OVERRANGE %0d, model %0d", count, model_overrange_count()));
    wait_cycles(4 * int'(OUTPUT_LATENCY));
    if (result == int'(RESULT_OK)) begin
      if (model_commits() != commits_before + 1)
        fail($sformatf("lane %0d: accepted, but no marked word reached the output", lane));
      read_wide(REG_COMMIT_INDEX_LO, count);
      if (count != model_commit_index())
        fail($sformatf("COMMIT_INDEX %0d, marked word %0d", count, model_commit_index()));
    end else if (model_commits() != commits_before) begin
      fail($sformatf("lane %0d: refused, but a commit reached the output", lane));
    end
    check_map();
    check_table(model_map(lane), 1);
  endtask

  task automatic finish_calibration(input int lane, input int record_log2, input int lfsr_seed,
                                    output int result);
    int commits_before;
    commits_before = model_commits();
    predict_calibration(lane, record_log2, lfsr_seed, result);
    check_calibration(lane, result, commits_before);
  endtask

  task automatic calibrate_lane(input int lane, input int record_log2, input int lfsr_seed,
                                output int result);
    start_calibration(lane, record_log2, lfsr_seed, 0);
    finish_calibration(lane, record_log2, lfsr_seed, result);
  endtask

  function automatic int random_seed();
    return 1 + setup_draw(65535);
  endfunction

  task automatic inl_plant(input int peak_milli, input bit steps, input int noise_milli);
    for (int lane = 0; lane < LANES; lane++) plant_random_inl(lane, peak_milli, int'(steps));
    plant_noise(noise_milli);
  endtask

  `include "ost_tb_tests.svh"
  `include "ost_tb_abs_tests.svh"
  `include "ost_tb_host_tests.svh"
  `include "ost_tb_spec_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "identity";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    model_configure(LANES, CODE_W);
    model_bin_width(BIN_W);
    model_register_map(LANES, CODE_W, BIN_W);
    plant_reset(seed);
    errors = 0;
    cycle = 0;
    init_zero = 0;
    watchdog_limit = 2_000_000;
    checking = 1'b0;
    in_reset = 1'b0;
    valid_percent = 100;
    boundary_permille = 0;
    boundary_in_gaps = 1'b0;
    check_first_reset_cycle = 1'b0;
    reset_at_request_rise = 1'b0;
    trace_words = 0;
    capture_file = 0;
    capture_left = 0;
    commit_policy = 0;
    boundary_timeout = 0;
    claim_blocked = 1'b0;
    arm_loose = 1'b0;
    words_checked = 0;
    latency_min = 0;
    latency_max = 0;
    first_output_cycle = -1;
    rst_n = 1'b0;
    transfers_started = 0;
    transfers_ended = 0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    cal_ack = 1'b0;
    adc_code = '0;
    adc_overrange = '0;
    adc_valid = 1'b0;
    acq_boundary = 1'b0;
    $display("test %s seed %0d", test_name, seed);

    // rst_n is low from the start, so the random start state only meets the reset
    block_reset(4);
    if (absolute_test(test_name)) run_absolute_test();
    else if (spec_test(test_name)) run_spec_test();
    else run_test();
    finish_test();
  end

endmodule
