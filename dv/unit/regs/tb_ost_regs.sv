`timescale 1ns / 1ps

module tb_ost_regs;

  import ost_pkg::*;

  localparam int unsigned LANES = 16;
  localparam int unsigned CODE_W = 12;
  localparam int unsigned TABLES = LANES + 1;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TABLE_W = $clog2(TABLES);
  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned INIT_LENGTH = 120;
  localparam int unsigned CLEAR_LENGTH = 20;
  localparam int unsigned WAIT_LIMIT = 200;
  localparam int unsigned RANDOM_ACCESSES = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) cycle <= cycle + 1;

  // apb
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  cfg_t cfg;
  command_t command;
  logic [LANES-1:0] lane_mask;
  logic [CODE_W:0] limit_min_span;
  logic [LANE_W-1:0] command_lane;
  logic command_lane_valid;
  events_t seq_events;
  seq_state_e seq_state;
  logic [LANE_W-1:0] seq_lane;
  result_e seq_result;
  logic seq_busy;
  logic command_done;
  command_status_e command_code;
  logic cal_req;
  logic cal_ack_sync;

  ost_map_if #(
      .LANES (LANES),
      .TABLES(TABLES)
  ) map ();
  ost_table_host_if #(
      .TABLES(TABLES),
      .ADDR_W(ADDR_W)
  ) table_host ();
  ost_table_ctrl_if #(.LANES(LANES)) table_ctrl ();
  ost_ingress_ctrl_if #(.LANES(LANES)) ingress_ctrl ();
  ost_hist_ctrl_if hist_ctrl ();
  ost_hist_host_if #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) hist_host ();
  ost_solve_ctrl_if #(.CODE_W(CODE_W)) solve_ctrl ();
  ost_build_ctrl_if #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) build_ctrl ();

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
      .state             (seq_state),
      .lane              (seq_lane),
      .result            (seq_result),
      .busy              (seq_busy),
      .events            (seq_events),
      .command_done      (command_done),
      .command_code      (command_code)
  );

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
      .pprot             (pprot),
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
      .seq_state         (seq_state),
      .seq_lane          (seq_lane),
      .seq_result        (seq_result),
      .seq_busy          (seq_busy),
      .curve_valid       (build_ctrl.curve_valid),
      .cal_req           (cal_req),
      .cal_ack_sync      (cal_ack_sync),
      .seq_events        (seq_events),
      .command_done      (command_done),
      .command_code      (command_code)
  );

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  task automatic expect_equal(input string what, input longint actual, input longint expected);
    if (actual != expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endtask

  // table model
  // spare rules of the interface reference, "Commands and their outcome"
  spare_state_e spare_state_q;
  spare_source_e spare_source_q;
  logic [LANE_W-1:0] spare_lane_q;
  logic armed_q;
  int unsigned table_of_lane_q[LANES];
  int unsigned spare_table_q;
  logic [GEN_W-1:0] generation_q;
  logic [GEN_W-1:0] lane_generation_q[LANES];
  logic [INDEX_W-1:0] commit_index_q;
  logic init_q;
  int unsigned init_count_q;
  bit select_enable;
  bit select_timeout_next;
  bit select_with_reset;
  logic select_q;
  logic select_now;
  logic host_write_q;
  int unsigned claims;
  int unsigned build_fails;
  int unsigned commits;
  logic op_allowed;
  logic [31:0] table_memory[TABLES][int];

  always_comb begin
    case (table_ctrl.op)
      TABLE_OP_BUILD_CLAIM:
      op_allowed = spare_state_q == SPARE_FREE || spare_state_q == SPARE_PREVIOUS;
      TABLE_OP_BUILD_FAIL: op_allowed = spare_state_q == SPARE_BUILD;
      TABLE_OP_ARM_BUILD:
      op_allowed = spare_state_q == SPARE_BUILD && spare_source_q == SOURCE_BUILD && !armed_q;
      TABLE_OP_HOST_COMMIT:
      op_allowed = !armed_q && (spare_state_q == SPARE_HOST ||
                                (spare_state_q == SPARE_READY && spare_lane_q == table_ctrl.op_lane));
      TABLE_OP_REVERT: op_allowed = !armed_q && spare_state_q == SPARE_PREVIOUS;
      TABLE_OP_CANCEL: op_allowed = armed_q && !select_now;
      TABLE_OP_CLAIM: op_allowed = spare_state_q inside {SPARE_FREE, SPARE_PREVIOUS, SPARE_HOST};
      TABLE_OP_RELEASE: op_allowed = spare_state_q == SPARE_HOST;
      TABLE_OP_DISCARD: op_allowed = spare_state_q == SPARE_READY;
      default: op_allowed = 1'b0;
    endcase
  end

  assign table_ctrl.op_accept = table_ctrl.op != TABLE_OP_NONE && op_allowed && !table_ctrl.cal_reset;
  assign table_ctrl.op_refuse = table_ctrl.op != TABLE_OP_NONE && !table_ctrl.op_accept;
  assign table_ctrl.spare_state = spare_state_q;
  assign table_ctrl.spare_source = spare_source_q;
  assign table_ctrl.spare_lane = spare_lane_q;
  assign table_ctrl.armed = armed_q;
  assign table_ctrl.init_busy = init_q;
  // a selection can be forced into the calibration reset cycle
  assign select_now = armed_q && (select_q || (select_with_reset && table_ctrl.cal_reset));
  assign table_ctrl.commit_done = select_now;
  assign table_ctrl.commit_lane = spare_lane_q;
  assign table_ctrl.commit_timeout = select_now && select_timeout_next;
  assign table_ctrl.host_write = host_write_q;
  assign table_ctrl.commit_index = commit_index_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      map.table_of_lane[lane]   = TABLE_W'(table_of_lane_q[lane]);
      map.lane_generation[lane] = lane_generation_q[lane];
    end
    for (int index = 0; index < TABLES; index++) begin
      map.lane_of_table[index] = '0;
      map.table_live[index] = index != spare_table_q;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      map.lane_of_table[table_of_lane_q[lane]] = LANE_W'(lane);
    end
    map.spare_table = TABLE_W'(spare_table_q);
    map.generation  = generation_q;
  end

  // table window, 1 to 4 cycles
  int unsigned table_wait_q;
  logic table_done_q;
  logic table_error_q;
  logic [31:0] table_rdata_q;

  assign table_host.done  = table_done_q;
  assign table_host.error = table_error_q;
  assign table_host.rdata = table_rdata_q;

  function automatic logic [31:0] table_word(input int unsigned index, input int unsigned address);
    if (table_memory[index].exists(address)) begin
      return table_memory[index][address];
    end
    return {4'(index), 12'(address), 16'(address * 3 + index)};
  endfunction

  function automatic bit host_write_legal(input int unsigned index);
    return index == spare_table_q && spare_state_q inside {SPARE_FREE, SPARE_PREVIOUS, SPARE_HOST};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      spare_state_q <= SPARE_FREE;
      spare_source_q <= SOURCE_NONE;
      spare_lane_q <= '0;
      armed_q <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        table_of_lane_q[lane]   <= lane;
        lane_generation_q[lane] <= '0;
      end
      spare_table_q <= LANES;
      generation_q <= '0;
      commit_index_q <= '0;
      init_q <= 1'b1;
      init_count_q <= 0;
      select_q <= 1'b0;
      host_write_q <= 1'b0;
      table_wait_q <= 0;
      table_done_q <= 1'b0;
      table_error_q <= 1'b0;
    end else begin
      init_count_q <= init_count_q + 1;
      if (init_count_q == INIT_LENGTH) begin
        init_q <= 1'b0;
      end
      select_q <= armed_q && !select_q && select_enable && $urandom_range(0, 3) == 0;
      host_write_q <= 1'b0;

      // spare state
      if (select_now) begin
        commits++;
        commit_index_q <= 48'(cycle) * 48'd3;
        generation_q <= generation_q + 1'b1;
        lane_generation_q[spare_lane_q] <= generation_q + 1'b1;
        spare_table_q <= table_of_lane_q[spare_lane_q];
        table_of_lane_q[spare_lane_q] <= spare_table_q;
        spare_state_q <= SPARE_PREVIOUS;
        spare_source_q <= SOURCE_REVERT;
        armed_q <= 1'b0;
      end else if (table_ctrl.cal_reset && spare_state_q inside {SPARE_BUILD, SPARE_READY}) begin
        spare_state_q  <= SPARE_FREE;
        spare_source_q <= SOURCE_NONE;
      end else if (table_ctrl.cal_reset && armed_q) begin
        armed_q <= 1'b0;
        spare_state_q <= spare_source_q == SOURCE_REVERT ? SPARE_PREVIOUS :
            spare_source_q == SOURCE_HOST ? SPARE_HOST : SPARE_FREE;
        if (spare_source_q == SOURCE_BUILD) begin
          spare_source_q <= SOURCE_NONE;
        end
      end else if (table_ctrl.op_accept) begin
        case (table_ctrl.op)
          TABLE_OP_BUILD_CLAIM: begin
            claims++;
            spare_state_q  <= SPARE_BUILD;
            spare_source_q <= SOURCE_BUILD;
            spare_lane_q   <= table_ctrl.op_lane;
          end
          TABLE_OP_BUILD_FAIL: begin
            build_fails++;
            spare_state_q  <= SPARE_FREE;
            spare_source_q <= SOURCE_NONE;
          end
          TABLE_OP_ARM_BUILD, TABLE_OP_REVERT: begin
            spare_state_q <= SPARE_ARMED;
            armed_q <= 1'b1;
          end
          TABLE_OP_HOST_COMMIT: begin
            spare_state_q <= SPARE_ARMED;
            armed_q <= 1'b1;
            if (spare_state_q == SPARE_HOST) begin
              spare_lane_q <= table_ctrl.op_lane;
            end
          end
          TABLE_OP_CANCEL: begin
            armed_q <= 1'b0;
            spare_state_q <= spare_source_q == SOURCE_BUILD ? SPARE_READY :
                spare_source_q == SOURCE_REVERT ? SPARE_PREVIOUS : SPARE_HOST;
          end
          TABLE_OP_CLAIM: begin
            spare_state_q  <= SPARE_HOST;
            spare_source_q <= SOURCE_HOST;
          end
          default: begin
            spare_state_q  <= SPARE_FREE;
            spare_source_q <= SOURCE_NONE;
          end
        endcase
      end

      // host window
      table_done_q  <= 1'b0;
      table_error_q <= 1'b0;
      if (table_host.request && !table_done_q && !init_q) begin
        if (table_wait_q == 0) begin
          table_wait_q <= $urandom_range(1, 4);
        end else if (table_wait_q == 1) begin
          table_wait_q <= 0;
          table_done_q <= 1'b1;
          if (table_host.write) begin
            if (!host_write_legal(table_host.table_index) || table_ctrl.op != TABLE_OP_NONE) begin
              table_error_q <= 1'b1;
            end else begin
              table_memory[table_host.table_index][table_host.addr] <= table_host.wdata;
              host_write_q <= 1'b1;
              if (spare_state_q != SPARE_HOST && !table_ctrl.op_accept) begin
                spare_state_q  <= SPARE_HOST;
                spare_source_q <= SOURCE_HOST;
              end
            end
          end else begin
            table_rdata_q <= table_word(table_host.table_index, table_host.addr);
          end
        end else begin
          table_wait_q <= table_wait_q - 1;
        end
      end
    end
  end

  always_comb select_timeout_next = commits % 2 == 1;

  // histogram, solver, build
  int unsigned clear_count_q;
  int unsigned record_count_q;
  int unsigned record_length;
  int unsigned hist_wait_q;
  logic hist_done_q;
  logic [31:0] hist_rdata_q;
  logic [COUNT_W-1:0] accepted_q;
  int unsigned clears;
  int unsigned records;

  // In absolute tests the record counts eligible words: words come at random, and a word is
  // eligible when the gate is high, as it leaves the guard delay line of ost_hist.
  bit absolute_bench;
  int unsigned word_percent;
  logic word_now;
  logic eligible_now;
  logic [COUNT_W-1:0] eligible_q;
  logic [COUNT_W-1:0] record_size;
  logic record_full_model;
  logic [2:0] full_history_q;
  logic eligible_done;
  int unsigned eligible_words;

  always @(negedge clk) word_now = $urandom_range(1, 100) <= word_percent;

  assign record_size = COUNT_W'(1) << hist_ctrl.record_log2;
  assign record_full_model = eligible_q >= record_size;
  assign eligible_now = word_now && hist_ctrl.record_open && hist_ctrl.gate && !record_full_model &&
      clear_count_q == 0;
  assign eligible_done = record_full_model && full_history_q[2];

  always @(posedge clk) begin
    if (!rst_n || hist_ctrl.clear) begin
      eligible_q <= '0;
      full_history_q <= '0;
    end else begin
      full_history_q <= {full_history_q[1:0], record_full_model};
      if (hist_ctrl.eligible_word) begin
        eligible_q <= eligible_q + 1'b1;
        eligible_words++;
      end
    end
  end


  assign hist_ctrl.clear_busy = clear_count_q != 0;
  assign hist_ctrl.init_busy = init_q;
  assign hist_ctrl.record_done = absolute_bench ? eligible_done :
      hist_ctrl.record_open && record_count_q == record_length;
  assign hist_ctrl.accepted = accepted_q;
  assign hist_ctrl.eligible = absolute_bench ? eligible_q : accepted_q + 33'd5;
  assign hist_ctrl.eligible_word = absolute_bench && eligible_now;
  assign hist_ctrl.overrange = 33'h1_0000_0007;
  assign hist_host.done = hist_done_q;
  assign hist_host.rdata = hist_rdata_q;

  function automatic logic [31:0] hist_bin(input logic reference, input int unsigned bin);
    return {reference, 15'(bin * 7), 16'(bin)};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_count_q <= 0;
      record_count_q <= 0;
      hist_wait_q <= 0;
      hist_done_q <= 1'b0;
      accepted_q <= 33'h1_2345_6789;
    end else begin
      if (hist_ctrl.clear) begin
        clears++;
        clear_count_q <= CLEAR_LENGTH;
        if (clear_count_q != 0) begin
          fail("clear restarted before its end");
        end
      end else if (clear_count_q != 0) begin
        clear_count_q <= clear_count_q - 1;
      end
      if (hist_ctrl.record_open && record_count_q == 0) begin
        records++;
        if (clear_count_q != 0 || hist_ctrl.clear) begin
          fail("record opened during a clear");
        end
      end
      record_count_q <= hist_ctrl.record_open ? record_count_q + 1 : 0;

      hist_done_q <= 1'b0;
      if (hist_host.request && !hist_done_q) begin
        if (hist_wait_q == 0) begin
          hist_wait_q <= $urandom_range(1, 6);
        end else if (hist_wait_q == 1) begin
          hist_wait_q  <= 0;
          hist_done_q  <= 1'b1;
          hist_rdata_q <= hist_bin(hist_host.select_reference, hist_host.bin);
        end else begin
          hist_wait_q <= hist_wait_q - 1;
        end
      end
    end
  end

  // per-lane outcome of the statistics pass and the build, chosen by the test
  result_e stats_plan[LANES];
  result_e build_plan[LANES];
  int unsigned stats_wait_q;
  int unsigned build_wait_q;
  logic stats_done_q;
  logic build_done_q;
  logic [CODE_W-1:0] span_low_q;
  logic [CODE_W-1:0] span_high_q;
  int unsigned build_latency;
  int unsigned stats_latency;

  assign solve_ctrl.stats_done = stats_done_q;
  assign solve_ctrl.stats_result = stats_done_q ? stats_plan[u_seq.lane] : RESULT_OK;
  assign solve_ctrl.span_low = span_low_q;
  assign solve_ctrl.span_high = span_high_q;
  assign solve_ctrl.match_done = 1'b0;
  assign solve_ctrl.busy = stats_wait_q != 0;
  assign build_ctrl.done = build_done_q;
  assign build_ctrl.result = build_done_q ? build_plan[u_seq.lane] : RESULT_OK;
  assign build_ctrl.busy = build_wait_q != 0;

  logic curve_valid_q;
  assign build_ctrl.curve_valid = curve_valid_q;

  // curve passes, which run to their end whatever the calibration reset does
  int unsigned solve_curve_latency;
  int unsigned build_curve_latency;
  int unsigned solve_curve_wait_q;
  int unsigned build_curve_wait_q;
  logic solve_curve_done_q;
  logic build_curve_done_q;
  int unsigned curve_passes;
  int unsigned curve_clears_in_pass;
  int unsigned last_curve_done_cycle;

  assign solve_ctrl.curve_done = solve_curve_done_q;
  assign build_ctrl.curve_done = build_curve_done_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      solve_curve_wait_q <= 0;
      build_curve_wait_q <= 0;
      solve_curve_done_q <= 1'b0;
      build_curve_done_q <= 1'b0;
    end else begin
      solve_curve_done_q <= solve_curve_wait_q == 1;
      build_curve_done_q <= build_curve_wait_q == 1;
      if (solve_curve_wait_q != 0) solve_curve_wait_q <= solve_curve_wait_q - 1;
      if (build_curve_wait_q != 0) build_curve_wait_q <= build_curve_wait_q - 1;
      if (solve_ctrl.curve_start != build_ctrl.curve_start) begin
        fail("curve passes started apart");
      end
      if (solve_ctrl.curve_start) begin
        curve_passes++;
        if (solve_curve_wait_q != 0 || build_curve_wait_q != 0 || solve_curve_done_q ||
            build_curve_done_q) begin
          fail("curve pass started during a curve pass");
        end
        if (spare_state_q != SPARE_BUILD) begin
          fail("curve pass without the spare in BUILD");
        end
        solve_curve_wait_q <= solve_curve_latency;
        build_curve_wait_q <= build_curve_latency;
      end
      if (solve_curve_done_q || build_curve_done_q) begin
        last_curve_done_cycle <= cycle;
      end
      if (hist_ctrl.clear && (solve_curve_wait_q != 0 || build_curve_wait_q != 0 ||
                              solve_curve_done_q || build_curve_done_q)) begin
        fail("histogram clear during a curve pass");
      end
      if (build_ctrl.curve_clear && (solve_curve_wait_q != 0 || build_curve_wait_q != 0)) begin
        curve_clears_in_pass++;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      stats_wait_q  <= 0;
      build_wait_q  <= 0;
      stats_done_q  <= 1'b0;
      build_done_q  <= 1'b0;
      curve_valid_q <= 1'b1;
    end else begin
      stats_done_q <= 1'b0;
      build_done_q <= 1'b0;
      if (solve_ctrl.stats_start) begin
        stats_wait_q <= stats_latency != 0 ? stats_latency : $urandom_range(3, 12);
        span_low_q   <= CODE_W'($urandom_range(1, 100));
        span_high_q  <= CODE_W'($urandom_range(3000, 4000));
      end else if (stats_wait_q == 1) begin
        stats_wait_q <= 0;
        stats_done_q <= 1'b1;
      end else if (stats_wait_q != 0) begin
        stats_wait_q <= stats_wait_q - 1;
      end
      if (build_ctrl.start) begin
        build_wait_q <= build_latency;
        if (!solve_ctrl.match_start) begin
          fail("build started without matching");
        end
        if (build_ctrl.current_table != TABLE_W'(table_of_lane_q[u_seq.lane])) begin
          fail("build reads the wrong current table");
        end
        if (spare_state_q != SPARE_BUILD) begin
          fail("build started without the spare");
        end
      end else if (build_wait_q == 1) begin
        build_wait_q <= 0;
        build_done_q <= 1'b1;
        if (build_ctrl.span_low != span_low_q || build_ctrl.span_high != span_high_q) begin
          fail("build span differs from the statistics pass");
        end
      end else if (build_wait_q != 0) begin
        build_wait_q <= build_wait_q - 1;
      end
      if (build_ctrl.curve_clear) begin
        curve_valid_q <= 1'b0;
      end
      if (solve_ctrl.cal_reset) begin
        stats_wait_q <= 0;
        build_wait_q <= 0;
      end
    end
  end

  // a good build is armed in the next cycle, straight from BUILD
  logic arm_due_q;
  int unsigned arms;

  always @(posedge clk) begin
    if (!rst_n) begin
      arm_due_q <= 1'b0;
    end else begin
      if (absolute_bench) begin
        arm_due_q <= seq_state == SEQ_CURVE && seq_busy && !table_ctrl.cal_reset &&
            ((solve_curve_done_q && (build_curve_done_q || build_curve_wait_q == 0)) ||
             (build_curve_done_q && solve_curve_wait_q == 0));
      end else begin
        arm_due_q <= build_done_q && build_ctrl.result == RESULT_OK && !table_ctrl.cal_reset;
      end
      if (table_ctrl.op == TABLE_OP_BUILD_DONE) begin
        fail("BUILD_DONE issued");
      end
      if ((table_ctrl.op == TABLE_OP_ARM_BUILD) != (arm_due_q && !table_ctrl.cal_reset)) begin
        fail($sformatf(
             "operation %s where the arming is %0sdue",
             table_ctrl.op.name(),
             arm_due_q && !table_ctrl.cal_reset ? "" : "not "
             ));
      end
      if (table_ctrl.op == TABLE_OP_ARM_BUILD) begin
        arms++;
      end
    end
  end

  // ingress
  logic [LANES-1:0][LANE_W-1:0] order_active_q;
  logic [INDEX_W-1:0] word_index_q;
  logic [INDEX_W-1:0] word_index_load;
  bit word_index_load_enable;

  assign ingress_ctrl.order_active = order_active_q;
  assign ingress_ctrl.word_index = word_index_q;
  assign ingress_ctrl.record_index = 48'hABCD_0123_4567;
  assign ingress_ctrl.record_started = 1'b0;

  // front end: cal_ack after the synchronizer, either held at a level or following cal_req
  typedef enum {
    ACK_LEVEL,
    ACK_FOLLOW,
    ACK_TOGGLE
  } ack_source_e;

  ack_source_e ack_source;
  bit ack_level;
  int unsigned ack_delay;
  int unsigned ack_toggle_period;
  bit ack_pause;
  logic [255:0] request_history_q;
  int unsigned toggle_count_q;
  logic toggle_q;
  int unsigned request_rises;
  int unsigned request_rise_cycle;
  int unsigned request_fall_cycle;
  int unsigned state_clear_cycle;
  int unsigned refused_cycle;
  int unsigned last_eligible_cycle;
  logic cal_req_q;
  seq_state_e state_q;

  always_comb begin
    case (ack_source)
      ACK_FOLLOW: cal_ack_sync = request_history_q[ack_delay] && !ack_pause;
      ACK_TOGGLE: cal_ack_sync = toggle_q;
      default: cal_ack_sync = ack_level;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_history_q <= '0;
      toggle_count_q <= 0;
      toggle_q <= 1'b0;
      cal_req_q <= 1'b0;
      state_q <= SEQ_IDLE;
    end else begin
      request_history_q <= {request_history_q[254:0], cal_req};
      if (toggle_count_q + 1 >= ack_toggle_period) begin
        toggle_count_q <= 0;
        toggle_q <= !toggle_q;
      end else begin
        toggle_count_q <= toggle_count_q + 1;
      end
      cal_req_q <= cal_req;
      state_q   <= seq_state;
      if (cal_req && !cal_req_q) begin
        request_rises++;
        request_rise_cycle <= cycle;
        if (!absolute_bench) begin
          fail("cal_req rises in relative mode");
        end
      end
      if (!cal_req && cal_req_q) begin
        request_fall_cycle <= cycle;
      end
      if (seq_state == SEQ_CLEAR && state_q != SEQ_CLEAR) begin
        state_clear_cycle <= cycle;
      end
      if (seq_events.cal_refused) begin
        refused_cycle <= cycle;
      end
      if (hist_ctrl.eligible_word) begin
        last_eligible_cycle <= cycle;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < LANES; slot++) begin
        order_active_q[slot] <= LANE_W'(slot);
      end
      word_index_q <= 48'hFFFF_FFF0;
    end else begin
      word_index_q <= word_index_load_enable ? word_index_load : word_index_q + 48'd1;
      if (ingress_ctrl.order_apply) begin
        order_active_q <= ingress_ctrl.order_pending;
      end
    end
  end

  // calibration monitor
  typedef struct {
    int unsigned lane;
    result_e result;
  } outcome_t;

  outcome_t outcomes[$];
  int unsigned round_events;
  int unsigned curve_clears;

  logic ended_q;
  logic ended_ok_q;

  // the result is registered, so it is taken one cycle after the event
  always @(posedge clk) begin
    if (!rst_n) begin
      ended_q <= 1'b0;
      ended_ok_q <= 1'b0;
    end else begin
      if (ended_q) begin
        outcomes[$].result = seq_result;
        if (ended_ok_q != (seq_result == RESULT_OK)) begin
          fail("event does not match the result");
        end
      end
      if (seq_events.cal_done || seq_events.cal_refused) begin
        outcomes.push_back('{lane: u_seq.lane, result: RESULT_OK});
        if (seq_events.cal_done && seq_events.cal_refused) begin
          fail("calibration both done and refused");
        end
      end
      if (seq_events.round_done) begin
        round_events++;
      end
      if (build_ctrl.curve_clear) begin
        curve_clears++;
      end
      ended_q <= seq_events.cal_done || seq_events.cal_refused;
      ended_ok_q <= seq_events.cal_done;
    end
  end

  // APB agent
  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // transfers run back to back when the next one is issued in the cycle the last one completes
  time apb_end = 0;

  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output bit error,
                     output int unsigned waits);
    if ($time != apb_end) begin
      @(posedge clk);
      #1;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'b0000;
    pprot = 3'($urandom);
    @(posedge clk);
    #1;
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready) begin
        break;
      end
      if (pslverr) begin
        fail("pslverr without pready");
      end
      waits++;
      if (waits > WAIT_LIMIT) begin
        fail($sformatf("access to 0x%0h never completes", address));
        break;
      end
    end
    read_data = prdata;
    error = pslverr;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    apb_end = $time;
  endtask

  task automatic write_register(input logic [15:0] address, input logic [31:0] data,
                                input bit expect_error = 1'b0, input logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    bit error;
    int unsigned waits;
    apb(1'b1, address, data, strobe, unused, error, waits);
    if (error != expect_error) begin
      fail($sformatf(
           "write 0x%0h to 0x%0h: pslverr %0d, expected %0d", data, address, error, expect_error));
    end
    if (address < 16'h4000 && waits != 0) begin
      fail($sformatf("register write to 0x%0h waited", address));
    end
  endtask

  task automatic read_register(input logic [15:0] address, output logic [31:0] data,
                               input bit expect_error = 1'b0);
    bit error;
    int unsigned waits;
    apb(1'b0, address, '0, '0, data, error, waits);
    if (error != expect_error) begin
      fail($sformatf("read of 0x%0h: pslverr %0d, expected %0d", address, error, expect_error));
    end
    if (address < 16'h4000 && waits != 0) begin
      fail($sformatf("register read of 0x%0h waited", address));
    end
  endtask

  task automatic check_register(input logic [15:0] address, input logic [31:0] expected,
                                input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read_register(address, data);
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf("0x%0h reads 0x%0h, expected 0x%0h", address, data & mask, expected & mask));
    end
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_state(input seq_state_e state, input int unsigned limit = 2000);
    int unsigned count = 0;
    while (seq_state != state) begin
      @(posedge clk);
      count++;
      if (count > limit) begin
        fail($sformatf("state %s never reached", state.name()));
        return;
      end
    end
  endtask

  task automatic wait_idle(input int unsigned limit = 20000);
    logic [31:0] status;
    int unsigned count = 0;
    do begin
      read_register(16'h070, status);
      count++;
      if (count > limit) begin
        fail("the round never ends");
        return;
      end
    end while (status[31]);
  endtask

  // register model
  typedef struct {
    logic [15:0] address;
    logic [31:0] writable;
    logic [31:0] reset;
  } field_t;

  field_t fields[$];
  logic [31:0] model[logic [15:0]];

  function automatic void add_field(input logic [15:0] address, input logic [31:0] writable,
                                    input logic [31:0] reset);
    fields.push_back('{address: address, writable: writable, reset: reset});
    model[address] = reset;
  endfunction

  function automatic void build_model();
    fields = {};
    add_field(16'h008, 32'h0000_0114, 32'h0);
    add_field(16'h00C, 32'h0000_FFFF, 32'hFFFF);
    add_field(16'h010, 32'h0000_003F, 32'd32);
    add_field(16'h014, 32'h0000_FFFF, 32'hACE1);
    add_field(16'h018, 32'hFFFF_FFFF, 32'h7654_3210);
    add_field(16'h01C, 32'hFFFF_FFFF, 32'hFEDC_BA98);
    add_field(16'h028, 32'h0000_0001, 32'h0);
    add_field(16'h02C, 32'hFFFF_FFFF, 32'h0);
    add_field(16'h030, 32'hFFFF_FFFF, 32'h0100_0000);
    add_field(16'h040, 32'h0000_FFFF, 32'h0010);
    add_field(16'h044, 32'h0000_1FFF, 32'd256);
    add_field(16'h048, 32'h0000_FFFF, 32'h0800);
    add_field(16'h04C, 32'hFFFF_FFFF, 32'h1);
    add_field(16'h050, 32'h0000_FFFF, 32'h0080);
    add_field(16'h054, 32'h0000_FFFF, 32'h0004);
    add_field(16'h058, 32'h0000_FFFF, 32'h0040);
    add_field(16'h05C, 32'h0000_FFFF, 32'h0140);
    add_field(16'h0F4, 32'h0000_003F, 32'h0);
    add_field(16'h100, 32'h0000_0001, 32'h0);
    add_field(16'h104, 32'h0000_001F, 32'h0);
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic bit model_refuses(input logic [15:0] address, input logic [31:0] value);
    case (address)
      16'h010: return value[5:0] < 10 || value[5:0] > 32;
      16'h014: return value[15:0] == 0;
      16'h104: return value[4:0] > 16;
      default: return 1'b0;
    endcase
  endfunction

  task automatic model_write(input int unsigned index, input logic [31:0] data,
                             input logic [3:0] strobe);
    logic [15:0] address = fields[index].address;
    logic [31:0] merged;
    merged = (model[address] & ~strobe_mask(strobe)) | (data & strobe_mask(strobe));
    merged &= fields[index].writable;
    if (address == 16'h008) begin
      data &= 32'hFFFF_FFF4;
    end
    if (model_refuses(address, merged)) begin
      write_register(address, data, 1'b1, strobe);
    end else begin
      write_register(address, data, 1'b0, strobe);
      model[address] = merged;
    end
  endtask

  task automatic check_cfg();
    expect_equal("cfg.continuous", cfg.continuous, model[16'h008][2]);
    expect_equal("cfg.mode", cfg.mode, model[16'h008][4]);
    expect_equal("cfg.commit_policy", cfg.commit_policy, model[16'h008][8]);
    expect_equal("lane_mask", lane_mask, model[16'h00C]);
    expect_equal("cfg.record_log2", cfg.record_log2, model[16'h010]);
    expect_equal("cfg.lfsr_seed", cfg.lfsr_seed, model[16'h014]);
    expect_equal("cfg.overrange_mode", cfg.overrange_mode, model[16'h028]);
    expect_equal("cfg.boundary_timeout", cfg.boundary_timeout, model[16'h02C]);
    expect_equal("cfg.ack_timeout", cfg.ack_timeout, model[16'h030]);
    expect_equal("cfg.limit_clip", cfg.limit_clip, model[16'h040]);
    expect_equal("limit_min_span", limit_min_span, model[16'h044]);
    expect_equal("cfg.limit_dist", cfg.limit_dist, model[16'h048]);
    expect_equal("cfg.limit_min_bin", cfg.limit_min_bin, model[16'h04C]);
    expect_equal("cfg.limit_inl", cfg.limit_inl, model[16'h050]);
    expect_equal("cfg.limit_clamp", cfg.limit_clamp, model[16'h054]);
    expect_equal("cfg.limit_tail", cfg.limit_tail, model[16'h058]);
    expect_equal("cfg.limit_end", cfg.limit_end, model[16'h05C]);
    for (int slot = 0; slot < LANES; slot++) begin
      expect_equal($sformatf("order_pending[%0d]", slot), ingress_ctrl.order_pending[slot],
                   model[slot<8?16'h018 : 16'h01C][4*(slot%8)+:4]);
    end
  endtask

  // tests
  task automatic test_init_commands();
    int unsigned clears_before;
    clears_before = curve_clears;
    for (int bit_index = 1; bit_index < 8; bit_index++) begin
      write_register(16'h060, 32'h0100 | (32'h1 << bit_index));
      check_register(16'h064, {23'b0, 1'b1, 4'b0, 4'(COMMAND_BUSY)});
    end
    expect_equal("spare after commands in the sweep", spare_state_q, SPARE_FREE);
    expect_equal("armed after commands in the sweep", armed_q, 0);
    expect_equal("curve clears in the sweep", curve_clears, clears_before);

    // several command bits are still MULTIPLE
    write_register(16'h060, 32'h6);
    check_register(16'h064, {23'b0, 1'b1, 4'b0, 4'(COMMAND_MULTIPLE)});

    // ORDER_APPLY is served
    write_register(16'h018, 32'h7654_3201);
    write_register(16'h060, 32'h1);
    check_register(16'h064, 32'h0);
    check_register(16'h020, 32'h7654_3201);
    write_register(16'h018, 32'h7654_3210);
    write_register(16'h060, 32'h1);
    check_register(16'h064, 32'h0);
    check_register(16'h020, 32'h7654_3210);
    if (!init_q) begin
      fail("the sweep ended before the commands were tried");
    end
    write_register(16'h0F0, 32'h3F);
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    check_register(16'h000, 32'h4F53_5443);
    check_register(16'h004, {2'b0, 6'd32, 8'd17, 8'd12, 8'd16});
    foreach (fields[index]) begin
      check_register(fields[index].address, fields[index].reset);
    end
    check_register(16'h020, 32'h7654_3210);
    check_register(16'h024, 32'hFEDC_BA98);
    check_register(16'h060, 32'h0);
    check_register(16'h064, 32'h0);
    check_register(16'h074, 32'h2);
    check_register(16'h080, 32'h0302_0100);
    check_register(16'h08C, 32'h0F0E_0D0C);
    check_register(16'h090, 32'h0);
    for (int index = 0; index < 8; index++) begin
      check_register(16'h0A0 + 16'(4 * index), 32'h0);
    end
    check_register(16'h0C0, 32'h0);
    check_register(16'h0C4, 32'h0);
    check_register(16'h0F0, 32'h0);
    check_register(16'h0F8, 32'h0);
    check_register(16'h0D0, 32'h0123_4567);
    check_register(16'h0D4, 32'hABCD);
    check_register(16'h0D8, 32'h2345_6789);
    check_register(16'h0DC, 32'h1);
    check_register(16'h0E0, 32'h2345_678E);
    check_register(16'h0E4, 32'h1);
    check_register(16'h0E8, 32'h7);
    check_register(16'h0EC, 32'h1);

    // STATUS after the sweep, with table 16 spare and FREE
    read_register(16'h070, data);
    expect_equal("STATUS", data, {
                 1'b0, init_q, 1'b1, 1'b0, 4'd0, 3'b0, 5'd16, 1'b0, 3'd0, 4'd0, 4'd0, 4'd0});
  endtask

  task automatic test_word_index();
    logic [31:0] low;
    logic [31:0] high;
    logic [INDEX_W-1:0] start_index;
    // the low half is read just before the carry into bit 32, the high half after it
    @(negedge clk);
    word_index_load = 48'h0005_FFFF_FFFC;
    word_index_load_enable = 1'b1;
    @(negedge clk);
    word_index_load_enable = 1'b0;
    start_index = word_index_q;
    read_register(16'h0C8, low);
    wait_cycles(5);
    read_register(16'h0CC, high);
    if ({high[15:0], low} < start_index || {high[15:0], low} > start_index + 48'd3) begin
      fail($sformatf("word index 0x%0h outside 0x%0h + 3", {high[15:0], low}, start_index));
    end
    expect_equal("WORD_INDEX_HI", high, 32'h5);
  endtask

  task automatic test_refusals();
    logic [31:0] data;
    logic [15:0] read_only[] = '{
        16'h000,
        16'h004,
        16'h020,
        16'h024,
        16'h064,
        16'h070,
        16'h074,
        16'h080,
        16'h090,
        16'h0A0,
        16'h0C0,
        16'h0C8,
        16'h0D8,
        16'h0F8
    };
    logic [15:0] unknown[] = '{
        16'h034,
        16'h03C,
        16'h068,
        16'h06C,
        16'h078,
        16'h094,
        16'h09C,
        16'h0FC,
        16'h108,
        16'h200,
        16'h3FFC,
        16'hA000,
        16'hFFFC
    };
    // read-only registers and unknown addresses
    foreach (read_only[index]) begin
      write_register(read_only[index], 32'hFFFF_FFFF, 1'b1);
    end
    foreach (unknown[index]) begin
      read_register(unknown[index], data, 1'b1);
      write_register(unknown[index], 32'h1, 1'b1);
    end

    // refused values change nothing
    write_register(16'h010, 32'd9, 1'b1);
    write_register(16'h010, 32'd33, 1'b1);
    write_register(16'h010, 32'd0, 1'b1);
    write_register(16'h014, 32'h0, 1'b1);
    write_register(16'h104, 32'd17, 1'b1);
    write_register(16'h104, 32'd31, 1'b1);
    write_register(16'h008, 32'h9, 1'b1);
    write_register(16'h008, 32'h19, 1'b1);
    check_register(16'h010, model[16'h010]);
    check_register(16'h014, model[16'h014]);
    check_register(16'h104, model[16'h104]);
    check_register(16'h008, model[16'h008]);
    if (seq_busy) begin
      fail("a refused start started a round");
    end

    // absolute mode is accepted, and STOP and CAL_RESET read back as 0
    write_register(16'h008, 32'h1A);
    check_register(16'h008, 32'h10);
    write_register(16'h008, 32'h0);
    check_register(16'h008, model[16'h008]);

    // a seed of 0 through one byte lane only
    write_register(16'h014, 32'h0, 1'b0, 4'b0001);
    model[16'h014] &= 32'hFF00;
    check_register(16'h014, model[16'h014]);
  endtask

  task automatic test_random_registers();
    for (int access = 0; access < RANDOM_ACCESSES; access ++) begin
      int unsigned index;
      logic [31:0] data;
      logic [3:0] strobe;
      index  = $urandom_range(0, fields.size() - 1);
      strobe = 4'($urandom);
      data   = $urandom;
      // keep RECORD_LOG2 and TABLE_SEL mostly legal
      if (fields[index].address == 16'h010 && $urandom_range(0, 3) != 0) begin
        data[5:0] = 6'($urandom_range(10, 32));
      end
      if (fields[index].address == 16'h104 && $urandom_range(0, 3) != 0) begin
        data[4:0] = 5'($urandom_range(0, 16));
      end
      if (fields[index].address == 16'h008 && $urandom_range(0, 3) != 0) begin
        data[4] = 1'b0;
      end
      if ($urandom_range(0, 1) == 0) begin
        model_write(index, data, strobe);
      end else begin
        check_register(fields[index].address, model[fields[index].address]);
      end
      if (access % 64 == 0) begin
        check_cfg();
      end
    end
    check_cfg();
    foreach (fields[index]) begin
      check_register(fields[index].address, model[fields[index].address]);
    end
  endtask

  task automatic test_order();
    logic [31:0] data;
    // not a permutation: slot 3 repeats sub-ADC 2
    write_register(16'h018, 32'h7654_2210);
    write_register(16'h01C, 32'hFEDC_BA98);
    write_register(16'h060, 32'h1);
    check_register(16'h064, {23'b0, 1'b1, 4'b0, 4'd3});
    check_register(16'h020, 32'h7654_3210);

    write_register(16'h018, 32'hFEDC_BA98);
    write_register(16'h01C, 32'h7654_3210);
    write_register(16'h060, 32'h1);
    check_register(16'h064, 32'h0);
    check_register(16'h020, 32'hFEDC_BA98);
    check_register(16'h024, 32'h7654_3210);
    model[16'h018] = 32'hFEDC_BA98;
    model[16'h01C] = 32'h7654_3210;

    // several command bits
    write_register(16'h060, 32'h12);
    check_register(16'h064, {23'b0, 1'b1, 4'b0, 4'd4});
    if (spare_state_q != SPARE_FREE) begin
      fail("a refused multiple command acted");
    end

    // without byte 0 no command is written
    write_register(16'h060, 32'h1, 1'b0, 4'b1110);
    check_register(16'h064, {23'b0, 1'b1, 4'b0, 4'd4});
    read_register(16'h060, data);
    expect_equal("CMD read", data, 0);
  endtask

  task automatic test_irq();
    logic [31:0] data;
    write_register(16'h0F0, 32'h3F);
    check_register(16'h0F0, 32'h0);
    // CMD_REFUSED from a refused release of a free spare
    write_register(16'h0F4, 32'h10);
    write_register(16'h060, 32'h20);
    read_register(16'h064, data);
    expect_equal("CMD_STATUS after refused release", data, {23'b0, 1'b1, 4'b0, 4'd1});
    check_register(16'h0F0, 32'h10);
    if (!irq) begin
      fail("irq low with CMD_REFUSED enabled");
    end
    write_register(16'h0F4, 32'h01);
    wait_cycles(2);
    if (irq) begin
      fail("irq high with the status masked");
    end
    write_register(16'h0F0, 32'h10, 1'b0, 4'b0000);
    check_register(16'h0F0, 32'h10);
    write_register(16'h0F0, 32'h10);
    check_register(16'h0F0, 32'h00);
    write_register(16'h0F4, 32'h00);
    model[16'h0F4] = 32'h0;
  endtask

  task automatic test_windows();
    logic [31:0] data;
    bit error;
    int unsigned waits;
    int unsigned address;

    // table reads of every table, and of the spare after a write
    for (int index = 0; index < TABLES; index++) begin
      write_register(16'h104, 32'(index));
      address = $urandom_range(0, 2047);
      apb(1'b0, 16'h8000 + 16'(4 * address), '0, '0, data, error, waits);
      expect_equal("table read error", error, 0);
      expect_equal($sformatf("table %0d word %0d", index, address), data, table_word(index, address
                   ));
    end
    model[16'h104] = TABLES - 1;

    // partial write refused at once, nothing issued
    apb(1'b1, 16'h8010, 32'h1234_5678, 4'b0111, data, error, waits);
    expect_equal("partial table write error", error, 1);
    expect_equal("partial table write waits", waits, 0);
    expect_equal("partial write changed the spare", spare_state_q, SPARE_FREE);

    // write to the spare makes it HOST
    apb(1'b1, 16'h8010, 32'h1234_5678, 4'b1111, data, error, waits);
    expect_equal("table write error", error, 0);
    wait_cycles(1);
    expect_equal("spare after a host write", spare_state_q, SPARE_HOST);
    apb(1'b0, 16'h8010, '0, '0, data, error, waits);
    expect_equal("table read back", data, 32'h1234_5678);

    // a table that is not the spare
    write_register(16'h104, 32'd3);
    apb(1'b1, 16'h8010, 32'h1, 4'b1111, data, error, waits);
    expect_equal("write to a live table error", error, 1);
    write_register(16'h060, 32'h20);
    check_register(16'h064, 32'h0);
    expect_equal("spare after release", spare_state_q, SPARE_FREE);
    write_register(16'h104, 32'd0);
    model[16'h104] = 0;

    // histogram window
    for (int select = 0; select < 2; select++) begin
      write_register(16'h100, 32'(select));
      for (int count = 0; count < 8; count++) begin
        address = $urandom_range(0, 4095);
        apb(1'b0, 16'h4000 + 16'(4 * address), '0, '0, data, error, waits);
        expect_equal("hist read error", error, 0);
        expect_equal($sformatf("hist %0d bin %0d", select, address), data, hist_bin(
                     select[0], address));
      end
    end
    apb(1'b1, 16'h4000, 32'h1, 4'b1111, data, error, waits);
    expect_equal("hist write error", error, 1);
    expect_equal("hist write waits", waits, 0);
    write_register(16'h100, 32'd0);
    model[16'h100] = 0;
  endtask

  function automatic void plan(input result_e stats, input result_e build);
    for (int lane = 0; lane < LANES; lane++) begin
      stats_plan[lane] = stats;
      build_plan[lane] = build;
    end
  endfunction

  task automatic expect_outcomes(input outcome_t expected[$]);
    @(negedge clk);
    if (outcomes.size() != expected.size()) begin
      fail($sformatf("%0d calibrations ended, expected %0d", outcomes.size(), expected.size()));
    end else begin
      foreach (expected[index]) begin
        if (outcomes[index].lane != expected[index].lane ||
            outcomes[index].result != expected[index].result) begin
          fail($sformatf(
               "calibration %0d: lane %0d %s, expected lane %0d %s",
               index,
               outcomes[index].lane,
               outcomes[index].result.name(),
               expected[index].lane,
               expected[index].result.name()
               ));
        end
      end
    end
    outcomes = {};
  endtask

  task automatic test_round();
    logic [31:0] data;
    int unsigned commits_before;
    int unsigned rounds_before;
    int unsigned arms_before;
    plan(RESULT_OK, RESULT_OK);
    select_enable  = 1'b1;
    commits_before = commits;
    arms_before    = arms;
    rounds_before  = round_events;
    write_register(16'h0F0, 32'h3F);
    write_register(16'h0F4, 32'h25);
    write_register(16'h00C, 32'h0016);
    write_register(16'h008, 32'h1);
    read_register(16'h070, data);
    expect_equal("BUSY right after START", data[31], 1);

    // START while busy is refused
    write_register(16'h008, 32'h1, 1'b1);
    // CURVE_CLEAR while busy
    write_register(16'h060, 32'h80);
    check_register(16'h064, {23'b0, 1'b1, 4'b0, 4'd1});
    wait_idle();
    expect_outcomes('{'{1, RESULT_OK}, '{2, RESULT_OK}, '{4, RESULT_OK}});
    expect_equal("commits", commits - commits_before, 3);
    expect_equal("arms", arms - arms_before, 3);
    expect_equal("rounds", round_events - rounds_before, 1);
    check_register(16'h0F0, 32'h25, 32'h27);
    if (!irq) begin
      fail("irq low after a round with CAL_DONE enabled");
    end
    read_register(16'h070, data);
    expect_equal("STATUS.LANE", data[7:4], 4);
    expect_equal("STATUS.RESULT", data[11:8], RESULT_OK);
    expect_equal("STATUS.SEQ_STATE", data[3:0], SEQ_IDLE);
    expect_equal("STATUS.SPARE_STATE", data[14:12], SPARE_PREVIOUS);
    expect_equal("STATUS.SPARE_LANE", data[27:24], 4);
    expect_equal("STATUS.SPARE_TABLE", data[20:16], spare_table_q);
    check_register(16'h090, 32'(generation_q));
    check_register(16'h0A0, {lane_generation_q[1], 16'h0});
    check_register(16'h0A4, {16'h0, lane_generation_q[2]});
    check_register(16'h0C0, commit_index_q[31:0]);
    check_register(16'h0C4, 32'(commit_index_q[47:32]));
    check_register(16'h080, {
                   3'b0,
                   5'(table_of_lane_q[3]),
                   3'b0,
                   5'(table_of_lane_q[2]),
                   3'b0,
                   5'(table_of_lane_q[1]),
                   3'b0,
                   5'(table_of_lane_q[0])
                   });
    check_register(16'h084, {
                   3'b0,
                   5'(table_of_lane_q[7]),
                   3'b0,
                   5'(table_of_lane_q[6]),
                   3'b0,
                   5'(table_of_lane_q[5]),
                   3'b0,
                   5'(table_of_lane_q[4])
                   });
    write_register(16'h0F0, 32'h3F);
    write_register(16'h0F4, 32'h0);

    // CURVE_CLEAR when idle
    write_register(16'h060, 32'h80);
    check_register(16'h064, 32'h0);
    expect_equal("curve clears", curve_clears, 1);
    check_register(16'h070, 32'h0, 32'h2000_0000);
  endtask

  task automatic test_refused_calibrations();
    plan(RESULT_OK, RESULT_OK);
    stats_plan[3] = RESULT_CLIPPING;
    build_plan[5] = RESULT_INL_LIMIT;
    stats_plan[9] = RESULT_TONE_LOCKED;
    build_plan[11] = RESULT_NON_MONOTONIC;
    claims = 0;
    build_fails = 0;
    write_register(16'h00C, 32'h0A68);
    write_register(16'h008, 32'h1);
    wait_idle();
    expect_outcomes('{'{3, RESULT_CLIPPING}, '{5, RESULT_INL_LIMIT}, '{6, RESULT_OK},
                    '{9, RESULT_TONE_LOCKED}, '{11, RESULT_NON_MONOTONIC}});
    expect_equal("claims", claims, 3);
    expect_equal("failed builds", build_fails, 2);
    check_register(16'h070, {20'b0, 4'(RESULT_NON_MONOTONIC), 8'hB0}, 32'h0000_0FFF);
    check_register(16'h0F0, 32'h23, 32'h23);
    write_register(16'h0F0, 32'h3F);
  endtask

  task automatic test_spare_busy();
    logic [31:0] data;
    plan(RESULT_OK, RESULT_OK);
    // the host claims and releases the spare during the record
    write_register(16'h00C, 32'h0003);
    write_register(16'h008, 32'h1);
    wait_state(SEQ_ACCUMULATE);
    write_register(16'h060, 32'h10);
    check_register(16'h064, 32'h0);
    write_register(16'h060, 32'h20);
    check_register(16'h064, 32'h0);
    wait_idle();
    expect_outcomes('{'{0, RESULT_SPARE_BUSY}, '{1, RESULT_OK}});

    // a host revert armed before the start holds back the record until it lands
    select_enable = 1'b0;
    write_register(16'h060, 32'h4);
    check_register(16'h064, 32'h0);
    write_register(16'h00C, 32'h0004);
    write_register(16'h008, 32'h1);
    wait_cycles(60);
    read_register(16'h070, data);
    expect_equal("state while a commit is armed", data[3:0], SEQ_CLEAR);
    expect_equal("records while a commit is armed", hist_ctrl.record_open, 0);
    select_enable = 1'b1;
    wait_idle();
    expect_outcomes('{'{2, RESULT_OK}});
  endtask

  task automatic test_cancel();
    logic [31:0] data;
    plan(RESULT_OK, RESULT_OK);
    select_enable = 1'b0;
    write_register(16'h00C, 32'h0180);
    write_register(16'h008, 32'h1);
    wait_state(SEQ_WAIT_COMMIT);
    wait_cycles(3);
    write_register(16'h060, 32'h8);
    check_register(16'h064, 32'h0);
    wait_cycles(2);
    expect_equal("spare after cancel", spare_state_q, SPARE_READY);
    expect_outcomes('{'{7, RESULT_CANCELLED}});

    // lane 8 holds back its record while the cancelled result waits in READY
    claims  = 0;
    records = 0;
    wait_cycles(80);
    read_register(16'h070, data);
    expect_equal("state with the spare READY", data[3:0], SEQ_CLEAR);
    expect_equal("records with the spare READY", records, 0);
    expect_equal("claims with the spare READY", claims, 0);

    // a host commit from READY needs the matching lane, and it frees the record
    write_register(16'h060, 32'h0602);
    check_register(16'h064, {23'b0, 1'b1, 4'b0, 4'd1});
    expect_equal("spare after a commit to another lane", spare_state_q, SPARE_READY);
    wait_cycles(20);
    expect_equal("records after a refused commit", records, 0);
    write_register(16'h060, 32'h0702);
    check_register(16'h064, 32'h0);
    expect_equal("armed after a host commit from READY", armed_q, 1);
    select_enable = 1'b1;
    wait_idle();
    expect_outcomes('{'{8, RESULT_OK}});
    expect_equal("records after the host commit", records, 1);
    expect_equal("spare lane after the round", spare_lane_q, 8);

    // a discard frees it the same way
    select_enable = 1'b0;
    write_register(16'h00C, 32'h0600);
    write_register(16'h008, 32'h1);
    wait_state(SEQ_WAIT_COMMIT);
    wait_cycles(3);
    write_register(16'h060, 32'h8);
    check_register(16'h064, 32'h0);
    expect_outcomes('{'{9, RESULT_CANCELLED}});
    records = 0;
    wait_cycles(60);
    expect_equal("records before the discard", records, 0);
    write_register(16'h060, 32'h40);
    check_register(16'h064, 32'h0);
    expect_equal("spare after discard", spare_state_q, SPARE_FREE);
    select_enable = 1'b1;
    wait_idle();
    expect_outcomes('{'{10, RESULT_OK}});
    expect_equal("records after the discard", records, 1);
    read_register(16'h070, data);
    expect_equal("RESULT after the round", data[11:8], RESULT_OK);
  endtask

  task automatic test_cal_reset();
    logic [31:0] data;
    plan(RESULT_OK, RESULT_OK);
    write_register(16'h00C, 32'h0F00);
    write_register(16'h008, 32'h1);
    wait_state(SEQ_ACCUMULATE);
    write_register(16'h008, 32'h9, 1'b1);
    write_register(16'h008, 32'h8);
    wait_cycles(1);
    read_register(16'h070, data);
    expect_equal("STATE after CAL_RESET", data[3:0], SEQ_IDLE);
    expect_equal("BUSY after CAL_RESET", data[31], 0);
    expect_equal("RESULT after CAL_RESET", data[11:8], RESULT_RESET_ABORT);
    expect_outcomes('{'{8, RESULT_RESET_ABORT}});

    // in the build: the spare becomes FREE
    build_latency = 200;
    write_register(16'h008, 32'h1);
    wait_state(SEQ_SOLVE);
    wait_cycles(5);
    write_register(16'h008, 32'h8);
    wait_cycles(2);
    expect_equal("spare after reset in build", spare_state_q, SPARE_FREE);
    expect_outcomes('{'{8, RESULT_RESET_ABORT}});
    build_latency = 10;

    // in the commit wait: disarmed
    select_enable = 1'b0;
    write_register(16'h008, 32'h1);
    wait_state(SEQ_WAIT_COMMIT);
    wait_cycles(4);
    write_register(16'h008, 32'h8);
    wait_cycles(2);
    expect_equal("armed after reset", armed_q, 0);
    expect_equal("spare after reset in commit wait", spare_state_q, SPARE_FREE);
    expect_outcomes('{'{8, RESULT_RESET_ABORT}});

    // the selection in the reset cycle wins and the calibration counts as committed
    select_with_reset = 1'b1;
    write_register(16'h008, 32'h1);
    wait_state(SEQ_WAIT_COMMIT);
    wait_cycles(4);
    write_register(16'h008, 32'h8);
    wait_cycles(2);
    expect_equal("spare after a selection in the reset cycle", spare_state_q, SPARE_PREVIOUS);
    expect_equal("spare lane after a selection in the reset cycle", spare_lane_q, 8);
    expect_outcomes('{'{8, RESULT_OK}});
    check_register(16'h070, {20'b0, 4'(RESULT_OK), 8'h80}, 32'h8000_0FFF);
    select_with_reset = 1'b0;
    select_enable = 1'b1;
  endtask

  // calibration reset around the claim cycle, with the spare in PREVIOUS
  int unsigned claim_resets;

  always @(posedge clk) begin
    if (rst_n && seq_state == SEQ_CLAIM && command.cal_reset) begin
      claim_resets++;
      if (table_ctrl.op != TABLE_OP_NONE) begin
        fail($sformatf("operation %s in the calibration reset cycle", table_ctrl.op.name()));
      end
    end
  end

  task automatic test_reset_at_claim();
    int unsigned resets_before;
    int unsigned spare_before;
    int unsigned claimed_passes;
    plan(RESULT_OK, RESULT_OK);
    stats_latency  = 6;
    resets_before  = claim_resets;
    claimed_passes = 0;
    write_register(16'h00C, 32'h0020);
    // the command cycle moves from the statistics pass across the claim into the solve
    for (int delay = 2; delay < 8; delay++) begin
      expect_equal("spare before the pass", spare_state_q, SPARE_PREVIOUS);
      spare_before = spare_table_q;
      claims = 0;
      write_register(16'h008, 32'h1);
      do @(negedge clk); while (!solve_ctrl.stats_start);
      repeat (delay) @(negedge clk);
      write_register(16'h008, 32'h8);
      wait_cycles(2);
      expect_outcomes('{'{5, RESULT_RESET_ABORT}});
      if (claims == 0) begin
        expect_equal("spare after a reset before the claim", spare_state_q, SPARE_PREVIOUS);
        expect_equal("spare table after a reset before the claim", spare_table_q, spare_before);
      end else begin
        // the claim went through, so the reset found a build result and freed it
        claimed_passes++;
        expect_equal("spare after a reset past the claim", spare_state_q, SPARE_FREE);
        plan(RESULT_OK, RESULT_OK);
        write_register(16'h008, 32'h1);
        wait_idle();
        expect_outcomes('{'{5, RESULT_OK}});
      end
    end
    expect_equal("calibration resets in the claim cycle", claim_resets - resets_before, 1);
    if (claimed_passes == 0) begin
      fail("no calibration reset came after the claim");
    end
    stats_latency = 0;
  endtask

  // a calibration reset during a clear lets the clear run to its end
  task automatic test_reset_in_clear();
    logic [31:0] data;
    int unsigned clears_before;
    int unsigned records_before;
    plan(RESULT_OK, RESULT_OK);
    clears_before  = clears;
    records_before = records;
    write_register(16'h00C, 32'h0040);
    write_register(16'h008, 32'h1);
    do @(negedge clk); while (!hist_ctrl.clear);
    write_register(16'h008, 32'h8);
    expect_equal("clear running after the calibration reset", hist_ctrl.clear_busy, 1);
    write_register(16'h008, 32'h1);
    wait_cycles(2);
    expect_equal("clear running at the restart", hist_ctrl.clear_busy, 1);
    expect_equal("clears while the first one runs", clears - clears_before, 1);
    read_register(16'h070, data);
    expect_equal("state while the first clear runs", data[3:0], SEQ_CLEAR);
    wait_idle();
    expect_outcomes('{'{6, RESULT_RESET_ABORT}, '{6, RESULT_OK}});
    expect_equal("clears", clears - clears_before, 2);
    expect_equal("records", records - records_before, 1);
  endtask

  task automatic test_continuous();
    int unsigned rounds_before;
    plan(RESULT_OK, RESULT_OK);
    rounds_before = round_events;
    write_register(16'h00C, 32'h8001);
    write_register(16'h008, 32'h5);
    model[16'h008] = 32'h4;
    // two full rounds, then STOP during the third
    while (round_events - rounds_before < 2) begin
      @(posedge clk);
    end
    wait_state(SEQ_ACCUMULATE);
    write_register(16'h008, 32'h6);
    wait_idle();
    expect_outcomes('{'{0, RESULT_OK}, '{15, RESULT_OK}, '{0, RESULT_OK}, '{15, RESULT_OK},
                    '{0, RESULT_OK}});
    expect_equal("rounds with STOP", round_events - rounds_before, 2);

    // empty mask ends at once
    write_register(16'h00C, 32'h0);
    write_register(16'h008, 32'h5);
    wait_cycles(2);
    expect_equal("busy with an empty mask", seq_busy, 0);
    expect_equal("rounds with an empty mask", round_events - rounds_before, 3);
    write_register(16'h008, 32'h0);
    model[16'h008] = 32'h0;
    model[16'h00C] = 32'h0;
    expect_outcomes('{});
  endtask

  // host command in the cycle of a scheduler operation
  task automatic test_busy();
    logic [31:0] data;
    bit error;
    int unsigned waits;
    int unsigned busy_seen;
    busy_seen = 0;
    plan(RESULT_OK, RESULT_OK);
    select_enable = 1'b0;
    for (int offset = 0; offset < 6; offset++) begin
      write_register(16'h00C, 32'h0002);
      write_register(16'h008, 32'h1);
      wait_state(SEQ_SOLVE);
      // the command cycle moves across the end of the build, one cycle per pass
      while (build_ctrl.busy == 0) @(posedge clk);
      while (build_wait_q > offset) @(posedge clk);
      apb(1'b1, 16'h060, 32'h40, 4'hF, data, error, waits);
      read_register(16'h064, data);
      if (data[3:0] == COMMAND_BUSY) begin
        busy_seen++;
      end else if (data[3:0] != COMMAND_NOT_ALLOWED) begin
        fail($sformatf("discard around the end of the build gives code %0d", data[3:0]));
      end
      wait_state(SEQ_WAIT_COMMIT);
      write_register(16'h060, 32'h8);
      wait_idle();
      expect_outcomes('{'{1, RESULT_CANCELLED}});
      write_register(16'h060, 32'h40);
      check_register(16'h064, 32'h0);
    end
    if (busy_seen == 0) begin
      fail("no host command met a scheduler operation");
    end
    select_enable = 1'b1;
  endtask


  // absolute mode: one lane in absolute mode with the front end following cal_req
  task automatic absolute_setup(input int unsigned timeout, input logic [15:0] mask);
    plan(RESULT_OK, RESULT_OK);
    select_enable = 1'b1;
    absolute_bench = 1'b1;
    word_percent = 80;
    ack_source = ACK_FOLLOW;
    ack_delay = 40;
    ack_pause = 1'b0;
    solve_curve_latency = 60;
    build_curve_latency = 90;
    write_register(16'h030, timeout);
    write_register(16'h010, 32'd10);
    write_register(16'h00C, 32'(mask));
  endtask

  task automatic absolute_done();
    absolute_bench = 1'b0;
    ack_source = ACK_LEVEL;
    ack_level = 1'b1;
    write_register(16'h008, 32'h0);
    write_register(16'h030, 32'h0100_0000);
    write_register(16'h010, 32'd30);
    model[16'h008] = 32'h0;
    model[16'h010] = 32'd30;
    model[16'h030] = 32'h0100_0000;
  endtask

  task automatic test_absolute_round();
    int unsigned passes_before = curve_passes;
    int unsigned arms_before = arms;
    int unsigned rises_before = request_rises;
    int unsigned curve_cycles = 0;
    absolute_setup(5000, 16'h0041);
    write_register(16'h008, 32'h11);
    fork
      begin
        wait_state(SEQ_CURVE, 8000);
        while (seq_state == SEQ_CURVE) begin
          @(posedge clk);
          curve_cycles++;
        end
      end
      wait_idle();
    join
    expect_outcomes('{'{0, RESULT_OK}, '{6, RESULT_OK}});
    expect_equal("curve passes", curve_passes - passes_before, 2);
    expect_equal("arms", arms - arms_before, 2);
    expect_equal("cal_req rises", request_rises - rises_before, 2);
    // the longer pass ends, and the arming is in the cycle after
    expect_equal("cycles in CURVE", curve_cycles, build_curve_latency + 2);
    if (request_fall_cycle <= last_eligible_cycle ||
        request_fall_cycle > last_eligible_cycle + 14) begin
      fail($sformatf(
           "cal_req falls %0d cycles after the last eligible word",
           request_fall_cycle - last_eligible_cycle
           ));
    end
    check_register(16'h074, 32'h0, 32'h1);
    check_register(16'h008, 32'h10);

    // the solver's pass is the longer one
    solve_curve_latency = 120;
    build_curve_latency = 7;
    write_register(16'h00C, 32'h0002);
    write_register(16'h008, 32'h11);
    wait_idle();
    expect_outcomes('{'{1, RESULT_OK}});
    absolute_done();
  endtask

  // step 1: ack still high at s + ACK_TIMEOUT
  task automatic test_absolute_ack_high();
    int unsigned rises_before = request_rises;
    absolute_setup(100, 16'h0008);
    ack_source = ACK_LEVEL;
    ack_level  = 1'b1;
    write_register(16'h008, 32'h11);
    wait_idle();
    expect_outcomes('{'{3, RESULT_ACK_TIMEOUT}});
    expect_equal("cycles to ACK_TIMEOUT", refused_cycle - state_clear_cycle, 100);
    expect_equal("cal_req rises", request_rises - rises_before, 0);
    check_register(16'h074, 32'h2);

    // ack falls in the last cycle of the wait
    fork
      write_register(16'h008, 32'h11);
      begin
        wait_state(SEQ_CLEAR);
        wait_cycles(99);
        @(negedge clk);
        ack_level = 1'b0;
      end
    join
    wait_cycles(5);
    expect_equal("cal_req after a late ack fall", cal_req, 1);
    write_register(16'h008, 32'h8);
    wait_cycles(2);
    expect_outcomes('{'{3, RESULT_RESET_ABORT}});
    expect_equal("cal_req after the calibration reset", cal_req, 0);

    // ACK_TIMEOUT of 0 waits for good
    write_register(16'h030, 32'h0);
    ack_level = 1'b1;
    write_register(16'h008, 32'h11);
    wait_cycles(3000);
    expect_equal("SEQ_STATE with the timeout off", seq_state, SEQ_CLEAR);
    ack_source = ACK_FOLLOW;
    wait_idle();
    expect_outcomes('{'{3, RESULT_OK}});
    absolute_done();
  endtask

  // progress timer: no ack after the request, an ack too short for the guard window, a pause
  task automatic test_absolute_progress();
    absolute_setup(600, 16'h0010);
    ack_source = ACK_LEVEL;
    ack_level  = 1'b0;
    write_register(16'h008, 32'h11);
    wait_idle();
    expect_outcomes('{'{4, RESULT_ACK_TIMEOUT}});
    expect_equal("cycles from cal_req to ACK_TIMEOUT", refused_cycle - request_rise_cycle, 600);
    expect_equal("cal_req fall after ACK_TIMEOUT", request_fall_cycle, refused_cycle + 1);

    ack_source = ACK_TOGGLE;
    ack_toggle_period = 20;
    write_register(16'h008, 32'h11);
    wait_idle();
    expect_outcomes('{'{4, RESULT_ACK_TIMEOUT}});
    expect_equal("cycles from cal_req with a fast toggle", refused_cycle - request_rise_cycle, 600);

    // a pause shorter than the timeout, then one longer, counted from the last eligible word
    ack_source = ACK_FOLLOW;
    fork
      write_register(16'h008, 32'h11);
      begin
        wait_state(SEQ_ACCUMULATE, 4000);
        while (eligible_q < 300) @(posedge clk);
        @(negedge clk);
        ack_pause = 1'b1;
        wait_cycles(400);
        @(negedge clk);
        ack_pause = 1'b0;
      end
    join
    wait_idle();
    expect_outcomes('{'{4, RESULT_OK}});
    fork
      write_register(16'h008, 32'h11);
      begin
        wait_state(SEQ_ACCUMULATE, 4000);
        while (eligible_q < 300) @(posedge clk);
        @(negedge clk);
        ack_pause = 1'b1;
      end
    join
    wait_idle();
    ack_pause = 1'b0;
    expect_outcomes('{'{4, RESULT_ACK_TIMEOUT}});
    expect_equal("cycles from the last eligible word", refused_cycle - last_eligible_cycle, 600);
    absolute_done();
  endtask

  // a calibration reset in the curve pass: the pass runs on and the next clear waits for it
  task automatic test_absolute_curve_reset();
    int unsigned passes_before = curve_passes;
    absolute_setup(5000, 16'h0020);
    solve_curve_latency = 300;
    build_curve_latency = 200;
    write_register(16'h008, 32'h11);
    wait_state(SEQ_CURVE, 8000);
    wait_cycles(20);
    write_register(16'h008, 32'h8);
    wait_cycles(2);
    expect_outcomes('{'{5, RESULT_RESET_ABORT}});
    expect_equal("spare after a reset in the curve pass", spare_state_q, SPARE_FREE);
    check_register(16'h070, {1'b1, 19'b0, 4'(RESULT_RESET_ABORT), 8'h57}, 32'h8000_0FFF);
    write_register(16'h060, 32'h80);
    check_register(16'h064, {23'b0, 1'b1, 4'b0, 4'd1});
    wait_cycles(300);
    write_register(16'h060, 32'h80);
    check_register(16'h064, 32'h0);

    // a round started at once after the reset clears only after both passes
    write_register(16'h008, 32'h11);
    wait_state(SEQ_CURVE, 8000);
    wait_cycles(5);
    write_register(16'h008, 32'h8);
    write_register(16'h008, 32'h11);
    while (!cal_req) @(posedge clk);
    if (solve_curve_wait_q != 0 || build_curve_wait_q != 0) begin
      fail("cal_req rises during the curve pass left by the calibration reset");
    end
    if (state_clear_cycle > last_curve_done_cycle) begin
      fail("the calibration waiting for the curve pass does not show CLEAR");
    end
    wait_idle();
    expect_outcomes('{'{5, RESULT_RESET_ABORT}, '{5, RESULT_OK}});
    expect_equal("curve passes", curve_passes - passes_before, 3);
    expect_equal("curve clears during a pass", curve_clears_in_pass, 0);
    absolute_done();
  endtask

  // the mode is taken at each calibration's start
  task automatic test_absolute_mode_sampled();
    int unsigned passes_before = curve_passes;
    int unsigned rises_before = request_rises;
    absolute_setup(5000, 16'h0180);
    fork
      write_register(16'h008, 32'h11);
      begin
        wait_state(SEQ_ACCUMULATE, 4000);
        write_register(16'h008, 32'h00);
      end
    join
    while (seq_lane != 8) @(posedge clk);
    absolute_bench = 1'b0;
    wait_idle();
    expect_outcomes('{'{7, RESULT_OK}, '{8, RESULT_OK}});
    expect_equal("curve passes", curve_passes - passes_before, 1);
    expect_equal("cal_req rises", request_rises - rises_before, 1);
    absolute_done();
  endtask

  // a setup phase held over the last two cycles of rst_n, outside APB4, counts as one in the last
  task automatic test_setup_held_in_reset();
    @(negedge clk);
    rst_n   = 1'b0;
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = 16'h000;
    pwrite  = 1'b0;
    repeat (2) @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    @(posedge clk);
    if (!pready || pslverr || prdata != 32'h4F53_5443) begin
      fail("a read set up over two cycles of rst_n does not complete in init cycle 0");
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wait_request(input int unsigned limit = 4000);
    int unsigned count = 0;
    do begin
      @(negedge clk);
      count++;
    end while (!cal_req && count <= limit);
    if (!cal_req) begin
      fail("cal_req never rises");
    end
  endtask

  // rst_n meets a raised request, which still shows its register in the first reset cycle
  task automatic test_reset_in_request();
    absolute_setup(5000, 16'h0001);

    // two reset cycles from the cycle after the rise
    write_register(16'h008, 32'h11);
    wait_request();
    rst_n = 1'b0;
    #1;
    expect_equal("cal_req in the first reset cycle, right after its rise", cal_req, 1);
    @(negedge clk);
    expect_equal("cal_req in the second reset cycle", cal_req, 0);
    @(negedge clk);
    rst_n = 1'b1;
    expect_equal("cal_req in init cycle 0", cal_req, 0);

    // one reset cycle with the request held
    absolute_setup(5000, 16'h0001);
    write_register(16'h008, 32'h11);
    wait_request();
    repeat (3) begin
      @(negedge clk);
      expect_equal("cal_req held before the reset", cal_req, 1);
    end
    rst_n = 1'b0;
    #1;
    expect_equal("cal_req in a reset of one cycle", cal_req, 1);
    @(negedge clk);
    rst_n = 1'b1;
    expect_equal("cal_req in init cycle 0 after a reset of one cycle", cal_req, 0);
    absolute_done();
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    select_enable = 1'b1;
    build_latency = 10;
    record_length = 30;
    absolute_bench = 1'b0;
    word_percent = 100;
    ack_source = ACK_LEVEL;
    ack_level = 1'b1;
    ack_delay = 40;
    ack_toggle_period = 20;
    ack_pause = 1'b0;
    solve_curve_latency = 60;
    build_curve_latency = 90;
    build_model();
    @(negedge clk);
    psel = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    penable = 1'b1;
    repeat (3) begin
      @(posedge clk);
      if (pready) begin
        fail("pready high in reset");
      end
    end

    // a setup phase in the last cycle of rst_n, then the access phase in init cycle 0
    @(negedge clk);
    penable = 1'b0;
    paddr   = 16'h000;
    pwrite  = 1'b0;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    @(posedge clk);
    if (!pready || pslverr || prdata != 32'h4F53_5443) begin
      fail("a read set up in rst_n does not complete in init cycle 0");
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    test_init_commands();

    // a window access during the sweep waits for it
    begin
      logic [31:0] data;
      bit error;
      int unsigned waits;
      table_memory[0][5] = 32'hCAFE_F00D;
      fork
        apb(1'b0, 16'h8014, '0, '0, data, error, waits);
        begin
          wait_cycles(4);
          if (!init_q) begin
            fail("sweep model ended early");
          end
        end
      join
      expect_equal("table read after sweep", data, 32'hCAFE_F00D);
    end

    test_reset_values();
    test_word_index();
    test_refusals();
    test_random_registers();
    check_cfg();
    test_order();
    test_irq();
    test_windows();
    test_round();
    test_refused_calibrations();
    test_spare_busy();
    test_cancel();
    test_cal_reset();
    test_reset_at_claim();
    test_reset_in_clear();
    test_continuous();
    test_busy();
    test_absolute_round();
    test_absolute_ack_high();
    test_absolute_progress();
    test_absolute_curve_reset();
    test_absolute_mode_sampled();
    test_setup_held_in_reset();
    test_reset_in_request();

    if (errors == 0) begin
      $display("PASS tb_ost_regs");
    end else begin
      $error("FAIL tb_ost_regs: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #20ms;
    $error("FAIL tb_ost_regs: time limit");
    $finish;
  end

endmodule
