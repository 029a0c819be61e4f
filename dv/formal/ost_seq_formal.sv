// the command tasks take commands and settings through the registers
`ifdef PROOF_COMMANDS
`define WITH_REGS
`elsif COVER_COMMANDS
`define WITH_REGS
`endif

// the covers are reached under the bounds of the progress task
`ifdef PROOF_PROGRESS
`define UNIT_BOUNDS
`elsif PROOF_COVER
`define UNIT_BOUNDS
`endif

module ost_seq_formal #(
    parameter int unsigned LANES = 4,
    parameter int unsigned CODE_W = 6,
    // largest ACK_TIMEOUT at a calibration start
    parameter int unsigned TIMEOUT_MAX = 8,
    // answer bounds of the units, assumed in the progress task
    parameter int unsigned INIT_BOUND = 4,
    parameter int unsigned CLEAR_BOUND = 4,
    parameter int unsigned SPARE_BOUND = 3,
    parameter int unsigned WORD_GAP = 3,
    parameter int unsigned RECORD_WORDS = 2,
    parameter int unsigned DRAIN = 2,
    parameter int unsigned STATS_BOUND = 3,
    parameter int unsigned BUILD_BOUND = 3,
    parameter int unsigned CURVE_BOUND = 4,
    parameter int unsigned COMMIT_BOUND = 4,
    // proven bounds
    parameter int unsigned CALIBRATION_BOUND = 40,
    parameter int unsigned CURVE_STATE_BOUND = CURVE_BOUND,
    parameter int unsigned ARM_BOUND = CURVE_BOUND + 1
) (
    input logic clk,
    input logic rst_n,

`include "ost_seq_units_ports.svh"

    // register window
    input logic [15:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic table_host_done,
    input logic table_host_error,
    input logic hist_host_done,

    // commands and settings, from the registers in the commands task
    input logic [10:0] command_bits,
    input logic [$clog2(LANES)-1:0] command_lane_in,
    input logic command_lane_valid_in,
    input logic [LANES-1:0] lane_mask_in,
    input logic mode_in,
    input logic continuous_in,
    input logic [ost_pkg::LOG2_W-1:0] record_log2_in,
    input logic [3:0] ack_timeout_in,

    input logic cal_ack_sync,

    // histograms
    input logic clear_end,
    input logic eligible_word,
    input logic last_word
);

  import ost_pkg::*;

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TABLES = LANES + 1;
  localparam int unsigned AGE_W = 7;
  localparam int unsigned TIMER_W = 4;

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age);
    return &age ? age : age + AGE_W'(1);
  endfunction

  function automatic logic [TIMER_W-1:0] timer_step(input logic [TIMER_W-1:0] age);
    return &age ? age : age + TIMER_W'(1);
  endfunction

  ost_table_ctrl_if #(.LANES(LANES)) table_ctrl ();
  ost_hist_ctrl_if hist_ctrl ();
  ost_solve_ctrl_if #(.CODE_W(CODE_W)) solve_ctrl ();
  ost_build_ctrl_if #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) build_ctrl ();
  ost_ingress_ctrl_if #(.LANES(LANES)) ingress_ctrl ();
  ost_map_if #(.LANES(LANES)) map ();
  ost_table_host_if #(
      .TABLES(TABLES),
      .ADDR_W(CODE_W - 1)
  ) table_host ();
  ost_hist_host_if #(
      .CODE_W(CODE_W),
      .BIN_W (3)
  ) hist_host ();

  cfg_t cfg;
  command_t command;
  logic [LANES-1:0] lane_mask;
  logic [CODE_W:0] limit_min_span;
  logic [LANE_W-1:0] command_lane;
  logic command_lane_valid;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic cal_req;
  seq_state_e state;
  logic [LANE_W-1:0] lane;
  result_e result;
  logic busy;
  events_t events;
  logic command_done;
  command_status_e command_code;

  ost_seq #(
      .LANES(LANES)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .command           (command),
      .lane_mask         (lane_mask),
      .command_lane      (command_lane),
      .command_lane_valid(command_lane_valid),
      .cal_ack_sync      (cal_ack_sync),
      .cal_req           (cal_req),
      .map               (map),
      .table_ctrl        (table_ctrl),
      .hist_ctrl         (hist_ctrl),
      .solve_ctrl        (solve_ctrl),
      .build_ctrl        (build_ctrl),
      .ingress_ctrl      (ingress_ctrl),
      .state             (state),
      .lane              (lane),
      .result            (result),
      .busy              (busy),
      .events            (events),
      .command_done      (command_done),
      .command_code      (command_code)
  );

`ifdef WITH_REGS
  ost_regs #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (3'b000),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .cfg               (cfg),
      .command           (command),
      .lane_mask         (lane_mask),
      .limit_min_span    (limit_min_span),
      .command_lane      (command_lane),
      .command_lane_valid(command_lane_valid),
      .ingress_ctrl      (ingress_ctrl),
      .table_host        (table_host),
      .hist_host         (hist_host),
      .table_status      (table_ctrl),
      .hist_status       (hist_ctrl),
      .map               (map),
      .seq_state         (state),
      .seq_lane          (lane),
      .seq_result        (result),
      .seq_busy          (busy),
      .curve_valid       (build_ctrl.curve_valid),
      .cal_req           (cal_req),
      .cal_ack_sync      (cal_ack_sync),
      .seq_events        (events),
      .command_done      (command_done),
      .command_code      (command_code)
  );
`else
  // one command a cycle, as the registers give them, and settings that may change at any time
  always_comb begin
    command = command_t'(command_bits);
    command.order_apply = 1'b0;
    command_lane = command_lane_in;
    command_lane_valid = command_lane_valid_in;
    lane_mask = lane_mask_in;
    cfg = '0;
    cfg.mode = cal_mode_e'(mode_in);
    cfg.continuous = continuous_in;
    cfg.record_log2 = record_log2_in;
    cfg.ack_timeout = 32'(ack_timeout_in);
  end

  assign table_host.request = 1'b0;
  assign hist_host.request = 1'b0;
  assign ingress_ctrl.order_apply = 1'b0;
  assign ingress_ctrl.order_pending = '0;
  assign pready = 1'b0;
  assign pslverr = 1'b0;
`endif

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // window units and ingress
  assign table_host.done = table_host_done;
  assign table_host.error = table_host_error;
  assign table_host.rdata = '0;
  assign hist_host.done = hist_host_done;
  assign hist_host.rdata = '0;
  assign ingress_ctrl.order_active = '0;
  assign ingress_ctrl.word_index = '0;
  assign ingress_ctrl.record_index = '0;
  assign ingress_ctrl.record_started = 1'b0;

  `include "ost_seq_units_env.svh"

  // ages of the stand-ins, for the progress bounds
  logic [AGE_W-1:0] table_init_age_q;
  logic [AGE_W-1:0] armed_age_q;
  logic [AGE_W-1:0] stats_age_q;
  logic [AGE_W-1:0] build_age_q;
  logic [AGE_W-1:0] solve_curve_age_q;
  logic [AGE_W-1:0] build_curve_age_q;

  always_ff @(posedge clk) begin
    table_init_age_q <= !rst_n || !table_init_q ? '0 : age_step(table_init_age_q);
    armed_age_q <= !rst_n || !armed_q ? '0 : age_step(armed_age_q);
    stats_age_q <= !rst_n || !stats_pending_q ? '0 : age_step(stats_age_q);
    build_age_q <= !rst_n || !build_pending_q ? '0 : age_step(build_age_q);
    solve_curve_age_q <= !rst_n || !solve_curve_pending_q ? '0 : age_step(solve_curve_age_q);
    build_curve_age_q <= !rst_n || !build_curve_pending_q ? '0 : age_step(build_curve_age_q);
  end

  // Histograms. The record counts eligible words up to a last one chosen freely. An eligible
  // word does not need the gate here, which only widens the words the scheduler can meet.
  logic clear_busy_q;
  logic hist_init_q;
  logic halted_q;
  logic full_q;
  logic [AGE_W-1:0] full_age_q;
  logic [AGE_W-1:0] clear_age_q;
  logic [AGE_W-1:0] word_gap_q;
  logic [3:0] words_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_busy_q <= 1'b1;
      hist_init_q <= 1'b1;
      halted_q <= 1'b0;
    end else begin
      if (hist_ctrl.clear) begin
        clear_busy_q <= 1'b1;
      end else if (clear_end) begin
        clear_busy_q <= 1'b0;
        hist_init_q <= 1'b0;
      end
      if (hist_ctrl.cal_reset) begin
        halted_q <= 1'b1;
      end else if (hist_ctrl.clear || !hist_ctrl.record_open) begin
        halted_q <= 1'b0;
      end
    end
    if (!rst_n || hist_ctrl.clear) begin
      full_q <= 1'b0;
      words_q <= '0;
    end else if (eligible_word) begin
      full_q <= last_word;
      words_q <= words_q + 4'd1;
    end
    full_age_q <= !rst_n || hist_ctrl.clear || !full_q ? '0 : age_step(full_age_q);
    clear_age_q <= !rst_n || !clear_busy_q ? '0 : age_step(clear_age_q);
    word_gap_q <= !rst_n || eligible_word || !hist_ctrl.record_open ? '0 : age_step(word_gap_q);
  end

  assign hist_ctrl.clear_busy = clear_busy_q;
  assign hist_ctrl.init_busy = hist_init_q;
  assign hist_ctrl.eligible_word = eligible_word;
  assign hist_ctrl.eligible = full_q ? COUNT_W'(1) << hist_ctrl.record_log2 : '0;
  assign hist_ctrl.record_done = full_q && full_age_q >= AGE_W'(DRAIN);
  assign hist_ctrl.accepted = '0;
  assign hist_ctrl.overrange = '0;

  // APB: a setup phase, then an access phase held with its controls until pready
  logic apb_hold_q;
  logic [52:0] apb_controls;
  logic [52:0] apb_controls_q;

  assign apb_controls = {paddr, pwrite, pwdata, pstrb};

  always_ff @(posedge clk) begin
    apb_hold_q <= psel && !(penable && pready) && (rst_n || !penable);
    apb_controls_q <= apb_controls;
  end

  logic [AGE_W-1:0] spare_wait_q;

  always_ff @(posedge clk) begin
    spare_wait_q <= !rst_n || u_seq.spare_free_for_record || state != SEQ_CLEAR ? '0 :
        age_step(spare_wait_q);
  end

  // interface handshakes
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (started && apb_hold_q) begin
      assume (psel && penable && apb_controls == apb_controls_q);
    end else begin
      assume (!penable);
    end
    if (clear_end) begin
      assume (clear_busy_q && !hist_ctrl.clear);
    end
    if (eligible_word) begin
      assume (hist_ctrl.record_open && !full_q && !halted_q && !clear_busy_q && !hist_ctrl.clear);
    end
    if (words_q == 4'(RECORD_WORDS - 1)) begin
      assume (last_word);
    end
    if (u_seq.calibration_start) begin
      assume (cfg.ack_timeout <= 32'(TIMEOUT_MAX));
    end
`ifndef WITH_REGS
    assume ($countones(command_bits[6:0]) <= 1);
    if (command_bits[6:0] != '0) begin
      assume (command_bits[10:8] == '0);
    end
    assume (!(command.start && command.cal_reset));
    assume (record_log2_in >= 6'd10 && record_log2_in <= 6'd32);
`endif
`ifdef UNIT_BOUNDS
    // the units answer within their bounds, and a waiting calibration gets the spare
    if (u_seq.calibration_start && cfg.mode == MODE_ABSOLUTE) begin
      assume (cfg.ack_timeout != '0);
    end
    assume (table_init_age_q < AGE_W'(INIT_BOUND));
    assume (clear_age_q < AGE_W'(CLEAR_BOUND));
    assume (stats_age_q < AGE_W'(STATS_BOUND));
    assume (build_age_q < AGE_W'(BUILD_BOUND));
    assume (solve_curve_age_q < AGE_W'(CURVE_BOUND));
    assume (build_curve_age_q < AGE_W'(CURVE_BOUND));
    assume (armed_age_q < AGE_W'(COMMIT_BOUND));
    if (!full_q && !halted_q && word_gap_q >= AGE_W'(WORD_GAP)) begin
      assume (eligible_word || !hist_ctrl.record_open);
    end
    if (spare_wait_q >= AGE_W'(SPARE_BOUND)) begin
      assume (u_seq.spare_free_for_record);
    end
`endif
  end

  // calibration start and its settings, as seen at the ports
  logic state_was_clear_q;
  logic ended_q;
  logic curve_was_q;
  logic start;
  logic ended;
  logic active_q;
  cal_mode_e mode_q;
  logic [3:0] timeout_q;

  assign ended = events.cal_done || events.cal_refused;
  assign start = state == SEQ_CLEAR && !solve_curve_pending_q && !build_curve_pending_q &&
      (!state_was_clear_q || ended_q || curve_was_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_was_clear_q <= 1'b0;
      ended_q <= 1'b0;
      curve_was_q <= 1'b0;
      active_q <= 1'b0;
      mode_q <= MODE_RELATIVE;
      timeout_q <= '0;
    end else begin
      state_was_clear_q <= state == SEQ_CLEAR;
      ended_q <= ended;
      curve_was_q <= solve_curve_pending_q || build_curve_pending_q;
      active_q <= (active_q || start) && !ended && !command.cal_reset;
      if (start) begin
        mode_q <= cfg.mode;
        timeout_q <= 4'(cfg.ack_timeout);
      end
    end
  end

  // handshake reference
  cal_mode_e mode_now;
  logic [3:0] timeout_now;
  logic absolute;
  logic cal_req_q;
  logic ack_q;
  logic cal_reset_q;
  logic step_one_q;
  logic step_one_was_q;
  logic word_restart_q;
  logic curve_waited_q;
  logic step_one;
  logic [TIMER_W-1:0] step_one_age_q;
  logic [TIMER_W-1:0] step_one_age;
  logic [TIMER_W-1:0] progress_age_q;
  logic [TIMER_W-1:0] progress_age;
  logic record_full;
  logic due;
  logic due_q;
  logic refused_q;
  logic in_reset_q;
  logic cal_req_next_q;

  assign mode_now = start ? cfg.mode : mode_q;
  assign timeout_now = start ? 4'(cfg.ack_timeout) : timeout_q;
  assign absolute = (start || active_q) && mode_now == MODE_ABSOLUTE;

  // step 1 runs from the start until ack is seen low
  assign step_one = absolute && (start || step_one_q);
  assign step_one_age = start ? '0 : step_one_age_q;

  // the progress timer counts from the rise of cal_req and from each eligible word
  assign progress_age = (cal_req && !cal_req_q) || eligible_word ? '0 : progress_age_q;
  assign record_full = state == SEQ_ACCUMULATE && full_q;

  assign due = timeout_now != '0 && !command.cal_reset &&
      ((step_one && cal_ack_sync && step_one_age == timeout_now) ||
       (absolute && cal_req && !record_full && progress_age == timeout_now));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cal_req_q <= 1'b0;
      ack_q <= 1'b0;
      cal_reset_q <= 1'b0;
      step_one_q <= 1'b0;
      step_one_was_q <= 1'b0;
      word_restart_q <= 1'b0;
      curve_waited_q <= 1'b0;
      due_q <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      cal_req_q <= cal_req;
      ack_q <= cal_ack_sync;
      cal_reset_q <= command.cal_reset;
      step_one_q <= step_one && cal_ack_sync && !ended && !command.cal_reset;
      step_one_was_q <= step_one && !ended && !command.cal_reset;
      if (state == SEQ_CLEAR && (solve_curve_pending_q || build_curve_pending_q)) begin
        curve_waited_q <= 1'b1;
      end else if (ended) begin
        curve_waited_q <= 1'b0;
      end
      if (eligible_word) begin
        word_restart_q <= 1'b1;
      end else if (cal_req && !cal_req_q) begin
        word_restart_q <= 1'b0;
      end
      due_q <= due;
      refused_q <= events.cal_refused && !command.cal_reset;
    end
    step_one_age_q <= timer_step(step_one_age);
    progress_age_q <= timer_step(progress_age);
    in_reset_q <= !rst_n;
    cal_req_next_q <= u_seq.cal_req_d;
  end

  // progress
  logic [AGE_W-1:0] calibration_age_q;
  logic [AGE_W-1:0] curve_state_age_q;
  logic arm_owed_q;
  logic [AGE_W-1:0] arm_owed_age_q;
  logic build_accepted;

  assign build_accepted = build_done && build_result == RESULT_OK && !command.cal_reset;

  always_ff @(posedge clk) begin
    calibration_age_q <= !rst_n || !busy || ended ? '0 : age_step(calibration_age_q);
    curve_state_age_q <= !rst_n || state != SEQ_CURVE ? '0 : age_step(curve_state_age_q);
    if (!rst_n || command.cal_reset || table_ctrl.op == TABLE_OP_ARM_BUILD) begin
      arm_owed_q <= 1'b0;
    end else if (build_accepted) begin
      arm_owed_q <= 1'b1;
    end
    arm_owed_age_q <= !rst_n || !arm_owed_q ? '0 : age_step(arm_owed_age_q);
  end

  // commands: a write of CMD with a command bit gives one command cycle
  logic command_write;
  logic command_cycle_q;
  table_op_e host_op;
  logic host_command;
  logic schedule_op;

  assign command_write = rst_n && psel && penable && pready && pwrite && !pslverr &&
      {paddr[15:2], 2'b00} == 16'h0060 && pstrb[0] && pwdata[7:0] != '0;

  always_ff @(posedge clk) begin
    command_cycle_q <= command_write;
  end

  always_comb begin
    host_op = TABLE_OP_NONE;
    if (command.commit) begin
      host_op = TABLE_OP_HOST_COMMIT;
    end else if (command.revert) begin
      host_op = TABLE_OP_REVERT;
    end else if (command.cancel) begin
      host_op = TABLE_OP_CANCEL;
    end else if (command.claim) begin
      host_op = TABLE_OP_CLAIM;
    end else if (command.release_spare) begin
      host_op = TABLE_OP_RELEASE;
    end else if (command.discard) begin
      host_op = TABLE_OP_DISCARD;
    end
  end

  assign host_command = host_op != TABLE_OP_NONE;
  assign schedule_op = table_ctrl.op inside {TABLE_OP_BUILD_CLAIM, TABLE_OP_BUILD_FAIL,
      TABLE_OP_ARM_BUILD};

  always_ff @(posedge clk) begin
    if (started) begin
`ifdef PROOF_HANDSHAKE
      // The request leaves from its register alone, so the reset takes it low a cycle late. In
      // the first reset cycle it shows the value loaded at the last edge before it.
      if (!rst_n && !in_reset_q) begin
        assert (cal_req == cal_req_next_q);
      end
      if (!rst_n && in_reset_q) begin
        assert (!cal_req);
      end
      if (rst_n) begin
        // the timer of the scheduler against the reference
        if (u_seq.timer_enabled_q) begin
          assert (u_seq.timeout_minus_one_q < 32'(TIMEOUT_MAX));
          assert (u_seq.elapsed_q <= 32'(TIMEOUT_MAX + 1));
          assert (u_seq.elapsed_match_q == (u_seq.elapsed_q == u_seq.timeout_minus_one_q + 32'd1));
          assert (u_seq.timeout_is_one_q == (u_seq.timeout_minus_one_q == '0));
        end
        if (absolute && !start) begin
          assert (u_seq.timer_enabled_q == (timeout_q != '0));
          assert (u_seq.timeout_minus_one_q == 32'(timeout_q) - 32'd1);
          assert (u_seq.ack_wait_q == step_one_q);
          if (step_one_q && u_seq.timer_enabled_q) begin
            assert (u_seq.elapsed_q == 32'(step_one_age_q));
          end
          if (cal_req && cal_req_q && u_seq.timer_enabled_q) begin
            assert (u_seq.elapsed_q == 32'(progress_age_q));
          end
        end
        assert (start == u_seq.calibration_start);
        // the mode that gates the histograms is CTRL.MODE at that start
        assert (u_seq.mode_q == mode_q);
        if (cal_reset_q) begin
          assert (!cal_req);
        end
        if (cal_req) begin
          assert (absolute && !start && state inside {SEQ_CLEAR, SEQ_ACCUMULATE});
        end
        if (cal_req && !cal_req_q) begin
          assert (!ack_q && step_one_was_q);
        end
        if (step_one_was_q && !ack_q) begin
          assert (cal_req);
        end
        if (due) begin
          assert (events.cal_refused);
        end
        if (due_q) begin
          assert (result == RESULT_ACK_TIMEOUT && !cal_req);
        end
        if (refused_q && result == RESULT_ACK_TIMEOUT) begin
          assert (due_q);
        end
      end
`endif
`ifdef PROOF_PROGRESS
      if (rst_n) begin
        // the clear spacing against the clear model, without which pdr takes over twice as long
        assert (u_seq.clear_quiet_q <= 3'(CLEAR_SPACING));
        if (clear_busy_q && clear_age_q != '0) begin
          assert (u_seq.clear_quiet_q == '0);
        end
        assert (calibration_age_q <= AGE_W'(CALIBRATION_BOUND));
        assert (curve_state_age_q <= AGE_W'(CURVE_STATE_BOUND));
        assert (arm_owed_age_q <= AGE_W'(ARM_BOUND));
      end
`endif
`ifdef PROOF_ORDER
      if (rst_n) begin
        assert (u_seq.solve_curve_busy_q == solve_curve_pending_q);
        assert (u_seq.build_curve_busy_q == build_curve_pending_q);
        if (hist_ctrl.clear) begin
          assert (!solve_curve_pending_q && !build_curve_pending_q);
        end
        if (table_ctrl.op == TABLE_OP_ARM_BUILD) begin
          assert (arm_owed_q);
        end
        if (arm_owed_q && ended) begin
          assert (command.cal_reset || table_ctrl.op == TABLE_OP_ARM_BUILD);
        end
      end
`endif
`ifdef PROOF_COMMANDS
      if (rst_n) begin
        assert (u_regs.status_update == command_cycle_q);
        assert (!(u_regs.local_status_q && command_done));
        if (table_ctrl.op != TABLE_OP_NONE && !schedule_op) begin
          assert (table_ctrl.op == host_op);
        end
        if (host_command) begin
          assert ((command_code == COMMAND_OK) == (table_ctrl.op == host_op && op_accept));
        end
        if (host_command && command_code == COMMAND_BUSY) begin
          assert (schedule_op || table_ctrl.init_busy || hist_ctrl.init_busy);
        end
        if (command.curve_clear) begin
          assert ((command_code == COMMAND_OK) == build_ctrl.curve_clear);
        end
      end
`endif
`ifdef PROOF_COVER
      cover (rst_n && due && step_one);
      cover (rst_n && due && !step_one && word_restart_q);
      cover (rst_n && cal_req && !cal_req_q && timeout_now > 4'd4);
      cover (rst_n && state == SEQ_ACCUMULATE && absolute && full_q && !cal_req);
      cover (rst_n && table_ctrl.op == TABLE_OP_ARM_BUILD && mode_q == MODE_ABSOLUTE);
      cover (rst_n && events.cal_done && mode_q == MODE_ABSOLUTE);
      cover (rst_n && hist_ctrl.clear && curve_waited_q);
      cover (!rst_n && !in_reset_q && cal_req && !cal_req_q);
`endif
`ifdef COVER_COMMANDS
      cover (rst_n && command_cycle_q && u_regs.local_status_q);
      cover (rst_n && command_cycle_q && command_done && command_code == COMMAND_OK);
      cover (rst_n && command_cycle_q && command_done && command_code == COMMAND_BUSY &&
          !table_ctrl.init_busy && !hist_ctrl.init_busy);
      cover (rst_n && command_cycle_q && command.curve_clear && command_code == COMMAND_OK);
`endif
    end
  end

endmodule
