package ost_pkg;

  // production sizes
  localparam int unsigned LANES = 16;
  localparam int unsigned CODE_W = 12;
  localparam int unsigned BIN_W = 32;

  localparam int unsigned ENTRY_W = 16;
  localparam int unsigned ENTRY_FRAC_W = 4;
  localparam int unsigned INDEX_W = 48;
  localparam int unsigned GEN_W = 16;
  localparam int unsigned COUNT_W = 33;
  localparam int unsigned FRACTION_W = 20;
  localparam int unsigned CURVE_W = 18;
  localparam int unsigned LOG2_W = 6;
  localparam int unsigned LIMIT_W = 16;
  localparam int unsigned LFSR_W = 16;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // sums of counts carry one more bit, wide enough for a centre 2C + h of the matching
  localparam int unsigned CENTRE_W = COUNT_W + 1;
  localparam int unsigned LOW_HALF_W = CENTRE_W / 2;

  // add with a carry select on the upper half, to fit the cycle
  function automatic logic [CENTRE_W-1:0] carry_add(
      input logic [CENTRE_W-1:0] augend, input logic [CENTRE_W-1:0] addend, input logic carry);
    logic [LOW_HALF_W:0] low;
    logic [CENTRE_W-LOW_HALF_W-1:0] high;
    logic [CENTRE_W-LOW_HALF_W-1:0] high_carry;
    low = {1'b0, augend[LOW_HALF_W-1:0]} + {1'b0, addend[LOW_HALF_W-1:0]} + (LOW_HALF_W + 1)'(carry);
    high = augend[CENTRE_W-1:LOW_HALF_W] + addend[CENTRE_W-1:LOW_HALF_W];
    high_carry = augend[CENTRE_W-1:LOW_HALF_W] + addend[CENTRE_W-1:LOW_HALF_W] + 1'b1;
    return {low[LOW_HALF_W] ? high_carry : high, low[LOW_HALF_W-1:0]};
  endfunction

  function automatic logic [COUNT_W-1:0] count_add(input logic [COUNT_W-1:0] augend,
                                                   input logic [COUNT_W-1:0] addend);
    return COUNT_W'(carry_add(CENTRE_W'(augend), CENTRE_W'(addend), 1'b0));
  endfunction

  // absolute mode arithmetic
  localparam int unsigned UNIT_FRAC_W = 20;
  localparam int unsigned COSINE_ENTRIES = 1024;
  localparam int unsigned COSINE_W = 21;
  localparam int unsigned COSINE_STEP_W = 11;
  localparam int unsigned GAIN_W = 20;
  localparam int unsigned LEVEL_W = 24;

  // calibration sine handshake
  localparam int unsigned ACK_GUARD = 16;

  // correction path
  localparam int unsigned WRITE_FENCE = 4;
  localparam int unsigned SOLVE_HOST_PERIOD = 16;
  // quiet cycles between the end of a clear and the next one, so a window read waiting for the
  // first takes its slot and completes
  localparam int unsigned CLEAR_SPACING = 4;

  // reset values
  localparam logic [LFSR_W-1:0] LFSR_SEED_RESET = 16'hACE1;
  localparam logic [31:0] BLOCK_ID = 32'h4F53_5443;

  typedef enum logic [2:0] {
    SPARE_FREE     = 3'd0,
    SPARE_PREVIOUS = 3'd1,
    SPARE_BUILD    = 3'd2,
    SPARE_HOST     = 3'd3,
    SPARE_READY    = 3'd4,
    SPARE_ARMED    = 3'd5
  } spare_state_e;

  // where the spare's content came from
  typedef enum logic [1:0] {
    SOURCE_NONE   = 2'd0,
    SOURCE_BUILD  = 2'd1,
    SOURCE_HOST   = 2'd2,
    SOURCE_REVERT = 2'd3
  } spare_source_e;

  typedef enum logic [3:0] {
    RESULT_OK            = 4'd0,
    RESULT_RESET_ABORT   = 4'd1,
    RESULT_ACK_TIMEOUT   = 4'd2,
    RESULT_CLIPPING      = 4'd3,
    RESULT_AMPLITUDE_LOW = 4'd4,
    RESULT_TONE_LOCKED   = 4'd5,
    RESULT_MISSING_CODE  = 4'd6,
    RESULT_LOW_BIN_COUNT = 4'd7,
    RESULT_SPARE_BUSY    = 4'd8,
    RESULT_NON_MONOTONIC = 4'd9,
    RESULT_INL_LIMIT     = 4'd10,
    RESULT_CANCELLED     = 4'd11
  } result_e;

  typedef enum logic [3:0] {
    SEQ_IDLE        = 4'd0,
    SEQ_CLEAR       = 4'd1,
    SEQ_ACCUMULATE  = 4'd2,
    SEQ_STATS       = 4'd3,
    SEQ_CLAIM       = 4'd4,
    SEQ_SOLVE       = 4'd5,
    SEQ_WAIT_COMMIT = 4'd6,
    SEQ_CURVE       = 4'd7
  } seq_state_e;

  // table operations requested by the scheduler
  typedef enum logic [3:0] {
    TABLE_OP_NONE        = 4'd0,
    TABLE_OP_BUILD_CLAIM = 4'd1,
    TABLE_OP_BUILD_DONE  = 4'd2,
    TABLE_OP_BUILD_FAIL  = 4'd3,
    TABLE_OP_ARM_BUILD   = 4'd4,
    TABLE_OP_HOST_COMMIT = 4'd5,
    TABLE_OP_REVERT      = 4'd6,
    TABLE_OP_CANCEL      = 4'd7,
    TABLE_OP_CLAIM       = 4'd8,
    TABLE_OP_RELEASE     = 4'd9,
    TABLE_OP_DISCARD     = 4'd10
  } table_op_e;

  typedef enum logic [3:0] {
    COMMAND_OK              = 4'd0,
    COMMAND_NOT_ALLOWED     = 4'd1,
    COMMAND_BUSY            = 4'd2,
    COMMAND_NOT_PERMUTATION = 4'd3,
    COMMAND_MULTIPLE        = 4'd4
  } command_status_e;

  typedef enum logic {
    POLICY_IMMEDIATE = 1'b0,
    POLICY_BOUNDARY  = 1'b1
  } commit_policy_e;

  typedef enum logic {
    MODE_RELATIVE = 1'b0,
    MODE_ABSOLUTE = 1'b1
  } cal_mode_e;

  // host-programmed configuration, held in ost_regs
  typedef struct packed {
    cal_mode_e mode;
    logic continuous;
    commit_policy_e commit_policy;
    logic [LOG2_W-1:0] record_log2;
    logic [LFSR_W-1:0] lfsr_seed;
    logic overrange_mode;
    logic [31:0] boundary_timeout;
    logic [31:0] ack_timeout;
    logic [LIMIT_W-1:0] limit_clip;
    logic [LIMIT_W-1:0] limit_dist;
    logic [BIN_W-1:0] limit_min_bin;
    logic [ENTRY_W-1:0] limit_inl;
    logic [ENTRY_W-1:0] limit_clamp;
    logic [LIMIT_W-1:0] limit_tail;
    logic [LIMIT_W-1:0] limit_end;
  } cfg_t;

  // one-cycle host commands decoded by ost_regs
  typedef struct packed {
    logic start;
    logic stop;
    logic cal_reset;
    logic order_apply;
    logic commit;
    logic revert;
    logic cancel;
    logic claim;
    logic release_spare;
    logic discard;
    logic curve_clear;
  } command_t;

  // interrupt events, one bit each
  typedef struct packed {
    logic round_done;
    logic command_refused;
    logic boundary_timeout;
    logic commit;
    logic cal_refused;
    logic cal_done;
  } events_t;

endpackage
