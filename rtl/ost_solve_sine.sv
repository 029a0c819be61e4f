module ost_solve_sine
  import ost_pkg::COUNT_W, ost_pkg::FRACTION_W, ost_pkg::UNIT_FRAC_W, ost_pkg::COSINE_ENTRIES;
  import ost_pkg::COSINE_W, ost_pkg::COSINE_STEP_W, ost_pkg::GAIN_W, ost_pkg::LEVEL_W;
#(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned BIN_W = ost_pkg::BIN_W,
    parameter int unsigned OUT_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic [COUNT_W-1:0] accepted,

    // endpoints and gain from C_r(0) and C_r(CODES-2)
    input logic prepass_start,
    input logic [COUNT_W-1:0] first_cumulative,
    input logic [COUNT_W-1:0] last_cumulative,
    output logic prepass_done,
    output logic endpoints_close,

    // levels of one histogram, streamed in code order
    input logic pass_start,
    input logic [1:0][BIN_W-1:0] word,
    input logic word_valid,
    output logic word_pop,
    output logic level_valid,
    input logic level_ready,
    output logic [CODE_W-1:0] level_code,
    output logic [LEVEL_W-1:0] level,
    output logic level_last,
    output logic done
);

  localparam int unsigned CODES = 2 ** CODE_W;
  localparam int unsigned DIVISOR_W = BIN_W;
  localparam int unsigned QUOTIENT_W = UNIT_FRAC_W + 1;
  localparam int unsigned UNIT_W = UNIT_FRAC_W + 2;
  localparam int unsigned OFFSET_W = UNIT_W + 1;
  localparam int unsigned INDEX_W = $clog2(COSINE_ENTRIES);
  localparam int unsigned REMAINDER_W = UNIT_FRAC_W - 1 - INDEX_W;
  localparam int unsigned INTERPOLATION_W = COSINE_STEP_W + REMAINDER_W;
  localparam int unsigned GAIN_LOW_W = GAIN_W / 2;
  localparam int unsigned GAIN_HIGH_W = GAIN_W - GAIN_LOW_W;
  localparam int unsigned PARTIAL_W = OFFSET_W + GAIN_HIGH_W;
  localparam int unsigned PRODUCT_W = OFFSET_W + GAIN_W;
  localparam int unsigned SCALE_SHIFT = CODE_W - 1;
  localparam int unsigned SCALED_W = PRODUCT_W + SCALE_SHIFT;
  localparam int unsigned SCALED_LOW_W = SCALED_W / 2;
  localparam int unsigned SCALED_HIGH_W = SCALED_W - SCALED_LOW_W;
  localparam int unsigned LEVEL_FRAC_W = 10;
  localparam int unsigned LEVEL_SHIFT = 2 * UNIT_FRAC_W - LEVEL_FRAC_W - 1;
  localparam int unsigned LEVEL_TOP = SCALED_W - 1 < LEVEL_SHIFT + LEVEL_W - 1
      ? SCALED_W - 1 : LEVEL_SHIFT + LEVEL_W - 1;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [QUOTIENT_W-1:0] QUOTIENT_ONE = QUOTIENT_W'(1) << UNIT_FRAC_W;
  localparam logic [QUOTIENT_W-1:0] QUOTIENT_HALF = QUOTIENT_W'(1) << (UNIT_FRAC_W - 1);
  localparam logic [DIVISOR_W:0] GAIN_DIVIDEND = (DIVISOR_W + 1)'(1) << (UNIT_FRAC_W + 1);
  localparam logic [UNIT_W:0] ENDPOINT_LIMIT = (UNIT_W + 1)'(1) << UNIT_FRAC_W;
  localparam logic [CODE_W-1:0] LAST_BIN = CODE_W'(CODES - 2);
  localparam logic [CODE_W-1:0] LAST_CODE = CODE_W'(CODES - 1);

  typedef enum logic [1:0] {
    ITEM_LEVEL = 2'd0,
    ITEM_FIRST = 2'd1,
    ITEM_LAST  = 2'd2,
    ITEM_GAIN  = 2'd3
  } item_e;

  localparam int unsigned TAG_W = $bits(item_e) + 1;

  // prepass sequence
  typedef enum logic [2:0] {
    PREPASS_IDLE  = 3'd0,
    PREPASS_LAST  = 3'd1,
    PREPASS_WAIT  = 3'd2,
    PREPASS_SPAN  = 3'd3,
    PREPASS_GAIN  = 3'd4,
    PREPASS_DRAIN = 3'd5
  } prepass_e;

  prepass_e prepass_state;
  logic first_seen;
  logic last_seen;
  logic gain_seen;
  logic signed [UNIT_W-1:0] first_unit;
  logic signed [UNIT_W-1:0] last_unit;
  logic [UNIT_W:0] endpoint_span;
  logic [GAIN_W-1:0] gain;

  logic divide_issue;
  logic gain_issue;
  item_e divide_item;
  logic [COUNT_W-1:0] divide_cumulative;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      prepass_state <= PREPASS_IDLE;
      prepass_done  <= 1'b0;
    end else begin
      prepass_done <= 1'b0;
      case (prepass_state)
        PREPASS_IDLE: begin
          if (prepass_start) begin
            prepass_state <= PREPASS_LAST;
          end
        end
        PREPASS_LAST: begin
          prepass_state <= PREPASS_WAIT;
        end
        PREPASS_WAIT: begin
          if (first_seen && last_seen) begin
            prepass_state <= PREPASS_SPAN;
          end
        end
        PREPASS_SPAN: begin
          prepass_state <= PREPASS_GAIN;
        end
        PREPASS_GAIN: begin
          prepass_state <= PREPASS_DRAIN;
        end
        PREPASS_DRAIN: begin
          if (gain_seen) begin
            prepass_state <= PREPASS_IDLE;
            prepass_done  <= 1'b1;
          end
        end
        default: begin
          prepass_state <= PREPASS_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (prepass_state == PREPASS_SPAN) begin
      endpoint_span <= (UNIT_W + 1)'(last_unit) - (UNIT_W + 1)'(first_unit);
    end
  end

  // D above one unit keeps the gain dividend below twice the divisor
  assign endpoints_close = endpoint_span <= ENDPOINT_LIMIT;

  assign gain_issue = prepass_state == PREPASS_GAIN;

  always_comb begin
    divide_issue = 1'b0;
    divide_item = ITEM_LEVEL;
    divide_cumulative = first_cumulative;
    if (prepass_start && prepass_state == PREPASS_IDLE) begin
      divide_issue = 1'b1;
      divide_item  = ITEM_FIRST;
    end else if (prepass_state == PREPASS_LAST) begin
      divide_issue = 1'b1;
      divide_item = ITEM_LAST;
      divide_cumulative = last_cumulative;
    end else if (gain_issue) begin
      divide_issue = 1'b1;
      divide_item  = ITEM_GAIN;
    end
  end

  // stream of C(k-1) for k = 1 to CODES-1
  logic [OUT_COUNT_W-1:0] out_credit;
  logic credit_free;
  logic stream_issue;
  logic out_taken;
  logic bin_valid;
  logic sum_valid;
  logic [COUNT_W-1:0] cumulative;
  // verilator lint_off UNUSEDSIGNAL
  // the levels take the running sum alone
  logic stream_active;
  logic [CODE_W-1:0] stream_bin;
  logic [CODE_W-1:0] bin_code;
  logic [BIN_W-1:0] bin_count;
  logic [COUNT_W-1:0] cumulative_next;
  // verilator lint_on UNUSEDSIGNAL

  assign credit_free = out_credit < OUT_COUNT_W'(OUT_DEPTH);

  ost_solve_stream #(
      .CODE_W  (CODE_W),
      .BIN_W   (BIN_W),
      .POP_LAST(1'b1)
  ) u_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .start     (pass_start),
      .finish    (1'b0),
      .last_code (LAST_BIN),
      .credit    (credit_free),
      .word      (word),
      .word_valid(word_valid),
      .word_pop  (word_pop),
      .active    (stream_active),
      .issue     (stream_issue),
      .code      (stream_bin),
      .bin_valid (bin_valid),
      .bin_code  (bin_code),
      .bin       (bin_count),
      .sum       (cumulative),
      .sum_next  (cumulative_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || abort || pass_start) begin
      out_credit <= '0;
    end else if (stream_issue && !out_taken) begin
      out_credit <= out_credit + OUT_COUNT_W'(1);
    end else if (out_taken && !stream_issue) begin
      out_credit <= out_credit - OUT_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      sum_valid <= 1'b0;
    end else begin
      sum_valid <= bin_valid;
    end
  end

  // divider operands: 2C over N, or C over N/2 when N is 2^32, and C = N gives q = 2^20
  logic operand_valid;
  logic [DIVISOR_W:0] dividend;
  logic [DIVISOR_W-1:0] divisor;
  logic [COUNT_W-1:0] operand_cumulative;
  item_e operand_item;

  assign operand_valid = sum_valid || divide_issue;
  assign operand_cumulative = sum_valid ? cumulative : divide_cumulative;
  assign operand_item = sum_valid ? ITEM_LEVEL : divide_item;

  always_comb begin
    if (operand_item == ITEM_GAIN) begin
      dividend = GAIN_DIVIDEND;
      divisor  = DIVISOR_W'(endpoint_span);
    end else if (accepted[COUNT_W-1]) begin
      dividend = (DIVISOR_W + 1)'(operand_cumulative);
      divisor  = accepted[COUNT_W-1:1];
    end else begin
      dividend = (DIVISOR_W + 1)'({operand_cumulative, 1'b0});
      divisor  = accepted[DIVISOR_W-1:0];
    end
  end

  logic quotient_valid;
  logic [FRACTION_W-1:0] quotient;
  logic [TAG_W-1:0] quotient_tag;

  ost_divider #(
      .DIVISOR_W (DIVISOR_W),
      .FRACTION_W(FRACTION_W),
      .TAG_W     (TAG_W)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .in_valid (operand_valid),
      .dividend (dividend),
      .divisor  (divisor),
      .in_tag   ({operand_item, operand_cumulative >= accepted}),
      .out_valid(quotient_valid),
      .fraction (quotient),
      .out_tag  (quotient_tag)
  );

  item_e quotient_item;
  logic  quotient_full;

  assign {quotient_item, quotient_full} = quotient_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || abort || prepass_start) begin
      gain_seen <= 1'b0;
    end else if (quotient_valid && quotient_item == ITEM_GAIN) begin
      gain_seen <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (quotient_valid && quotient_item == ITEM_GAIN) begin
      gain <= GAIN_W'(quotient);
    end
  end

  // fold the phase onto the first quarter
  logic phase_valid;
  item_e phase_item;
  logic [QUOTIENT_W-1:0] phase;
  logic [UNIT_FRAC_W-1:0] folded;
  logic [INDEX_W:0] cosine_index;
  logic [REMAINDER_W-1:0] phase_remainder;
  logic phase_negative;

  assign phase  = quotient_full ? QUOTIENT_ONE : QUOTIENT_W'(quotient);
  assign folded = UNIT_FRAC_W'(phase < QUOTIENT_HALF ? phase : QUOTIENT_ONE - phase);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      phase_valid <= 1'b0;
    end else begin
      phase_valid <= quotient_valid && quotient_item != ITEM_GAIN;
    end
  end

  always_ff @(posedge clk) begin
    phase_item <= quotient_item;
    cosine_index <= folded[UNIT_FRAC_W-1:REMAINDER_W];
    phase_remainder <= folded[REMAINDER_W-1:0];
    phase_negative <= phase < QUOTIENT_HALF;
  end

  // table lookup, registered inside the ROM
  logic table_valid;
  item_e table_item;
  logic [COSINE_W-1:0] table_level;
  logic [COSINE_STEP_W-1:0] table_step;
  logic [REMAINDER_W-1:0] table_remainder;
  logic table_negative;
  logic table_zero;

  ost_cosine_rom u_cosine (
      .clk  (clk),
      .index(cosine_index[INDEX_W-1:0]),
      .level(table_level),
      .step (table_step)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      table_valid <= 1'b0;
    end else begin
      table_valid <= phase_valid;
    end
  end

  always_ff @(posedge clk) begin
    table_item <= phase_item;
    table_remainder <= phase_remainder;
    table_negative <= phase_negative;
    table_zero <= cosine_index[INDEX_W];
  end

  // interpolation product
  logic interpolation_valid;
  item_e interpolation_item;
  logic [COSINE_W-1:0] interpolation_level;
  logic [COSINE_STEP_W-1:0] interpolation;
  logic interpolation_negative;
  logic interpolation_zero;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      interpolation_valid <= 1'b0;
    end else begin
      interpolation_valid <= table_valid;
    end
  end

  always_ff @(posedge clk) begin
    interpolation_item <= table_item;
    interpolation_level <= table_level;
    interpolation <= COSINE_STEP_W'((INTERPOLATION_W'(table_step) * INTERPOLATION_W'(table_remainder))
        >> REMAINDER_W);
    interpolation_negative <= table_negative;
    interpolation_zero <= table_zero;
  end

  // u = s * (Q(i) - floor(d r / 2^9))
  logic unit_valid;
  item_e unit_item;
  logic signed [UNIT_W-1:0] unit;
  logic [UNIT_W-1:0] unit_minuend;
  logic [UNIT_W-1:0] unit_subtrahend;

  always_comb begin
    if (interpolation_negative) begin
      unit_minuend = UNIT_W'(interpolation);
      unit_subtrahend = UNIT_W'(interpolation_level);
    end else begin
      unit_minuend = UNIT_W'(interpolation_level);
      unit_subtrahend = UNIT_W'(interpolation);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      unit_valid <= 1'b0;
    end else begin
      unit_valid <= interpolation_valid;
    end
  end

  always_ff @(posedge clk) begin
    unit_item <= interpolation_item;
    unit <= interpolation_zero ? '0 : unit_minuend - unit_subtrahend;
  end

  // endpoints of the prepass
  always_ff @(posedge clk) begin
    if (!rst_n || abort || prepass_start) begin
      first_seen <= 1'b0;
      last_seen  <= 1'b0;
    end else if (unit_valid) begin
      if (unit_item == ITEM_FIRST) begin
        first_seen <= 1'b1;
      end
      if (unit_item == ITEM_LAST) begin
        last_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unit_valid && unit_item == ITEM_FIRST) begin
      first_unit <= unit;
    end
    if (unit_valid && unit_item == ITEM_LAST) begin
      last_unit <= unit;
    end
  end

  // v = u - u1
  logic offset_valid;
  logic signed [OFFSET_W-1:0] offset;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      offset_valid <= 1'b0;
    end else begin
      offset_valid <= unit_valid && unit_item == ITEM_LEVEL;
    end
  end

  always_ff @(posedge clk) begin
    offset <= OFFSET_W'(unit) - OFFSET_W'(first_unit);
  end

  // v * g in two partial products, then their sum
  logic partial_valid;
  logic signed [PARTIAL_W-1:0] partial_low;
  logic signed [PARTIAL_W-1:0] partial_high;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      partial_valid <= 1'b0;
    end else begin
      partial_valid <= offset_valid;
    end
  end

  always_ff @(posedge clk) begin
    partial_low  <= PARTIAL_W'(offset) * signed'(PARTIAL_W'(gain[GAIN_LOW_W-1:0]));
    partial_high <= PARTIAL_W'(offset) * signed'(PARTIAL_W'(gain[GAIN_W-1:GAIN_LOW_W]));
  end

  logic product_valid;
  logic signed [PRODUCT_W-1:0] product;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= partial_valid;
    end
  end

  always_ff @(posedge clk) begin
    product <= {partial_high + (partial_low >>> GAIN_LOW_W), partial_low[GAIN_LOW_W-1:0]};
  end

  // times 2^(CODE_W-1) - 1 by shift and subtract, with the carry taken between two stages
  logic [SCALED_W-1:0] scaled_minuend;
  logic [SCALED_W-1:0] scaled_subtrahend;
  logic [SCALED_LOW_W:0] scaled_low;
  logic scaled_valid;
  logic scaled_carry;
  logic [SCALED_HIGH_W-1:0] scaled_minuend_high;
  logic [SCALED_HIGH_W-1:0] scaled_subtrahend_high;

  assign scaled_minuend = {product, SCALE_SHIFT'(0)};
  assign scaled_subtrahend = ~SCALED_W'(product);
  assign scaled_low = {1'b0, scaled_minuend[SCALED_LOW_W-1:0]}
      + {1'b0, scaled_subtrahend[SCALED_LOW_W-1:0]} + (SCALED_LOW_W + 1)'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      scaled_valid <= 1'b0;
    end else begin
      scaled_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    scaled_carry <= scaled_low[SCALED_LOW_W];
    scaled_minuend_high <= scaled_minuend[SCALED_W-1:SCALED_LOW_W];
    scaled_subtrahend_high <= scaled_subtrahend[SCALED_W-1:SCALED_LOW_W];
  end

  // verilator lint_off UNUSEDSIGNAL
  // the floor division by 2^29 drops the low bits
  logic [SCALED_HIGH_W-1:0] scaled_high;
  // verilator lint_on UNUSEDSIGNAL
  logic [LEVEL_W-1:0] scaled_level;

  assign scaled_high = scaled_minuend_high + scaled_subtrahend_high + SCALED_HIGH_W'(scaled_carry);
  assign scaled_level = LEVEL_W'(signed'(
      scaled_high[LEVEL_TOP-SCALED_LOW_W:LEVEL_SHIFT-SCALED_LOW_W]));

  // levels out in code order, never full by the credit
  logic out_empty;
  // verilator lint_off UNUSEDSIGNAL
  // occupancy is read by the bound checker only
  logic [OUT_COUNT_W-1:0] out_count;
  // verilator lint_on UNUSEDSIGNAL

  ost_solve_fifo #(
      .WIDTH(LEVEL_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort || pass_start),
      .push     (scaled_valid),
      .push_data(scaled_level),
      .pop      (out_taken),
      .head     (level),
      .empty    (out_empty),
      .count    (out_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || abort || pass_start) begin
      level_code <= CODE_W'(1);
    end else if (out_taken) begin
      level_code <= level_code + CODE_W'(1);
    end
  end

  assign level_valid = !out_empty;
  assign level_last = level_code == LAST_CODE;
  assign out_taken = level_valid && level_ready;
  assign done = out_taken && level_last;

endmodule
