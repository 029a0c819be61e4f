// the model and drivers are testbench processes that update their own state at once
/* verilator lint_off BLKSEQ */
module hist_env #(
    parameter int unsigned CODE_W = 12,
    parameter int unsigned BIN_W = 32,
    parameter int unsigned SEED = 1,
    parameter string NAME = "hist"
) (
    input logic clk,
    output logic finished,
    output int unsigned failures
);

  localparam int unsigned CODES = 2 ** CODE_W;
  localparam int unsigned WORDS = CODES / 2;
  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned GUARD_CYCLES = 16;
  localparam int unsigned HOST_PERIOD = 16;
  localparam int unsigned HOST_WAIT_LIMIT = 24;
  localparam longint unsigned BIN_MAX = (64'd1 << BIN_W) - 1;

  typedef enum int {
    PATTERN_SAME,
    PATTERN_ALTERNATE,
    PATTERN_SHARED_WORD,
    PATTERN_NEAR,
    PATTERN_FEW,
    PATTERN_RANDOM
  } pattern_e;

  typedef enum int {
    MODEL_HOST_IDLE,
    MODEL_HOST_PENDING,
    MODEL_HOST_SNAPPED,
    MODEL_HOST_LATE
  } model_host_e;

  typedef struct {
    bit valid;
    bit in_record;
    bit overrange;
    int unsigned target_code;
    int unsigned reference_code;
  } tap_t;

  logic rst_n;

  ost_tap_if #(.CODE_W(CODE_W)) tap ();
  ost_hist_ctrl_if ctrl ();
  ost_hist_read_if #(
      .ADDR_W(ADDR_W),
      .BIN_W (BIN_W)
  ) read ();
  ost_hist_host_if #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) host ();

  ost_hist #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .tap  (tap),
      .ctrl (ctrl),
      .read (read),
      .host (host)
  );

  // xorshift generators, one a process so that every simulator draws the same values
  function automatic int unsigned step(input int unsigned state);
    int unsigned next;
    next = state ^ (state << 13);
    next = next ^ (next >> 17);
    return next ^ (next << 5);
  endfunction

  function automatic bit below(input int unsigned value, input int unsigned percent);
    return value % 100 < percent;
  endfunction

  int unsigned tap_state = SEED ^ 32'h9E37_79B9;
  int unsigned host_state = SEED ^ 32'h85EB_CA6B;
  int unsigned solver_state = SEED ^ 32'hC2B2_AE35;
  int unsigned sequence_state = SEED;

  function automatic int unsigned draw_tap();
    tap_state = step(tap_state);
    return tap_state;
  endfunction

  function automatic int unsigned draw_host();
    host_state = step(host_state);
    return host_state;
  endfunction

  function automatic int unsigned draw_solver();
    solver_state = step(solver_state);
    return solver_state;
  endfunction

  function automatic int unsigned draw_sequence();
    sequence_state = step(sequence_state);
    return sequence_state;
  endfunction

  int unsigned errors;

  function automatic void fail(input string message);
    errors++;
    $error("%s: %s", NAME, message);
  endfunction

  // traffic settings, written by the test sequence
  bit traffic_on;
  pattern_e pattern;
  int unsigned valid_percent;
  int unsigned in_record_percent;
  int unsigned gate_percent;
  int unsigned overrange_percent;
  int unsigned base_code;
  bit host_on;
  int unsigned host_gap;
  bit solver_on;
  int unsigned solver_percent;

  // model
  longint unsigned model_target[CODES];
  longint unsigned model_reference[CODES];
  longint unsigned model_eligible;
  int model_full_age;
  longint unsigned model_accepted;
  longint unsigned model_overrange;
  longint unsigned model_refused;
  tap_t model_line[GUARD_CYCLES];
  int unsigned model_busy;
  bit model_init;
  bit model_halted;

  model_host_e model_host;
  longint unsigned host_expected;
  bit host_select;
  int unsigned host_bin;
  int unsigned host_wait;
  int unsigned host_reads;

  int unsigned target_queue[$];
  int unsigned reference_queue[$];
  longint unsigned target_sum;
  longint unsigned reference_sum;
  int unsigned target_words;
  int unsigned reference_words;

  bit [HOST_PERIOD-1:0] ready_history;
  int unsigned solving_run;

  // codes are held as int in the model, so the high bits of an index stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic longint unsigned model_bin(input bit select_reference, input int unsigned bin);
    /* verilator lint_on UNUSEDSIGNAL */
    return select_reference ? model_reference[bin] : model_target[bin];
  endfunction

  // a solver read against the model, returning the sum of its two bins
  function automatic longint unsigned check_read(
      input bit select_reference, input int unsigned addr, input logic [1:0][BIN_W-1:0] data);
    longint unsigned sum;
    sum = 0;
    for (int bin = 0; bin < 2; bin++) begin
      if (data[bin] !== BIN_W'(model_bin(select_reference, 2 * addr + bin))) begin
        fail($sformatf(
             "%s bin %0d read %0d, model %0d",
             select_reference ? "reference" : "target",
             2 * addr + bin,
             data[bin],
             model_bin(
                 select_reference, 2 * addr + bin
             )
             ));
      end
      sum += longint'(data[bin]);
    end
    return sum;
  endfunction

  function automatic void model_zero();
    for (int code = 0; code < CODES; code++) begin
      model_target[code] = 0;
      model_reference[code] = 0;
    end
    model_eligible  = 0;
    model_full_age  = 0;
    model_accepted  = 0;
    model_overrange = 0;
  endfunction

  always @(posedge clk) begin
    tap_t word;
    bit   kill;
    bit   eligible;
    bit   host_slot;
    bit   ready_low;

    if (!rst_n) begin
      model_zero();
      for (int stage = 0; stage < GUARD_CYCLES; stage++) begin
        model_line[stage].valid = 1'b0;
      end
      model_busy   = WORDS;
      model_init   = 1'b1;
      model_halted = 1'b0;
      model_host   = MODEL_HOST_IDLE;
      target_queue.delete();
      reference_queue.delete();
      solving_run = 0;
    end else begin
      // outputs against the model
      if (ctrl.clear_busy !== (model_busy != 0)) begin
        fail($sformatf("clear_busy %b, model busy for %0d more cycles", ctrl.clear_busy, model_busy
             ));
      end
      if (ctrl.init_busy !== (model_init && model_busy != 0)) begin
        fail($sformatf("init_busy %b", ctrl.init_busy));
      end
      if (ctrl.eligible !== model_eligible[ost_pkg::COUNT_W-1:0]) begin
        fail($sformatf("eligible %0d, model %0d", ctrl.eligible, model_eligible));
      end
      // the record is done three cycles after it is full, once the counters are final
      if (ctrl.record_done !== (model_eligible >= (64'd1 << ctrl.record_log2) &&
                                model_full_age >= 3)) begin
        fail($sformatf(
             "record_done %b with %0d eligible, record_log2 %0d",
             ctrl.record_done,
             model_eligible,
             ctrl.record_log2
             ));
      end
      if (ctrl.record_done && ctrl.accepted !== model_accepted[ost_pkg::COUNT_W-1:0]) begin
        fail($sformatf("record done with accepted %0d, model %0d", ctrl.accepted, model_accepted));
      end
      if (model_eligible >= (64'd1 << ctrl.record_log2)) begin
        model_full_age++;
      end else begin
        model_full_age = 0;
      end
      if (ctrl.accepted > ctrl.eligible) begin
        fail("accepted count above eligible count");
      end

      kill = ctrl.clear || model_busy != 0;

      // host window
      if (host.done === 1'b1) begin
        longint unsigned expected;
        expected = model_host == MODEL_HOST_SNAPPED ? host_expected :
            model_bin(host_select, host_bin);
        if (model_host != MODEL_HOST_SNAPPED && model_host != MODEL_HOST_LATE) begin
          fail("host done without a read in flight");
        end else if (host.rdata !== expected[BIN_W-1:0]) begin
          fail($sformatf(
               "host read of %s bin %0d gave %0d, model %0d",
               host_select ? "reference" : "target",
               host_bin,
               host.rdata,
               expected
               ));
        end
        if (host_wait > HOST_WAIT_LIMIT) begin
          fail($sformatf("host read took %0d cycles", host_wait));
        end
        host_reads++;
        model_host = MODEL_HOST_IDLE;
      end else if (kill && (model_host == MODEL_HOST_SNAPPED || model_host == MODEL_HOST_LATE)) begin
        model_host = MODEL_HOST_PENDING;
      end

      host_slot = 1'b0;
      if (model_host == MODEL_HOST_PENDING && !kill) begin
        if (ctrl.accumulating) begin
          host_slot = 1'b1;
          host_expected = model_bin(host_select, host_bin);
          model_host = MODEL_HOST_SNAPPED;
        end else begin
          model_host = MODEL_HOST_LATE;
        end
      end

      // a wait restarts when a clear ends
      if (model_busy != 0) begin
        host_wait = 0;
      end else begin
        host_wait++;
      end

      // the word leaving the guard delay line
      word = model_line[GUARD_CYCLES-1];
      eligible = word.valid && word.in_record && ctrl.gate && ctrl.record_open &&
          model_eligible < (64'd1 << ctrl.record_log2) && !model_halted && !kill;
      if (eligible) begin
        model_eligible++;
        if (ctrl.accumulating && !host_slot) begin
          if (model_target[word.target_code] < BIN_MAX &&
              model_reference[word.reference_code] < BIN_MAX) begin
            model_target[word.target_code]++;
            model_reference[word.reference_code]++;
            model_accepted++;
            if (word.overrange) begin
              model_overrange++;
            end
          end else begin
            model_refused++;
          end
        end
      end

      for (int stage = GUARD_CYCLES - 1; stage > 0; stage--) begin
        model_line[stage] = model_line[stage-1];
      end
      model_line[0].valid = tap.valid;
      model_line[0].in_record = tap.in_record;
      model_line[0].overrange = tap.target_overrange;
      model_line[0].target_code = int'(tap.target_code);
      model_line[0].reference_code = int'(tap.reference_code);

      if (ctrl.cal_reset) begin
        model_halted = 1'b1;
      end else if (ctrl.clear || !ctrl.record_open) begin
        model_halted = 1'b0;
      end

      // a new request is seen only once the last one is done
      if (model_host == MODEL_HOST_IDLE && host.request && host.done !== 1'b1) begin
        model_host = MODEL_HOST_PENDING;
        host_select = host.select_reference;
        host_bin = int'(host.bin);
        host_wait = 1;
      end

      // solver reads
      if (read.target_data_valid) begin
        if (target_queue.size() == 0) begin
          fail("target data without a read");
        end else begin
          target_sum += check_read(1'b0, target_queue.pop_front(), read.target_data);
          target_words++;
        end
      end
      if (read.reference_data_valid) begin
        if (reference_queue.size() == 0) begin
          fail("reference data without a read");
        end else begin
          reference_sum += check_read(1'b1, reference_queue.pop_front(), read.reference_data);
          reference_words++;
        end
      end
      if (read.target_valid && read.target_ready) begin
        target_queue.push_back(int'(read.target_addr));
      end
      if (read.reference_valid && read.reference_ready) begin
        reference_queue.push_back(int'(read.reference_addr));
      end
      if ((read.target_ready || read.reference_ready) && (ctrl.accumulating || kill)) begin
        fail("solver port open during an accumulation or a clear");
      end
      if (read.target_ready !== read.reference_ready) begin
        fail("solver ready differs between the histograms");
      end

      // one cycle in every 16 belongs to the host while solving
      ready_low = !read.target_ready;
      if (ctrl.solving && !ctrl.accumulating && !kill) begin
        ready_history = {ready_history[HOST_PERIOD-2:0], ready_low};
        solving_run++;
        if (solving_run >= HOST_PERIOD && $countones(ready_history) != 1) begin
          fail($sformatf("solver ready low %0d times in 16 cycles", $countones(ready_history)));
        end
      end else begin
        solving_run = 0;
      end

      // clear
      if (ctrl.clear) begin
        model_zero();
        model_busy = WORDS;
      end else if (model_busy != 0) begin
        model_busy--;
        if (model_busy == 0) begin
          model_init = 1'b0;
        end
      end
    end
  end

  // drivers change their inputs just after the clock edge, away from the sequence steps
  int unsigned tap_step;

  always @(posedge clk) begin
    // drawn codes wrap to the code width
    /* verilator lint_off UNUSEDSIGNAL */
    int unsigned target_code;
    int unsigned reference_code;
    /* verilator lint_on UNUSEDSIGNAL */

    tap.valid <= traffic_on && below(draw_tap(), valid_percent);
    tap.in_record <= below(draw_tap(), in_record_percent);
    tap.target_overrange <= below(draw_tap(), overrange_percent);
    ctrl.gate <= below(draw_tap(), gate_percent);
    case (pattern)
      PATTERN_SAME: begin
        target_code = base_code;
        reference_code = base_code ^ 1;
      end
      PATTERN_ALTERNATE: begin
        target_code = base_code + tap_step % 2;
        reference_code = base_code + 2 * (tap_step % 2);
      end
      PATTERN_SHARED_WORD: begin
        target_code = base_code + draw_tap() % 2;
        reference_code = below(draw_tap(), 50) ? target_code : target_code ^ 1;
      end
      PATTERN_NEAR: begin
        target_code = base_code + draw_tap() % 4;
        reference_code = base_code + draw_tap() % 6;
      end
      PATTERN_FEW: begin
        target_code = base_code + 2 * (draw_tap() % 3);
        reference_code = base_code + draw_tap() % 3;
      end
      default: begin
        target_code = draw_tap();
        reference_code = draw_tap();
      end
    endcase
    tap.target_code <= CODE_W'(target_code);
    tap.reference_code <= CODE_W'(reference_code);
    tap_step++;
  end

  // host driver: request held until done, dropped the cycle after
  initial begin
    host.request = 1'b0;
    host.select_reference = 1'b0;
    host.bin = '0;
    forever begin
      @(posedge clk);
      if (host_on && rst_n) begin
        repeat (draw_host() % (host_gap + 1)) @(posedge clk);
        if (host_on && rst_n) begin
          host.select_reference <= below(draw_host(), 50);
          host.bin <= below(
              draw_host(), 70
          ) ? CODE_W'(base_code + draw_host() % 6) : CODE_W'(draw_host());
          host.request <= 1'b1;
          do @(posedge clk); while (host.done !== 1'b1 && rst_n);
          host.request <= 1'b0;
        end
      end
    end
  end

  // solver driver, reading words in order
  int unsigned target_next;
  int unsigned reference_next;

  always @(posedge clk) begin
    if (read.target_valid && read.target_ready) begin
      target_next++;
    end
    if (read.reference_valid && read.reference_ready) begin
      reference_next++;
    end
    if (solver_on && target_next < WORDS && below(draw_solver(), solver_percent)) begin
      read.target_valid <= 1'b1;
      read.target_addr  <= ADDR_W'(target_next);
    end else begin
      read.target_valid <= 1'b0;
      read.target_addr  <= ADDR_W'(draw_solver());
    end
    if (solver_on && reference_next < WORDS && below(draw_solver(), solver_percent)) begin
      read.reference_valid <= 1'b1;
      read.reference_addr  <= ADDR_W'(reference_next);
    end else begin
      read.reference_valid <= 1'b0;
      read.reference_addr  <= ADDR_W'(draw_solver());
    end
  end

  // sequence steps
  task automatic cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic host_quiet();
    host_on = 1'b0;
    while (host.request || model_host != MODEL_HOST_IDLE) @(negedge clk);
  endtask

  // cycles until the init sweep or the clear ends, one a word
  task automatic check_busy_length(input bit sweep, input string name);
    int unsigned length;
    length = 0;
    while (sweep ? ctrl.init_busy : ctrl.clear_busy) begin
      length++;
      @(negedge clk);
    end
    if (length != WORDS) begin
      fail($sformatf("%s took %0d cycles", name, length));
    end
  endtask

  task automatic apply_reset(input int unsigned low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(low_cycles);
    rst_n = 1'b1;
    check_busy_length(1'b1, "init sweep");
  endtask

  task automatic clear();
    @(negedge clk);
    ctrl.clear = 1'b1;
    @(negedge clk);
    ctrl.clear = 1'b0;
    check_busy_length(1'b0, "clear");
  endtask

  // runs one record of 2^record_log2 eligible words with the traffic settings in force
  // the record length is given as int and cut to the field width
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic record(input int unsigned record_log2, input bit with_host);
    /* verilator lint_on UNUSEDSIGNAL */
    ctrl.record_log2 = ost_pkg::LOG2_W'(record_log2);
    ctrl.record_open = 1'b1;
    ctrl.accumulating = 1'b1;
    traffic_on = 1'b1;
    host_on = with_host;
    while (!ctrl.record_done) @(negedge clk);
    host_quiet();
    ctrl.record_open = 1'b0;
    ctrl.accumulating = 1'b0;
    traffic_on = 1'b0;
    cycles(GUARD_CYCLES + 8);
  endtask

  task automatic check_counts();
    if (ctrl.accepted !== model_accepted[ost_pkg::COUNT_W-1:0] ||
        ctrl.overrange !== model_overrange[ost_pkg::COUNT_W-1:0]) begin
      fail($sformatf(
           "accepted %0d overrange %0d, model %0d and %0d",
           ctrl.accepted,
           ctrl.overrange,
           model_accepted,
           model_overrange
           ));
    end
  endtask

  // reads both histograms through the solver port, checks every bin and the sums
  task automatic sweep(input bit solving, input bit with_host, input int unsigned percent);
    target_sum = 0;
    reference_sum = 0;
    target_words = 0;
    reference_words = 0;
    target_next = 0;
    reference_next = 0;
    solver_percent = percent;
    ctrl.solving = solving;
    host_on = with_host;
    solver_on = 1'b1;
    while (target_words < WORDS || reference_words < WORDS) @(negedge clk);
    solver_on = 1'b0;
    host_quiet();
    ctrl.solving = 1'b0;
    check_counts();
    if (target_sum != longint'(ctrl.accepted) || reference_sum != longint'(ctrl.accepted)) begin
      fail($sformatf(
           "sums %0d and %0d against %0d accepted", target_sum, reference_sum, ctrl.accepted));
    end
  endtask

  initial begin

    finished = 1'b0;
    errors = 0;
    rst_n = 1'b0;
    traffic_on = 1'b0;
    pattern = PATTERN_SAME;
    valid_percent = 100;
    in_record_percent = 100;
    gate_percent = 100;
    overrange_percent = 10;
    base_code = 0;
    host_on = 1'b0;
    host_gap = 8;
    solver_on = 1'b0;
    solver_percent = 100;
    ctrl.clear = 1'b0;
    ctrl.record_open = 1'b0;
    ctrl.record_log2 = '0;
    ctrl.gate = 1'b1;
    ctrl.accumulating = 1'b0;
    ctrl.solving = 1'b0;
    ctrl.cal_reset = 1'b0;

    // reset sweep, read back as zero
    apply_reset(4);
    sweep(1'b0, 1'b0, 100);

    // same code on every clock
    clear();
    base_code = CODES / 2 + 6;
    record(10, 1'b0);
    sweep(1'b1, 1'b0, 100);

    // alternating bins of one word, reference alternating words
    clear();
    pattern   = PATTERN_ALTERNATE;
    base_code = 10;
    record(10, 1'b0);
    sweep(1'b1, 1'b0, 100);

    // target and reference on the same word pair
    clear();
    pattern   = PATTERN_SHARED_WORD;
    base_code = CODES - 2;
    record(11, 1'b0);
    sweep(1'b1, 1'b0, 100);

    // host reads during the accumulation, and during the solve with the solver running
    clear();
    pattern   = PATTERN_NEAR;
    base_code = 40;
    host_gap  = 4;
    record(12, 1'b1);
    sweep(1'b1, 1'b1, 100);
    sweep(1'b1, 1'b1, 60);
    sweep(1'b0, 1'b1, 80);

    // random traffic with gaps, gated words and in_record dropping
    for (int round = 0; round < 4; round++) begin
      clear();
      pattern = round % 2 == 0 ? PATTERN_RANDOM : PATTERN_FEW;
      base_code = 2 * (draw_sequence() % (WORDS - 4));
      valid_percent = 50 + draw_sequence() % 51;
      in_record_percent = 80 + draw_sequence() % 21;
      gate_percent = 70 + draw_sequence() % 31;
      host_gap = 2 + draw_sequence() % 30;
      record(8 + draw_sequence() % 5, 1'b1);
      sweep(draw_sequence() % 2 == 1, 1'b1, 50 + draw_sequence() % 51);
    end
    valid_percent = 100;
    in_record_percent = 100;
    gate_percent = 100;

    // a record that continues without a clear, then a calibration reset in mid-record
    pattern = PATTERN_NEAR;
    record(13, 1'b1);
    ctrl.record_log2 = 14;
    ctrl.record_open = 1'b1;
    ctrl.accumulating = 1'b1;
    traffic_on = 1'b1;
    cycles(300);
    ctrl.cal_reset = 1'b1;
    cycles(1);
    ctrl.cal_reset = 1'b0;
    cycles(1);
    ctrl.record_open = 1'b0;
    ctrl.accumulating = 1'b0;
    traffic_on = 1'b0;
    cycles(GUARD_CYCLES + 8);
    sweep(1'b1, 1'b0, 100);

    // host read waiting on a clear returns the cleared bin
    pattern   = PATTERN_SAME;
    base_code = 4;
    clear();
    record(9, 1'b0);
    @(negedge clk);
    ctrl.clear = 1'b1;
    host.select_reference = 1'b0;
    host.bin = CODE_W'(base_code);
    host.request = 1'b1;
    @(negedge clk);
    ctrl.clear = 1'b0;
    while (host.done !== 1'b1) @(negedge clk);
    @(negedge clk);
    host.request = 1'b0;
    cycles(2);
    sweep(1'b0, 1'b0, 100);

    // a clear in the middle of traffic
    pattern = PATTERN_NEAR;
    ctrl.record_log2 = 16;
    ctrl.record_open = 1'b1;
    ctrl.accumulating = 1'b1;
    traffic_on = 1'b1;
    host_gap = 0;
    host_on = 1'b1;
    for (int round = 0; round < 6; round++) begin
      cycles(200 + draw_sequence() % 8);
      ctrl.clear = 1'b1;
      cycles(1);
      ctrl.clear = 1'b0;
      while (ctrl.clear_busy) @(negedge clk);
    end
    cycles(100);
    host_gap = 8;
    record(16, 1'b1);
    sweep(1'b1, 1'b0, 100);

    // saturation of narrow bins at a long record
    if (BIN_W < 32) begin
      clear();
      pattern   = PATTERN_FEW;
      base_code = 2;
      record(BIN_W + 4, 1'b1);
      if (model_refused == 0) begin
        fail("the saturation record refused no word");
      end
      sweep(1'b1, 1'b1, 100);
      pattern = PATTERN_SAME;
      record(BIN_W + 5, 1'b0);
      sweep(1'b0, 1'b0, 100);
    end

    // reset in mid-traffic, then a fresh record
    pattern = PATTERN_NEAR;
    ctrl.record_log2 = 14;
    ctrl.record_open = 1'b1;
    ctrl.accumulating = 1'b1;
    traffic_on = 1'b1;
    host_on = 1'b1;
    cycles(500);
    ctrl.record_open  = 1'b0;
    ctrl.accumulating = 1'b0;
    apply_reset(3);
    host_quiet();
    traffic_on = 1'b0;
    cycles(GUARD_CYCLES + 4);
    record(12, 1'b1);
    sweep(1'b1, 1'b1, 100);

    $display("%s: %0d host reads, %0d words refused, %0d errors", NAME, host_reads, model_refused,
             errors);
    failures = errors;
    finished = 1'b1;
  end

endmodule
