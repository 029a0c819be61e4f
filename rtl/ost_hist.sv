module ost_hist #(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned BIN_W  = ost_pkg::BIN_W
) (
    input logic clk,
    input logic rst_n,
    ost_tap_if.sink tap,
    ost_hist_ctrl_if.hist ctrl,
    ost_hist_read_if.hist read,
    ost_hist_host_if.hist host
);

  import ost_pkg::COUNT_W;
  import ost_pkg::LOG2_W;

  // With the two ingress stages this delay equals the guard plus the two cal_ack synchronizer
  // stages, so the gate seen with a word holds cal_ack from its last guard cycle.
  localparam int unsigned GUARD_CYCLES = ost_pkg::ACK_GUARD;
  localparam int unsigned DRAIN_CYCLES = 3;
  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned WORDS = 2 ** ADDR_W;
  localparam int unsigned PHASE_W = $clog2(ost_pkg::SOLVE_HOST_PERIOD);

  typedef struct packed {
    logic in_record;
    logic target_overrange;
    logic [CODE_W-1:0] target_code;
    logic [CODE_W-1:0] reference_code;
  } tap_word_t;

  typedef enum logic [1:0] {
    HOST_IDLE = 2'd0,
    HOST_WAIT = 2'd1,
    HOST_BUSY = 2'd2
  } host_state_e;

  logic [GUARD_CYCLES-1:0] guard_valid;
  tap_word_t guard_word[GUARD_CYCLES];
  logic slot_valid;
  tap_word_t slot_word;

  logic clear_busy;
  logic init_busy;
  logic [ADDR_W-1:0] clear_addr;
  logic kill;

  logic [COUNT_W-1:0] record_limit_mask;
  logic record_full;
  logic [DRAIN_CYCLES-1:0] full_history;
  logic halted;
  logic eligible_slot;

  logic [COUNT_W-1:0] eligible_count;
  logic [COUNT_W-1:0] accepted_count;
  logic [COUNT_W-1:0] overrange_count;

  logic [PHASE_W-1:0] phase;
  logic host_phase;

  host_state_e host_state;
  logic host_select_reference;
  logic [CODE_W-1:0] host_bin;
  logic host_take;
  logic host_done;

  logic solver_open;
  logic target_take;
  logic reference_take;
  logic word_take;

  logic word_h2;
  logic word_h3;
  logic overrange_h2;
  logic overrange_h3;
  logic host_h2;
  logic host_h3;
  logic host_w;
  logic target_read_h2;
  logic target_read_h3;
  logic target_read_w;
  logic reference_read_h2;
  logic reference_read_h3;
  logic reference_read_w;

  logic target_issue;
  logic [ADDR_W-1:0] target_issue_addr;
  logic target_issue_half;
  logic reference_issue;
  logic [ADDR_W-1:0] reference_issue_addr;
  logic reference_issue_half;

  logic target_saturated;
  logic reference_saturated;
  logic accept;

  logic target_result_valid;
  logic [ADDR_W-1:0] target_result_addr;
  logic [1:0][BIN_W-1:0] target_result_word;
  logic [1:0] target_result_bump;
  logic reference_result_valid;
  logic [ADDR_W-1:0] reference_result_addr;
  logic [1:0][BIN_W-1:0] reference_result_word;
  logic [1:0] reference_result_bump;

  // guard delay line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_valid <= '0;
    end else begin
      guard_valid <= {guard_valid[GUARD_CYCLES-2:0], tap.valid};
    end
  end

  always_ff @(posedge clk) begin
    guard_word[0] <= '{
        in_record: tap.in_record,
        target_overrange: tap.target_overrange,
        target_code: tap.target_code,
        reference_code: tap.reference_code
    };
    for (int stage = 1; stage < GUARD_CYCLES; stage++) begin
      guard_word[stage] <= guard_word[stage-1];
    end
  end

  assign slot_valid = guard_valid[GUARD_CYCLES-1];
  assign slot_word  = guard_word[GUARD_CYCLES-1];

  // clear sweep, also run from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_busy <= 1'b1;
      init_busy  <= 1'b1;
      clear_addr <= '0;
    end else if (ctrl.clear) begin
      clear_busy <= 1'b1;
      clear_addr <= '0;
    end else if (clear_busy) begin
      clear_addr <= clear_addr + ADDR_W'(1);
      if (clear_addr == ADDR_W'(WORDS - 1)) begin
        clear_busy <= 1'b0;
        init_busy  <= 1'b0;
      end
    end
  end

  assign kill = ctrl.clear || clear_busy;

  // record window
  always_comb begin
    for (int bit_index = 0; bit_index < COUNT_W; bit_index++) begin
      record_limit_mask[bit_index] = ctrl.record_log2 <= LOG2_W'(bit_index);
    end
  end

  assign record_full = |(eligible_count & record_limit_mask);

  // a calibration reset stops the record until the record closes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halted <= 1'b0;
    end else if (ctrl.cal_reset) begin
      halted <= 1'b1;
    end else if (ctrl.clear || !ctrl.record_open) begin
      halted <= 1'b0;
    end
  end

  assign eligible_slot = slot_valid && slot_word.in_record && ctrl.gate && ctrl.record_open &&
      !record_full && !halted && !kill;

  // slot arbitration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + PHASE_W'(1);
    end
  end

  assign host_phase = ctrl.accumulating || !ctrl.solving || phase == '0;
  assign host_take = host_state == HOST_WAIT && host_phase && !kill;
  assign word_take = eligible_slot && ctrl.accumulating && !host_take;
  assign solver_open = !kill && !ctrl.accumulating && !(ctrl.solving && phase == '0) && !host_take;
  assign target_take = read.target_valid && solver_open;
  assign reference_take = read.reference_valid && solver_open;

  assign read.target_ready = solver_open;
  assign read.reference_ready = solver_open;

  // host window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_state <= HOST_IDLE;
    end else begin
      case (host_state)
        HOST_IDLE: begin
          if (host.request) begin
            host_state <= HOST_WAIT;
          end
        end
        HOST_WAIT: begin
          if (host_take) begin
            host_state <= HOST_BUSY;
          end
        end
        HOST_BUSY: begin
          if (host_done) begin
            host_state <= HOST_IDLE;
          end else if (kill) begin
            host_state <= HOST_WAIT;
          end
        end
        default: host_state <= HOST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_select_reference <= 1'b0;
    end else if (host_state == HOST_IDLE) begin
      host_select_reference <= host.select_reference;
    end
  end

  always_ff @(posedge clk) begin
    if (host_state == HOST_IDLE) begin
      host_bin <= host.bin;
    end
  end

  // h1 issue
  always_comb begin
    target_issue = word_take || target_take || (host_take && !host_select_reference);
    reference_issue = word_take || reference_take || (host_take && host_select_reference);

    if (word_take) begin
      target_issue_addr = slot_word.target_code[CODE_W-1:1];
      target_issue_half = slot_word.target_code[0];
      reference_issue_addr = slot_word.reference_code[CODE_W-1:1];
      reference_issue_half = slot_word.reference_code[0];
    end else if (host_take) begin
      target_issue_addr = host_bin[CODE_W-1:1];
      target_issue_half = host_bin[0];
      reference_issue_addr = host_bin[CODE_W-1:1];
      reference_issue_half = host_bin[0];
    end else begin
      target_issue_addr = read.target_addr;
      target_issue_half = 1'b0;
      reference_issue_addr = read.reference_addr;
      reference_issue_half = 1'b0;
    end
  end

  // op tags alongside the pipelines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_h2 <= 1'b0;
      word_h3 <= 1'b0;
      host_h2 <= 1'b0;
      host_h3 <= 1'b0;
      host_w <= 1'b0;
      target_read_h2 <= 1'b0;
      target_read_h3 <= 1'b0;
      target_read_w <= 1'b0;
      reference_read_h2 <= 1'b0;
      reference_read_h3 <= 1'b0;
      reference_read_w <= 1'b0;
    end else begin
      word_h2 <= word_take && !kill;
      word_h3 <= word_h2 && !kill;
      host_h2 <= host_take && !kill;
      host_h3 <= host_h2 && !kill;
      host_w <= host_h3 && !kill;
      target_read_h2 <= target_take && !kill;
      target_read_h3 <= target_read_h2 && !kill;
      target_read_w <= target_read_h3 && !kill;
      reference_read_h2 <= reference_take && !kill;
      reference_read_h3 <= reference_read_h2 && !kill;
      reference_read_w <= reference_read_h3 && !kill;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrange_h2 <= 1'b0;
      overrange_h3 <= 1'b0;
    end else begin
      overrange_h2 <= slot_word.target_overrange;
      overrange_h3 <= overrange_h2;
    end
  end

  ost_hist_pipe #(
      .ADDR_W(ADDR_W),
      .BIN_W (BIN_W)
  ) u_target (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (kill),
      .issue          (target_issue),
      .issue_addr     (target_issue_addr),
      .issue_half     (target_issue_half),
      .issue_increment(word_take),
      .saturated      (target_saturated),
      .accept         (accept),
      .result_valid   (target_result_valid),
      .result_addr    (target_result_addr),
      .result_word    (target_result_word),
      .result_bump    (target_result_bump),
      .clear_write    (clear_busy),
      .clear_addr     (clear_addr)
  );

  ost_hist_pipe #(
      .ADDR_W(ADDR_W),
      .BIN_W (BIN_W)
  ) u_reference (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (kill),
      .issue          (reference_issue),
      .issue_addr     (reference_issue_addr),
      .issue_half     (reference_issue_half),
      .issue_increment(word_take),
      .saturated      (reference_saturated),
      .accept         (accept),
      .result_valid   (reference_result_valid),
      .result_addr    (reference_result_addr),
      .result_word    (reference_result_word),
      .result_bump    (reference_result_bump),
      .clear_write    (clear_busy),
      .clear_addr     (clear_addr)
  );

  // h3 accept, into both or neither
  assign accept = word_h3 && !target_saturated && !reference_saturated && !kill;

  // the record is done once its last word has left h3, so the counters are final
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.clear) begin
      full_history <= '0;
    end else begin
      full_history <= {full_history[DRAIN_CYCLES-2:0], record_full};
    end
  end

  // counters
  always_ff @(posedge clk) begin
    if (!rst_n || ctrl.clear) begin
      eligible_count  <= '0;
      accepted_count  <= '0;
      overrange_count <= '0;
    end else begin
      if (eligible_slot) begin
        eligible_count <= eligible_count + COUNT_W'(1);
      end
      if (accept) begin
        accepted_count <= accepted_count + COUNT_W'(1);
      end
      if (accept && overrange_h3) begin
        overrange_count <= overrange_count + COUNT_W'(1);
      end
    end
  end

  // results
  assign host_done = host_w;
  assign host.done = host_done;
  assign host.rdata = host_select_reference ? reference_result_word[host_bin[0]] :
      target_result_word[host_bin[0]];

  assign read.target_data_valid = target_read_w;
  assign read.target_data = target_result_word;
  assign read.reference_data_valid = reference_read_w;
  assign read.reference_data = reference_result_word;

  assign ctrl.clear_busy = clear_busy;
  assign ctrl.init_busy = init_busy;
  assign ctrl.record_done = record_full && full_history[DRAIN_CYCLES-1];
  assign ctrl.eligible_word = eligible_slot;
  assign ctrl.accepted = accepted_count;
  assign ctrl.eligible = eligible_count;
  assign ctrl.overrange = overrange_count;

endmodule
