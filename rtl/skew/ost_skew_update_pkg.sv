package ost_skew_update_pkg;

  // datapath of the update sequencer
  localparam int unsigned WORD_W = 64;
  localparam int unsigned ENTRY_W = 32;
  localparam int unsigned REGS = 32;
  localparam int unsigned REG_W = $clog2(REGS);
  localparam int unsigned ARRAYS = 12;
  localparam int unsigned PC_W = 9;
  localparam int unsigned SHIFT_W = 8;

  // divider: operands normalized until the divisor fits 32 bits, quotient with 24 fraction bits
  localparam int unsigned DIVISOR_W = 32;
  localparam int unsigned DIVIDEND_W = DIVISOR_W + 1;
  localparam int unsigned UNIT_W = 24;
  localparam int unsigned QUOTIENT_W = UNIT_W + 1;

  // twiddles of the slot patterns, cos(2 pi t / 16) with 14 fraction bits
  localparam int unsigned TWIDDLE_W = 16;
  localparam logic signed [TWIDDLE_W-1:0] COSINE[16] = '{
      16'sd16384,
      16'sd15137,
      16'sd11585,
      16'sd6270,
      16'sd0,
      -16'sd6270,
      -16'sd11585,
      -16'sd15137,
      -16'sd16384,
      -16'sd15137,
      -16'sd11585,
      -16'sd6270,
      16'sd0,
      16'sd6270,
      16'sd11585,
      16'sd15137
  };

  // slot arrays
  localparam int unsigned ARRAY_ERROR0 = 0;
  localparam int unsigned ARRAY_ERROR1 = 1;
  localparam int unsigned ARRAY_ERROR2 = 2;
  localparam int unsigned ARRAY_FREE = 3;
  localparam int unsigned ARRAY_PATTERN_RE = 4;
  localparam int unsigned ARRAY_PATTERN_IM = 5;
  localparam int unsigned ARRAY_BANDWIDTH = 6;
  localparam int unsigned ARRAY_DELAY = 7;
  localparam int unsigned ARRAY_GAIN = 8;
  localparam int unsigned ARRAY_NEXT_GAIN = 9;
  localparam int unsigned ARRAY_NEXT_DELAY = 10;
  localparam int unsigned ARRAY_NEXT_BW = 11;

  typedef enum logic [4:0] {
    OP_STAT    = 5'd0,
    OP_LIVE    = 5'd1,
    OP_SETTING = 5'd2,
    OP_CONST   = 5'd3,
    OP_LOAD    = 5'd4,
    OP_STORE   = 5'd5,
    OP_ADD     = 5'd6,
    OP_SUB     = 5'd7,
    OP_SRA     = 5'd8,
    OP_SLL     = 5'd9,
    OP_SRAV    = 5'd10,
    OP_SLLV    = 5'd11,
    OP_MUL     = 5'd12,
    OP_DIV     = 5'd13,
    OP_DOT     = 5'd14,
    OP_DRAIN   = 5'd15,
    OP_MAX     = 5'd16,
    OP_MIN     = 5'd17,
    OP_ABS     = 5'd18,
    OP_CLAMP   = 5'd19,
    OP_LESS    = 5'd20,
    OP_PICK    = 5'd21,
    OP_LENGTH  = 5'd22,
    OP_INDEX   = 5'd23,
    OP_BRANCH  = 5'd24,
    OP_JUMP    = 5'd25,
    OP_LOOP    = 5'd26,
    OP_CODE    = 5'd27,
    OP_FLAG    = 5'd28,
    OP_END     = 5'd29
  } op_e;

  // statistics fields of OP_STAT
  localparam logic [4:0] FIELD_LAG0 = 5'd0;
  localparam logic [4:0] FIELD_LAG1 = 5'd1;
  localparam logic [4:0] FIELD_LAG2 = 5'd2;
  localparam logic [4:0] FIELD_SUM = 5'd3;
  localparam logic [4:0] FIELD_PARITY = 5'd4;
  localparam logic [4:0] FIELD_SENS = 5'd5;
  localparam logic [4:0] FIELD_CLIP = 5'd6;
  localparam logic [4:0] FIELD_WORDS = 5'd7;

  // settings of OP_SETTING
  localparam logic [4:0] SET_LIM_CLIP = 5'd0;
  localparam logic [4:0] SET_LIM_ACTIVITY = 5'd1;
  localparam logic [4:0] SET_LIM_LOCKED = 5'd2;
  localparam logic [4:0] SET_LIM_NARROW = 5'd3;
  localparam logic [4:0] SET_LIM_CONVERGED = 5'd4;
  localparam logic [4:0] SET_LOOP_GAIN = 5'd5;
  localparam logic [4:0] SET_CLAMP_GAIN = 5'd6;
  localparam logic [4:0] SET_CLAMP_DELAY = 5'd7;
  localparam logic [4:0] SET_CLAMP_BW = 5'd8;
  localparam logic [4:0] SET_BLOCK_LOG2 = 5'd9;
  localparam logic [4:0] SET_LIM_REGULAR = 5'd10;
  localparam logic [4:0] SET_MU_BW = 5'd11;

  // a quotient changes sign when this bit of its array field is set and the condition holds
  localparam int unsigned DIV_FLIP = 4;

  // flags of OP_FLAG, each taken from the condition
  localparam logic [4:0] FLAG_SMALL_STEP = 5'd0;

  // fields of a dot product's immediate: element count, first pattern, array of the sine sum
  localparam int unsigned DOT_COUNT_W = 5;
  localparam int unsigned DOT_FIRST = 5;
  localparam int unsigned DOT_SINE_ARRAY = 8;

  typedef struct packed {
    op_e op;
    logic [REG_W-1:0] dst;
    logic [REG_W-1:0] a;
    logic [REG_W-1:0] b;
    // field, setting, array, parameter kind, result code, flag or condition
    logic [4:0] sel;
    // shift amounts of OP_SRA and OP_SLL grow by BLOCK_LOG2
    logic by_log2;
    // slot offset, constant, shift amount, dot product fields or branch target
    logic signed [15:0] imm;
  } instr_t;

  // A 65-bit add through a parallel-prefix carry network, because a rippled 64-bit add would not
  // fit the cycle.
  function automatic logic [WORD_W:0] prefix_add(logic [WORD_W:0] x, logic [WORD_W:0] y,
                                                 logic carry);
    logic [WORD_W:0] generate_bits;
    logic [WORD_W:0] propagate_bits;
    logic [WORD_W:0] group_generate;
    logic [WORD_W:0] group_propagate;
    generate_bits = x & y;
    propagate_bits = x ^ y;
    group_generate = generate_bits;
    group_propagate = propagate_bits;
    group_generate[0] = generate_bits[0] | (propagate_bits[0] & carry);
    for (int span = 1; span <= WORD_W; span = span * 2) begin
      for (int bit_index = WORD_W; bit_index >= span; bit_index--) begin
        group_generate[bit_index] = group_generate[bit_index]
            | (group_propagate[bit_index] & group_generate[bit_index-span]);
        group_propagate[bit_index] = group_propagate[bit_index] & group_propagate[bit_index-span];
      end
    end
    return propagate_bits ^ {group_generate[WORD_W-1:0], carry};
  endfunction

  function automatic logic writes_register(op_e op);
    unique case (op)
      OP_STORE, OP_DIV, OP_DRAIN, OP_LESS, OP_BRANCH, OP_JUMP, OP_LOOP, OP_CODE, OP_FLAG, OP_END:
      return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic reads_a(op_e op);
    unique case (op)
      OP_STAT, OP_LIVE, OP_SETTING, OP_CONST, OP_LOAD, OP_INDEX, OP_DOT, OP_DRAIN, OP_BRANCH,
          OP_JUMP, OP_LOOP, OP_CODE, OP_FLAG, OP_END:
      return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic reads_b(op_e op);
    unique case (op)
      OP_SUB, OP_ADD, OP_SRAV, OP_SLLV, OP_MUL, OP_DIV, OP_DOT, OP_MAX, OP_MIN, OP_CLAMP, OP_LESS,
          OP_PICK:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // program notation, in plain integers
  // verilator lint_off UNUSEDSIGNAL
  function automatic instr_t make(op_e op, int dst, int a, int b, logic [4:0] sel, int imm,
                                  logic by_log2);
    instr_t instr;
    instr.op = op;
    instr.dst = REG_W'(dst);
    instr.a = REG_W'(a);
    instr.b = REG_W'(b);
    instr.sel = sel;
    instr.by_log2 = by_log2;
    instr.imm = 16'(imm);
    return instr;
  endfunction

  function automatic instr_t stat(int dst, logic [4:0] field, int offset = 0);
    return make(OP_STAT, dst, 0, 0, field, offset, 1'b0);
  endfunction

  function automatic instr_t live(int dst, ost_skew_pkg::param_kind_e kind);
    return make(OP_LIVE, dst, 0, 0, 5'(kind), 0, 1'b0);
  endfunction

  function automatic instr_t setting(int dst, logic [4:0] which);
    return make(OP_SETTING, dst, 0, 0, which, 0, 1'b0);
  endfunction

  // a 16-bit signed value moved left by shift
  function automatic instr_t constant(int dst, int value, int shift = 0);
    return make(OP_CONST, dst, 0, 0, 5'(shift), value, 1'b0);
  endfunction

  function automatic instr_t load(int dst, int array, int offset = 0);
    return make(OP_LOAD, dst, 0, 0, 5'(array), offset, 1'b0);
  endfunction

  function automatic instr_t store(int array, int source, int offset = 0);
    return make(OP_STORE, 0, source, 0, 5'(array), offset, 1'b0);
  endfunction

  function automatic instr_t add(int dst, int a, int b);
    return make(OP_ADD, dst, a, b, 5'd0, 0, 1'b0);
  endfunction

  function automatic instr_t sub(int dst, int a, int b);
    return make(OP_SUB, dst, a, b, 5'd0, 0, 1'b0);
  endfunction

  function automatic instr_t sra(int dst, int a, int amount, logic by_log2 = 1'b0);
    return make(OP_SRA, dst, a, 0, 5'd0, amount, by_log2);
  endfunction

  function automatic instr_t sll(int dst, int a, int amount, logic by_log2 = 1'b0);
    return make(OP_SLL, dst, a, 0, 5'd0, amount, by_log2);
  endfunction

  // shifts by a signed register amount, the other way when it is negative
  function automatic instr_t srav(int dst, int a, int b);
    return make(OP_SRAV, dst, a, b, 5'd0, 0, 1'b0);
  endfunction

  function automatic instr_t sllv(int dst, int a, int b);
    return make(OP_SLLV, dst, a, b, 5'd0, 0, 1'b0);
  endfunction

  function automatic instr_t mul(int dst, int a, int b);
    return make(OP_MUL, dst, a, b, 5'd0, 0, 1'b0);
  endfunction

  function automatic instr_t div(int array, int a, int b, int offset = 0, logic flip = 1'b0);
    return make(OP_DIV, 0, a, b, {flip, 4'(array)}, offset, 1'b0);
  endfunction

  // Sums over elements i of cosine_array[i] and sine_array[i] times the cosine and the sine of
  // the twiddle (i + first) k, into the even register dst and the one after it.
  function automatic instr_t dot(int dst, int cosine_array, int sine_array, int k, int count,
                                 logic first);
    return make(OP_DOT, dst, 0, k, 5'(cosine_array), int'({4'(sine_array), 2'd0, first, 5'(count)}),
                1'b0);
  endfunction

  function automatic instr_t drain();
    return make(OP_DRAIN, 0, 0, 0, 5'd0, 0, 1'b0);
  endfunction

  function automatic instr_t max(int dst, int a, int b);
    return make(OP_MAX, dst, a, b, 5'd0, 0, 1'b0);
  endfunction

  function automatic instr_t min(int dst, int a, int b);
    return make(OP_MIN, dst, a, b, 5'd0, 0, 1'b0);
  endfunction

  function automatic instr_t abs(int dst, int a);
    return make(OP_ABS, dst, a, 0, 5'd0, 0, 1'b0);
  endfunction

  function automatic instr_t clamp(int dst, int a, int limit, logic record = 1'b0);
    return make(OP_CLAMP, dst, a, limit, 5'(record), 0, 1'b0);
  endfunction

  function automatic instr_t less(int a, int b, logic or_equal = 1'b0);
    return make(OP_LESS, 0, a, b, 5'(or_equal), 0, 1'b0);
  endfunction

  function automatic instr_t pick(int dst, int a, int b);
    return make(OP_PICK, dst, a, b, 5'd0, 0, 1'b0);
  endfunction

  function automatic instr_t length(int dst, int a);
    return make(OP_LENGTH, dst, a, 0, 5'd0, 0, 1'b0);
  endfunction

  function automatic instr_t index(int dst, int offset = 0);
    return make(OP_INDEX, dst, 0, 0, 5'd0, offset, 1'b0);
  endfunction

  function automatic instr_t branch(logic when, int target);
    return make(OP_BRANCH, 0, 0, 0, 5'(when), target, 1'b0);
  endfunction

  function automatic instr_t jump(int target);
    return make(OP_JUMP, 0, 0, 0, 5'd0, target, 1'b0);
  endfunction

  // the slot loop, over half the slots for the patterns
  function automatic instr_t loop(int target, logic half = 1'b0);
    return make(OP_LOOP, 0, 0, 0, 5'(half), target, 1'b0);
  endfunction

  function automatic instr_t outcome(ost_skew_pkg::block_code_e code);
    return make(OP_CODE, 0, 0, 0, 5'(code), 0, 1'b0);
  endfunction

  function automatic instr_t flag(logic [4:0] which);
    return make(OP_FLAG, 0, 0, 0, which, 0, 1'b0);
  endfunction

  function automatic instr_t finish();
    return make(OP_END, 0, 0, 0, 5'd0, 0, 1'b0);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
