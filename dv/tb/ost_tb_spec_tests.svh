// register map, interrupt, collisions and saturation against the interface reference
import "DPI-C" function void model_bin_width(input int bin_width);
import "DPI-C" function void model_register_map(
  input int lanes,
  input int code_width,
  input int bin_width
);
import "DPI-C" function int model_register_count();
import "DPI-C" function void model_schedule_overrange_mode(
  input int mode,
  input longint access_cycle
);
import "DPI-C" function int model_register_offset(input int index);
import "DPI-C" function int model_register_access(input int index);
import "DPI-C" function int model_register_reset(input int index);
import "DPI-C" function int model_register_fields(input int index);
import "DPI-C" function int model_register_stored(input int index);
import "DPI-C" function int model_register_refused(
  input int offset,
  input int value
);

localparam int ACCESS_READ_WRITE = 0;
localparam int ACCESS_READ_ONLY = 1;
localparam int ACCESS_ACTION = 2;
localparam int ACCESS_CLEAR = 3;

localparam int IRQ_CAL_DONE = 0;
localparam int IRQ_CAL_REFUSED = 1;
localparam int IRQ_COMMIT = 2;
localparam int IRQ_CMD_REFUSED = 4;
localparam int IRQ_ROUND_DONE = 5;
localparam logic [31:0] IRQ_ALL = 32'h3F;
localparam int CLAIM_RECORD_LOG2 = 14;
localparam longint SATURATED_BIN = (longint'(1) << BIN_W) - 1;

// irq of every cycle, sampled mid-cycle
bit irq_tracing;
bit irq_trace[longint];

always @(negedge clk) if (irq_tracing) irq_trace[cycle] = irq;

function automatic bit irq_in(input longint at);
  if (!irq_trace.exists(at)) return 1'b0;
  return irq_trace[at];
endfunction

// an aligned register read; with `later` set its setup phase is one cycle further on
task automatic read_at(input logic [15:0] address, input bit later, output logic [31:0] data,
                       output longint setup_cycle);
  bit error;
  if (later) @(posedge clk);
  apb_transfer(1'b0, address, '0, 4'h0, 1'b1, data, error);
  setup_cycle = last_access_cycle - 1;
  if (error) fail($sformatf("read of 0x%03h gave pslverr", address));
endtask

// a CMD write whose command cycle is returned, with no model bookkeeping
task automatic raw_command(input logic [31:0] bits, input logic [3:0] strobe,
                           output longint command_cycle);
  logic [31:0] unused;
  bit error;
  @(posedge clk);
  apb_transfer(1'b1, REG_CMD, bits, strobe, 1'b1, unused, error);
  command_cycle = last_access_cycle + 1;
  if (error) fail($sformatf("CMD write 0x%08h strobe %b gave pslverr", bits, strobe));
endtask

// Register map

task automatic check_reset_values(input string when);
  for (int i = 0; i < model_register_count(); i++)
    reg_check(16'(model_register_offset(i)), model_register_reset(i), '1, $sformatf(
              "register 0x%03h %s", model_register_offset(i), when));
endtask

// one write of a read-write register, refused exactly when the field value after the strobes is
task automatic write_expect(input logic [15:0] address, input logic [31:0] value,
                            input logic [3:0] strobe, input logic [31:0] stored,
                            inout logic [31:0] current);
  logic [31:0] merged;
  bit refused;
  merged = current;
  for (int b = 0; b < 4; b++) if (strobe[b]) merged[8*b+:8] = value[8*b+:8];
  refused = model_register_refused(int'(address), int'(merged)) != 0;
  reg_write_strobe(address, value, strobe, refused);
  if (!refused) current = merged & stored;
  reg_check(address, current, '1, $sformatf(
            "register 0x%03h after 0x%08h with strobes %b", address, value, strobe));
endtask

task automatic sweep_read_write(input logic [15:0] address, input logic [31:0] reset,
                                input logic [31:0] stored);
  logic [31:0] current;
  logic [31:0] patterns[$];
  current  = reset;
  patterns = '{32'hFFFF_FFFF, 32'h0, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_FFD4, 32'hFFFF_FFF0};
  foreach (patterns[i]) write_expect(address, patterns[i], 4'hF, stored, current);
  repeat (8) begin
    write_expect(address, {16'(setup_draw(65536)), 16'(setup_draw(65536))}, 4'hF, stored,
                 current);
    write_expect(address, {16'(setup_draw(65536)), 16'(setup_draw(65536))}, 4'(setup_draw(16)),
                 stored, current);
  end
  write_expect(address, '0, 4'h0, stored, current);
  write_expect(address, reset, 4'hF, stored, current);
endtask

// A field is refused by its value after the strobes, so a refused value in bytes that are not
// written is no error.
task automatic strobe_refusals();
  logic [31:0] current;
  current = 32;
  write_expect(REG_RECORD_LOG2, 32'd9, 4'b1110, 32'h3F, current);
  write_expect(REG_RECORD_LOG2, 32'd0, 4'b0000, 32'h3F, current);
  write_expect(REG_RECORD_LOG2, 32'h0000_0F00, 4'b0010, 32'h3F, current);
  write_expect(REG_RECORD_LOG2, 32'd9, 4'b0001, 32'h3F, current);
  current = 32'hACE1;
  write_expect(REG_LFSR_SEED, 32'h0000_0100, 4'hF, 32'hFFFF, current);
  write_expect(REG_LFSR_SEED, 32'h0, 4'b0001, 32'hFFFF, current);
  write_expect(REG_LFSR_SEED, 32'h0, 4'b1100, 32'hFFFF, current);
  write_expect(REG_LFSR_SEED, 32'h0, 4'b0010, 32'hFFFF, current);
  write_expect(REG_LFSR_SEED, 32'hACE1, 4'hF, 32'hFFFF, current);
  current = 0;
  write_expect(REG_TABLE_SEL, 32'h1F, 4'b1110, 32'h1F, current);
  write_expect(REG_TABLE_SEL, 32'h1F, 4'b0001, 32'h1F, current);
endtask

// CTRL: the W1 bits read 0, START is refused with CAL_RESET, and a byte not written carries no bit
task automatic ctrl_cases();
  logic [31:0] status;
  reg_write_strobe(REG_CTRL, 32'hFFFF_FFF4, 4'hF, 1'b0);
  reg_check(REG_CTRL, 32'h114, '1, "CTRL with every bit but START, STOP and CAL_RESET");
  reg_write(REG_CTRL, 0);
  reg_check(REG_CTRL, 0, '1, "CTRL cleared");
  reg_write(REG_CTRL, 1 << CTRL_STOP);
  reg_check(REG_CTRL, 0, '1, "CTRL after STOP");
  reg_write(REG_CTRL, 1 << CTRL_CAL_RESET);
  reg_check(REG_CTRL, 0, '1, "CTRL after CAL_RESET");
  wait_cycles(4);
  reg_check(REG_STATUS, 0, 32'h8000_0F0F, "STATUS after CAL_RESET with no calibration");
  reg_write_strobe(REG_CTRL, (1 << CTRL_MODE) | (1 << CTRL_COMMIT_POLICY), 4'b0001, 1'b0);
  reg_check(REG_CTRL, 1 << CTRL_MODE, '1, "CTRL after a write of byte 0");
  reg_write_strobe(REG_CTRL, 0, 4'b0010, 1'b0);
  reg_check(REG_CTRL, 1 << CTRL_MODE, '1, "CTRL after a write of byte 1");
  reg_write_strobe(REG_CTRL, (1 << CTRL_START) | (1 << CTRL_CAL_RESET), 4'hF, 1'b1);
  reg_check(REG_CTRL, 1 << CTRL_MODE, '1, "CTRL after START with CAL_RESET");
  reg_write(REG_CTRL, 0);

  // START in a byte that is not written starts nothing, even with an empty mask
  reg_write(REG_IRQ_STATUS, '1);
  reg_write(REG_LANE_MASK, 0);
  reg_write_strobe(REG_CTRL, (1 << CTRL_START) | (1 << CTRL_CAL_RESET), 4'b0000, 1'b0);
  reg_write_strobe(REG_CTRL, 1 << CTRL_START, 4'b1110, 1'b0);
  wait_cycles(8);
  reg_check(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after START in a byte not written");
  reg_read(REG_STATUS, status);
  if (status[STATUS_BUSY] || status[3:0] != SEQ_IDLE)
    fail($sformatf("STATUS 0x%08h after START in a byte not written", status));

  // an empty mask ends its round at once
  reg_write(REG_CTRL, 1 << CTRL_START);
  wait_cycles(8);
  reg_check(REG_IRQ_STATUS, 1 << IRQ_ROUND_DONE, '1, "IRQ_STATUS after a round of no sub-ADC");
  reg_check(REG_STATUS, 0, 32'h8000_0F0F, "STATUS after a round of no sub-ADC");
  reg_write(REG_IRQ_STATUS, '1);
  reg_write(REG_LANE_MASK, (1 << LANES) - 1);
  reg_check(REG_CTRL, 0, '1, "CTRL");
endtask

// CMD reads 0, a write with no command bit is no command, and only byte 0 carries command bits
task automatic command_register_cases();
  longint command_cycle;
  logic [31:0] data;
  command(1 << CMD_RELEASE, int'(COMMAND_NOT_ALLOWED), command_cycle);
  reg_write(REG_CMD, 32'hFFFF_F000);
  reg_check(REG_CMD_STATUS, 32'h101, '1, "CMD_STATUS after a CMD write without a command bit");
  reg_write(REG_CMD, 32'h0000_0F00);
  reg_check(REG_CMD_STATUS, 32'h101, '1, "CMD_STATUS after a CMD write of the lane alone");
  reg_write_strobe(REG_CMD, 1 << CMD_CLAIM, 4'b1110, 1'b0);
  reg_check(REG_CMD_STATUS, 32'h101, '1, "CMD_STATUS after CLAIM in a byte not written");
  reg_check(REG_STATUS, {11'd0, 5'(LANES), 1'b0, 3'(SPARE_FREE), 12'd0}, 32'h001F_7000,
            "spare after CLAIM in a byte not written");
  reg_check(REG_CMD, 0, '1, "CMD");

  // one command bit among reserved bits is carried out
  reg_write(REG_CMD, 32'hFFFF_F000 | (1 << CMD_CLAIM));
  if (model_command_claim() != int'(COMMAND_OK)) fail("the model refused CLAIM in FREE");
  reg_check(REG_CMD_STATUS, 0, '1, "CMD_STATUS after CLAIM with reserved bits");
  reg_check(REG_CMD, 0, '1, "CMD after a command");

  // a lane the build does not have, then two command bits under one strobe
  for (int lane = LANES; lane < 16; lane++) host_command(KIND_COMMIT, lane);
  reg_write_strobe(REG_CMD, (1 << CMD_CLAIM) | (1 << CMD_RELEASE), 4'b0001, 1'b0);
  reg_check(REG_CMD_STATUS, 32'h104, '1, "CMD_STATUS after two command bits");
  host_command(KIND_RELEASE, 0);
  reg_check(REG_STATUS, {11'd0, 5'(LANES), 1'b0, 3'(SPARE_FREE), 12'd0}, 32'h001F_7000,
            "spare after RELEASE");
  reg_read(REG_IRQ_STATUS, data);
  if (!data[IRQ_CMD_REFUSED]) fail("IRQ_STATUS.CMD_REFUSED not set by the refused commands");
  reg_write(REG_IRQ_STATUS, '1);
endtask

// Reads set up in a command cycle see its result in CMD_STATUS and STATUS.BUSY only.
task automatic command_cycle_reads();
  longint command_cycle;
  longint setup_cycle;
  logic [31:0] data;
  logic [31:0] status;
  logic [31:0] unused;
  bit error;
  command(1 << CMD_RELEASE, int'(COMMAND_NOT_ALLOWED), command_cycle);
  raw_command(1 << CMD_CLAIM, 4'hF, command_cycle);
  read_at(REG_CMD_STATUS, 1'b0, data, setup_cycle);
  if (setup_cycle != command_cycle) fail("CMD_STATUS read not set up in the command cycle");
  if (data != 0) fail($sformatf("CMD_STATUS 0x%03h in the command cycle of an accepted CLAIM", data));
  if (model_command_claim() != int'(COMMAND_OK)) fail("the model refused CLAIM");
  raw_command(1 << CMD_RELEASE, 4'hF, command_cycle);
  read_at(REG_STATUS, 1'b0, data, setup_cycle);
  if (data[14:12] != SPARE_HOST)
    fail($sformatf("STATUS.SPARE_STATE %0d in the command cycle of RELEASE, before its result",
                   data[14:12]));
  if (model_command_release() != int'(COMMAND_OK)) fail("the model refused RELEASE");
  reg_check(REG_STATUS, {17'd0, 3'(SPARE_FREE), 12'd0}, 32'h0000_7000, "spare after RELEASE");

  // START, then the calibration reset
  reg_write(REG_LANE_MASK, 1);
  @(posedge clk);
  apb_transfer(1'b1, REG_CTRL, 1 << CTRL_START, 4'hF, 1'b1, unused, error);
  command_cycle = last_access_cycle + 1;
  read_at(REG_STATUS, 1'b0, status, setup_cycle);
  if (setup_cycle != command_cycle || !status[STATUS_BUSY])
    fail($sformatf("STATUS 0x%08h set up in cycle %0d, the START command cycle is %0d", status,
                   setup_cycle, command_cycle));
  reg_write(REG_CTRL, 1 << CTRL_CAL_RESET);
  wait_idle(status);
  reg_write(REG_LANE_MASK, (1 << LANES) - 1);
  reg_write(REG_IRQ_STATUS, '1);
endtask

// The windows of a smaller build repeat through their address range, and a slot field of a
// sub-ADC the build lacks makes the order no permutation.
task automatic small_build_cases();
  longint command_cycle;
  logic [31:0] data;
  logic [31:0] pending;
  int spare;
  int word;
  bit error;
  pending = 32'h0;
  for (int slot = 0; slot < LANES; slot++) pending[4*slot+:4] = 4'(slot);
  pending[(4 * (LANES - 1)) % 32+:4] = 4'(LANES);
  reg_write(REG_ORDER_PENDING0, pending);
  command(1 << CMD_ORDER_APPLY, int'(COMMAND_NOT_PERMUTATION), command_cycle);
  reg_write(REG_ORDER_PENDING0, model_register_reset(6));
  reg_check(REG_ORDER_ACTIVE0, model_register_reset(6), '1, "ORDER_ACTIVE0 after the refused order");

  host_command(KIND_CLAIM, 0);
  spare = model_spare();
  reg_write(REG_TABLE_SEL, spare);
  for (int i = 0; i < 8; i++) begin
    word = setup_draw(TABLE_WORDS);
    data = {16'(setup_draw(65536)), 16'(setup_draw(65536))};
    if (model_host_write(spare, word, int'(data)) == 0) fail("the model refused a spare write");
    reg_write(TABLE_WINDOW + 16'(4 * (word + int'(TABLE_WORDS) * (1 + setup_draw(
              (2048 / TABLE_WORDS) - 1)))), data);
  end
  check_table(spare, 1);
  for (int i = 0; i < 8; i++) begin
    word = setup_draw(2048);
    apb_transfer(1'b0, TABLE_WINDOW + 16'(4 * word), '0, 4'h0, 1'b0, data, error);
    if (error || data !== 32'(model_table_word(spare, word % int'(TABLE_WORDS))))
      fail($sformatf("table window word %0d: 0x%08h, expected word %0d of the spare", word, data,
                     word % int'(TABLE_WORDS)));
  end
  host_command(KIND_RELEASE, 0);
endtask

task automatic test_reg_map();
  int count;
  int offset;
  logic [31:0] data;
  bit error;
  bit known[int];
  valid_percent = 0;
  wait_init_done();
  count = model_register_count();
  for (int i = 0; i < count; i++) known[model_register_offset(i)] = 1'b1;

  check_reset_values("after the init sweep");

  for (int i = 0; i < count; i++)
    if (model_register_access(i) == ACCESS_READ_WRITE)
      sweep_read_write(16'(model_register_offset(i)), model_register_reset(i),
                       model_register_stored(i));
  strobe_refusals();

  // read-only registers refuse every write, whatever its strobes
  for (int i = 0; i < count; i++)
    if (model_register_access(i) == ACCESS_READ_ONLY) begin
      reg_write_strobe(16'(model_register_offset(i)), '1, 4'hF, 1'b1);
      reg_write_strobe(16'(model_register_offset(i)), '1, 4'h0, 1'b1);
    end
  reg_write_strobe(REG_IRQ_STATUS, '1, 4'hF, 1'b0);

  // addresses outside every register and window
  for (offset = 0; offset < int'(HIST_WINDOW); offset += 4) begin
    if (known.exists(offset)) continue;
    apb_transfer(1'b0, 16'(offset), '0, 4'h0, 1'b0, data, error);
    if (!error) fail($sformatf("read of 0x%04h returned 0x%08h without pslverr", offset, data));
    reg_write_strobe(16'(offset), '1, 4'hF, 1'b1);
  end
  for (offset = 'hA000; offset <= 'hFFFC; offset += 'h3C) begin
    apb_transfer(1'b0, 16'(offset & 'hFFFC), '0, 4'h0, 1'b0, data, error);
    if (!error) fail($sformatf("read of 0x%04h returned 0x%08h without pslverr", offset, data));
    reg_write_strobe(16'(offset & 'hFFFC), '1, 4'hF, 1'b1);
  end

  // first and last word of each window
  check_hist_bins(1, 0, 0);
  check_hist_bins(0, int'(CODES) - 1, int'(CODES) - 1);
  apb_transfer(1'b0, 16'h7FFC, '0, 4'h0, 1'b0, data, error);
  if (error || data != 0) fail($sformatf("last histogram window word: 0x%08h, pslverr %0d", data, error));
  reg_write(REG_TABLE_SEL, LANES);
  apb_transfer(1'b0, 16'h9FFC, '0, 4'h0, 1'b0, data, error);
  if (error || data !== 32'(model_table_word(LANES, (int'(TABLE_WORDS) - 1))))
    fail($sformatf("last table window word: 0x%08h, pslverr %0d", data, error));
  reg_write(REG_TABLE_SEL, 0);

  ctrl_cases();
  check_reset_values("after the refused writes");
  command_register_cases();
  command_cycle_reads();
  if (LANES < ost_pkg::LANES) small_build_cases();

  valid_percent = 100;
  wait_cycles(500);
endtask

// Interrupt

task automatic irq_clear();
  reg_write(REG_IRQ_STATUS, '1);
  wait_cycles(4);
  if (irq) fail("irq high after IRQ_STATUS was cleared");
endtask

task automatic expect_irq_status(input logic [31:0] expected, input string name);
  reg_check(REG_IRQ_STATUS, expected, '1, $sformatf("IRQ_STATUS %s", name));
endtask

task automatic test_irq_events();
  longint command_cycle;
  longint setup_cycle;
  longint access_cycle;
  logic [31:0] data;
  logic [31:0] status;
  int lanes[2];
  int lfsr_seed;
  int result;
  int commits;
  plant_uniform(1_000_000, 1_500_000);
  valid_percent  = 100;
  watchdog_limit = 4_000_000;
  wait_init_done();
  set_limit(REG_LIM_INL, 'h400);
  lanes[0] = setup_draw(LANES - 1);
  lanes[1] = lanes[0] + 1 + setup_draw(LANES - 1 - lanes[0]);
  irq_tracing = 1'b1;
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);

  // a refused command: not seen by a read set up in its command cycle, IRQ_RAW for one cycle,
  // irq from two cycles after it
  raw_command(1 << CMD_RELEASE, 4'hF, command_cycle);
  read_at(REG_IRQ_STATUS, 1'b0, data, setup_cycle);
  if (setup_cycle != command_cycle) fail("IRQ_STATUS read not set up in the command cycle");
  if (data != 0)
    fail($sformatf("IRQ_STATUS 0x%02h in the command cycle, where only CMD_STATUS and STATUS.BUSY show the command", data));
  read_at(REG_IRQ_RAW, 1'b0, data, setup_cycle);
  if (data != 0)
    fail($sformatf("IRQ_RAW 0x%02h two cycles after the command cycle", data));
  if (irq_in(command_cycle + 1) || !irq_in(command_cycle + 2))
    fail($sformatf("irq %0d%0d%0d in the three cycles from the command cycle",
                   irq_in(command_cycle), irq_in(command_cycle + 1), irq_in(command_cycle + 2)));
  irq_clear();
  raw_command(1 << CMD_RELEASE, 4'hF, command_cycle);
  read_at(REG_IRQ_RAW, 1'b1, data, setup_cycle);
  if (setup_cycle != command_cycle + 1) fail("IRQ_RAW read not set up after the command cycle");
  if (data != (1 << IRQ_CMD_REFUSED))
    fail($sformatf("IRQ_RAW 0x%02h in the cycle after a refused command", data));
  expect_irq_status(1 << IRQ_CMD_REFUSED, "after a refused command");

  // W1C clears only the bits written as 1 in bytes written
  reg_write(REG_IRQ_STATUS, 0);
  reg_write(REG_IRQ_STATUS, IRQ_ALL & ~(1 << IRQ_CMD_REFUSED));
  reg_write_strobe(REG_IRQ_STATUS, '1, 4'b1110, 1'b0);
  expect_irq_status(1 << IRQ_CMD_REFUSED, "after writes that clear other bits");
  if (!irq) fail("irq low with CMD_REFUSED set and enabled");
  reg_write(REG_IRQ_STATUS, 1 << IRQ_CMD_REFUSED);
  access_cycle = last_access_cycle;
  wait_cycles(4);
  if (irq_in(access_cycle + 2)) fail("irq high two cycles after the clear");
  expect_irq_status(0, "after its clear");

  // a status bit is set whatever the enable, and irq follows the enable
  reg_write(REG_IRQ_ENABLE, 0);
  host_command(KIND_DISCARD, 0);
  wait_cycles(6);
  if (irq) fail("irq high with IRQ_ENABLE 0");
  expect_irq_status(1 << IRQ_CMD_REFUSED, "with IRQ_ENABLE 0");
  reg_write(REG_IRQ_ENABLE, 1 << IRQ_COMMIT);
  wait_cycles(6);
  if (irq) fail("irq high with only COMMIT enabled");
  reg_write(REG_IRQ_ENABLE, 1 << IRQ_CMD_REFUSED);
  access_cycle = last_access_cycle;
  wait_cycles(4);
  if (irq_in(access_cycle + 1) || !irq_in(access_cycle + 2))
    fail($sformatf("irq %0d%0d after the enable's access phase", irq_in(access_cycle + 1),
                   irq_in(access_cycle + 2)));
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);
  irq_clear();

  // a round cut short by the calibration reset: CAL_REFUSED without ROUND_DONE
  start_round((16'd1 << lanes[0]) | (16'd1 << lanes[1]), 14, random_seed(), 0);
  wait_cycles(300);
  reg_write(REG_CTRL, 1 << CTRL_CAL_RESET);
  wait_idle(status);
  if (status[11:8] != RESULT_RESET_ABORT)
    fail($sformatf("STATUS.RESULT %0d after the calibration reset", status[11:8]));
  expect_irq_status(1 << IRQ_CAL_REFUSED, "after a round cut by the calibration reset");
  irq_clear();

  // an accepted calibration: CAL_DONE, COMMIT and ROUND_DONE
  calibrate_lane(lanes[0], 14, random_seed(), result);
  if (result != int'(RESULT_OK)) fail($sformatf("model result %0d", result));
  expect_irq_status((1 << IRQ_CAL_DONE) | (1 << IRQ_COMMIT) | (1 << IRQ_ROUND_DONE),
                    "after one accepted calibration");
  irq_clear();

  // STOP in the first calibration of two: it finishes, the second never starts
  lfsr_seed = random_seed();
  start_round((16'd1 << lanes[0]) | (16'd1 << lanes[1]), 14, lfsr_seed, 0);
  poll_state(SEQ_ACCUMULATE, status);
  reg_write(REG_CTRL, 1 << CTRL_STOP);
  commits = model_commits();
  predict_calibration(lanes[0], 14, lfsr_seed, result);
  if (result != int'(RESULT_OK)) fail($sformatf("model result %0d", result));
  wait_idle(status);
  if (int'(status[11:8]) != result)
    fail($sformatf("STATUS.RESULT %0d after STOP, expected %0d", status[11:8], result));
  wait_cycles(4 * int'(OUTPUT_LATENCY));
  if (model_commits() != commits + 1) fail("the calibration before STOP did not commit");
  check_map();
  check_table(model_map(lanes[0]), 1);
  expect_irq_status((1 << IRQ_CAL_DONE) | (1 << IRQ_COMMIT), "after a round stopped by STOP");
  wait_cycles(3000);
  reg_read(REG_STATUS, status);
  if (status[STATUS_BUSY] || status[3:0] != SEQ_IDLE)
    fail($sformatf("STATUS 0x%08h: the round went on after STOP", status));
  irq_clear();

  // STOP in the last calibration of a round cuts nothing short, so the round is done
  lfsr_seed = random_seed();
  start_round(16'd1 << lanes[1], 14, lfsr_seed, 0);
  poll_state(SEQ_ACCUMULATE, status);
  reg_write(REG_CTRL, 1 << CTRL_STOP);
  finish_calibration(lanes[1], 14, lfsr_seed, result);
  expect_irq_status((1 << IRQ_CAL_DONE) | (1 << IRQ_COMMIT) | (1 << IRQ_ROUND_DONE),
                    "after STOP in the last calibration of its round");
  irq_tracing = 1'b0;
endtask

// Where requests meet

// A cancel whose command cycle is `delta` cycles after the cycle of the word that a pulse selects
task automatic cancel_against_selection(input int delta, input int lane);
  longint pulse_cycle;
  longint command_cycle;
  logic [31:0] status;
  int commits;
  int expected;
  host_command(KIND_CLAIM, 0);
  load_spare(4);
  set_policy(1, 0);
  boundary_permille = 0;
  host_command(KIND_COMMIT, lane);
  wait_cycles(20);
  commits = model_commits();
  @(posedge clk);
  pulse_cycle = cycle + 4 - longint'(delta);
  for (longint c = pulse_cycle; c <= pulse_cycle + 3; c++)
    forced_inputs[c] = 2'(c == pulse_cycle ? INPUTS_WORD_PULSE : INPUTS_WORD);
  @(posedge clk);
  aligned_command(KIND_CANCEL, 0, command_cycle);
  if (command_cycle != pulse_cycle + longint'(delta))
    fail($sformatf("cancel in cycle %0d, meant for %0d", command_cycle, pulse_cycle + delta));
  expected = delta == 0 ? int'(COMMAND_OK) : int'(COMMAND_NOT_ALLOWED);
  if (model_command_result() != expected)
    fail($sformatf("cancel %0d cycles after the pulse word: the model gave %0d, not %0d", delta,
                   model_command_result(), expected));
  wait_cycles(40);
  if (model_commits() != commits + (delta == 0 ? 0 : 1))
    fail($sformatf("cancel %0d cycles after the pulse word: %0d commits", delta,
                   model_commits() - commits));
  reg_read(REG_STATUS, status);
  if (status[STATUS_ARMED]) fail("STATUS.ARMED high after the cancel or the commit");
  check_map();
  if (delta == 0) host_command(KIND_RELEASE, 0);
  note($sformatf("cancel %0d cycles after the pulse word: CMD_STATUS %0d", delta, expected));
endtask

// A read set up two cycles after the selected word sees the commit.
task automatic commit_visible(input int lane);
  longint pulse_cycle;
  longint setup_cycle;
  logic [31:0] data;
  logic [31:0] expected;
  bit error;
  int commits;
  int generation;
  host_command(KIND_CLAIM, 0);
  load_spare(4);
  set_policy(1, 0);
  boundary_permille = 0;
  host_command(KIND_COMMIT, lane);
  wait_cycles(20);
  generation = model_generation();
  commits = model_commits();
  @(posedge clk);
  pulse_cycle = cycle + 2;
  for (longint c = pulse_cycle; c <= pulse_cycle + 4; c++)
    forced_inputs[c] = 2'(c == pulse_cycle ? INPUTS_WORD_PULSE : INPUTS_WORD);
  repeat (3) @(posedge clk);
  apb_transfer(1'b0, REG_GENERATION, '0, 4'h0, 1'b1, data, error);
  setup_cycle = last_access_cycle - 1;
  if (setup_cycle != pulse_cycle + 2)
    fail($sformatf("GENERATION read set up in cycle %0d, meant for %0d", setup_cycle,
                   pulse_cycle + 2));
  if (error || data != 32'((generation + 1) % 65536))
    fail($sformatf("GENERATION %0d two cycles after the selected word, expected %0d", data,
                   (generation + 1) % 65536));
  apb_transfer(1'b0, REG_MAP0 + 16'(4 * (lane / 4)), '0, 4'h0, 1'b1, data, error);
  expected = '0;
  for (int j = 0; j < 4; j++) expected[8*j+:5] = 5'(model_map(4 * (lane / 4) + j));
  if (error || data !== expected)
    fail($sformatf("MAP%0d 0x%08h four cycles after the selected word, expected 0x%08h",
                   lane / 4, data, expected));
  wait_cycles(2 * int'(OUTPUT_LATENCY));
  if (model_commits() != commits + 1) fail("the pulse word was not marked on the output");
  await_commit(commits, 20, "commit read back two cycles after its word");
endtask

// spare state and phase offsets of the build's claim, from STATUS read back to back
task automatic find_claim(input longint last_cycle, output longint free_offset, output longint claimed_offset);
  logic [31:0] status;
  bit error;
  longint sample;
  free_offset = -1;
  claimed_offset  = -1;
  @(posedge clk);
  do begin
    apb_transfer(1'b0, REG_STATUS, '0, 4'h0, 1'b1, status, error);
    sample = last_access_cycle - 1 - last_cycle;
    if (status[14:12] != SPARE_BUILD) free_offset = sample;
    else claimed_offset = sample;
  end while (claimed_offset < 0 && sample < 60_000 && status[STATUS_BUSY]);
endtask

task automatic record_last_cycle(input int record_log2, output longint record_index,
                                 output longint last_cycle);
  logic [31:0] status;
  longint last_word;
  poll_state(SEQ_ACCUMULATE, status);
  read_wide(REG_RECORD_INDEX_LO, record_index);
  last_word = record_index + (longint'(1) << record_log2) - 1;
  while (model_word_count() <= last_word) @(posedge clk);
  last_cycle = model_word_cycle(last_word);
endtask

// A host CLAIM against the build's claim: OK before it (the build then finds the spare taken),
// BUSY in its cycle, NOT_ALLOWED after it.
task automatic claim_sweep(input int lane);
  longint free_offset;
  longint claimed_offset;
  longint record_index;
  longint last_cycle;
  longint target;
  logic [31:0] data;
  logic [31:0] status;
  bit error;
  int outcome;
  int lfsr_seed;
  int result;
  int commits;
  int busy_count;
  int last_outcome;
  string pattern;
  lfsr_seed = random_seed();
  start_calibration(lane, CLAIM_RECORD_LOG2, lfsr_seed, 0);
  record_last_cycle(CLAIM_RECORD_LOG2, record_index, last_cycle);
  find_claim(last_cycle, free_offset, claimed_offset);
  if (claimed_offset < 0) begin
    fail("the build's claim was not seen");
    return;
  end
  note($sformatf("build claim after the record's last word: not yet at %0d, made by %0d", free_offset,
                 claimed_offset));
  predict_after_claim(lane, CLAIM_RECORD_LOG2, lfsr_seed, record_index, 1'b1);

  busy_count = 0;
  last_outcome = int'(COMMAND_OK);
  pattern = "";
  for (longint offset = free_offset - 3; offset <= claimed_offset + 2; offset++) begin
    start_calibration(lane, CLAIM_RECORD_LOG2, lfsr_seed, 0);
    record_last_cycle(CLAIM_RECORD_LOG2, record_index, last_cycle);
    target = last_cycle + offset;
    transfer_at(target, 1'b1, REG_CMD, 1 << CMD_CLAIM, data, error);
    reg_read(REG_CMD_STATUS, data);
    outcome = int'(data[3:0]);
    pattern = {pattern, $sformatf(" %0d:%0d", offset, outcome)};
    if (outcome == int'(COMMAND_BUSY)) busy_count++;
    if ((last_outcome == int'(COMMAND_NOT_ALLOWED) && outcome != int'(COMMAND_NOT_ALLOWED)) ||
        (last_outcome == int'(COMMAND_BUSY) && outcome != int'(COMMAND_NOT_ALLOWED)))
      fail($sformatf("CLAIM %0d cycles after the last word: %0d after %0d", offset, outcome,
                     last_outcome));
    if (!(outcome inside {int'(COMMAND_OK), int'(COMMAND_BUSY), int'(COMMAND_NOT_ALLOWED)}))
      fail($sformatf("CLAIM %0d cycles after the last word: code %0d", offset, outcome));
    last_outcome = outcome;
    if (outcome == int'(COMMAND_OK)) void'(model_command_claim());
    predict_after_claim(lane, CLAIM_RECORD_LOG2, lfsr_seed, record_index, outcome != int'(COMMAND_OK));
    if (outcome == int'(COMMAND_OK)) host_command(KIND_RELEASE, 0);
  end
  note($sformatf("CLAIM outcomes by offset from the last word:%s", pattern));
  if (busy_count != 1)
    fail($sformatf("%0d CLAIMs refused with BUSY, expected exactly the one in the claim cycle",
                   busy_count));
endtask

task automatic predict_after_claim(input int lane, input int record_log2, input int lfsr_seed,
                                   input longint record_index, input bit claim_ok);
  int result;
  int commits;
  commits = model_commits();
  result  = model_calibrate(record_index, record_log2, lane, lfsr_seed, int'(claim_ok));
  if (claim_ok && result == int'(RESULT_SPARE_BUSY))
    fail($sformatf("lane %0d: the model gave SPARE_BUSY with the spare free", lane));
  if (!claim_ok && result != int'(RESULT_SPARE_BUSY))
    fail($sformatf("lane %0d: with the spare taken the model gave %0d", lane, result));
  if (result == int'(RESULT_OK)) model_arm_build(lane, 0);
  check_calibration(lane, result, commits);
endtask

task automatic test_collisions();
  int lanes[2];
  int codes[2];
  int commits;
  int result;
  int lfsr_seed;
  longint command_cycle;
  longint record_index;
  longint start;
  logic [31:0] status;
  logic [31:0] data;
  bit error;
  plant_uniform(1_000_000, 1_500_000);
  valid_percent  = 100;
  watchdog_limit = 8_000_000;
  wait_init_done();
  set_limit(REG_LIM_INL, 'h400);
  lanes[0] = setup_draw(LANES);
  lanes[1] = (lanes[0] + 1 + setup_draw(LANES - 1)) % LANES;

  // a commit armed, every second spare command refused, a record held back until it completes
  host_command(KIND_CLAIM, 0);
  load_spare(16);
  set_policy(1, 0);
  boundary_permille = 0;
  commits = model_commits();
  host_command(KIND_COMMIT, lanes[0]);
  command((1 << CMD_COMMIT) | (lanes[1] << CMD_LANE_LSB), int'(COMMAND_NOT_ALLOWED),
          command_cycle);
  command(1 << CMD_REVERT, int'(COMMAND_NOT_ALLOWED), command_cycle);
  command(1 << CMD_CLAIM, int'(COMMAND_NOT_ALLOWED), command_cycle);
  command(1 << CMD_RELEASE, int'(COMMAND_NOT_ALLOWED), command_cycle);
  command(1 << CMD_DISCARD, int'(COMMAND_NOT_ALLOWED), command_cycle);
  reg_write(REG_TABLE_SEL, model_spare());
  reg_write_strobe(TABLE_WINDOW + 16'h40, 32'h1234_5678, 4'hF, 1'b1);
  check_table(model_spare(), 1);
  lfsr_seed = random_seed();
  start_calibration(lanes[1], 13, lfsr_seed, 0);
  wait_cycles(int'(CLEAR_CYCLES) + 2000);
  reg_read(REG_STATUS, status);
  if (status[3:0] != SEQ_CLEAR || !status[STATUS_ARMED] || int'(status[27:24]) != lanes[0])
    fail($sformatf("STATUS 0x%08h with a host commit armed and a calibration waiting", status));
  if (model_commits() != commits) fail("the armed commit was selected without a pulse");
  check_map();
  forced_inputs[cycle+4] = 2'(INPUTS_WORD_PULSE);
  await_commit(commits, 20, "armed host commit");
  command(1 << CMD_CANCEL, int'(COMMAND_NOT_ALLOWED), command_cycle);
  commits = model_commits();
  predict_calibration(lanes[1], 13, lfsr_seed, result);
  read_wide(REG_RECORD_INDEX_LO, record_index);
  if (record_index <= model_commit_index())
    fail($sformatf("record opened at word %0d, the armed commit completed at word %0d",
                   record_index, model_commit_index()));
  check_calibration(lanes[1], result, commits);

  // the armed policy is the one of the arming cycle
  boundary_permille = 0;
  host_command(KIND_CLAIM, 0);
  load_spare(4);
  set_policy(1, 0);
  commits = model_commits();
  host_command(KIND_COMMIT, lanes[1]);
  reg_write(REG_CTRL, 0);
  wait_cycles(1000);
  if (model_commits() != commits) fail("a boundary commit was selected after the policy changed");
  reg_read(REG_STATUS, status);
  if (!status[STATUS_ARMED]) fail("STATUS.ARMED low after CTRL.COMMIT_POLICY was written");
  forced_inputs[cycle+4] = 2'(INPUTS_WORD_PULSE);
  await_commit(commits, 20, "boundary commit with the policy written meanwhile");
  commit_policy = 0;

  // a cancel against the selection
  for (int delta = 0; delta < 3; delta++) cancel_against_selection(delta, lanes[delta % 2]);
  commit_visible(lanes[1]);
  set_policy(0, 0);

  // a histogram read that meets a clear waits for its end and sees the bin cleared
  codes[0] = 3900 + setup_draw(190);
  codes[1] = 100 + setup_draw(1000);
  plant_constant(codes[0]);
  lfsr_seed = random_seed();
  calibrate_lane(lanes[0], 10, lfsr_seed, result);
  check_hist_bins(0, codes[0], codes[0]);
  plant_constant(codes[1]);
  reg_write(REG_HIST_SEL, 0);
  lfsr_seed = random_seed();
  start_calibration(lanes[1], 10, lfsr_seed, 0);
  start = start_cycle;
  apb_transfer(1'b0, HIST_WINDOW + 16'(4 * codes[0]), '0, 4'h0, 1'b0, data, error);
  if (error || data != 0)
    fail($sformatf("bin %0d read in the clear: %0d, pslverr %0d, expected 0", codes[0], data,
                   error));
  if (last_access_cycle < start + CLEAR_CYCLES - 1)
    fail($sformatf("histogram read in the clear completed %0d cycles after START, before its end",
                   last_access_cycle - start));
  note($sformatf("histogram read in the clear completed %0d cycles after START",
                 last_access_cycle - start));
  predict_calibration(lanes[1], 10, lfsr_seed, result);
  check_calibration(lanes[1], result, model_commits());

  // the host command against the build's claim
  plant_uniform(1_000_000, 1_500_000);
  claim_sweep(lanes[0]);
  wait_cycles(200);
endtask

// Saturation at the longest record, on a build with narrow bins

task automatic test_saturation();
  int code;
  int lane;
  int result;
  longint count;
  longint eligible;
  longint accepted;
  longint record_index;
  logic [31:0] status;
  logic [31:0] data;
  bit error;
  if (BIN_W >= 20) begin
    fail($sformatf("BIN_W %0d: the bins cannot be filled in a simulation", BIN_W));
    return;
  end
  code = 1 + setup_draw(int'(CODES) - 2);
  lane = setup_draw(LANES);
  plant_constant(code);
  valid_percent  = 100;
  watchdog_limit = 4_000_000;
  wait_init_done();
  reg_check(REG_PARAMS, {2'd0, 6'(BIN_W), 8'(LANES + 1), 8'(CODE_W), 8'(LANES)}, '1, "PARAMS");

  // a complete record twice the bin range: the bin stops at its top, and so does ACCEPTED
  calibrate_lane(lane, BIN_W + 1, random_seed(), result);
  if (model_hist_bin(0, code) != int'(SATURATED_BIN) || model_accepted() != SATURATED_BIN)
    fail("the model did not saturate");
  check_hist_bins(0, code - 1, code + 1);
  check_hist_bins(1, code - 1, code + 1);

  // the longest record: the bin stays full, ACCEPTED stays, ELIGIBLE goes on
  reg_write(REG_RECORD_LOG2, 32);
  reg_write(REG_LANE_MASK, 1 << lane);
  reg_write(REG_CTRL, 1 << CTRL_START);
  poll_state(SEQ_ACCUMULATE, status);
  read_wide(REG_RECORD_INDEX_LO, record_index);
  for (int round = 0; round < 3; round++) begin
    wait_cycles(int'(SATURATED_BIN) + 5000);
    check_record_bin(0, code);
    check_record_bin(1, code);
    read_wide(REG_ACCEPTED_LO, accepted);
    if (accepted != SATURATED_BIN) fail($sformatf("ACCEPTED %0d in the longest record", accepted));
    read_wide(REG_ELIGIBLE_LO, eligible);
    count = model_word_count() - record_index;
    if (eligible > count || eligible < count - 40)
      fail($sformatf("ELIGIBLE %0d with %0d words since the record's first", eligible, count));
    reg_read(REG_STATUS, status);
    if (status[3:0] != SEQ_ACCUMULATE)
      fail($sformatf("SEQ_STATE %0d in the longest record", status[3:0]));
    note($sformatf("longest record: ELIGIBLE %0d, ACCEPTED %0d", eligible, accepted));
  end
  reg_write(REG_CTRL, 1 << CTRL_CAL_RESET);
  wait_idle(status);
  if (status[11:8] != RESULT_RESET_ABORT)
    fail($sformatf("STATUS.RESULT %0d after the calibration reset", status[11:8]));
  check_record_bin(0, code);
  check_record_bin(1, code);
endtask

task automatic check_record_bin(input int select, input int code);
  logic [31:0] data;
  bit error;
  reg_write(REG_HIST_SEL, select);
  apb_transfer(1'b0, HIST_WINDOW + 16'(4 * code), '0, 4'h0, 1'b0, data, error);
  if (error || longint'(data) != (longint'(1) << BIN_W) - 1)
    fail($sformatf("histogram %0d bin %0d: %0d, expected %0d", select, code, data,
                   (longint'(1) << BIN_W) - 1));
  apb_transfer(1'b0, HIST_WINDOW + 16'(4 * ((code + 1) % int'(CODES))), '0, 4'h0, 1'b0, data,
               error);
  if (error || data != 0)
    fail($sformatf("histogram %0d bin %0d: %0d, expected 0", select, code + 1, data));
endtask

// Host access at unaligned addresses

// a transfer at address plus a byte offset, with the outcome of the aligned address
task automatic offset_transfer(input bit write, input logic [15:0] address, input int offset,
                               input logic [31:0] data, input bit expect_error,
                               output logic [31:0] read_data);
  bit error;
  apb_transfer(write, address | 16'(offset), data, 4'hF, 1'b0, read_data, error);
  if (error != expect_error)
    fail($sformatf("%s of 0x%04h: pslverr %0d, expected %0d", write ? "write" : "read",
                   address | 16'(offset), error, expect_error));
endtask

task automatic test_unaligned();
  logic [31:0] data;
  logic [31:0] value;
  logic [31:0] current;
  logic [15:0] address;
  int offset;
  int spare;
  int word;
  int bin;
  int lane;
  int result;
  bit refused;
  bit known[int];
  valid_percent = 0;
  wait_init_done();
  for (int i = 0; i < model_register_count(); i++) known[model_register_offset(i)] = 1'b1;

  // every register read at each byte of its word
  for (int i = 0; i < model_register_count(); i++)
    for (offset = 1; offset < 4; offset++) begin
      address = 16'(model_register_offset(i));
      offset_transfer(1'b0, address, offset, '0, 1'b0, data);
      if (data !== 32'(model_register_reset(i)))
        fail($sformatf("read of 0x%04h: 0x%08h, expected register 0x%03h at 0x%08h",
                       address | 16'(offset), data, address, model_register_reset(i)));
    end

  // writes: read-write registers take the value, read-only ones refuse it
  for (int i = 0; i < model_register_count(); i++) begin
    address = 16'(model_register_offset(i));
    if (address == REG_CTRL || address == REG_CMD || address == REG_IRQ_STATUS) continue;
    offset = 1 + setup_draw(3);
    if (model_register_access(i) == ACCESS_READ_WRITE) begin
      value = {16'(setup_draw(65536)), 16'(setup_draw(65536))};
      refused = model_register_refused(int'(address), int'(value)) != 0;
      offset_transfer(1'b1, address, offset, value, refused, data);
      current = refused ? 32'(model_register_reset(i)) : value & 32'(model_register_stored(i));
      reg_check(address, current, '1, $sformatf("register 0x%03h after a write at 0x%04h", address,
                                                address | 16'(offset)));
      refused = model_register_refused(int'(address), 0) != 0;
      offset_transfer(1'b1, address, 4 - offset, '0, refused, data);
      if (!refused) reg_check(address, 0, '1, $sformatf("register 0x%03h after 0 at 0x%04h", address,
                                                       address | 16'(4 - offset)));
      reg_write(address, model_register_reset(i));
    end else if (model_register_access(i) == ACCESS_READ_ONLY) begin
      offset_transfer(1'b1, address, offset, '1, 1'b1, data);
      reg_check(address, model_register_reset(i), '1, $sformatf(
                "register 0x%03h after a refused write at 0x%04h", address, address | 16'(offset)));
    end
  end

  // a refused field value is refused at every byte address
  offset_transfer(1'b1, REG_RECORD_LOG2, 2, 9, 1'b1, data);
  offset_transfer(1'b1, REG_TABLE_SEL, 3, 32'h1F, 1'b1, data);
  reg_check(REG_RECORD_LOG2, 32, '1, "RECORD_LOG2 after a refused write at 0x012");

  // CTRL, CMD and IRQ_STATUS
  offset_transfer(1'b1, REG_CTRL, 1, (1 << CTRL_MODE) | (1 << CTRL_COMMIT_POLICY), 1'b0, data);
  reg_check(REG_CTRL, (1 << CTRL_MODE) | (1 << CTRL_COMMIT_POLICY), '1, "CTRL after a write at 0x009");
  offset_transfer(1'b1, REG_CTRL, 3, (1 << CTRL_START) | (1 << CTRL_CAL_RESET), 1'b1, data);
  offset_transfer(1'b1, REG_CTRL, 2, 0, 1'b0, data);
  reg_check(REG_CTRL, 0, '1, "CTRL after a write at 0x00A");
  offset_transfer(1'b1, REG_CMD, 1, 1 << CMD_CLAIM, 1'b0, data);
  if (model_command_claim() != int'(COMMAND_OK)) fail("the model refused CLAIM");
  offset_transfer(1'b0, REG_CMD_STATUS, 2, '0, 1'b0, data);
  if (data != 0) fail($sformatf("CMD_STATUS 0x%03h after CLAIM at 0x061", data));
  reg_check(REG_STATUS, {17'd0, 3'(SPARE_HOST), 12'd0}, 32'h0000_7000, "spare after CLAIM at 0x061");
  offset_transfer(1'b1, REG_CMD, 3, 1 << CMD_DISCARD, 1'b0, data);
  reg_check(REG_CMD_STATUS, 32'h101, '1, "CMD_STATUS after DISCARD at 0x063");
  offset_transfer(1'b1, REG_IRQ_STATUS, 2, 1 << IRQ_CMD_REFUSED, 1'b0, data);
  reg_check(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after its clear at 0x0F2");

  // table window: words of the spare, then a live table and a read-only use of the spare
  spare = model_spare();
  reg_write(REG_TABLE_SEL, spare);
  for (int i = 0; i < 12; i++) begin
    word = setup_draw(TABLE_WORDS);
    offset = i % 4;
    value = {16'(setup_draw(65536)), 16'(setup_draw(65536))};
    if (model_host_write(spare, word, int'(value)) == 0) fail("the model refused a spare write");
    offset_transfer(1'b1, TABLE_WINDOW + 16'(4 * word), offset, value, 1'b0, data);
    offset_transfer(1'b0, TABLE_WINDOW + 16'(4 * word), 3 - offset, '0, 1'b0, data);
    if (data !== 32'(model_table_word(spare, word)))
      fail($sformatf("table %0d word %0d at byte offset %0d: 0x%08h, expected 0x%08h", spare, word,
                     3 - offset, data, model_table_word(spare, word)));
  end
  check_table(spare, 1);
  reg_write(REG_TABLE_SEL, 0);
  offset_transfer(1'b1, TABLE_WINDOW + 16'h0010, 2, 32'h1234_5678, 1'b1, data);
  offset_transfer(1'b0, TABLE_WINDOW + 16'h0010, 2, '0, 1'b0, data);
  if (data !== 32'(model_table_word(model_map(0), 4)))
    fail($sformatf("table 0 word 4 at 0x8012: 0x%08h after a refused write", data));
  offset_transfer(1'b0, 16'h9FFC, 3, '0, 1'b0, data);
  if (data !== 32'(model_table_word(model_map(0), int'(TABLE_WORDS) - 1)))
    fail($sformatf("table window at 0x9FFF: 0x%08h", data));
  host_command(KIND_RELEASE, 0);

  // addresses outside every register and window
  for (int i = 0; i < 6; i++) begin
    do address = 16'(4 * setup_draw(int'(HIST_WINDOW) / 4)); while (known.exists(int'(address)));
    offset = 1 + setup_draw(3);
    offset_transfer(1'b0, address, offset, '0, 1'b1, data);
    offset_transfer(1'b1, address, offset, '1, 1'b1, data);
  end
  offset_transfer(1'b0, 16'hA000, 1, '0, 1'b1, data);
  offset_transfer(1'b1, 16'hFFFC, 3, '1, 1'b1, data);
  offset_transfer(1'b0, 16'h3FFC, 3, '0, 1'b1, data);

  // histogram window, with counts in it on the production build
  valid_percent = 100;
  if (LANES == ost_pkg::LANES) begin
    plant_uniform(1_000_000, 1_500_000);
    lane = setup_draw(LANES);
    calibrate_lane(lane, 12, random_seed(), result);
  end
  for (int select = 0; select < 2; select++) begin
    reg_write(REG_HIST_SEL, select);
    for (int i = 0; i < 16; i++) begin
      bin = i < 8 && LANES == ost_pkg::LANES ? 1000 + setup_draw(500) : setup_draw(CODES);
      offset = i % 4;
      offset_transfer(1'b0, HIST_WINDOW + 16'(4 * bin), offset, '0, 1'b0, data);
      if (data !== 32'(model_hist_bin(select, bin)))
        fail($sformatf("histogram %0d bin %0d at byte offset %0d: %0d, expected %0d", select, bin,
                       offset, data, model_hist_bin(select, bin)));
      offset_transfer(1'b1, HIST_WINDOW + 16'(4 * bin), 3 - offset, '1, 1'b1, data);
    end
  end
  offset_transfer(1'b0, 16'h7FFC, 2, '0, 1'b0, data);
  if (data !== 32'(model_hist_bin(1, (int'(CODES) * 4 - 1) % int'(CODES))))
    fail($sformatf("histogram window at 0x7FFE: %0d", data));
  check_hist_bins(0, 1000, 1003);
endtask

// Commands without a command bit, unstrobed bytes of CMD, and STATUS around the init sweep

// a STATUS read whose setup phase is the given init cycle
task automatic status_at(input longint init_target, input logic [31:0] expected);
  logic [31:0] data;
  longint setup_cycle;
  while (init_cycle() + 1 < init_target) @(posedge clk);
  read_at(REG_STATUS, 1'b0, data, setup_cycle);
  if (setup_cycle - init_zero != init_target)
    fail($sformatf("STATUS read set up in init cycle %0d, meant for %0d", setup_cycle - init_zero,
                   init_target));
  if (data !== expected)
    fail($sformatf("STATUS 0x%08h set up in init cycle %0d, expected 0x%08h", data,
                   setup_cycle - init_zero, expected));
endtask

task automatic empty_commands(input logic [31:0] status, input string when);
  logic [31:0] patterns[$];
  patterns = '{32'h0, 32'h0000_0F00, 32'hFFFF_FF00, 32'h0000_0100 | (32'(setup_draw(16)) << 12)};
  reg_write(REG_IRQ_STATUS, '1);
  foreach (patterns[i]) begin
    reg_write(REG_CMD, patterns[i]);
    reg_check(REG_CMD_STATUS, status, '1, $sformatf("CMD_STATUS after CMD 0x%08h %s", patterns[i],
                                                    when));
  end
  reg_write_strobe(REG_CMD, 32'h0000_00FF, 4'b1110, 1'b0);
  reg_check(REG_CMD_STATUS, status, '1, $sformatf("CMD_STATUS after command bits not strobed %s",
                                                  when));
  reg_write_strobe(REG_CMD, 1 << CMD_CLAIM, 4'b0000, 1'b0);
  reg_check(REG_CMD_STATUS, status, '1, $sformatf("CMD_STATUS after CMD with no strobe %s", when));
  reg_check(REG_IRQ_STATUS, 0, '1, $sformatf("IRQ_STATUS after writes without a command %s", when));
endtask

task automatic test_command_bits();
  longint command_cycle;
  logic [31:0] data;
  logic [31:0] sweep_status;
  logic [31:0] idle_status;
  int lane;
  int commits;
  valid_percent = 100;
  sweep_status = 32'h4000_0000 | (32'(LANES) << 16);
  idle_status = 32'(LANES) << 16;

  // in the init sweep, which in a small build is too short for the commands
  status_at(3, sweep_status);
  if (SWEEP_CYCLES >= 1024) begin
    command(1 << CMD_CLAIM, int'(COMMAND_BUSY), command_cycle);
    empty_commands(32'h102, "in the init sweep");
    command((1 << CMD_CLAIM) | (1 << CMD_CURVE_CLEAR), int'(COMMAND_MULTIPLE), command_cycle);
    empty_commands(32'h104, "in the init sweep");
    if (init_cycle() >= SWEEP_CYCLES - 8) fail("the init sweep ended before its cases were done");
  end
  status_at(SWEEP_CYCLES - 2 + (seed % 2), sweep_status);
  status_at(SWEEP_CYCLES + (seed % 2), idle_status);
  wait_init_done();

  // after it
  command(1 << CMD_RELEASE, int'(COMMAND_NOT_ALLOWED), command_cycle);
  empty_commands(32'h101, "after a refused command");
  host_command(KIND_CLAIM, 0);
  empty_commands(32'h000, "after an accepted command");

  // COMMIT with its lane byte not strobed goes to lane 0
  load_spare(8);
  set_policy(0, 0);
  commits = model_commits();
  lane = 1 + setup_draw(LANES - 1);
  reg_write_strobe(REG_CMD, (1 << CMD_COMMIT) | (lane << CMD_LANE_LSB), 4'b1101, 1'b0);
  model_schedule_command(KIND_COMMIT, 0, 0, 0, last_access_cycle + 1);
  reg_read(REG_CMD_STATUS, data);
  if (model_command_result() != int'(COMMAND_OK))
    fail($sformatf("the model gave %0d for COMMIT from HOST", model_command_result()));
  if (data != 0) fail($sformatf("CMD_STATUS 0x%03h after COMMIT with byte 1 not strobed", data));
  await_commit(commits, 20, $sformatf("COMMIT with lane %0d in a byte not strobed", lane));
  if (model_map(0) != LANES) fail("the model did not commit to lane 0");

  // and with the lane byte strobed, a lane the build does not have is refused
  host_command(KIND_CLAIM, 0);
  load_spare(4);
  reg_write_strobe(REG_CMD, (1 << CMD_COMMIT) | (15 << CMD_LANE_LSB), 4'b0011, 1'b0);
  model_schedule_command(KIND_COMMIT, LANES < 16 ? 15 : lane, 0, 0, last_access_cycle + 1);
  if (LANES == 16) reg_write_strobe(REG_CMD, 1 << CMD_CANCEL, 4'b0001, 1'b0);
  wait_cycles(20);
  if (LANES < 16) begin
    reg_check(REG_CMD_STATUS, 32'h101, '1, "CMD_STATUS after COMMIT to lane 15 of a small build");
    host_command(KIND_RELEASE, 0);
  end
  reg_write(REG_IRQ_STATUS, '1);
endtask

// A write of 1 to IRQ_STATUS against an event of that bit

// The COMMIT event falls in the selection cycle, `delta` cycles after the W1C write's access phase.
task automatic clear_against_commit(input int delta, input int lane);
  longint target;
  longint pulse_cycle;
  logic [31:0] data;
  bit error;
  bit expected;
  int commits;
  host_command(KIND_CLAIM, 0);
  load_spare(4);
  set_policy(1, 0);
  boundary_permille = 0;
  host_command(KIND_COMMIT, lane);
  reg_write(REG_IRQ_STATUS, '1);
  wait_cycles(20);
  commits = model_commits();
  @(posedge clk);
  target = cycle + 10;
  pulse_cycle = target - 1 + longint'(delta) - 1;
  for (longint c = pulse_cycle; c <= pulse_cycle + 3; c++)
    forced_inputs[c] = 2'(c == pulse_cycle ? INPUTS_WORD_PULSE : INPUTS_WORD);
  transfer_at(target, 1'b1, REG_IRQ_STATUS, 1 << IRQ_COMMIT, data, error);
  if (error) fail("IRQ_STATUS write gave pslverr");
  wait_cycles(2 * int'(OUTPUT_LATENCY));
  if (model_commits() != commits + 1 || model_word_cycle(64'(model_commit_index())) != pulse_cycle)
    fail($sformatf("the commit was not made at the pulse word of cycle %0d", pulse_cycle));
  reg_read(REG_IRQ_STATUS, data);
  expected = delta >= 0;
  if (data[IRQ_COMMIT] != expected)
    fail($sformatf("IRQ_STATUS.COMMIT %0d with the selection %0d cycles after the clear's access phase",
                   data[IRQ_COMMIT], delta));
  note($sformatf("selection %0d cycles after the clear's access phase: COMMIT reads %0d", delta,
                 data[IRQ_COMMIT]));
  reg_write(REG_IRQ_STATUS, '1);
  set_policy(0, 0);
endtask

task automatic test_irq_clear_meet();
  longint command_cycle;
  logic [31:0] data;
  logic [31:0] unused;
  bit error;
  int lane;
  valid_percent = 100;
  wait_init_done();
  reg_write(REG_IRQ_ENABLE, IRQ_ALL);

  // an event of the command cycle, cleared by a write whose access phase follows it
  for (int i = 0; i < 3; i++) begin
    raw_command(1 << CMD_RELEASE, 4'hF, command_cycle);
    repeat (i) @(posedge clk);
    apb_transfer(1'b1, REG_IRQ_STATUS, 1 << IRQ_CMD_REFUSED, 4'hF, 1'b1, unused, error);
    if (last_access_cycle != command_cycle + 1 + longint'(i))
      fail($sformatf("IRQ_STATUS write in cycle %0d, meant for %0d", last_access_cycle,
                     command_cycle + 1 + i));
    reg_read(REG_IRQ_STATUS, data);
    if (data[IRQ_CMD_REFUSED])
      fail($sformatf("IRQ_STATUS.CMD_REFUSED still set after a clear %0d cycles after the command cycle",
                     i + 1));
  end

  for (int delta = -2; delta <= 2; delta++) begin
    lane = setup_draw(LANES);
    clear_against_commit(delta, lane);
  end
  wait_cycles(4);
  if (irq) fail("irq high with IRQ_STATUS cleared");
endtask

// Histogram reads against back-to-back clears

task automatic hist_read_in_clears(input string name, inout int long_waits);
  logic [31:0] data;
  bit error;
  int bin;
  reg_write(REG_HIST_SEL, setup_draw(2));
  bin = setup_draw(CODES);
  apb_transfer(1'b0, HIST_WINDOW + 16'(4 * bin), '0, 4'h0, 1'b0, data, error);
  if (error || data != 0)
    fail($sformatf("%s: bin %0d read %0d, pslverr %0d, expected 0", name, bin, data, error));
  if (longint'(last_waits) > CLEAR_CYCLES + longint'(HIST_READ_BOUND))
    fail($sformatf("%s: histogram read waited %0d cycles", name, last_waits));
  if (longint'(last_waits) > longint'(HIST_READ_BOUND)) long_waits++;
endtask

task automatic stop_stuck_round(input string name);
  logic [31:0] status;
  int polls;
  reg_write(REG_CTRL, (1 << CTRL_STOP) | (1 << CTRL_CONTINUOUS) | (1 << CTRL_MODE));
  polls = 0;
  do begin
    wait_cycles(POLL_GAP);
    reg_read(REG_STATUS, status);
    polls++;
  end while (status[STATUS_BUSY] && polls < 600);
  if (status[STATUS_BUSY] || status[3:0] != SEQ_IDLE)
    fail($sformatf("%s: STATUS 0x%08h %0d cycles after STOP", name, status, polls * (POLL_GAP + 2)));
  else if (status[11:8] != RESULT_ACK_TIMEOUT)
    fail($sformatf("%s: STATUS.RESULT %0d, expected ACK_TIMEOUT", name, status[11:8]));
  wait_cycles(4);
  if (cal_req) fail($sformatf("%s: cal_req high after the round ended", name));
  reg_write(REG_CTRL, 0);
endtask

task automatic stuck_ack_case(input bit level, input logic [15:0] mask);
  int long_waits;
  string name;
  name = $sformatf("cal_ack held %0d", level);
  u_responder.enabled = 1'b0;
  cal_ack = level;
  reg_write(REG_ACK_TIMEOUT, 64 + setup_draw(64));
  reg_write(REG_LANE_MASK, 32'(mask));
  reg_write(REG_CTRL, (1 << CTRL_START) | (1 << CTRL_CONTINUOUS) | (1 << CTRL_MODE));
  long_waits = 0;
  for (int i = 0; i < 10; i++) begin
    wait_cycles(setup_draw(3 * int'(CLEAR_CYCLES)));
    hist_read_in_clears(name, long_waits);
  end
  note($sformatf("%s: %0d of 10 histogram reads met a clear", name, long_waits));
  if (long_waits < 5) fail($sformatf("%s: no histogram read met a clear", name));
  stop_stuck_round(name);
endtask

task automatic test_hist_clear_wait();
  logic [31:0] data;
  logic [15:0] mask;
  bit error;
  int long_waits;
  longint done;
  valid_percent = 100;
  plant_uniform(1_000_000, 1_500_000);
  mask = '0;
  while ($countones(mask) < 3) mask[setup_draw(LANES)] = 1'b1;

  // START in the init sweep, a read waiting for its end
  wait_cycles(20 + setup_draw(200));
  u_responder.enabled = 1'b0;
  cal_ack = 1'b0;
  reg_write(REG_ACK_TIMEOUT, 100);
  reg_write(REG_LANE_MASK, 32'(mask));
  reg_write(REG_CTRL, (1 << CTRL_START) | (1 << CTRL_CONTINUOUS) | (1 << CTRL_MODE));
  apb_transfer(1'b0, HIST_WINDOW + 16'(4 * setup_draw(CODES)), '0, 4'h0, 1'b0, data, error);
  done = last_access_cycle - init_zero;
  if (error || data != 0) fail($sformatf("read in the sweep: %0d, pslverr %0d", data, error));
  if (done < SWEEP_CYCLES || done > SWEEP_CYCLES + 4)
    fail($sformatf("histogram read waiting for the sweep completed in init cycle %0d", done));
  note($sformatf("histogram read waiting for the sweep completed in init cycle %0d", done));
  long_waits = 0;
  for (int i = 0; i < 6; i++) begin
    wait_cycles(setup_draw(2 * int'(CLEAR_CYCLES)));
    hist_read_in_clears("START in the init sweep", long_waits);
  end
  if (long_waits == 0) fail("START in the init sweep: no histogram read met a clear");
  stop_stuck_round("START in the init sweep");

  stuck_ack_case(1'b0, mask);
  stuck_ack_case(1'b1, mask);
  cal_ack = 1'b0;
endtask

// Settings taken during a calibration

// follows a round, each record predicted with the record length expected of its calibration
task automatic follow_lengths(input int lengths[$], input int lfsr_seed, output int lanes_seen[$]);
  logic [31:0] status;
  longint record_index;
  longint last_record;
  longint count;
  int lane;
  int result;
  int length;
  last_record = -1;
  lanes_seen = {};
  result = -1;
  do begin
    wait_cycles(POLL_GAP);
    reg_read(REG_STATUS, status);
    if (status[3:0] inside {SEQ_STATS, SEQ_CLAIM, SEQ_SOLVE, SEQ_WAIT_COMMIT}) begin
      read_wide(REG_RECORD_INDEX_LO, record_index);
      if (record_index != last_record) begin
        last_record = record_index;
        lane = int'(status[7:4]);
        length = lanes_seen.size() < lengths.size() ? lengths[lanes_seen.size()] : lengths[$];
        lanes_seen.push_back(lane);
        result = model_calibrate(record_index, length, lane, lfsr_seed, 1);
        if (result == int'(RESULT_OK)) model_arm_build(lane, 0);
        read_wide(REG_ACCEPTED_LO, count);
        if (count != model_accepted())
          fail($sformatf("lane %0d: ACCEPTED %0d, expected 2^%0d words, %0d", lane, count, length,
                         model_accepted()));
        read_wide(REG_ELIGIBLE_LO, count);
        if (count != model_eligible())
          fail($sformatf("lane %0d: ELIGIBLE %0d, expected %0d", lane, count, model_eligible()));
        note($sformatf("lane %0d record of 2^%0d at word %0d, result %0d", lane, length,
                       record_index, result));
      end
    end
  end while (status[STATUS_BUSY]);
  wait_cycles(4 * int'(OUTPUT_LATENCY));
  if (result >= 0 && int'(status[11:8]) != result)
    fail($sformatf("last result %0d, model %0d", status[11:8], result));
endtask

task automatic expect_lanes(input int seen[$], input int expected[$], input string name);
  string text;
  text = "";
  foreach (seen[i]) text = {text, $sformatf(" %0d", seen[i])};
  if (seen != expected) fail($sformatf("%s: lanes%s, expected %0d calibrations", name, text,
                                       expected.size()));
  else note($sformatf("%s: lanes%s", name, text));
endtask

// A write bracketed by STATUS reads: before_state is the state the write must come before, so the
// new value is taken when the read after the write still shows an earlier state, and the old value
// when the read before it already shows that state or a later one. Returns 1 for the new value.
task automatic bracketed_write(input logic [15:0] address, input logic [31:0] value,
                               input seq_state_e before_state, input bit early, output bit taken);
  logic [31:0] status;
  logic [31:0] unused;
  longint setup_cycle;
  bit error;
  int polls;
  polls = 0;
  do begin
    wait_cycles(early ? POLL_GAP : 1);
    read_at(REG_STATUS, 1'b0, status, setup_cycle);
    polls++;
  end while (polls < 20_000 && status[STATUS_BUSY] &&
             (early ? status[3:0] != SEQ_ACCUMULATE && status[3:0] != SEQ_STATS
                    : status[3:0] < before_state));
  apb_transfer(1'b1, address, value, 4'hF, 1'b1, unused, error);
  if (error) fail($sformatf("write of 0x%08h to 0x%03h gave pslverr", value, address));
  if (!early) begin
    taken = status[3:0] < before_state || !status[STATUS_BUSY];
    if (taken) fail($sformatf("no calibration state %0d seen before the write to 0x%03h", before_state,
                              address));
    taken = 1'b0;
    return;
  end
  read_at(REG_STATUS, 1'b0, status, setup_cycle);
  taken = status[3:0] < before_state && status[STATUS_BUSY];
  if (!taken)
    fail($sformatf("write to 0x%03h meant before state %0d came after it, STATUS 0x%08h", address,
                   before_state, status));
endtask

task automatic limit_case(input logic [15:0] address, input seq_state_e state, input int old_value,
                          input int new_value, input bit early, input int lane, input int lfsr_seed);
  int result;
  bit taken;
  set_limit(address, old_value);
  start_calibration(lane, 14, lfsr_seed, 0);
  bracketed_write(address, new_value, state, early, taken);
  model_set_limit(int'(address), taken ? new_value : old_value);
  finish_calibration(lane, 14, lfsr_seed, result);
  note($sformatf("limit 0x%03h from 0x%0h to 0x%0h %s state %0d: result %0d", address, old_value,
                 new_value, early ? "before" : "after", state, result));
  model_set_limit(int'(address), new_value);
endtask

task automatic test_settings();
  logic [31:0] unused;
  logic [31:0] status;
  logic [15:0] mask;
  longint command_cycle;
  longint access;
  bit error;
  int lanes[3];
  int seen[$];
  int lfsr_seed;
  int flips;
  int result;
  plant_uniform(1_000_000, 1_500_000);
  valid_percent  = 100;
  watchdog_limit = 6_000_000;
  wait_init_done();
  set_limit(REG_LIM_INL, 'h400);
  lanes[0] = setup_draw(LANES - 2);
  lanes[1] = lanes[0] + 1 + setup_draw(LANES - 2 - lanes[0]);
  lanes[2] = lanes[1] + 1 + setup_draw(LANES - 1 - lanes[1]);
  reg_write(REG_IRQ_STATUS, '1);

  // RECORD_LOG2 written in the calibration start, LANE_MASK right after the START command cycle
  lfsr_seed = random_seed();
  reg_write(REG_RECORD_LOG2, 10);
  reg_write(REG_LFSR_SEED, lfsr_seed);
  reg_write(REG_LANE_MASK, (1 << lanes[0]) | (1 << lanes[1]));
  @(posedge clk);
  apb_transfer(1'b1, REG_CTRL, 1 << CTRL_START, 4'hF, 1'b1, unused, error);
  command_cycle = last_access_cycle + 1;
  apb_transfer(1'b1, REG_RECORD_LOG2, 11, 4'hF, 1'b1, unused, error);
  if (last_access_cycle != command_cycle + 1)
    fail($sformatf("RECORD_LOG2 write in cycle %0d, the calibration starts in %0d",
                   last_access_cycle, command_cycle + 1));
  apb_transfer(1'b1, REG_LANE_MASK, (1 << lanes[0]) | (1 << lanes[1]) | (1 << lanes[2]), 4'hF,
               1'b1, unused, error);
  follow_lengths('{10, 11}, lfsr_seed, seen);
  expect_lanes(seen, '{lanes[0], lanes[1]}, "RECORD_LOG2 and LANE_MASK written after START");
  reg_check(REG_IRQ_STATUS, 1 << IRQ_ROUND_DONE, 1 << IRQ_ROUND_DONE, "ROUND_DONE after the round");
  reg_write(REG_IRQ_STATUS, '1);

  // CONTINUOUS and LANE_MASK for the next round, taken at the end of the last calibration
  lfsr_seed = random_seed();
  reg_write(REG_RECORD_LOG2, 10);
  reg_write(REG_LFSR_SEED, lfsr_seed);
  reg_write(REG_LANE_MASK, 1 << lanes[1]);
  reg_write(REG_CTRL, 1 << CTRL_START);
  poll_state(SEQ_ACCUMULATE, status);
  reg_write(REG_CTRL, 1 << CTRL_CONTINUOUS);
  reg_write(REG_LANE_MASK, (1 << lanes[0]) | (1 << lanes[2]));
  do begin
    wait_cycles(POLL_GAP);
    reg_read(REG_STATUS, status);
  end while (status[STATUS_BUSY] && int'(status[7:4]) == lanes[1]);
  reg_check(REG_IRQ_STATUS, 1 << IRQ_ROUND_DONE, 1 << IRQ_ROUND_DONE,
            "ROUND_DONE after a round ended with CONTINUOUS set");
  reg_write(REG_IRQ_STATUS, 1 << IRQ_ROUND_DONE);
  reg_write(REG_LANE_MASK, 1 << lanes[1]);
  poll_state(SEQ_ACCUMULATE, status);
  if (int'(status[7:4]) != lanes[0]) fail($sformatf("second round began on lane %0d", status[7:4]));
  poll_state(SEQ_STATS, status);
  reg_check(REG_IRQ_STATUS, 0, 1 << IRQ_ROUND_DONE, "ROUND_DONE in the middle of a round");
  reg_write(REG_CTRL, 0);
  follow_lengths('{10}, lfsr_seed, seen);
  expect_lanes(seen, '{lanes[0], lanes[2]}, "rest of the second round, CONTINUOUS cleared in it");
  reg_check(REG_IRQ_STATUS, 1 << IRQ_ROUND_DONE, 1 << IRQ_ROUND_DONE,
            "ROUND_DONE after the second round");
  wait_cycles(3000);
  reg_check(REG_STATUS, 0, 32'h8000_000F, "STATUS after the round with CONTINUOUS cleared");
  reg_write(REG_IRQ_STATUS, '1);
  reg_write(REG_LANE_MASK, (1 << LANES) - 1);

  // limits: written before their state is new, written once it is seen is old
  lfsr_seed = random_seed();
  limit_case(REG_LIM_MIN_SPAN, SEQ_STATS, 256, 1024, 1'b1, lanes[0], lfsr_seed);
  limit_case(REG_LIM_MIN_SPAN, SEQ_STATS, 256, 1024, 1'b0, lanes[1], lfsr_seed);
  set_limit(REG_LIM_MIN_SPAN, 256);
  limit_case(REG_LIM_MIN_BIN, SEQ_STATS, 1, 'h10000, 1'b0, lanes[2], lfsr_seed);
  limit_case(REG_LIM_MIN_BIN, SEQ_STATS, 'h10000, 1, 1'b1, lanes[2], lfsr_seed);
  set_limit(REG_LIM_MIN_BIN, 1);
  limit_case(REG_LIM_INL, SEQ_SOLVE, 'h400, 0, 1'b1, lanes[0], lfsr_seed);
  limit_case(REG_LIM_INL, SEQ_SOLVE, 'h400, 0, 1'b0, lanes[1], lfsr_seed);
  set_limit(REG_LIM_INL, 'h400);

  // OVR_CTRL.MODE from the word of the write's access phase, in a record and on the output
  plant_raw_codes(50_000);
  lfsr_seed = random_seed();
  start_calibration(lanes[2], 13, lfsr_seed, 0);
  poll_state(SEQ_ACCUMULATE, status);
  flips = 0;
  do begin
    wait_cycles(setup_draw(200));
    @(posedge clk);
    access = cycle + 2;
    model_schedule_overrange_mode((flips + 1) % 2, access);
    apb_transfer(1'b1, REG_OVR_CTRL, (flips + 1) % 2, 4'hF, 1'b1, unused, error);
    if (error || last_access_cycle != access)
      fail($sformatf("OVR_CTRL write in cycle %0d, meant for %0d", last_access_cycle, access));
    flips++;
    reg_read(REG_STATUS, status);
  end while (status[3:0] inside {SEQ_CLEAR, SEQ_ACCUMULATE} && flips < 200);
  note($sformatf("OVR_CTRL.MODE written %0d times up to the end of the record", flips));
  finish_calibration(lanes[2], 13, lfsr_seed, result);
  for (int select = 0; select < 2; select++) begin
    check_hist_bins(select, 0, 1);
    check_hist_bins(select, int'(CODES) - 2, int'(CODES) - 1);
    check_hist_bins(select, setup_draw(CODES), -1);
  end
  for (int i = 0; i < 20; i++) begin
    wait_cycles(setup_draw(50));
    @(posedge clk);
    access = cycle + 2;
    model_schedule_overrange_mode(i % 2, access);
    apb_transfer(1'b1, REG_OVR_CTRL, i % 2, 4'hF, 1'b1, unused, error);
    if (last_access_cycle != access) fail("OVR_CTRL write out of its cycle");
  end
  wait_cycles(20);
endtask

// A calibration reset soon after START, the next clear started or not

task automatic reset_after_start(input int extra, input int lanes[2], input int code,
                                 output bit cleared);
  logic [31:0] unused;
  logic [31:0] status;
  longint command_cycle;
  longint accepted;
  longint record_before;
  logic [31:0] counts[2];
  bit error;
  int result;
  plant_constant(code);
  calibrate_lane(lanes[0], 10, random_seed(), result);
  read_wide(REG_ACCEPTED_LO, record_before);
  reg_write(REG_LANE_MASK, 1 << lanes[1]);
  @(posedge clk);
  apb_transfer(1'b1, REG_CTRL, 1 << CTRL_START, 4'hF, 1'b1, unused, error);
  command_cycle = last_access_cycle + 1;
  repeat (extra) @(posedge clk);
  apb_transfer(1'b1, REG_CTRL, 1 << CTRL_CAL_RESET, 4'hF, 1'b1, unused, error);
  if (error) fail("calibration reset gave pslverr");
  wait_idle(status);
  wait_cycles(int'(CLEAR_CYCLES) + 40);
  if (status[11:8] != RESULT_RESET_ABORT)
    fail($sformatf("calibration reset %0d cycles after the START command cycle: RESULT %0d",
                   last_access_cycle + 1 - command_cycle, status[11:8]));
  for (int select = 0; select < 2; select++) begin
    reg_write(REG_HIST_SEL, select);
    reg_read(HIST_WINDOW + 16'(4 * code), counts[select]);
  end
  read_wide(REG_ACCEPTED_LO, accepted);
  cleared = counts[0] == 0;
  if (counts[0] != counts[1] || longint'(counts[0]) != accepted ||
      !(accepted == 0 || accepted == record_before))
    fail($sformatf("reset %0d cycles after START: bins %0d and %0d, ACCEPTED %0d, record %0d",
                   2 + extra, counts[0], counts[1], accepted, record_before));
  note($sformatf("calibration reset %0d cycles after the START command cycle: histograms %s",
                 2 + extra, cleared ? "cleared" : "kept"));
endtask

task automatic test_reset_clear();
  int lanes[2];
  int code;
  bit cleared;
  bit was_cleared;
  valid_percent  = 100;
  watchdog_limit = 4_000_000;
  wait_init_done();
  lanes[0] = setup_draw(LANES);
  lanes[1] = (lanes[0] + 1 + setup_draw(LANES - 1)) % LANES;
  code = 1 + setup_draw(int'(CODES) - 2);
  was_cleared = 1'b0;
  for (int extra = 0; extra < 6; extra++) begin
    reset_after_start(extra, lanes, code, cleared);
    if (was_cleared && !cleared)
      fail($sformatf("histograms kept by a reset %0d cycles after START, cleared by an earlier one",
                     2 + extra));
    was_cleared |= cleared;
  end
  reset_after_start(500, lanes, code, cleared);
  if (!cleared) fail("histograms kept by a calibration reset in the middle of the clear");
endtask

function automatic bit spec_test(input string name);
  case (name)
    "reg_map", "irq_events", "collisions", "saturation", "unaligned", "command_bits",
        "irq_clear_meet", "hist_clear_wait", "settings", "reset_clear":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_spec_test();
  case (test_name)
    "reg_map": test_reg_map();
    "irq_events": test_irq_events();
    "collisions": test_collisions();
    "saturation": test_saturation();
    "unaligned": test_unaligned();
    "command_bits": test_command_bits();
    "irq_clear_meet": test_irq_clear_meet();
    "hist_clear_wait": test_hist_clear_wait();
    "settings": test_settings();
    "reset_clear": test_reset_clear();
    default: fail($sformatf("unknown test %s", test_name));
  endcase
endtask
