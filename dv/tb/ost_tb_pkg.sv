package ost_tb_pkg;

  // verilator lint_off UNUSEDPARAM
  // The register map is kept whole, including registers that no test reads yet.

  // register map
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_PARAMS = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_LANE_MASK = 16'h000C;
  localparam logic [15:0] REG_RECORD_LOG2 = 16'h0010;
  localparam logic [15:0] REG_LFSR_SEED = 16'h0014;
  localparam logic [15:0] REG_ORDER_PENDING0 = 16'h0018;
  localparam logic [15:0] REG_ORDER_PENDING1 = 16'h001C;
  localparam logic [15:0] REG_ORDER_ACTIVE0 = 16'h0020;
  localparam logic [15:0] REG_ORDER_ACTIVE1 = 16'h0024;
  localparam logic [15:0] REG_OVR_CTRL = 16'h0028;
  localparam logic [15:0] REG_BOUNDARY_TIMEOUT = 16'h002C;
  localparam logic [15:0] REG_ACK_TIMEOUT = 16'h0030;
  localparam logic [15:0] REG_LIM_CLIP = 16'h0040;
  localparam logic [15:0] REG_LIM_MIN_SPAN = 16'h0044;
  localparam logic [15:0] REG_LIM_DIST = 16'h0048;
  localparam logic [15:0] REG_LIM_MIN_BIN = 16'h004C;
  localparam logic [15:0] REG_LIM_INL = 16'h0050;
  localparam logic [15:0] REG_LIM_CLAMP = 16'h0054;
  localparam logic [15:0] REG_LIM_TAIL = 16'h0058;
  localparam logic [15:0] REG_CMD = 16'h0060;
  localparam logic [15:0] REG_CMD_STATUS = 16'h0064;
  localparam logic [15:0] REG_STATUS = 16'h0070;
  localparam logic [15:0] REG_FRONT_END = 16'h0074;
  localparam logic [15:0] REG_MAP0 = 16'h0080;
  localparam logic [15:0] REG_GENERATION = 16'h0090;
  localparam logic [15:0] REG_LANE_GEN0 = 16'h00A0;
  localparam logic [15:0] REG_COMMIT_INDEX_LO = 16'h00C0;
  localparam logic [15:0] REG_COMMIT_INDEX_HI = 16'h00C4;
  localparam logic [15:0] REG_WORD_INDEX_LO = 16'h00C8;
  localparam logic [15:0] REG_WORD_INDEX_HI = 16'h00CC;
  localparam logic [15:0] REG_RECORD_INDEX_LO = 16'h00D0;
  localparam logic [15:0] REG_RECORD_INDEX_HI = 16'h00D4;
  localparam logic [15:0] REG_ACCEPTED_LO = 16'h00D8;
  localparam logic [15:0] REG_ACCEPTED_HI = 16'h00DC;
  localparam logic [15:0] REG_ELIGIBLE_LO = 16'h00E0;
  localparam logic [15:0] REG_ELIGIBLE_HI = 16'h00E4;
  localparam logic [15:0] REG_OVERRANGE_LO = 16'h00E8;
  localparam logic [15:0] REG_OVERRANGE_HI = 16'h00EC;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h00F0;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h00F4;
  localparam logic [15:0] REG_IRQ_RAW = 16'h00F8;
  localparam logic [15:0] REG_HIST_SEL = 16'h0100;
  localparam logic [15:0] REG_TABLE_SEL = 16'h0104;
  localparam logic [15:0] HIST_WINDOW = 16'h4000;
  localparam logic [15:0] TABLE_WINDOW = 16'h8000;

  // verilator lint_on UNUSEDPARAM

  // CTRL and CMD bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_STOP = 1;
  localparam int unsigned CTRL_CONTINUOUS = 2;
  localparam int unsigned CTRL_CAL_RESET = 3;
  localparam int unsigned CTRL_MODE = 4;
  localparam int unsigned CTRL_COMMIT_POLICY = 8;
  localparam int unsigned CMD_ORDER_APPLY = 0;
  localparam int unsigned CMD_COMMIT = 1;
  localparam int unsigned CMD_REVERT = 2;
  localparam int unsigned CMD_CANCEL = 3;
  localparam int unsigned CMD_CLAIM = 4;
  localparam int unsigned CMD_RELEASE = 5;
  localparam int unsigned CMD_DISCARD = 6;
  localparam int unsigned CMD_CURVE_CLEAR = 7;
  localparam int unsigned CMD_LANE_LSB = 8;

  // STATUS fields
  localparam int unsigned STATUS_ARMED = 28;
  localparam int unsigned STATUS_INIT_BUSY = 30;
  localparam int unsigned STATUS_BUSY = 31;

  // model command kinds
  localparam int KIND_CLAIM = 0;
  localparam int KIND_RELEASE = 1;
  localparam int KIND_DISCARD = 2;
  localparam int KIND_COMMIT = 3;
  localparam int KIND_REVERT = 4;
  localparam int KIND_CANCEL = 5;

  localparam longint OUTPUT_LATENCY = 6;
  localparam int TABLE_READ_BOUND = 8;
  localparam int HIST_READ_BOUND = 24;

  // sizes of the build under test
  import "DPI-C" function void model_configure(
    input int lanes,
    input int code_width
  );

  // plant
  import "DPI-C" function void plant_reset(input int seed);
  import "DPI-C" function void plant_ideal(input int lane);
  import "DPI-C" function void plant_random_inl(
    input int lane,
    input int peak_milli,
    input int steps
  );
  import "DPI-C" function void plant_offset(
    input int lane,
    input int offset_milli
  );
  import "DPI-C" function void plant_noise(input int rms_milli);
  import "DPI-C" function void plant_uniform(
    input int low_milli,
    input int high_milli
  );
  import "DPI-C" function void plant_multitone(
    input int center_milli,
    input int amplitude_milli,
    input int tones
  );
  import "DPI-C" function void plant_sine(
    input int center_milli,
    input int amplitude_milli,
    input int frequency_ppm
  );
  import "DPI-C" function void plant_sine_bin(
    input int center_milli,
    input int amplitude_milli,
    input int bin,
    input int length
  );
  import "DPI-C" function void plant_comb(input int center_milli);
  import "DPI-C" function void plant_comb_add(
    input int fundamental_ppb,
    input int tones,
    input int peak_milli
  );
  import "DPI-C" function void plant_constant(input int code);
  import "DPI-C" function void plant_missing_code(
    input int lane,
    input int code
  );
  import "DPI-C" function void plant_raw_codes(input int overrange_ppm);
  import "DPI-C" function void plant_step();
  import "DPI-C" function int plant_code(input int lane);
  import "DPI-C" function int plant_overrange(input int lane);
  import "DPI-C" function int setup_draw(input int limit);
  import "DPI-C" function int traffic_draw(input int limit);

  // correction path
  import "DPI-C" function void model_reset();
  import "DPI-C" function void model_set_overrange_mode(input int mode);
  import "DPI-C" function int model_order_apply(
    input int pending0,
    input int pending1,
    input longint effective_cycle
  );
  import "DPI-C" function void model_sample_lane(
    input int lane,
    input int code,
    input int overrange
  );
  import "DPI-C" function void model_take(
    input longint cycle,
    input int boundary
  );
  import "DPI-C" function void model_idle(
    input longint cycle,
    input int boundary
  );
  import "DPI-C" function int model_output(
    input longint cycle,
    input int marker
  );
  import "DPI-C" function int model_out_slot(input int slot);
  import "DPI-C" function int model_out_overrange(input int slot);
  import "DPI-C" function int model_out_generation();
  import "DPI-C" function longint model_out_latency();
  import "DPI-C" function longint model_out_index();
  import "DPI-C" function int model_pending();
  import "DPI-C" function longint model_oldest_cycle();
  import "DPI-C" function longint model_word_count();
  import "DPI-C" function longint model_word_cycle(input longint index);

  // tables, map and commit
  import "DPI-C" function int model_table_word(
    input int table_index,
    input int word
  );
  import "DPI-C" function int model_entry(
    input int table_index,
    input int code
  );
  import "DPI-C" function int model_map(input int lane);
  import "DPI-C" function int model_spare();
  import "DPI-C" function int model_spare_state();
  import "DPI-C" function int model_spare_lane();
  import "DPI-C" function int model_generation();
  import "DPI-C" function int model_lane_generation(input int lane);
  import "DPI-C" function longint model_commit_index();
  import "DPI-C" function int model_commits();
  import "DPI-C" function int model_armed();
  import "DPI-C" function int model_timeout_alone();
  import "DPI-C" function int model_command_claim();
  import "DPI-C" function int model_command_release();
  import "DPI-C" function int model_command_discard();
  import "DPI-C" function int model_command_commit(
    input int lane,
    input int policy,
    input longint arm_cycle,
    input int timeout
  );
  import "DPI-C" function int model_command_revert(
    input int policy,
    input longint arm_cycle,
    input int timeout
  );
  import "DPI-C" function int model_command_cancel();
  import "DPI-C" function void model_schedule_command(
    input int kind,
    input int lane,
    input int policy,
    input int timeout,
    input longint command_cycle
  );
  import "DPI-C" function int model_command_result();
  import "DPI-C" function int model_armed_selected();
  import "DPI-C" function int model_host_write(
    input int table_index,
    input int word,
    input int data
  );

  // calibration
  import "DPI-C" function void model_set_limit(
    input int offset,
    input int value
  );
  import "DPI-C" function int model_calibrate(
    input longint record_index,
    input int record_log2,
    input int target,
    input int seed,
    input int claim_ok
  );
  import "DPI-C" function void model_arm_build(
    input int target,
    input int policy
  );
  import "DPI-C" function void model_set_hist(
    input int select,
    input int bin,
    input int count
  );
  import "DPI-C" function void model_set_counts(
    input longint accepted,
    input longint overrange
  );
  import "DPI-C" function int model_solve_loaded(input int target);
  import "DPI-C" function void model_calibration_reset();
  import "DPI-C" function void model_build_claim();
  import "DPI-C" function int model_hist_bin(
    input int select,
    input int bin
  );
  import "DPI-C" function int model_hist_count(
    input int select,
    input int bin,
    input longint record_index,
    input longint words,
    input int target,
    input int seed
  );
  import "DPI-C" function longint model_words_before(input longint cycle);
  import "DPI-C" function longint model_accepted();
  import "DPI-C" function longint model_eligible();
  import "DPI-C" function longint model_overrange_count();
  import "DPI-C" function int model_span_low();
  import "DPI-C" function int model_span_high();
  import "DPI-C" function int model_built_entry(input int code);
  import "DPI-C" function int model_inl_peak();

endpackage
