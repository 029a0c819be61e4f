package ost_skew_pkg;

  // production sizes
  localparam int unsigned SLOTS = 16;
  localparam int unsigned HALF_TAPS = 8;
  localparam int unsigned TUSER_W = 33;

  // samples, unsigned 12.4 on the ports, centred two's complement inside
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned SAMPLE_FRAC_W = 4;
  localparam logic [SAMPLE_W-1:0] MID_SCALE = 16'h8000;

  // fixed latency from input port to output port, every slot and mode
  localparam int unsigned LATENCY = 12;
  // cycles after a selection cycle in which no further commit word is selected
  localparam int unsigned COMMIT_FENCE = 8;
  // cycles from the last word of a whole block on the output to its result, and to the end of the
  // block in the statistics
  localparam int unsigned UPDATE_LATENCY = 4096;
  localparam int unsigned STATS_LATENCY = 7;

  localparam int unsigned GEN_W = 16;
  localparam int unsigned INDEX_W = 48;

  // parameters of one slot, signed
  localparam int unsigned PARAM_W = 16;
  localparam int unsigned GAIN_FRAC_W = 20;
  localparam int unsigned DELAY_FRAC_W = 18;
  localparam int unsigned BW_FRAC_W = 17;
  localparam int unsigned PARAM_KINDS = 3;

  typedef enum logic [1:0] {
    PARAM_GAIN  = 2'd0,
    PARAM_DELAY = 2'd1,
    PARAM_BW    = 2'd2
  } param_kind_e;

  // constant filter outputs in 12.4, coefficients in ost_skew_coef_pkg
  localparam int unsigned FILTER_W = 19;

  // correction sum, at 2^-24 of an LSB
  localparam int unsigned TERM_FRAC_W = 24;
  localparam int unsigned TERM_W = 39;

  // statistics operands: output centred and rounded to whole LSB, d term to whole LSB,
  // e term to quarter LSB
  localparam int unsigned STAT_W = 12;
  localparam int unsigned SENS_W = 14;
  localparam int unsigned LAGS = 3;
  localparam int unsigned LAG_ACC_W = 48;
  localparam int unsigned SUM_ACC_W = 36;
  localparam int unsigned SENS_KINDS = 8;
  localparam int unsigned SENS_ACC_W = 52;
  localparam int unsigned CLIP_COUNT_W = 32;
  localparam int unsigned BLOCK_LOG2_MIN = 12;
  localparam int unsigned BLOCK_LOG2_MAX = 24;
  localparam int unsigned BLOCK_LOG2_RESET = 16;
  localparam int unsigned WORD_COUNT_W = BLOCK_LOG2_MAX + 1;

  // sensitivity products: source and lag of each operand
  typedef enum logic [1:0] {
    SOURCE_OUTPUT = 2'd0,
    SOURCE_D      = 2'd1,
    SOURCE_E      = 2'd2
  } sens_source_e;

  localparam sens_source_e SENS_SOURCE_A[SENS_KINDS] = '{
      SOURCE_OUTPUT, SOURCE_OUTPUT, SOURCE_OUTPUT, SOURCE_OUTPUT,
      SOURCE_OUTPUT, SOURCE_OUTPUT, SOURCE_OUTPUT, SOURCE_D};
  localparam int unsigned SENS_LAG_A[SENS_KINDS] = '{0, 1, 0, 2, 0, 1, 2, 0};
  localparam sens_source_e SENS_SOURCE_B[SENS_KINDS] = '{
      SOURCE_E, SOURCE_E, SOURCE_E, SOURCE_E, SOURCE_E, SOURCE_D, SOURCE_D, SOURCE_E};
  localparam int unsigned SENS_LAG_B[SENS_KINDS] = '{0, 0, 1, 0, 2, 0, 0, 0};

  // block results, in the order of the checks
  typedef enum logic [2:0] {
    CODE_NONE         = 3'd0,
    CODE_UPDATED      = 3'd1,
    CODE_NARROWBAND   = 3'd2,
    CODE_DISCARDED    = 3'd3,
    CODE_CLIPPING     = 3'd4,
    CODE_LOW_ACTIVITY = 3'd5,
    CODE_LOCKED       = 3'd6
  } block_code_e;

  // command results
  typedef enum logic [1:0] {
    CMD_OK         = 2'd0,
    CMD_ARMED      = 2'd1,
    CMD_NOT_ARMED  = 2'd2,
    CMD_MULTIPLE   = 2'd3
  } cmd_code_e;

  // interrupt events
  localparam int unsigned IRQ_W = 8;
  localparam int unsigned IRQ_BLOCK_DONE = 0;
  localparam int unsigned IRQ_UPDATE = 1;
  localparam int unsigned IRQ_COMMIT = 2;
  localparam int unsigned IRQ_BOUNDARY_TIMEOUT = 3;
  localparam int unsigned IRQ_CMD_REFUSED = 4;
  localparam int unsigned IRQ_HOLD = 5;
  localparam int unsigned IRQ_CONVERGED = 6;
  localparam int unsigned IRQ_CLAMP = 7;

  // register map, byte addresses
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [31:0] BLOCK_ID = 32'h4F53_4B57;

  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_BOUNDARY_TIMEOUT = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_BLOCK_LOG2 = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOOP_GAIN = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACQ_BLOCKS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLIP_LEVELS = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_OVR_CTRL = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LIM_CLIP = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_LIM_ACTIVITY = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_LIM_LOCKED = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_LIM_NARROW = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LIM_CONVERGED = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLAMP_GAIN = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLAMP_DELAY = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLAMP_BW = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CMD = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_GENERATION = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT_INDEX_LO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT_INDEX_HI = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_BLOCK_COUNT = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_UPDATE_COUNT = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] ADDR_DISCARD_COUNT = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOLD_COUNT = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_RAW = 12'h078;
  localparam logic [APB_ADDR_W-1:0] ADDR_LIVE = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_PENDING = 12'h500;
  localparam logic [APB_ADDR_W-1:0] ADDR_PREVIOUS = 12'h600;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATS = 12'h800;

  // reset values of the settings
  localparam logic [7:0] MU_ACQ_RESET = 8'd128;
  localparam logic [7:0] MU_TRACK_RESET = 8'd2;
  localparam logic [7:0] MU_BW_RESET = 8'd2;
  localparam logic [15:0] ACQ_BLOCKS_RESET = 16'd64;
  localparam logic [15:0] CLIP_LO_RESET = 16'h000F;
  localparam logic [15:0] CLIP_HI_RESET = 16'hFFF0;
  localparam logic [15:0] LIM_CLIP_RESET = 16'h0010;
  localparam logic [31:0] LIM_ACTIVITY_RESET = 32'd256;
  localparam logic [15:0] LIM_LOCKED_RESET = 16'h0500;
  localparam logic [15:0] LIM_NARROW_RESET = 16'h0100;
  localparam logic [15:0] LIM_REGULAR_RESET = 16'h051F;
  localparam logic [15:0] LIM_CONVERGED_RESET = 16'd256;
  localparam logic [7:0] CONV_BLOCKS_RESET = 8'd8;
  localparam logic [15:0] CLAMP_GAIN_RESET = 16'h7FFF;
  localparam logic [15:0] CLAMP_DELAY_RESET = 16'h7FFF;
  localparam logic [15:0] CLAMP_BW_RESET = 16'h7FFF;

endpackage
