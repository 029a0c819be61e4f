module ost_solve_tb;
  import ost_pkg::*;

  localparam int unsigned CODES = 4096;
  localparam int unsigned WORDS = CODES / 2;
  localparam int unsigned HIST_LATENCY = 3;
  localparam int unsigned TABLE_LATENCY = 2;
  localparam int unsigned BUDGET = 16384;

  import "DPI-C" function void model_clear();
  import "DPI-C" function void model_set_bin(
    int which,
    int k,
    longint value
  );
  import "DPI-C" function longint model_get_bin(
    int which,
    int k
  );
  import "DPI-C" function void model_set_old(
    int k,
    int entry
  );
  import "DPI-C" function int model_get_old(int k);
  import "DPI-C" function int model_get_curve(int j);
  import "DPI-C" function longint model_overrange();
  import "DPI-C" function longint model_accepted();
  import "DPI-C" function int model_stats(
    longint accepted,
    longint overrange,
    int lim_clip,
    int lim_min_span,
    int lim_dist,
    longint lim_min_bin,
    int lim_tail
  );
  import "DPI-C" function longint model_distance();
  import "DPI-C" function int model_span_low();
  import "DPI-C" function int model_span_high();
  import "DPI-C" function int model_build(
    int lim_inl,
    int lim_clamp,
    int curve_valid
  );
  import "DPI-C" function int model_word(int m);
  import "DPI-C" function int model_merged(int k);
  import "DPI-C" function int model_match_bin(int k);
  import "DPI-C" function int model_match_fraction(int k);
  import "DPI-C" function void plant_histograms(
    int  kind,
    int  seed,
    int  record_log2,
    real low,
    real high
  );
  import "DPI-C" function void plant_old_table(
    int kind,
    int seed,
    int drop,
    int at
  );
  import "DPI-C" function void plant_curve(int seed);
  import "DPI-C" function void model_set_curve(
    int j,
    int value
  );
  import "DPI-C" function int model_stats_absolute(
    longint accepted,
    longint overrange,
    int lim_clip,
    int lim_min_span,
    int lim_dist,
    longint lim_min_bin,
    int lim_tail,
    int lim_end
  );
  import "DPI-C" function longint model_first_unit();
  import "DPI-C" function longint model_endpoint_span();
  import "DPI-C" function longint model_gain();
  import "DPI-C" function longint model_unit_level(longint q);
  import "DPI-C" function longint model_phase_quotient(
    longint cumulative,
    longint n
  );
  import "DPI-C" function int model_build_absolute(
    int lim_inl,
    int lim_clamp
  );
  import "DPI-C" function void model_curve_absolute();
  import "DPI-C" function longint model_level(int k);
  import "DPI-C" function longint model_raw_entry(int k);
  import "DPI-C" function int model_curve_point(int j);
  import "DPI-C" function void plant_sine(
    int  seed,
    int  record_log2,
    real amplitude,
    real target_offset,
    real target_gain
  );

  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  logic [CODE_W:0] limit_min_span;
  int unsigned cycle = 0;
  int errors;
  int checks;

  always #1 clk = !clk;

  ost_solve_ctrl_if solve_ctrl ();
  ost_hist_read_if hist_read ();
  ost_match_if match ();
  ost_build_ctrl_if build_ctrl ();
  ost_table_build_if table_build ();

  ost_solve u_solve (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .limit_min_span(limit_min_span),
      .ctrl          (solve_ctrl),
      .read          (hist_read),
      .match         (match)
  );

  ost_build u_build (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .ctrl      (build_ctrl),
      .match     (match),
      .table_port(table_build)
  );

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // histogram memories with the host's slot, one in 16
  logic [BIN_W-1:0] target_bins[CODES];
  logic [BIN_W-1:0] reference_bins[CODES];
  int hist_stall_percent;
  logic host_slot;
  logic [HIST_LATENCY-1:0] target_pipe_valid;
  logic [HIST_LATENCY-1:0][CODE_W-2:0] target_pipe_addr;
  logic [HIST_LATENCY-1:0] reference_pipe_valid;
  logic [HIST_LATENCY-1:0][CODE_W-2:0] reference_pipe_addr;
  logic target_stall;
  logic reference_stall;

  assign host_slot = cycle % SOLVE_HOST_PERIOD == SOLVE_HOST_PERIOD - 1;
  assign hist_read.target_ready = !host_slot && !target_stall;
  assign hist_read.reference_ready = !host_slot && !reference_stall;

  always_ff @(posedge clk) begin
    target_stall <= $urandom_range(99) < hist_stall_percent;
    reference_stall <= $urandom_range(99) < hist_stall_percent;
    target_pipe_valid <= {
      target_pipe_valid[HIST_LATENCY-2:0], hist_read.target_valid && hist_read.target_ready
    };
    target_pipe_addr <= {target_pipe_addr[HIST_LATENCY-2:0], hist_read.target_addr};
    reference_pipe_valid <= {
      reference_pipe_valid[HIST_LATENCY-2:0], hist_read.reference_valid && hist_read.reference_ready
    };
    reference_pipe_addr <= {reference_pipe_addr[HIST_LATENCY-2:0], hist_read.reference_addr};
  end

  assign hist_read.target_data_valid = target_pipe_valid[HIST_LATENCY-1];
  assign hist_read.target_data = {
    target_bins[{target_pipe_addr[HIST_LATENCY-1], 1'b1}],
    target_bins[{target_pipe_addr[HIST_LATENCY-1], 1'b0}]
  };
  assign hist_read.reference_data_valid = reference_pipe_valid[HIST_LATENCY-1];
  assign hist_read.reference_data = {
    reference_bins[{reference_pipe_addr[HIST_LATENCY-1], 1'b1}],
    reference_bins[{reference_pipe_addr[HIST_LATENCY-1], 1'b0}]
  };

  // the divider alone, against integer division in the testbench
  localparam int unsigned DIVISOR_W = 32;

  logic divider_in_valid;
  logic [DIVISOR_W:0] divider_dividend;
  logic [DIVISOR_W-1:0] divider_divisor;
  logic divider_out_valid;
  logic [FRACTION_W-1:0] divider_fraction;
  logic divider_out_tag;
  logic [FRACTION_W-1:0] divider_expected[$];
  longint unsigned divider_operands[$];
  int divider_results;

  ost_divider #(
      .DIVISOR_W (DIVISOR_W),
      .FRACTION_W(FRACTION_W),
      .TAG_W     (1)
  ) u_divider (
      .clk      (clk),
      .rst_n    (rst_n),
      .abort    (1'b0),
      .in_valid (divider_in_valid),
      .dividend (divider_dividend),
      .divisor  (divider_divisor),
      .in_tag   (1'b0),
      .out_valid(divider_out_valid),
      .fraction (divider_fraction),
      .out_tag  (divider_out_tag)
  );

  always @(posedge clk) begin
    if (divider_out_valid) begin
      divider_results++;
      if (divider_expected.size() == 0) begin
        $error("divider result %0d with nothing expected", divider_fraction);
        errors++;
      end else if (divider_fraction != divider_expected[0]) begin
        $error("divider %0d / %0d gives %0d, expected %0d", divider_operands[0],
               divider_operands[1], divider_fraction, divider_expected[0]);
        errors++;
      end
      if (divider_expected.size() != 0) begin
        void'(divider_expected.pop_front());
        void'(divider_operands.pop_front());
        void'(divider_operands.pop_front());
      end
    end
  end

  task automatic divide(input longint unsigned numerator, input longint unsigned denominator);
    if (numerator >= 2 * denominator) begin
      $error("divider operands %0d / %0d out of range", numerator, denominator);
      errors++;
    end
    divider_in_valid <= 1'b1;
    divider_dividend <= (DIVISOR_W + 1)'(numerator);
    divider_divisor  <= DIVISOR_W'(denominator);
    divider_expected.push_back(FRACTION_W'((numerator << 19) / denominator));
    divider_operands.push_back(numerator);
    divider_operands.push_back(denominator);
    @(posedge clk);
  endtask

  // corners, then random divisors of every magnitude with numerators below twice the divisor
  // The valid is dropped only after the last operand, because Verilator loses a drop and a raise
  // of one signal in the same time step.
  task automatic divider_sweep(input int count);
    longint unsigned numerator;
    longint unsigned denominator;
    longint unsigned widest;
    int timeout;
    widest = 64'hFFFF_FFFF;
    divider_results = 0;
    divide(0, 1);
    divide(1, 1);
    divide(0, widest);
    divide(1, widest);
    divide(2 * widest - 1, widest);
    divide(2 * widest - 2, widest);
    divide(widest, widest);
    divide(widest - 1, widest);
    divide(64'd1 << 32, (64'd1 << 31) + 1);
    divide((64'd1 << 32) - 1, 64'd1 << 31);
    divide(64'd3, 64'd2);
    for (int i = 0; i < count; i++) begin
      denominator = longint'($urandom()) >> $urandom_range(31);
      if (denominator == 0) begin
        denominator = 1;
      end
      numerator = {$urandom(), $urandom()} % (2 * denominator);
      divide(numerator, denominator);
    end
    divider_in_valid <= 1'b0;
    timeout = 0;
    while (divider_expected.size() != 0 && timeout < 64) begin
      @(posedge clk);
      timeout++;
    end
    check("divider results", longint'(divider_results), longint'(count + 11));
  endtask

  // host copy of the tables: writes first, in-order reads
  logic [31:0] old_words[WORDS];
  logic [31:0] written_words[WORDS];
  int write_count;
  int table_stall_percent;
  logic table_stall;
  logic write_stall;
  logic [TABLE_LATENCY-1:0] read_pipe_valid;
  logic [TABLE_LATENCY-1:0][CODE_W-2:0] read_pipe_addr;
  logic last_cycle_write;
  logic [4:0] expected_table;

  assign table_build.write_ready = !write_stall;
  assign table_build.read_ready = !(table_build.write_valid && table_build.write_ready) && !table_stall;
  assign table_build.read_data_valid = read_pipe_valid[TABLE_LATENCY-1];
  assign table_build.read_data = old_words[read_pipe_addr[TABLE_LATENCY-1]];

  always @(posedge clk) begin
    table_stall <= $urandom_range(99) < table_stall_percent;
    write_stall <= $urandom_range(99) < table_stall_percent;
    read_pipe_valid <= {
      read_pipe_valid[TABLE_LATENCY-2:0], table_build.read_valid && table_build.read_ready
    };
    read_pipe_addr <= {read_pipe_addr[TABLE_LATENCY-2:0], table_build.read_addr};
    last_cycle_write <= table_build.write_valid && table_build.write_ready;
    if (table_build.read_valid && table_build.read_ready
        && table_build.read_table != expected_table) begin
      $error("read of table %0d, expected %0d", table_build.read_table, expected_table);
      errors++;
    end
    if (table_build.write_valid && table_build.write_ready) begin
      if (last_cycle_write) begin
        $error("writes in consecutive cycles");
        errors++;
      end
      if (int'(table_build.write_addr) != write_count) begin
        $error("write to word %0d, expected %0d", table_build.write_addr, write_count);
        errors++;
      end
      written_words[table_build.write_addr] = table_build.write_data;
      write_count = write_count + 1;
    end
  end

  // match stream against the model
  int   match_count;
  logic match_check;

  always @(posedge clk) begin
    if (match.valid && match.ready) begin
      match_count = match_count + 1;
      if (match_check) begin
        if (int'(match.reference_bin) != model_match_bin(
                int'(match.code)
            ) || int'(match.fraction) != model_match_fraction(
                int'(match.code)
            )) begin
          $error("match k=%0d got j=%0d f=%0d, model j=%0d f=%0d", match.code, match.reference_bin,
                 match.fraction, model_match_bin(int'(match.code)), model_match_fraction(
                 int'(match.code)));
          errors++;
        end
      end
    end
  end

  task automatic check(input string what, input longint got, input longint expected);
    checks++;
    if (got != expected) begin
      $error("%s: got %0d, expected %0d", what, got, expected);
      errors++;
    end
  endtask

  task automatic idle_controls();
    solve_ctrl.stats_start <= 1'b0;
    solve_ctrl.match_start <= 1'b0;
    solve_ctrl.curve_start <= 1'b0;
    solve_ctrl.cal_reset <= 1'b0;
    build_ctrl.start <= 1'b0;
    build_ctrl.curve_start <= 1'b0;
    build_ctrl.cal_reset <= 1'b0;
    build_ctrl.curve_clear <= 1'b0;
  endtask

  task automatic load_memories();
    for (int k = 0; k < CODES; k++) begin
      target_bins[k] = BIN_W'(model_get_bin(0, k));
      reference_bins[k] = BIN_W'(model_get_bin(1, k));
    end
    for (int m = 0; m < WORDS; m++) begin
      old_words[m] = {16'(model_get_old(2 * m + 1)), 16'(model_get_old(2 * m))};
      written_words[m] = 'x;
    end
  endtask

  task automatic set_limits(input int clip, input int min_span, input int distance,
                            input longint min_bin, input int inl, input int clamp);
    cfg.limit_clip = LIMIT_W'(clip);
    limit_min_span = (CODE_W + 1)'(min_span);
    cfg.limit_dist = LIMIT_W'(distance);
    cfg.limit_min_bin = BIN_W'(min_bin);
    cfg.limit_inl = ENTRY_W'(inl);
    cfg.limit_clamp = ENTRY_W'(clamp);
  endtask

  task automatic default_limits();
    set_limits(16'h0010, 256, 16'h0800, 1, 16'h0080, 16'h0004);
  endtask

  // one calibration through both units, checked against the model
  task automatic run_case(input string name, input longint accepted, input longint overrange,
                          input int expect_stats, input int expect_build, input int curve_valid);
    int model_result;
    int model_build_result;
    int start_cycle;
    int elapsed;
    int timeout;
    int table_index;

    load_memories();
    model_result = model_stats(
        accepted,
        overrange,
        int'(cfg.limit_clip),
        int'(limit_min_span),
        int'(cfg.limit_dist),
        longint'(cfg.limit_min_bin),
        int'(cfg.limit_tail)
    );
    if (expect_stats >= 0 && model_result != expect_stats) begin
      $error("%s: scenario gives %0d in the model, meant %0d", name, model_result, expect_stats);
      errors++;
    end
    model_build_result = -1;
    if (model_result == 0) begin
      model_build_result = model_build(int'(cfg.limit_inl), int'(cfg.limit_clamp), curve_valid);
      if (expect_build >= 0 && model_build_result != expect_build) begin
        $error("%s: scenario builds %0d in the model, meant %0d", name, model_build_result,
               expect_build);
        errors++;
      end
    end

    table_index = $urandom_range(16);
    expected_table = 5'(table_index);
    @(posedge clk);
    start_cycle = int'(cycle);
    solve_ctrl.accepted <= COUNT_W'(accepted);
    solve_ctrl.overrange <= COUNT_W'(overrange);
    solve_ctrl.stats_start <= 1'b1;
    @(posedge clk);
    solve_ctrl.stats_start <= 1'b0;
    timeout = 0;
    while (!solve_ctrl.stats_done && timeout < BUDGET) begin
      @(posedge clk);
      timeout++;
    end
    check({name, " stats done"}, longint'(solve_ctrl.stats_done), 1);
    check({name, " stats result"}, longint'(solve_ctrl.stats_result), longint'(model_result));
    if (model_result == 0) begin
      check({name, " span low"}, longint'(solve_ctrl.span_low), longint'(model_span_low()));
      check({name, " span high"}, longint'(solve_ctrl.span_high), longint'(model_span_high()));
    end
    if (model_result != 0 || solve_ctrl.stats_result != RESULT_OK) begin
      $display("%-28s stats %0d (model %0d) after %0d cycles", name, solve_ctrl.stats_result,
               model_result, int'(cycle) - start_cycle);
      return;
    end

    // the claim takes one cycle in the scheduler
    @(posedge clk);
    write_count = 0;
    match_count = 0;
    solve_ctrl.match_start <= 1'b1;
    build_ctrl.start <= 1'b1;
    build_ctrl.current_table <= 5'(table_index);
    build_ctrl.span_low <= solve_ctrl.span_low;
    build_ctrl.span_high <= solve_ctrl.span_high;
    @(posedge clk);
    solve_ctrl.match_start <= 1'b0;
    build_ctrl.start <= 1'b0;
    timeout = 0;
    while (!build_ctrl.done && timeout < 2 * BUDGET) begin
      @(posedge clk);
      timeout++;
    end
    elapsed = int'(cycle) - start_cycle;
    check({name, " build done"}, longint'(build_ctrl.done), 1);
    check({name, " build result"}, longint'(build_ctrl.result), longint'(model_build_result));
    check({name, " words written"}, longint'(write_count), longint'(WORDS));
    check({name, " matches"}, longint'(match_count),
          longint'(model_span_high() - model_span_low() + 1));
    for (int m = 0; m < WORDS; m++) begin
      if (written_words[m] !== 32'(model_word(m))) begin
        if (errors < 20) begin
          $error("%s: word %0d got %08h expected %08h", name, m, written_words[m], 32'(model_word(m
                 )));
        end
        errors++;
      end
    end
    checks++;
    if (elapsed > int'(BUDGET) && hist_stall_percent <= 30 && table_stall_percent <= 30) begin
      $error("%s: %0d cycles from stats start to build done, over %0d", name, elapsed, BUDGET);
      errors++;
    end
    $display("%-28s stats %0d build %0d (model %0d) span %0d..%0d, %0d cycles", name,
             solve_ctrl.stats_result, build_ctrl.result, model_build_result, solve_ctrl.span_low,
             solve_ctrl.span_high, elapsed);
    repeat (8) @(posedge clk);
    check({name, " solve idle"}, longint'(solve_ctrl.busy), 0);
    check({name, " build idle"}, longint'(build_ctrl.busy), 0);
  endtask

  // entries at both seams step exactly as the current table does
  task automatic check_seams(input string name);
    int low;
    int high;
    int entry[CODES];
    for (int m = 0; m < WORDS; m++) begin
      entry[2*m]   = int'(written_words[m][15:0]);
      entry[2*m+1] = int'(written_words[m][31:16]);
    end
    low  = int'(solve_ctrl.span_low);
    high = int'(solve_ctrl.span_high);
    check({name, " low seam step"}, entry[low] - entry[low-1], model_get_old(low) - model_get_old(
          low - 1));
    check({name, " high seam step"}, entry[high+1] - entry[high], model_get_old(high + 1
          ) - model_get_old(high));
  endtask

  // dips planted in the current table, outside the span
  int dip_code  [$];
  int dip_depth [$];
  int dip_length[$];

  task automatic plant_dip(input int code, input int depth, input int length);
    int previous;
    previous = model_get_old(code - 1);
    for (int i = 0; i < length; i++) begin
      model_set_old(code + i, previous - depth + i);
    end
    dip_code.push_back(code);
    dip_depth.push_back(depth);
    dip_length.push_back(length);
  endtask

  // a dip within the clamp holds the entry before it, a deeper one is written as it stands
  task automatic check_dips(input string name, input int clamp);
    int entry[CODES];
    int code;
    int depth;
    int held;
    int expected;
    for (int m = 0; m < WORDS; m++) begin
      entry[2*m]   = int'(written_words[m][15:0]);
      entry[2*m+1] = int'(written_words[m][31:16]);
    end
    foreach (dip_code[d]) begin
      for (int i = 0; i < dip_length[d]; i++) begin
        code  = dip_code[d] + i;
        depth = dip_depth[d] - i;
        held  = entry[dip_code[d]-1];
        if (model_merged(dip_code[d] - 1) - model_merged(code) != depth) begin
          $error("%s: dip at %0d is %0d deep after the shift, meant %0d", name, code, model_merged(
                 dip_code[d] - 1) - model_merged(code), depth);
          errors++;
        end
        expected = depth <= clamp ? held : held - depth;
        check($sformatf("%s dip at %0d", name, code), longint'(entry[code]), longint'(expected));
      end
    end
    dip_code.delete();
    dip_depth.delete();
    dip_length.delete();
  endtask

  task automatic flat_histograms(input longint per_bin, input int first, input int last,
                                 input int which);
    for (int k = 0; k < CODES; k++) begin
      model_set_bin(which, k, (k >= first && k <= last) ? per_bin : 0);
    end
  endtask

  initial begin
    longint n;
    int seed;
    int tail_low;
    int tail_high;
    int dip_clamp;
    errors = 0;
    checks = 0;
    hist_stall_percent = 0;
    table_stall_percent = 0;
    match_check = 1'b1;
    divider_in_valid = 1'b0;
    cfg = '0;
    default_limits();
    idle_controls();
    solve_ctrl.mode <= MODE_RELATIVE;
    build_ctrl.mode <= MODE_RELATIVE;
    solve_ctrl.accepted <= '0;
    solve_ctrl.overrange <= '0;
    build_ctrl.current_table <= '0;
    build_ctrl.span_low <= '0;
    build_ctrl.span_high <= '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // +absolute_only runs the absolute-mode cases alone
    if ($test$plusargs("absolute_only")) begin
      absolute_cases();
      $display("solve unit: %0d checks, %0d errors", checks, errors);
      if (errors != 0) begin
        $error("solve unit test failed");
      end
      $finish;
    end

    divider_sweep(4000);

    // bows and steps under broadband input, full range
    for (int i = 0; i < 4; i++) begin
      seed = 100 + i;
      model_clear();
      plant_histograms(0, seed, 20, -8.0, 4103.0);
      plant_old_table(i % 2, seed, 0, 0);
      set_limits(16'hFFFF, 256, 16'h0800, 1, 16'hFFFF, 16'h0040);
      cfg.limit_tail = i % 2 == 0 ? 16'h0000 : 16'h0040;
      hist_stall_percent = 10 * i;
      table_stall_percent = 10 * i;
      run_case($sformatf("bow seed %0d", seed), model_accepted(), model_overrange(), 0, -1, 0);
    end

    // heavy backpressure on both ports, outside the budget
    hist_stall_percent  = 60;
    table_stall_percent = 85;
    run_case("heavy backpressure", model_accepted(), model_overrange(), 0, -1, 0);
    hist_stall_percent  = 0;
    table_stall_percent = 0;

    // a span that leaves out both ends
    for (int i = 0; i < 2; i++) begin
      seed = 200 + i;
      model_clear();
      plant_histograms(1, seed, 20, 300.0, 3700.0);
      plant_old_table(1, seed, 0, 0);
      set_limits(16'h0010, 256, 16'hFFFF, 1, 16'hFFFF, 16'h0040);
      run_case($sformatf("partial span seed %0d", seed), model_accepted(), model_overrange(), 0, 0,
               0);
      check_seams("partial span");
    end

    // one sub-ADC 2 LSB off the others
    seed = 300;
    model_clear();
    plant_histograms(2, seed, 20, 150.0, 3900.0);
    plant_old_table(0, seed, 0, 0);
    default_limits();
    run_case("lane 2 LSB off", model_accepted(), model_overrange(), 0, 0, 0);
    check_seams("lane 2 LSB off");

    // the same code on every clock
    model_clear();
    flat_histograms(64'd1 << 20, 1234, 1234, 0);
    flat_histograms(64'd1 << 20, 1234, 1234, 1);
    default_limits();
    run_case("same code", 64'd1 << 20, 0, int'(RESULT_AMPLITUDE_LOW), -1, 0);

    // refusals of the statistics pass, in their order
    model_clear();
    plant_histograms(0, 400, 18, -8.0, 4103.0);
    default_limits();
    run_case("clipping", model_accepted(), model_accepted() / 1000, int'(RESULT_CLIPPING), -1, 0);
    model_clear();
    flat_histograms(64'd1 << 10, 2000, 2099, 0);
    flat_histograms(64'd1 << 10, 2000, 2099, 1);
    run_case("amplitude low", 100 * 1024, 0, int'(RESULT_AMPLITUDE_LOW), -1, 0);
    model_clear();
    flat_histograms(64'd256, 0, 2047, 0);
    flat_histograms(64'd256, 2048, 4095, 1);
    run_case("tone locked", 64'd1 << 19, 0, int'(RESULT_TONE_LOCKED), -1, 0);
    model_clear();
    plant_histograms(0, 401, 20, -8.0, 4103.0);
    n = model_get_bin(0, 1500);
    model_set_bin(0, 1500, 0);
    model_set_bin(0, 1501, model_get_bin(0, 1501) + n);
    set_limits(16'h0010, 256, 16'h0800, 1, 16'h0080, 16'h0004);
    run_case("missing code", model_accepted(), 0, int'(RESULT_MISSING_CODE), -1, 0);
    model_clear();
    plant_histograms(0, 402, 20, -8.0, 4103.0);
    set_limits(16'h0010, 256, 16'h0800, 250, 16'h0080, 16'h0004);
    run_case("low bin count", model_accepted(), 0, int'(RESULT_LOW_BIN_COUNT), -1, 0);

    // refusals of the build
    model_clear();
    plant_histograms(1, 500, 20, 300.0, 3700.0);
    plant_old_table(2, 500, 200, 100);
    set_limits(16'h0010, 256, 16'hFFFF, 1, 16'hFFFF, 16'h0004);
    run_case("non-monotonic", model_accepted(), 0, 0, int'(RESULT_NON_MONOTONIC), 0);
    model_clear();
    plant_histograms(0, 501, 20, -8.0, 4103.0);
    plant_old_table(0, 501, 0, 0);
    set_limits(16'h0010, 256, 16'hFFFF, 1, 16'h0004, 16'h0040);
    run_case("inl limit", model_accepted(), 0, 0, int'(RESULT_INL_LIMIT), 0);

    // small dips carried over outside the span, on both halves of the code range and at the last
    // code. Dips at entries from 32768 up are clamped only when the raised bound keeps its full
    // width.
    dip_clamp = 37;
    for (int i = 0; i < 3; i++) begin
      model_clear();
      if (i == 1) begin
        plant_histograms(1, 510, 20, 300.0, 3700.0);
      end else begin
        flat_histograms(64'd256, 512, 1535, 0);
        flat_histograms(64'd256, 512, 1535, 1);
      end
      plant_old_table(1, 510 + i, 0, 0);
      set_limits(32'hFFFF, 256, 32'hFFFF, 1, 32'hFFFF, dip_clamp);
      if (i == 0) begin
        plant_dip(100, 1, 1);
        plant_dip(300, dip_clamp, 1);
        plant_dip(1700, 1, 1);
        plant_dip(1900, dip_clamp, 1);
        plant_dip(2000, 20, 2);
        plant_dip(2100, 1, 1);
        plant_dip(2600, dip_clamp, 1);
        plant_dip(3000, dip_clamp - 1, 3);
        plant_dip(4095, dip_clamp, 1);
      end else if (i == 1) begin
        plant_dip(200, dip_clamp, 1);
        plant_dip(3800, dip_clamp - 1, 1);
        plant_dip(3900, dip_clamp, 2);
        plant_dip(4095, 1, 1);
      end else begin
        plant_dip(1900, dip_clamp, 1);
        plant_dip(3000, dip_clamp + 1, 1);
      end
      run_case($sformatf("carried dips %0d", i), model_accepted(), 0, 0,
               i == 2 ? int'(RESULT_NON_MONOTONIC) : int'(RESULT_OK), 0);
      check_dips($sformatf("carried dips %0d", i), dip_clamp);
    end

    // widest divider operands: L = 32, h_r(j) = 2^32 - 1
    model_clear();
    flat_histograms(64'd1 << 20, 0, 4095, 0);
    flat_histograms(0, 0, 0, 1);
    model_set_bin(1, 0, 1);
    model_set_bin(1, 2000, 64'hFFFF_FFFF);
    plant_old_table(0, 600, 0, 0);
    set_limits(16'h0000, 256, 16'hFFFF, 1, 16'hFFFF, 16'hFFFF);
    run_case("widest divider", 64'd1 << 32, 0, 0, -1, 0);
    cfg.limit_tail = 16'h0040;
    run_case("widest divider tail 64", 64'd1 << 32, 0, 0, -1, 0);
    cfg.limit_tail = 16'h0000;

    // k = 52 meets j = 51 with num = 2^33 - 3 and h_r(j) = 2^32 - 1, so f = 2^20 - 1
    model_clear();
    model_set_bin(0, 51, 64'hFFFF_FFFF);
    model_set_bin(0, 52, 1);
    model_set_bin(0, 53, 1);
    model_set_bin(1, 50, 1);
    model_set_bin(1, 51, 64'hFFFF_FFFF);
    model_set_bin(1, 52, 1);
    set_limits(16'h0000, 3, 16'hFFFF, 1, 16'hFFFF, 16'hFFFF);
    run_case("widest numerator", (64'd1 << 32) + 1, 0, 0, -1, 0);
    check("widest numerator fraction", longint'(model_match_fraction(52)), (64'd1 << 20) - 1);

    // single holes and low bins at the span's edges and on both halves of a word
    for (int i = 0; i < 8; i++) begin
      int code;
      int expect_code;
      longint value;
      int codes[8] = '{2000, 2001, 1, 4094, 0, 4095, 4093, 2};
      int expects[8] = '{7, 7, 7, 7, 0, 0, 6, 6};
      code = codes[i];
      value = i < 6 ? 100 : 0;
      expect_code = expects[i];
      model_clear();
      flat_histograms(64'd256, 0, 4095, 0);
      flat_histograms(64'd256, 0, 4095, 1);
      model_set_bin(0, code, value);
      model_set_bin(0, code == 2000 ? 2002 : 2000, 512 - value);
      set_limits(16'h0010, 256, 16'h0800, 200, 16'hFFFF, 16'h0040);
      run_case($sformatf("%s at %0d", value == 0 ? "hole" : "low bin", code), 64'd1 << 20, 0,
               expect_code, -1, 0);
    end

    // both fraction checks on either side of their limit
    for (int i = 0; i < 4; i++) begin
      longint limit_product;
      longint accepted;
      model_clear();
      plant_histograms(0, 800 + i, 20, -8.0, 4103.0);
      accepted = model_accepted();
      set_limits(16'h1234, 8191, 16'hFFFF, 1, 16'hFFFF, 16'h0040);
      if (i < 2) begin
        limit_product = (longint'(16'h1234) * accepted) >> 16;
        run_case($sformatf("clip limit %0d", i), accepted, limit_product + i,
                 i == 0 ? int'(RESULT_AMPLITUDE_LOW) : int'(RESULT_CLIPPING), -1, 0);
      end else begin
        void'(model_stats(accepted, 0, 0, 0, 0, 0, 0));
        limit_min_span = 13'd256;
        cfg.limit_dist = 16'((model_distance() << 16) / accepted) + 16'(i - 2);
        run_case($sformatf("distance limit %0d", i - 2), accepted, 0,
                 i == 2 ? int'(RESULT_TONE_LOCKED) : -1, -1, 0);
      end
    end

    // unit reference bins at L = 32, and a reference short of the target, whose codes past its
    // top meet bin 4095 with the fraction all ones
    model_clear();
    for (int k = 0; k < CODES; k++) begin
      model_set_bin(0, k, 2);
      model_set_bin(1, k, k % 2 == 0 ? 1 : 3);
    end
    plant_old_table(0, 900, 0, 0);
    set_limits(16'h0010, 256, 16'hFFFF, 1, 16'hFFFF, 16'hFFFF);
    run_case("unit reference bins", 2 * CODES, 0, 0, -1, 0);
    model_clear();
    flat_histograms(64'd256, 0, 4095, 0);
    flat_histograms(64'd200, 0, 4095, 1);
    run_case("reference short", 256 * CODES, 0, 0, -1, 0);
    model_clear();
    flat_histograms(1, 2, 4094, 0);
    model_set_bin(0, 0, 64'hFFFF_FFFF);
    model_set_bin(0, 1, 64'd1 << 31);
    model_set_bin(0, 4095, 64'd1 << 18);
    model_set_bin(1, 0, 1);
    model_set_bin(1, 4095, (64'd1 << 31) + 1);
    run_case("reference far short", model_accepted(), 0, 0, -1, 0);
    check("reference far short fraction", longint'(model_match_fraction(1)), (64'd1 << 20) - 1);

    // sparse tails under a Gaussian input, refused with t = 1 and accepted with LIM_TAIL = 64
    model_clear();
    plant_histograms(3, 1100, 22, 47.5, 4047.5);
    plant_old_table(1, 1100, 0, 0);
    set_limits(16'h0010, 256, 16'h0800, 1, 16'hFFFF, 16'h0040);
    cfg.limit_tail = 16'h0000;
    run_case("gaussian tail 0", model_accepted(), model_overrange(), int'(RESULT_MISSING_CODE), -1,
             0);
    cfg.limit_tail = 16'h0040;
    run_case("gaussian tail 64", model_accepted(), model_overrange(), 0, -1, 0);
    check_seams("gaussian tail 64");
    tail_low  = model_span_low();
    tail_high = model_span_high();

    // a code emptied at, inside and just outside either end of that span
    for (int i = 0; i < 5; i++) begin
      int code;
      int codes  [5];
      int expects[5];
      codes   = '{tail_low, tail_low - 1, tail_high, tail_high + 1, 1800};
      expects = '{6, 0, 6, 0, 6};
      code    = codes[i];
      model_clear();
      plant_histograms(3, 1100, 22, 47.5, 4047.5);
      plant_old_table(1, 1100, 0, 0);
      n = model_get_bin(0, code);
      model_set_bin(0, code, 0);
      model_set_bin(0, 2048, model_get_bin(0, 2048) + n);
      run_case($sformatf("gaussian hole at %0d", code), model_accepted(), model_overrange(),
               expects[i], -1, 0);
    end

    // spans that no code meets, or that close up
    model_clear();
    flat_histograms(64'd256, 0, 4095, 1);
    flat_histograms(64'd1 << 20, 4095, 4095, 0);
    set_limits(16'h0010, 256, 16'hFFFF, 1, 16'hFFFF, 16'h0040);
    cfg.limit_tail = 16'h0000;
    run_case("no low bound", 64'd1 << 20, 0, int'(RESULT_AMPLITUDE_LOW), -1, 0);
    flat_histograms(64'd1 << 20, 0, 0, 0);
    run_case("no high bound", 64'd1 << 20, 0, int'(RESULT_AMPLITUDE_LOW), -1, 0);
    flat_histograms(64'd256, 0, 4095, 0);
    run_case("nothing accepted", 0, 0, int'(RESULT_AMPLITUDE_LOW), -1, 0);
    cfg.limit_tail = 16'h8000;
    run_case("tail of half", 64'd1 << 20, 0, int'(RESULT_AMPLITUDE_LOW), -1, 0);
    cfg.limit_tail = 16'h7F00;
    run_case("narrow span", 64'd1 << 20, 0, 0, -1, 0);
    check("narrow span low", longint'(model_span_low()), 2032);
    check("narrow span high", longint'(model_span_high()), 2063);
    cfg.limit_tail = 16'hFFFF;
    run_case("tail of all", 64'd1 << 20, 0, int'(RESULT_AMPLITUDE_LOW), -1, 0);
    cfg.limit_tail = 16'h0000;

    // the common curve from its memories, with curves that no curve pass writes loaded into the
    // macro models and the valid flag forced
    for (int i = 0; i < 2; i++) begin
      model_clear();
      plant_histograms(i, 950 + i, 20, i == 0 ? -8.0 : 300.0, i == 0 ? 4103.0 : 3700.0);
      plant_old_table(1, 950 + i, 0, 0);
      plant_curve(950 + i);
      for (int j = 0; j < CODES; j += 2) begin
        u_build.u_entry.u_curve_even.g_macro.u_macro.mem[j/2] = 39'(CURVE_W'(model_get_curve(j)));
        u_build.u_entry.u_curve_odd.g_macro.u_macro.mem[j/2] =
            39'(CURVE_W'(model_get_curve(j + 1)));
      end
      force u_build.u_curve.curve_valid = 1'b1;
      set_limits(16'hFFFF, 256, 16'hFFFF, 1, 16'hFFFF, 16'h0040);
      run_case($sformatf("common curve %0d", i), model_accepted(), model_overrange(), 0, -1, 1);
      release u_build.u_curve.curve_valid;
      build_ctrl.curve_clear <= 1'b1;
      @(posedge clk);
      build_ctrl.curve_clear <= 1'b0;
      @(posedge clk);
    end
    check("curve valid after reset", longint'(build_ctrl.curve_valid), 0);

    // random sweep: plant, range, current table, limits and backpressure
    for (int i = 0; i < 6; i++) begin
      int  kind;
      real low;
      real high;
      seed = 1000 + i;
      kind = $urandom_range(3);
      low  = real'($urandom_range(400)) - 20.0;
      high = 4115.0 - real'($urandom_range(400));
      model_clear();
      plant_histograms(kind, seed, 18 + $urandom_range(3), low, high);
      plant_old_table($urandom_range(1), seed, 0, 0);
      set_limits(16'hFFFF, 256, 16'hFFFF, 1, 16'h0040 + $urandom_range(16'h0100), $urandom_range(
                 16'h0040));
      cfg.limit_tail = i % 3 == 0 ? 16'h0040 : LIMIT_W'($urandom_range(16'h0400));
      hist_stall_percent = $urandom_range(30);
      table_stall_percent = $urandom_range(30);
      run_case($sformatf("random %0d kind %0d", seed, kind), model_accepted(), model_overrange(),
               -1, -1, 0);
    end
    hist_stall_percent  = 0;
    table_stall_percent = 0;

    // calibration reset in the middle of each phase, then a clean run
    model_clear();
    plant_histograms(1, 700, 20, 300.0, 3700.0);
    plant_old_table(1, 700, 0, 0);
    set_limits(16'h0010, 256, 16'hFFFF, 1, 16'hFFFF, 16'h0040);
    for (int delay = 100; delay < 9000; delay += 2900) begin
      abort_case(delay);
    end
    run_case("after reset", model_accepted(), model_overrange(), 0, 0, 0);

    absolute_cases();

    $display("solve unit: %0d checks, %0d errors", checks, errors);
    if (errors != 0) begin
      $error("solve unit test failed");
    end
    $finish;
  end

  `include "ost_solve_tb_absolute.svh"

  // start a calibration and hit it with the calibration reset after 'delay' cycles
  task automatic abort_case(input int delay);
    int writes_before;
    load_memories();
    match_check = 1'b0;
    write_count = 0;
    expected_table = 5'd3;
    @(posedge clk);
    solve_ctrl.accepted <= COUNT_W'(model_accepted());
    solve_ctrl.overrange <= '0;
    solve_ctrl.stats_start <= 1'b1;
    @(posedge clk);
    solve_ctrl.stats_start <= 1'b0;
    for (int c = 0; c < delay; c++) begin
      if (solve_ctrl.stats_done) begin
        write_count = 0;
        solve_ctrl.match_start <= 1'b1;
        build_ctrl.start <= 1'b1;
        build_ctrl.current_table <= 5'd3;
        build_ctrl.span_low <= solve_ctrl.span_low;
        build_ctrl.span_high <= solve_ctrl.span_high;
      end else begin
        solve_ctrl.match_start <= 1'b0;
        build_ctrl.start <= 1'b0;
      end
      @(posedge clk);
    end
    solve_ctrl.match_start <= 1'b0;
    build_ctrl.start <= 1'b0;
    solve_ctrl.cal_reset <= 1'b1;
    build_ctrl.cal_reset <= 1'b1;
    @(posedge clk);
    solve_ctrl.cal_reset <= 1'b0;
    build_ctrl.cal_reset <= 1'b0;
    @(negedge clk);
    writes_before = write_count;
    check($sformatf("abort at %0d: write valid", delay), longint'(table_build.write_valid), 0);
    check($sformatf("abort at %0d: read valid", delay), longint'(table_build.read_valid), 0);
    check($sformatf("abort at %0d: hist read", delay),
          longint'(hist_read.target_valid || hist_read.reference_valid), 0);
    check($sformatf("abort at %0d: solve busy", delay), longint'(solve_ctrl.busy), 0);
    check($sformatf("abort at %0d: build busy", delay), longint'(build_ctrl.busy), 0);
    repeat (64) @(posedge clk);
    check($sformatf("abort at %0d: no writes after", delay), longint'(write_count),
          longint'(writes_before));
    match_check = 1'b1;
    $display("abort at cycle %-16d %0d words written before the reset", delay, writes_before);
  endtask

endmodule
