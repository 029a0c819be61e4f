module ost_ingress_checker #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,

    input logic [LANES-1:0][CODE_W-1:0] adc_code,
    input logic [LANES-1:0] adc_overrange,
    input logic adc_valid,
    input logic acq_boundary,
    input logic [31:0] timeout,
    input logic init_busy,
    input logic s1_valid,
    input logic s1_boundary,
    input logic boundary_held,

    input logic armed,
    input logic arm_start,
    input ost_pkg::commit_policy_e policy,
    input logic select,
    input logic [ost_pkg::INDEX_W-1:0] select_index,
    input logic select_timeout,

    input logic word_valid,
    input logic word_marker,
    input logic [ost_pkg::INDEX_W-1:0] word_index,
    input logic [LANES-1:0][$clog2(LANES)-1:0] slot_lane,

    input logic tap_valid,
    input logic tap_in_record,
    input logic [CODE_W-1:0] tap_target_code,
    input logic tap_target_overrange,
    input logic [CODE_W-1:0] tap_reference_code,

    input logic overrange_mode,
    input logic [ost_pkg::LFSR_W-1:0] lfsr_seed,
    input logic [$clog2(LANES)-1:0] target_lane,

    input logic record_open,
    input logic record_started,
    input logic [ost_pkg::INDEX_W-1:0] record_index,
    input logic [ost_pkg::INDEX_W-1:0] next_index,
    input logic [LANES-1:0][$clog2(LANES)-1:0] order_active
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned INDEX_W = ost_pkg::INDEX_W;

  localparam int unsigned LFSR_W = ost_pkg::LFSR_W;
  localparam int unsigned AGE_W = 34;

  logic selected;
  logic [INDEX_W-1:0] taken_count;
  logic [INDEX_W-1:0] word_count;

  // selection rule at the port, as proven by the formal harness
  logic presented_q;
  logic boundary_q;
  logic pulse_since_arm;
  logic pulse_since_arm_q;
  logic [AGE_W-1:0] arm_age;
  logic [31:0] arm_timeout;
  logic by_pulse;
  logic by_timeout;
  logic expect_select;

  // word in stage 1 and its expected taps
  logic [LANES-1:0][CODE_W-1:0] code_q;
  logic [LANES-1:0] overrange_q;
  logic record_first;
  logic record_begun_q;
  logic [LFSR_W-1:0] lfsr_q;
  logic [LFSR_W-1:0] lfsr_word;
  logic [LANE_W-1:0] reference_lane;
  logic [CODE_W-1:0] expect_target;
  logic [CODE_W-1:0] expect_reference;
  logic expect_overrange;

  function automatic logic [CODE_W-1:0] handled(input logic [CODE_W-1:0] code,
                                                input logic overrange, input logic mode);
    if (mode && overrange) begin
      return code[CODE_W-1] ? {CODE_W{1'b1}} : {CODE_W{1'b0}};
    end
    return code;
  endfunction

  function automatic logic is_permutation(input logic [LANES-1:0][LANE_W-1:0] order);
    logic [LANES-1:0] seen;
    seen = '0;
    for (int slot = 0; slot < LANES; slot++) begin
      seen[order[slot]] = 1'b1;
    end
    return &seen;
  endfunction

  // reference counts and the select of the current arming
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selected <= 1'b0;
      taken_count <= '0;
      word_count <= '0;
    end else begin
      if (arm_start) begin
        selected <= 1'b0;
      end else if (select) begin
        selected <= 1'b1;
      end
      if (adc_valid && !init_busy) begin
        taken_count <= taken_count + 1'b1;
      end
      if (word_valid) begin
        word_count <= word_count + 1'b1;
      end
    end
  end

  // The candidate of port cycle p is selected in p+1 when the policy is immediate, when
  // acq_boundary is high with it or was high without a word since the arming cycle a, or when the
  // timeout T is nonzero and p - a >= T.
  always_ff @(posedge clk) begin
    presented_q <= rst_n && adc_valid && !init_busy;
    boundary_q <= acq_boundary;
    pulse_since_arm_q <= pulse_since_arm && !arm_start;
    if (!rst_n) begin
      pulse_since_arm <= 1'b0;
    end else if (arm_start) begin
      pulse_since_arm <= acq_boundary && !adc_valid;
    end else if (acq_boundary && !adc_valid) begin
      pulse_since_arm <= 1'b1;
    end
    if (!rst_n || arm_start) begin
      arm_age <= AGE_W'(1);
      arm_timeout <= timeout;
    end else if (!(&arm_age)) begin
      arm_age <= arm_age + 1'b1;
    end
  end

  assign by_pulse = boundary_q || pulse_since_arm_q;
  assign by_timeout = arm_timeout != '0 && arm_age >= AGE_W'(arm_timeout) + AGE_W'(1);
  assign expect_select = presented_q && armed &&
      (policy == ost_pkg::POLICY_IMMEDIATE || by_pulse || by_timeout);

  a_selection_rule :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> select == expect_select &&
      select_timeout == (expect_select && policy == ost_pkg::POLICY_BOUNDARY && !by_pulse));

  // reference LFSR, x^16 + x^14 + x^13 + x^11 + 1, from the seed at the record's first word
  assign record_first = presented_q && record_open && !record_begun_q;
  assign lfsr_word = record_first ? lfsr_seed : lfsr_q;
  assign reference_lane = lfsr_word[LANE_W-1:0];
  assign expect_target = handled(code_q[target_lane], overrange_q[target_lane], overrange_mode);
  assign expect_overrange = overrange_q[target_lane];
  assign expect_reference = handled(
      code_q[reference_lane], overrange_q[reference_lane], overrange_mode
  );

  always_ff @(posedge clk) begin
    if (adc_valid && !init_busy) begin
      code_q <= adc_code;
      overrange_q <= adc_overrange;
    end
    if (!rst_n) begin
      record_begun_q <= 1'b0;
    end else begin
      record_begun_q <= record_open && (record_begun_q || record_first);
      if (presented_q) begin
        lfsr_q <= {lfsr_word[14:0], lfsr_word[15] ^ lfsr_word[13] ^ lfsr_word[12] ^ lfsr_word[10]};
      end
    end
  end

  // taps: the target's handled code, and in a record that of the LFSR's sub-ADC
  a_tap_target :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && tap_valid |-> tap_target_code == $past(
      expect_target
  ) && tap_target_overrange == $past(
      expect_overrange
  ));

  a_tap_reference :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && tap_in_record |-> tap_reference_code == $past(
      expect_reference
  ));

  // latency and valid
  assert property (@(posedge clk) disable iff (!rst_n) word_valid == ($past(
      rst_n
  ) && $past(
      adc_valid && !init_busy && rst_n, 2
  )));
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid == word_valid);
  assert property (@(posedge clk) disable iff (!rst_n) word_marker |-> word_valid);
  assert property (@(posedge clk) disable iff (!rst_n) tap_in_record |-> tap_valid);

  // word index
  assert property (@(posedge clk) disable iff (!rst_n) next_index == taken_count);
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> word_index == word_count);

  // commit selection
  assert property (@(posedge clk) disable iff (!rst_n) select |-> armed && s1_valid);
  assert property (@(posedge clk) disable iff (!rst_n) select |-> !selected);
  assert property (@(posedge clk) disable iff (!rst_n)
      select_timeout |-> select && policy == ost_pkg::POLICY_BOUNDARY);
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && s1_valid && policy == ost_pkg::POLICY_IMMEDIATE |-> select);
  assert property (@(posedge clk) disable iff (!rst_n)
      armed && s1_valid && (s1_boundary || boundary_held) |-> select);
  assert property (@(posedge clk) disable iff (!rst_n) boundary_held |-> $past(armed));
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> word_marker == $past(
      select
  ));
  assert property (@(posedge clk) disable iff (!rst_n) word_marker |-> word_index == $past(
      select_index
  ));

  // record
  assert property (@(posedge clk) disable iff (!rst_n) record_started |-> $past(record_open));
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      record_started
  ) |-> tap_in_record && record_index == word_index);

  // order
  assert property (@(posedge clk) disable iff (!rst_n) is_permutation(order_active));
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> is_permutation(slot_lane));

  cover property (@(posedge clk) disable iff (!rst_n) select && policy == ost_pkg::POLICY_IMMEDIATE);
  cover property (@(posedge clk) disable iff (!rst_n) select && s1_boundary);
  cover property (@(posedge clk) disable iff (!rst_n) select && boundary_held && !s1_boundary);
  cover property (@(posedge clk) disable iff (!rst_n) select_timeout);
  cover property (@(posedge clk) disable iff (!rst_n) $fell(armed) && !$past(select));

endmodule

bind ost_ingress ost_ingress_checker #(
    .LANES (LANES),
    .CODE_W(CODE_W)
) u_ingress_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .adc_code            (adc_code),
    .adc_overrange       (adc_overrange),
    .adc_valid           (adc_valid),
    .acq_boundary        (acq_boundary),
    .timeout             (timeout),
    .init_busy           (init_busy),
    .s1_valid            (s1_valid),
    .s1_boundary         (s1_boundary),
    .boundary_held       (boundary_held),
    .armed               (select.armed),
    .arm_start           (select.arm_start),
    .policy              (select.policy),
    .select              (select.select),
    .select_index        (select.select_index),
    .select_timeout      (select.select_timeout),
    .word_valid          (word.valid),
    .word_marker         (word.marker),
    .word_index          (word.index),
    .slot_lane           (word.slot_lane),
    .tap_valid           (tap.valid),
    .tap_in_record       (tap.in_record),
    .tap_target_code     (tap.target_code),
    .tap_target_overrange(tap.target_overrange),
    .tap_reference_code  (tap.reference_code),
    .overrange_mode      (overrange_mode),
    .lfsr_seed           (lfsr_seed),
    .target_lane         (ctrl.target_lane),
    .record_open         (ctrl.record_open),
    .record_started      (ctrl.record_started),
    .record_index        (ctrl.record_index),
    .next_index          (ctrl.word_index),
    .order_active        (ctrl.order_active)
);
