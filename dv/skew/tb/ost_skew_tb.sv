// verilator lint_off UNUSEDSIGNAL
module ost_skew_tb #(
    parameter int unsigned SLOTS = ost_skew_pkg::SLOTS,
    parameter int unsigned HALF_TAPS = ost_skew_pkg::HALF_TAPS,
    parameter int unsigned TUSER_W = ost_skew_pkg::TUSER_W
);
  import ost_skew_pkg::*;
  import ost_skew_tb_pkg::*;

  localparam int unsigned DATA_W = SAMPLE_W * SLOTS;
  localparam int unsigned OUT_USER_W = TUSER_W + 1 + GEN_W;
  localparam int unsigned MESSAGE_LIMIT = 30;
  localparam int unsigned READY_LIMIT = 8;

  // ports
  logic clk;
  logic rst_n;
  logic [DATA_W-1:0] s_axis_tdata;
  logic [TUSER_W-1:0] s_axis_tuser;
  logic s_axis_tvalid;
  logic acq_boundary;
  logic [DATA_W-1:0] m_axis_tdata;
  logic [OUT_USER_W-1:0] m_axis_tuser;
  logic m_axis_tvalid;
  logic [APB_ADDR_W-1:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  ost_skew_top #(
      .SLOTS    (SLOTS),
      .HALF_TAPS(HALF_TAPS),
      .TUSER_W  (TUSER_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .acq_boundary (acq_boundary),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // run state
  string test_name;
  int seed;
  int errors;
  longint cycle;
  longint words_checked;
  longint reads_checked;
  longint writes_refused;
  longint markers_seen;
  longint marker_spacing;
  longint last_marker_word;
  longint watchdog;
  bit trace_results;
  bit trace_boundary;
  longint results_seen;
  longint commits_seen;
  int irq_status_seen;
  longint used_blocks_seen;

  // stream source, driven at the falling edge
  source_e source;
  bit stream_on;
  int gap_permille;
  int gap_max;
  int gap_left;
  int boundary_permille;
  bit boundary_in_gaps_only;
  longint boundary_cycle;
  longint gap_cycle;
  bit identity_expected;
  bit valid_force_low;
  logic [SAMPLE_W-1:0] constant_sample;
  bit plant_overrange_in_user;
  bit random_user;

  // sampled at the rising edge
  bit last_ready;
  bit last_slverr;
  logic [APB_DATA_W-1:0] last_prdata;
  bit bus_aborted;

  // latency check, independent of the model
  bit taken_history[LATENCY+1];
  bit reset_history[LATENCY+1];
  logic [DATA_W-1:0] input_history[LATENCY+1];

  // output words still to capture for the spur measurement
  longint capture_left;

  // recent bus transfers and block events, shown with the first errors
  localparam int unsigned HISTORY = 12;
  string history[HISTORY];
  int history_next;

  function automatic void remember(input string line);
    history[history_next] = $sformatf("cycle %0d: %s", cycle, line);
    history_next = (history_next + 1) % HISTORY;
  endfunction

  // output word errors have a limit of their own, so that the other kinds still show
  int word_errors;

  function automatic void fail_word(input string message);
    word_errors++;
    errors++;
    if (word_errors <= MESSAGE_LIMIT) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void fail(input string message);
    errors++;
    if (errors - word_errors <= MESSAGE_LIMIT) $display("ERROR cycle %0d: %s", cycle, message);
    if (errors <= 3) begin
      for (int i = 0; i < HISTORY; i++)
      if (history[(history_next+i)%HISTORY] != "")
        $display("  before: %s", history[(history_next+i)%HISTORY]);
    end
  endfunction

  function automatic void note(input string message);
    $display("NOTE cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(input bit condition, input string message);
    if (!condition) fail(message);
  endfunction

  task automatic finish_test();
    $display("RESULT words %0d, reads %0d, refused writes %0d, markers %0d", words_checked,
             reads_checked, writes_refused, markers_seen);
    $display("RESULT commits %0d, blocks %0d, used %0d", commits_seen, results_seen,
             used_blocks_seen);
    if (errors == 0) begin
      $display("PASS test=%s seed=%0d", test_name, seed);
    end else begin
      $display("FAIL test=%s seed=%0d errors=%0d", test_name, seed, errors);
      $error("test %s failed", test_name);
    end
    $finish;
  endtask

  // every cycle: the model takes the inputs of the cycle that ends and predicts its outputs
  always @(posedge clk) begin : monitor
    int expected_valid;
    bit [255:0] expected_data;
    bit [63:0] expected_user;
    int expected_ready;
    int expected_slverr;
    int expected_read_done;
    int expected_irq;
    bit [255:0] data_in;
    bit [63:0] user_in;
    bit expected_taken;
    longint results_now;
    longint commits_now;
    int last_code;
    int generation_now;
    int irq_status_now;
    int irq_enable_now;
    logic [31:0] bus_data;
    logic [31:0] expected_read;

    data_in = '0;
    user_in = '0;
    data_in[DATA_W-1:0] = s_axis_tdata;
    user_in[TUSER_W-1:0] = s_axis_tuser;
    skew_model_step(int'(rst_n), int'(s_axis_tvalid), data_in, user_in, int'(acq_boundary),
                    int'(psel), int'(penable), int'(pwrite), int'(paddr), int'(pwdata),
                    expected_valid, expected_data, expected_user, expected_ready, expected_slverr,
                    expected_read_done, expected_irq);

    // history shown with the first errors
    results_now = skew_model_query(QUERY_RESULTS);
    if (results_now != results_seen) begin
      results_seen = results_now;
      last_code = int'(skew_model_query(QUERY_LAST_RESULT));
      if (last_code == CODE_UPDATED || last_code == CODE_NARROWBAND) used_blocks_seen++;
      remember($sformatf("model records %s", code_name(last_code)));
      if (trace_results) note($sformatf("block result %s", code_name(last_code)));
    end
    commits_now = skew_model_query(QUERY_COMMITS);
    if (commits_now != commits_seen) begin
      commits_seen   = commits_now;
      generation_now = int'(skew_model_query(QUERY_GENERATION));
      remember($sformatf("model selects, generation %0d", generation_now));
      if (trace_results) note($sformatf("commit, generation %0d", generation_now));
    end
    irq_status_now = skew_model_reg(ADDR_IRQ_STATUS);
    if (irq_status_now != irq_status_seen) begin
      irq_status_seen = irq_status_now;
      irq_enable_now  = skew_model_reg(ADDR_IRQ_ENABLE);
      remember($sformatf("model IRQ_STATUS 0x%02h, enable 0x%02h", irq_status_now, irq_enable_now));
    end
    if (expected_ready != 0) begin
      bus_data = pwrite ? pwdata : prdata;
      remember(
          $sformatf(
          "%s 0x%03h data 0x%08h pslverr %b", pwrite ? "write" : "read", paddr, bus_data, pslverr));
    end
    if (trace_boundary && acq_boundary === 1'b1)
      note($sformatf("boundary pulse, valid %b", s_axis_tvalid));

    // valid follows the input by exactly LATENCY cycles, and nothing survives a reset
    for (int i = LATENCY; i > 0; i--) begin
      taken_history[i] = taken_history[i-1];
      reset_history[i] = reset_history[i-1];
      input_history[i] = input_history[i-1];
    end
    input_history[0] = s_axis_tdata;
    taken_history[0] = rst_n === 1'b1 && s_axis_tvalid === 1'b1;
    reset_history[0] = rst_n !== 1'b1;
    expected_taken   = taken_history[LATENCY] && rst_n === 1'b1;
    for (int i = 0; i < LATENCY; i++) if (reset_history[i]) expected_taken = 1'b0;
    if (m_axis_tvalid !== expected_taken)
      fail($sformatf(
           "m_axis_tvalid %b, input valid %0d cycles earlier was %b",
           m_axis_tvalid,
           LATENCY,
           expected_taken
           ));
    if (expected_taken != (expected_valid != 0)) fail("model and latency check disagree");

    // output word, bit for bit
    if (expected_valid != 0 && m_axis_tvalid === 1'b1) begin
      if (m_axis_tdata !== expected_data[DATA_W-1:0]) begin
        for (int s = 0; s < SLOTS; s++)
        if (m_axis_tdata[s*SAMPLE_W+:SAMPLE_W] !== expected_data[s*SAMPLE_W+:SAMPLE_W])
          fail_word($sformatf(
                    "word %0d slot %0d: 0x%04h, expected 0x%04h",
                    skew_model_out_index(),
                    s,
                    m_axis_tdata[s*SAMPLE_W+:SAMPLE_W],
                    expected_data[s*SAMPLE_W+:SAMPLE_W]
                    ));
      end
      if (m_axis_tuser[TUSER_W-1:0] !== expected_user[TUSER_W-1:0])
        fail($sformatf(
             "word %0d tuser pass-through 0x%0h, expected 0x%0h",
             skew_model_out_index(),
             m_axis_tuser[TUSER_W-1:0],
             expected_user[TUSER_W-1:0]
             ));
      if (m_axis_tuser[TUSER_W] !== expected_user[TUSER_W])
        fail($sformatf(
             "word %0d marker %b, expected %b",
             skew_model_out_index(),
             m_axis_tuser[TUSER_W],
             expected_user[TUSER_W]
             ));
      if (m_axis_tuser[TUSER_W+GEN_W:TUSER_W+1] !== expected_user[TUSER_W+GEN_W:TUSER_W+1])
        fail($sformatf(
             "word %0d generation %0d, expected %0d",
             skew_model_out_index(),
             m_axis_tuser[TUSER_W+GEN_W:TUSER_W+1],
             expected_user[TUSER_W+GEN_W:TUSER_W+1]
             ));
      if (identity_expected && m_axis_tdata !== input_history[LATENCY])
        fail($sformatf("word %0d changed by the identity set", skew_model_out_index()));
      if (m_axis_tuser[TUSER_W] === 1'b1) begin
        marker_spacing   = words_checked - last_marker_word;
        last_marker_word = words_checked;
      end
      if (expected_user[TUSER_W]) markers_seen++;
      words_checked++;
      if (capture_left > 0) begin
        bit [255:0] word;
        word = '0;
        word[DATA_W-1:0] = m_axis_tdata;
        skew_spur_push(word);
        capture_left--;
      end
    end

    // bus
    if (pready !== 1'(expected_ready))
      fail($sformatf("pready %b, expected %0d (paddr 0x%03h)", pready, expected_ready, paddr));
    if (rst_n !== 1'b1 && pslverr !== 1'b0) fail("pslverr high during rst_n");
    if (expected_ready != 0 && pready === 1'b1) begin
      if (pslverr !== 1'(expected_slverr))
        fail($sformatf(
             "%s 0x%03h pslverr %b, expected %0d",
             pwrite ? "write" : "read",
             paddr,
             pslverr,
             expected_slverr
             ));
      if (pslverr === 1'b1) writes_refused++;
      if (expected_read_done != 0 && !pwrite) begin
        reads_checked++;
        if (skew_model_read_match(int'(prdata)) == 0) begin
          expected_read = skew_model_read_expected();
          fail($sformatf("read 0x%03h: 0x%08h, expected 0x%08h", paddr, prdata, expected_read));
        end
      end
    end
    last_ready  = pready === 1'b1;
    last_slverr = pslverr === 1'b1;
    last_prdata = prdata;

    if (irq !== 1'(expected_irq)) fail($sformatf("irq %b, expected %0d", irq, expected_irq));

    cycle++;
    if (watchdog > 0 && cycle > watchdog) begin
      fail("watchdog: test did not end");
      finish_test();
    end
  end

  // stream source
  always @(negedge clk) begin : source_driver
    bit [255:0] word;
    int overrange;
    bit valid;
    valid = 1'b0;
    if (stream_on && !valid_force_low && cycle != gap_cycle) begin
      if (gap_left > 0) begin
        gap_left--;
      end else if (gap_permille > 0 && skew_random(1000) < gap_permille) begin
        gap_left = skew_random(gap_max);
      end else begin
        valid = 1'b1;
      end
    end
    s_axis_tvalid = valid;
    overrange = 0;
    word = '0;
    if (valid || source != SOURCE_PLANT) begin
      case (source)
        SOURCE_PLANT: skew_plant_word(word, overrange);
        SOURCE_CONSTANT:
        for (int s = 0; s < SLOTS; s++) word[s*SAMPLE_W+:SAMPLE_W] = constant_sample;
        SOURCE_CODES:
        for (int s = 0; s < SLOTS; s++)
        word[s*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(skew_random(4096) * 16);
        default: for (int i = 0; i < 8; i++) word[32*i+:32] = skew_random_word();
      endcase
      s_axis_tdata = word[DATA_W-1:0];
    end
    if (random_user) begin
      for (int i = 0; i < TUSER_W; i++) s_axis_tuser[i] = skew_random(2) == 1;
    end
    if (plant_overrange_in_user && TUSER_W >= INL_OVERRANGE_POSITION + SLOTS) begin
      for (int s = 0; s < SLOTS; s++) s_axis_tuser[INL_OVERRANGE_POSITION+s] = overrange[s];
    end
    if (cycle == boundary_cycle) acq_boundary = 1'b1;
    else if (boundary_in_gaps_only && valid) acq_boundary = 1'b0;
    else acq_boundary = boundary_permille > 0 && skew_random(1000) < boundary_permille;
  end

  // Bus accesses are served by one process, so that the transfer's timing exists once and not at
  // every call: Verilator inlines every task, and the test process had grown past half an hour of
  // C++ compilation. A request made at a falling edge starts its setup phase at that edge, so
  // calls in a row run back to back.
  bit bus_request;
  bit bus_done;
  bit request_write;
  logic [APB_ADDR_W-1:0] request_addr;
  logic [31:0] request_data;
  logic [31:0] response_data;
  bit response_error;

  task automatic bus_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [31:0] data, output logic [31:0] rdata, output bit error);
    request_write = write;
    request_addr = addr;
    request_data = data;
    bus_done = 1'b0;
    bus_request = 1'b1;
    wait (bus_done);
    rdata = response_data;
    error = response_error;
  endtask

  // a reset in the course of a transfer ends it unanswered
  always begin : bus_server
    int waits;
    wait (bus_request);
    bus_request = 1'b0;
    if (longint'($realtime) % 2 != 0) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = request_write;
    paddr = request_addr;
    pwdata = request_write ? request_data : 32'(skew_random_word());
    pstrb = 4'(skew_random(16));
    pprot = 3'(skew_random(8));
    bus_aborted = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    waits = 0;
    response_data = '0;
    response_error = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n !== 1'b1) begin
        bus_aborted = 1'b1;
        break;
      end
      if (last_ready) begin
        response_data  = last_prdata;
        response_error = last_slverr;
        break;
      end
      waits++;
      if (waits > READY_LIMIT) begin
        fail($sformatf("no pready for 0x%03h", request_addr));
        break;
      end
    end
    psel = 1'b0;
    penable = 1'b0;
    bus_done = 1'b1;
  end

  task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    bus_access(1'b1, addr, data, rdata, error);
  endtask

  task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit error;
    bus_access(1'b0, addr, '0, data, error);
  endtask

  // write whose refusal the test states; the model checks it as well
  task automatic reg_write_expect(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                  input bit refused, input string what);
    logic [31:0] rdata;
    bit error;
    bus_access(1'b1, addr, data, rdata, error);
    if (!bus_aborted && error != refused)
      fail($sformatf("%s: write 0x%03h %s", what, addr, refused ? "taken" : "refused"));
  endtask

  task automatic reg_expect(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] mask,
                            input logic [31:0] expected, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask))
      fail($sformatf(
           "%s: 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h",
           what,
           addr,
           data,
           expected,
           mask
           ));
  endtask

  task automatic wait_cycles(input longint count);
    repeat (count) @(negedge clk);
  endtask

  // waits for a model state; the test fails when it does not come
  task automatic wait_model(input int what, input longint value, input longint limit,
                            input string why);
    longint waited;
    waited = 0;
    while (skew_model_query(
        what
    ) != value) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("waited %0d cycles for %s", limit, why));
        return;
      end
    end
  endtask

  task automatic reset_pulse(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  `include "ost_skew_tb_tests.svh"
  `include "ost_skew_tb_holds.svh"
  `include "ost_skew_tb_corners.svh"
  `include "ost_skew_tb_updates.svh"
  `include "ost_skew_tb_longest.svh"
  `include "ost_skew_tb_meet.svh"
  `include "ost_skew_tb_cover.svh"

  initial begin : main
    if (!$value$plusargs("test=%s", test_name)) test_name = "identity";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 0;
    trace_results = $test$plusargs("trace_results");
    trace_boundary = $test$plusargs("trace_boundary");
    results_seen = 0;
    history_next = 0;
    irq_status_seen = 0;
    used_blocks_seen = 0;
    commits_seen = 0;
    skew_model_open(SLOTS, HALF_TAPS, TUSER_W);
    skew_random_seed(seed);
    skew_plant_seed(seed);
    $display("START test=%s seed=%0d SLOTS=%0d HALF_TAPS=%0d TUSER_W=%0d", test_name, seed, SLOTS,
             HALF_TAPS, TUSER_W);

    errors = 0;
    word_errors = 0;
    cycle = 0;
    source = SOURCE_RANDOM;
    stream_on = 1'b0;
    gap_permille = 0;
    gap_max = 1;
    gap_left = 0;
    boundary_permille = 0;
    boundary_in_gaps_only = 1'b0;
    valid_force_low = 1'b0;
    constant_sample = MID_SCALE;
    plant_overrange_in_user = 1'b0;
    random_user = 1'b1;
    capture_left = 0;
    bus_request = 1'b0;
    bus_done = 1'b0;
    boundary_cycle = -1;
    gap_cycle = -1;
    identity_expected = 1'b0;
    for (int i = 0; i <= LATENCY; i++) begin
      taken_history[i] = 1'b0;
      reset_history[i] = 1'b1;
    end

    rst_n = 1'b0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tuser = '0;
    acq_boundary = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    run_test(test_name);
    wait_cycles(LATENCY + 4);
    finish_test();
  end

endmodule
