module ost_solve_match
  import ost_pkg::COUNT_W, ost_pkg::FRACTION_W, ost_pkg::CENTRE_W;
  import ost_pkg::carry_add, ost_pkg::count_add;
#(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned BIN_W = ost_pkg::BIN_W,
    parameter int unsigned STREAM_DEPTH = 4,
    parameter int unsigned OUT_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic start,
    input logic [CODE_W-1:0] span_low,
    input logic [CODE_W-1:0] span_high,

    // histogram words
    input logic [1:0][BIN_W-1:0] target_word,
    input logic target_valid,
    output logic target_pop,
    output logic target_stop,
    input logic [1:0][BIN_W-1:0] reference_word,
    input logic reference_valid,
    output logic reference_pop,
    output logic reference_stop,

    // matches in code order
    output logic match_valid,
    input logic match_ready,
    output logic [CODE_W-1:0] match_code,
    output logic [CODE_W-1:0] match_bin,
    output logic [FRACTION_W-1:0] match_fraction,
    output logic match_last,
    output logic done
);

  localparam int unsigned DIVISOR_W = BIN_W;
  localparam int unsigned STREAM_COUNT_W = $clog2(STREAM_DEPTH + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned TAG_W = 2 * CODE_W + 2;
  localparam int unsigned TARGET_W = CODE_W + CENTRE_W;
  localparam int unsigned REFERENCE_W = CODE_W + 2 * COUNT_W + BIN_W;
  localparam int unsigned OUT_W = TAG_W - 1 + FRACTION_W;

  // target stream: D(k) over the span
  logic target_active;
  logic [CODE_W-1:0] target_code;
  logic target_issue;
  logic target_credit;
  logic [STREAM_COUNT_W-1:0] target_count;
  logic target_empty;
  logic target_push;
  logic [TARGET_W-1:0] target_head;
  logic target_head_pop;

  logic target_bin_valid;
  logic target_bin_in_span;
  logic [CODE_W-1:0] target_bin_code;
  logic [BIN_W-1:0] target_bin;
  logic [COUNT_W-1:0] target_sum;
  // verilator lint_off UNUSEDSIGNAL
  // the centre takes the sum before the bin
  logic [COUNT_W-1:0] target_sum_next;
  // verilator lint_on UNUSEDSIGNAL
  logic [CENTRE_W-1:0] target_centre;

  assign target_credit = (STREAM_COUNT_W + 1)'(target_count) + (STREAM_COUNT_W + 1)'(target_bin_valid)
      < (STREAM_COUNT_W + 1)'(STREAM_DEPTH);
  assign target_stop = !target_active;

  ost_solve_stream #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) u_target_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .start     (start),
      .finish    (1'b0),
      .last_code (span_high),
      .credit    (target_credit),
      .word      (target_word),
      .word_valid(target_valid),
      .word_pop  (target_pop),
      .active    (target_active),
      .issue     (target_issue),
      .code      (target_code),
      .bin_valid (target_bin_valid),
      .bin_code  (target_bin_code),
      .bin       (target_bin),
      .sum       (target_sum),
      .sum_next  (target_sum_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_bin_in_span <= 1'b0;
    end else if (target_issue) begin
      target_bin_in_span <= target_code >= span_low;
    end
  end

  assign target_centre = carry_add({target_sum, 1'b0}, CENTRE_W'(target_bin), 1'b0);
  assign target_push   = target_bin_valid && target_bin_in_span;

  ost_solve_fifo #(
      .WIDTH(TARGET_W),
      .DEPTH(STREAM_DEPTH)
  ) u_target_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort || start),
      .push     (target_push),
      .push_data({target_bin_code, target_centre}),
      .pop      (target_head_pop),
      .head     (target_head),
      .empty    (target_empty),
      .count    (target_count)
  );

  // reference stream: C_r(j-1), C_r(j) and h_r(j) for every bin
  logic reference_active;
  // verilator lint_off UNUSEDSIGNAL
  // the reference's walk is followed by its bins alone
  logic reference_issue;
  logic [CODE_W-1:0] reference_code;
  // verilator lint_on UNUSEDSIGNAL
  logic reference_credit;
  logic [STREAM_COUNT_W-1:0] reference_count;
  logic reference_empty;
  logic [REFERENCE_W-1:0] reference_head;
  logic reference_head_pop;

  logic reference_bin_valid;
  logic [CODE_W-1:0] reference_bin_code;
  logic [BIN_W-1:0] reference_bin;
  logic [COUNT_W-1:0] reference_sum;
  logic [COUNT_W-1:0] reference_sum_next;
  logic compare_done;

  assign reference_credit = (STREAM_COUNT_W + 1)'(reference_count)
      + (STREAM_COUNT_W + 1)'(reference_bin_valid) < (STREAM_COUNT_W + 1)'(STREAM_DEPTH);
  assign reference_stop = !reference_active;

  ost_solve_stream #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) u_reference_stream (
      .clk       (clk),
      .rst_n     (rst_n),
      .abort     (abort),
      .start     (start),
      .finish    (compare_done),
      .last_code ('1),
      .credit    (reference_credit),
      .word      (reference_word),
      .word_valid(reference_valid),
      .word_pop  (reference_pop),
      .active    (reference_active),
      .issue     (reference_issue),
      .code      (reference_code),
      .bin_valid (reference_bin_valid),
      .bin_code  (reference_bin_code),
      .bin       (reference_bin),
      .sum       (reference_sum),
      .sum_next  (reference_sum_next)
  );

  ost_solve_fifo #(
      .WIDTH(REFERENCE_W),
      .DEPTH(STREAM_DEPTH)
  ) u_reference_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort || start),
      .push     (reference_bin_valid),
      .push_data({reference_bin_code, reference_sum, reference_sum_next, reference_bin}),
      .pop      (reference_head_pop),
      .head     (reference_head),
      .empty    (reference_empty),
      .count    (reference_count)
  );

  // comparator, the one-cycle loop of the unit
  logic compare_active;
  logic [CODE_W-1:0] head_code;
  logic [CENTRE_W-1:0] head_centre;
  logic [CODE_W-1:0] head_bin;
  logic [COUNT_W-1:0] head_below;
  logic [COUNT_W-1:0] head_through;
  logic [BIN_W-1:0] head_count;
  logic heads_valid;
  logic centre_reached;
  logic centre_above;
  logic emit;
  logic [OUT_COUNT_W-1:0] out_credit;
  logic out_credit_free;
  logic out_taken;

  assign {head_code, head_centre} = target_head;
  assign {head_bin, head_below, head_through, head_count} = reference_head;
  assign heads_valid = compare_active && !target_empty && !reference_empty;

  // the last bin is never passed, so a bad histogram cannot stall the loop
  assign centre_reached = {head_through, 1'b0} <= head_centre;
  assign centre_above = centre_reached && head_bin != '1;
  assign out_credit_free = out_credit < OUT_COUNT_W'(OUT_DEPTH);
  assign reference_head_pop = heads_valid && centre_above;
  assign emit = heads_valid && !centre_above && out_credit_free;
  assign target_head_pop = emit;
  assign compare_done = emit && head_code == span_high;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      compare_active <= 1'b0;
    end else if (start) begin
      compare_active <= 1'b1;
    end else if (compare_done) begin
      compare_active <= 1'b0;
    end
  end

  // divider credit: every match from the comparator to the output queue
  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      out_credit <= '0;
    end else if (emit && !out_taken) begin
      out_credit <= out_credit + OUT_COUNT_W'(1);
    end else if (out_taken && !emit) begin
      out_credit <= out_credit - OUT_COUNT_W'(1);
    end
  end

  // operands of the fraction
  logic emit_valid;
  logic [CODE_W-1:0] emit_code;
  logic [CODE_W-1:0] emit_bin;
  logic emit_last;
  logic emit_beyond;
  logic [CENTRE_W-1:0] emit_centre;
  logic [COUNT_W-1:0] emit_below;
  logic [BIN_W-1:0] emit_count;
  logic [DIVISOR_W:0] numerator;
  logic [DIVISOR_W-1:0] denominator;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      emit_valid <= 1'b0;
    end else begin
      emit_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_last   <= 1'b0;
      emit_beyond <= 1'b0;
    end else if (emit) begin
      emit_last   <= head_code == span_high;
      emit_beyond <= centre_reached;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      emit_code <= head_code;
      emit_bin <= head_bin;
      emit_centre <= head_centre;
      emit_below <= head_below;
      emit_count <= head_count;
    end
  end

  // numerator in a stage of its own
  logic operand_valid;
  logic [TAG_W-1:0] operand_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      operand_valid <= 1'b0;
    end else begin
      operand_valid <= emit_valid;
    end
  end

  always_ff @(posedge clk) begin
    numerator   <= (DIVISOR_W + 1)'(carry_add(emit_centre, ~{emit_below, 1'b0}, 1'b1));
    denominator <= emit_count;
    operand_tag <= {emit_code, emit_bin, emit_last, emit_beyond};
  end

  logic quotient_valid;
  logic [FRACTION_W-1:0] quotient;
  logic [TAG_W-1:0] quotient_tag;
  logic [FRACTION_W-1:0] quotient_fraction;

  ost_divider #(
      .DIVISOR_W (DIVISOR_W),
      .FRACTION_W(FRACTION_W),
      .TAG_W     (TAG_W)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (abort),
      .in_valid (operand_valid),
      .dividend (numerator),
      .divisor  (denominator),
      .in_tag   (operand_tag),
      .out_valid(quotient_valid),
      .fraction (quotient),
      .out_tag  (quotient_tag)
  );

  // A reference histogram short of the target can leave the centre at or above the top of the
  // last bin, where the operands are out of the divider's range. The fraction is then all ones.
  assign quotient_fraction = quotient_tag[0] ? '1 : quotient;

  // output queue, never full by the credit
  logic out_empty;
  logic [OUT_W-1:0] out_head;
  // verilator lint_off UNUSEDSIGNAL
  // occupancy is read by the bound checker only
  logic [OUT_COUNT_W-1:0] out_count;
  // verilator lint_on UNUSEDSIGNAL

  ost_solve_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort || start),
      .push     (quotient_valid),
      .push_data({quotient_tag[TAG_W-1:1], quotient_fraction}),
      .pop      (out_taken),
      .head     (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  assign match_valid = !out_empty;
  assign {match_code, match_bin, match_last, match_fraction} = out_head;
  assign out_taken = match_valid && match_ready;
  assign done = out_taken && match_last;

endmodule
