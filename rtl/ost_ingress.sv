module ost_ingress #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,

    input logic [LANES-1:0][CODE_W-1:0] adc_code,
    input logic [LANES-1:0] adc_overrange,
    input logic adc_valid,
    input logic acq_boundary,

    input logic init_busy,
    input logic overrange_mode,
    input logic [ost_pkg::LFSR_W-1:0] lfsr_seed,
    input logic [31:0] timeout,

    ost_ingress_ctrl_if.ingress ctrl,
    ost_select_if.ingress select,
    ost_word_if.source word,
    ost_tap_if.source tap
);

  localparam int unsigned TIMEOUT_W = 32;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned INDEX_W = ost_pkg::INDEX_W;
  localparam int unsigned LFSR_W = ost_pkg::LFSR_W;
  localparam int unsigned INDEX_LOW_W = INDEX_W / 2;

  // increment with a carry select on the upper half, to fit the cycle
  function automatic logic [INDEX_W-1:0] index_increment(input logic [INDEX_W-1:0] index);
    logic [INDEX_LOW_W-1:0] low;
    logic [INDEX_W-INDEX_LOW_W-1:0] high;
    low  = index[INDEX_LOW_W-1:0] + INDEX_LOW_W'(1);
    high = index[INDEX_W-1:INDEX_LOW_W];
    if (&index[INDEX_LOW_W-1:0]) begin
      high = high + (INDEX_W - INDEX_LOW_W)'(1);
    end
    return {high, low};
  endfunction

  logic take_word;

  logic s1_valid;
  logic s1_boundary;
  logic [LANES-1:0][CODE_W-1:0] s1_code;
  logic [LANES-1:0] s1_overrange;
  logic [INDEX_W-1:0] s1_index;
  logic [INDEX_W-1:0] next_index;

  logic boundary_held;
  logic boundary_hit;
  logic [TIMEOUT_W-1:0] timeout_left;
  logic timeout_enabled;
  logic timeout_expired;
  logic candidate;
  logic select_word;

  logic record_first;
  logic record_started;
  logic [INDEX_W-1:0] record_index;
  logic [LFSR_W-1:0] lfsr_state;
  logic [LFSR_W-1:0] lfsr_word;
  logic [LFSR_W-1:0] lfsr_next;
  logic [LANE_W-1:0] reference_lane;

  logic [LANES-1:0][LANE_W-1:0] order_active;
  logic [LANES-1:0][CODE_W-1:0] handled_code;

  // stage 1
  assign take_word = adc_valid && !init_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_boundary <= 1'b0;
      next_index <= '0;
    end else begin
      s1_valid <= take_word;
      s1_boundary <= acq_boundary;
      if (take_word) begin
        next_index <= index_increment(next_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_word) begin
      s1_code <= adc_code;
      s1_overrange <= adc_overrange;
      s1_index <= next_index;
    end
  end

  // commit word selection
  assign candidate = s1_valid && select.armed;
  assign boundary_hit = s1_boundary || boundary_held;
  assign timeout_expired = timeout_enabled && timeout_left == '0;

  always_comb begin
    if (select.policy == ost_pkg::POLICY_IMMEDIATE) begin
      select_word = candidate;
    end else begin
      select_word = candidate && (boundary_hit || timeout_expired);
    end
  end

  assign select.select = select_word;
  assign select.select_index = s1_index;
  assign select.select_timeout = select_word && select.policy == ost_pkg::POLICY_BOUNDARY &&
      !boundary_hit;

  // a pulse in a gap between words selects the next candidate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boundary_held <= 1'b0;
      timeout_left <= '0;
      timeout_enabled <= 1'b0;
    end else if (select.arm_start) begin
      boundary_held <= 1'b0;
      timeout_left <= timeout;
      timeout_enabled <= timeout != '0;
    end else begin
      if (!select.armed || select_word) begin
        boundary_held <= 1'b0;
      end else if (s1_boundary) begin
        boundary_held <= 1'b1;
      end
      if (select.armed && timeout_left != '0) begin
        timeout_left <= timeout_left - 1'b1;
      end
    end
  end

  // record and reference lfsr
  assign record_first = s1_valid && ctrl.record_open && !record_started;
  assign lfsr_word = record_first ? lfsr_seed : lfsr_state;
  assign lfsr_next = {
    lfsr_word[14:0], lfsr_word[15] ^ lfsr_word[13] ^ lfsr_word[12] ^ lfsr_word[10]
  };
  assign reference_lane = lfsr_word[LANE_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_state <= ost_pkg::LFSR_SEED_RESET;
      record_started <= 1'b0;
      record_index <= '0;
    end else begin
      if (s1_valid) begin
        lfsr_state <= lfsr_next;
      end
      if (!ctrl.record_open) begin
        record_started <= 1'b0;
      end else if (record_first) begin
        record_started <= 1'b1;
      end
      if (record_first) begin
        record_index <= s1_index;
      end
    end
  end

  // slot order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < LANES; slot++) begin
        order_active[slot] <= LANE_W'(slot);
      end
    end else if (ctrl.order_apply) begin
      order_active <= ctrl.order_pending;
    end
  end

  assign ctrl.order_active = order_active;
  assign ctrl.word_index = next_index;
  assign ctrl.record_index = record_index;
  assign ctrl.record_started = record_started;

  // overrange handling
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      handled_code[lane] = s1_code[lane];
      if (overrange_mode && s1_overrange[lane]) begin
        handled_code[lane] = {CODE_W{s1_code[lane][CODE_W-1]}};
      end
    end
  end

  // stage 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word.valid <= 1'b0;
      word.marker <= 1'b0;
      tap.valid <= 1'b0;
      tap.in_record <= 1'b0;
    end else begin
      word.valid <= s1_valid;
      word.marker <= select_word;
      tap.valid <= s1_valid;
      tap.in_record <= s1_valid && ctrl.record_open;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      word.code <= handled_code;
      word.overrange <= s1_overrange;
      word.slot_lane <= order_active;
      word.index <= s1_index;
      tap.target_code <= handled_code[ctrl.target_lane];
      tap.target_overrange <= s1_overrange[ctrl.target_lane];
      tap.reference_code <= handled_code[reference_lane];
    end
  end

endmodule
