// verilator lint_off UNUSEDSIGNAL
module ost_chain_tb #(
    parameter int unsigned HALF_TAPS = ost_skew_pkg::HALF_TAPS
);
  localparam int unsigned LANES = ost_pkg::LANES;
  localparam int unsigned CODE_W = ost_pkg::CODE_W;
  localparam int unsigned SAMPLE_W = ost_skew_pkg::SAMPLE_W;
  localparam int unsigned DATA_W = LANES * SAMPLE_W;
  localparam int unsigned LINK_USER_W = 1 + ost_pkg::GEN_W + LANES;
  localparam int unsigned OUT_USER_W = LINK_USER_W + 1 + ost_skew_pkg::GEN_W;
  localparam int unsigned INL_LATENCY = 6;
  localparam int unsigned SKEW_LATENCY = ost_skew_pkg::LATENCY;
  localparam int unsigned MESSAGE_LIMIT = 30;
  localparam int unsigned APB_WAIT_LIMIT = 64;
  localparam longint SWEEP_CYCLES = longint'(1 << (CODE_W - 1));

  // INL engine registers and commands
  localparam logic [15:0] INL_CMD = 16'h0060;
  localparam logic [15:0] INL_CMD_STATUS = 16'h0064;
  localparam logic [15:0] INL_GENERATION = 16'h0090;
  localparam logic [15:0] INL_TABLE_SEL = 16'h0104;
  localparam logic [15:0] INL_TABLE_WINDOW = 16'h8000;
  localparam int unsigned INL_CMD_COMMIT = 1;
  localparam int unsigned INL_CMD_CLAIM = 4;
  localparam int unsigned INL_CMD_LANE_LSB = 8;
  localparam int INL_KIND_CLAIM = 0;
  localparam int INL_KIND_COMMIT = 3;

  import "DPI-C" function void chain_open(
    input int seed,
    input int slots,
    input int half_taps
  );
  import "DPI-C" function int chain_draw(input int limit);
  import "DPI-C" function void chain_plant_word(
    output bit [191:0] codes,
    output int overrange
  );
  import "DPI-C" function int chain_factory_word(
    input int lane,
    input int word
  );
  import "DPI-C" function int chain_inl_cycle(
    input int rst_n,
    input int adc_valid,
    input bit [191:0] codes,
    input int overrange,
    input int boundary,
    input int dut_marker
  );
  import "DPI-C" function int chain_link_valid();
  import "DPI-C" function void chain_link_word(
    output bit [255:0] data,
    output bit [ 63:0] user
  );
  import "DPI-C" function longint chain_inl_init_cycle();
  import "DPI-C" function int chain_inl_spare();
  import "DPI-C" function int chain_inl_generation();
  import "DPI-C" function int chain_inl_commits();
  import "DPI-C" function int chain_inl_host_write(
    input int table_index,
    input int word,
    input int data
  );
  import "DPI-C" function void chain_inl_command(
    input int kind,
    input int lane,
    input longint command_cycle
  );
  import "DPI-C" function int chain_inl_command_result();
  import "DPI-C" function void chain_skew_cycle(
    input int rst_n,
    input int boundary,
    input int psel,
    input int penable,
    input int pwrite,
    input int paddr,
    input int pwdata,
    output int out_valid,
    output bit [255:0] out_data,
    output bit [63:0] out_user,
    output int out_ready,
    output int out_slverr,
    output int out_read_done,
    output int out_irq
  );
  import "DPI-C" function int chain_skew_read_match(input int prdata);
  import "DPI-C" function int chain_skew_read_expected();
  import "DPI-C" function longint chain_skew_out_index();
  import "DPI-C" function int chain_skew_armed();
  import "DPI-C" function int chain_skew_update_busy();
  import "DPI-C" function longint chain_skew_cycles_to_result();
  import "DPI-C" function int chain_skew_generation();
  import "DPI-C" function longint chain_skew_commits();
  import "DPI-C" function int chain_skew_results();
  import "DPI-C" function int chain_skew_result(input int index);
  import "DPI-C" function int chain_skew_reg(input int addr);
  import "DPI-C" function int chain_skew_param(
    input int set,
    input int kind,
    input int slot
  );

  logic clk;
  logic rst_n;

  // INL engine ports
  logic [LANES*CODE_W-1:0] adc_code;
  logic [LANES-1:0] adc_overrange;
  logic adc_valid;
  logic acq_boundary;
  logic [15:0] inl_paddr;
  logic inl_psel;
  logic inl_penable;
  logic inl_pwrite;
  logic [31:0] inl_pwdata;
  logic [31:0] inl_prdata;
  logic inl_pready;
  logic inl_pslverr;
  logic cal_req;
  logic inl_irq;

  // the link between the two blocks
  logic [DATA_W-1:0] link_tdata;
  logic [LINK_USER_W-1:0] link_tuser;
  logic link_tvalid;

  // skew calibrator ports
  logic skew_boundary;
  logic [DATA_W-1:0] m_axis_tdata;
  logic [OUT_USER_W-1:0] m_axis_tuser;
  logic m_axis_tvalid;
  logic [11:0] skew_paddr;
  logic skew_psel;
  logic skew_penable;
  logic skew_pwrite;
  logic [31:0] skew_pwdata;
  logic [31:0] skew_prdata;
  logic skew_pready;
  logic skew_pslverr;
  logic skew_irq;

  ost_top u_inl (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_code     (adc_code),
      .adc_overrange(adc_overrange),
      .adc_valid    (adc_valid),
      .acq_boundary (acq_boundary),
      .m_axis_tdata (link_tdata),
      .m_axis_tuser (link_tuser),
      .m_axis_tvalid(link_tvalid),
      .paddr        (inl_paddr),
      .psel         (inl_psel),
      .penable      (inl_penable),
      .pwrite       (inl_pwrite),
      .pwdata       (inl_pwdata),
      .pstrb        (4'hF),
      .pprot        (3'd0),
      .prdata       (inl_prdata),
      .pready       (inl_pready),
      .pslverr      (inl_pslverr),
      .cal_req      (cal_req),
      .cal_ack      (1'b0),
      .irq          (inl_irq)
  );

  ost_skew_top #(
      .SLOTS    (LANES),
      .HALF_TAPS(HALF_TAPS),
      .TUSER_W  (LINK_USER_W)
  ) u_skew (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (link_tdata),
      .s_axis_tuser (link_tuser),
      .s_axis_tvalid(link_tvalid),
      .acq_boundary (skew_boundary),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .paddr        (skew_paddr),
      .psel         (skew_psel),
      .penable      (skew_penable),
      .pwrite       (skew_pwrite),
      .pwdata       (skew_pwdata),
      .pstrb        (4'hF),
      .pprot        (3'd0),
      .prdata       (skew_prdata),
      .pready       (skew_pready),
      .pslverr      (skew_pslverr),
      .irq          (skew_irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // run state
  int seed;
  int errors;
  int word_errors;
  longint cycle;
  longint watchdog;
  longint words_checked;
  longint inl_words_checked;
  longint reads_checked;
  longint skew_markers;
  longint inl_markers;
  longint perturb_word;
  bit first_reset_cycle;
  int capture_file;

  // traffic
  int gap_permille;
  bit gaps_in_updates_only;
  int boundary_permille;
  logic [INL_LATENCY-1:0] boundary_delay;

  // INL engine tuser of each cycle, to check the pass-through apart from the model
  logic [LINK_USER_W-1:0] link_user_history[SKEW_LATENCY+1];

  // input words around the one leaving, shown with the first wrong sample
  logic [DATA_W-1:0] link_data_history[SKEW_LATENCY+2];
  bit link_valid_history[SKEW_LATENCY+2];

  // bus results sampled at the rising edge, read by the masters at the falling edge
  bit inl_done;
  longint inl_done_cycle;
  logic [31:0] inl_read_data;
  bit inl_error;
  bit skew_done;
  longint skew_done_cycle;
  logic [31:0] skew_read_data;
  bit skew_error;

  function automatic void fail(input string message);
    errors++;
    if (errors - word_errors <= MESSAGE_LIMIT) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void fail_word(input string message);
    word_errors++;
    errors++;
    if (word_errors <= MESSAGE_LIMIT) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void note(input string message);
    $display("NOTE cycle %0d: %s", cycle, message);
  endfunction

  function automatic string code_name(input int code);
    case (code)
      1: return "UPDATED";
      2: return "NARROWBAND";
      3: return "DISCARDED";
      4: return "CLIPPING";
      5: return "LOW_ACTIVITY";
      6: return "LOCKED";
      default: return "NONE";
    endcase
  endfunction

  task automatic finish_test();
    $display(
        "RESULT skew words %0d, INL words %0d, reads %0d, skew commits %0d, INL commits %0d, blocks %0d",
        words_checked, inl_words_checked, reads_checked, chain_skew_commits(), chain_inl_commits(),
        chain_skew_results());
    if (errors == 0) begin
      $display("PASS test=chain seed=%0d", seed);
    end else begin
      $display("FAIL test=chain seed=%0d errors=%0d", seed, errors);
      $error("chain test failed");
    end
    $finish;
  endtask

  // every rising edge: both models take the cycle that ends, and both blocks are checked
  always @(posedge clk) begin : monitor
    bit [191:0] codes;
    int status;
    bit [255:0] link_data;
    bit [63:0] link_user;
    int expected_valid;
    bit [255:0] expected_data;
    bit [63:0] expected_user;
    int expected_ready;
    int expected_slverr;
    int expected_read_done;
    int expected_irq;

    // INL engine against its model
    codes = '0;
    codes[LANES*CODE_W-1:0] = adc_code;
    status = chain_inl_cycle(
      int'(rst_n),
      int'(adc_valid),
      codes,
      int'(adc_overrange),
      int'(acq_boundary),
      int'(link_tuser[0])
    );
    chain_link_word(link_data, link_user);
    if (rst_n === 1'b1) begin
      if (link_tvalid !== 1'(chain_link_valid()))
        fail($sformatf("INL m_axis_tvalid %b, expected %0d", link_tvalid, chain_link_valid()));
      if (chain_link_valid() != 0 && link_tvalid === 1'b1) begin
        inl_words_checked++;
        if (status != 0) fail($sformatf("INL commit marker wrong, model status %0d", status));
        if (link_tdata !== link_data[DATA_W-1:0])
          fail_word($sformatf(
                    "INL word data 0x%0h, expected 0x%0h", link_tdata, link_data[DATA_W-1:0]));
        if (link_tuser !== link_user[LINK_USER_W-1:0])
          fail_word($sformatf(
                    "INL word tuser 0x%0h, expected 0x%0h", link_tuser, link_user[LINK_USER_W-1:0]
                    ));
        if (link_tuser[0] === 1'b1) inl_markers++;
      end
    end else if (link_tvalid !== 1'b0) begin
      fail("INL m_axis_tvalid high during rst_n");
    end

    // skew calibrator against its model fed with the INL model's words
    chain_skew_cycle(int'(rst_n), int'(skew_boundary), int'(skew_psel), int'(skew_penable),
                     int'(skew_pwrite), int'(skew_paddr), int'(skew_pwdata), expected_valid,
                     expected_data, expected_user, expected_ready, expected_slverr,
                     expected_read_done, expected_irq);
    for (int i = SKEW_LATENCY; i > 0; i--) link_user_history[i] = link_user_history[i-1];
    link_user_history[0] = link_tuser;
    for (int i = SKEW_LATENCY + 1; i > 0; i--) begin
      link_data_history[i]  = link_data_history[i-1];
      link_valid_history[i] = link_valid_history[i-1];
    end
    link_data_history[0]  = link_tdata;
    link_valid_history[0] = link_tvalid === 1'b1;

    if (m_axis_tvalid !== 1'(expected_valid))
      fail($sformatf("m_axis_tvalid %b, expected %0d", m_axis_tvalid, expected_valid));
    if (expected_valid != 0 && m_axis_tvalid === 1'b1) begin
      if (words_checked == perturb_word) begin
        expected_data[0] = ~expected_data[0];
        note($sformatf("expected word %0d perturbed", words_checked));
      end
      if (m_axis_tdata !== expected_data[DATA_W-1:0]) begin
        if (word_errors == 0) show_window();
        for (int s = 0; s < int'(LANES); s++)
        if (m_axis_tdata[s*SAMPLE_W+:SAMPLE_W] !== expected_data[s*SAMPLE_W+:SAMPLE_W])
          fail_word($sformatf(
                    "word %0d slot %0d: 0x%04h, expected 0x%04h",
                    chain_skew_out_index(),
                    s,
                    m_axis_tdata[s*SAMPLE_W+:SAMPLE_W],
                    expected_data[s*SAMPLE_W+:SAMPLE_W]
                    ));
      end
      if (m_axis_tuser !== expected_user[OUT_USER_W-1:0])
        fail_word($sformatf(
                  "word %0d tuser 0x%0h, expected 0x%0h",
                  chain_skew_out_index(),
                  m_axis_tuser,
                  expected_user[OUT_USER_W-1:0]
                  ));
      if (m_axis_tuser[LINK_USER_W-1:0] !== link_user_history[SKEW_LATENCY])
        fail_word($sformatf(
                  "word %0d tuser low bits 0x%0h, the INL engine sent 0x%0h",
                  chain_skew_out_index(),
                  m_axis_tuser[LINK_USER_W-1:0],
                  link_user_history[SKEW_LATENCY]
                  ));
      if (m_axis_tuser[LINK_USER_W] === 1'b1) skew_markers++;
      words_checked++;
    end

    // skew calibrator bus, judged by its model
    if (skew_pready !== 1'(expected_ready))
      fail($sformatf("skew pready %b, expected %0d", skew_pready, expected_ready));
    if (expected_ready != 0 && skew_pready === 1'b1) begin
      if (skew_pslverr !== 1'(expected_slverr))
        fail(
            $sformatf(
            "skew access 0x%03h pslverr %b, expected %0d", skew_paddr, skew_pslverr, expected_slverr
            ));
      if (expected_read_done != 0 && !skew_pwrite) begin
        reads_checked++;
        if (chain_skew_read_match(int'(skew_prdata)) == 0)
          fail($sformatf(
               "skew read 0x%03h: 0x%08h, expected 0x%08h",
               skew_paddr,
               skew_prdata,
               chain_skew_read_expected()
               ));
      end
    end
    if (rst_n === 1'b1 && !first_reset_cycle && skew_irq !== 1'(expected_irq))
      fail($sformatf("skew irq %b, expected %0d", skew_irq, expected_irq));
    first_reset_cycle = rst_n !== 1'b1;

    if (capture_file != 0)
      $fwrite(
          capture_file,
          "%0d %b %h %b %h\n",
          cycle,
          link_tvalid === 1'b1,
          link_tdata,
          m_axis_tvalid === 1'b1,
          m_axis_tdata
      );

    // bus results for the masters
    inl_done = inl_psel && inl_penable && inl_pready === 1'b1;
    inl_done_cycle = cycle;
    inl_read_data = inl_prdata;
    inl_error = inl_pslverr === 1'b1;
    skew_done = skew_psel && skew_penable && skew_pready === 1'b1;
    skew_done_cycle = cycle;
    skew_read_data = skew_prdata;
    skew_error = skew_pslverr === 1'b1;

    cycle++;
    if (cycle == watchdog) begin
      fail("watchdog");
      finish_test();
    end
  end

  // the leaving word with its neighbours and the live set, for the first wrong word
  function automatic void show_window();
    for (int i = SKEW_LATENCY + 1; i >= SKEW_LATENCY - 1; i--)
    note($sformatf(
         "input %0d cycles back, valid %b: 0x%0h", i, link_valid_history[i], link_data_history[i]));
    for (int s = 0; s < int'(LANES); s++)
    note($sformatf(
         "slot %0d live: gain %0d delay %0d bandwidth %0d, previous: gain %0d delay %0d bandwidth %0d",
         s,
         chain_skew_param(
             0, 0, s
         ),
         chain_skew_param(
             0, 1, s
         ),
         chain_skew_param(
             0, 2, s
         ),
         chain_skew_param(
             2, 0, s
         ),
         chain_skew_param(
             2, 1, s
         ),
         chain_skew_param(
             2, 2, s
         )
         ));
  endfunction

  // stream sources, driven at the falling edge
  always @(negedge clk) begin : source
    bit [191:0] codes;
    int overrange;
    bit gap;
    chain_plant_word(codes, overrange);
    adc_code <= codes[LANES*CODE_W-1:0];
    adc_overrange <= LANES'(overrange);
    gap = chain_draw(1000) < gap_permille;
    if (gaps_in_updates_only)
      gap = gap && chain_skew_update_busy() != 0 && chain_skew_cycles_to_result() > 64;
    adc_valid <= !gap;
    acq_boundary <= chain_draw(1000) < boundary_permille;
    if (rst_n !== 1'b1) boundary_delay <= '0;
    else boundary_delay <= {boundary_delay[INL_LATENCY-2:0], acq_boundary};
    skew_boundary <= boundary_delay[INL_LATENCY-1] === 1'b1;
  end

  // APB masters, one a block, driven at the falling edge
  task automatic inl_transfer(input bit write, input logic [15:0] address, input logic [31:0] data,
                              output logic [31:0] read_data, output bit error,
                              output longint access_cycle);
    int waits;
    @(negedge clk);
    inl_psel = 1'b1;
    inl_penable = 1'b0;
    inl_pwrite = write;
    inl_paddr = address;
    inl_pwdata = data;
    @(negedge clk);
    inl_penable = 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (inl_done) break;
      if (++waits > APB_WAIT_LIMIT) begin
        fail($sformatf("INL access to 0x%04h never completed", address));
        break;
      end
    end
    read_data = inl_read_data;
    error = inl_error;
    access_cycle = inl_done_cycle;
    inl_psel = 1'b0;
    inl_penable = 1'b0;
  endtask

  task automatic skew_transfer(input bit write, input logic [11:0] address, input logic [31:0] data,
                               output logic [31:0] read_data, output bit error);
    int waits;
    @(negedge clk);
    skew_psel = 1'b1;
    skew_penable = 1'b0;
    skew_pwrite = write;
    skew_paddr = address;
    skew_pwdata = data;
    @(negedge clk);
    skew_penable = 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (skew_done) break;
      if (++waits > APB_WAIT_LIMIT) begin
        fail($sformatf("skew access to 0x%03h never completed", address));
        break;
      end
    end
    read_data = skew_read_data;
    error = skew_error;
    skew_psel = 1'b0;
    skew_penable = 1'b0;
  endtask

  task automatic skew_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    skew_transfer(1'b1, address, data, unused, error);
    if (error) fail($sformatf("skew write 0x%08h to 0x%03h refused", data, address));
  endtask

  task automatic skew_read(input logic [11:0] address);
    logic [31:0] unused;
    bit error;
    skew_transfer(1'b0, address, '0, unused, error);
  endtask

  // an INL command, its outcome from the model in the command cycle
  task automatic inl_command(input int kind, input int lane);
    logic [31:0] bits;
    logic [31:0] status;
    bit error;
    longint access_cycle;
    bits = kind == INL_KIND_CLAIM ? 32'(1 << INL_CMD_CLAIM) :
        32'((1 << INL_CMD_COMMIT) | (lane << INL_CMD_LANE_LSB));
    inl_transfer(1'b1, INL_CMD, bits, status, error, access_cycle);
    chain_inl_command(kind, lane, access_cycle + 1);
    if (error) fail($sformatf("INL command 0x%03h gave pslverr", bits));
    inl_transfer(1'b0, INL_CMD_STATUS, '0, status, error, access_cycle);
    if (chain_inl_command_result() != 0 || status[3:0] != 4'd0)
      fail($sformatf(
           "INL command 0x%03h: CMD_STATUS 0x%03h, model code %0d",
           bits,
           status,
           chain_inl_command_result()
           ));
  endtask

  // CLAIM, a factory table into the spare, then COMMIT to the lane
  task automatic inl_load_lane(input int lane);
    logic [31:0] unused;
    bit error;
    longint access_cycle;
    int spare;
    int data;
    int generation;
    inl_command(INL_KIND_CLAIM, 0);
    spare = chain_inl_spare();
    inl_transfer(1'b1, INL_TABLE_SEL, 32'(spare), unused, error, access_cycle);
    for (int word = 0; word < int'(SWEEP_CYCLES); word++) begin
      data = chain_factory_word(lane, word);
      if (chain_inl_host_write(spare, word, data) == 0) fail("the INL model refused a spare write");
      inl_transfer(1'b1, INL_TABLE_WINDOW + 16'(4 * word), data, unused, error, access_cycle);
      if (error) fail($sformatf("INL table write of word %0d refused", word));
    end
    generation = chain_inl_generation();
    inl_command(INL_KIND_COMMIT, lane);
    while (chain_inl_generation() == generation) @(negedge clk);
    note($sformatf("INL table %0d committed to lane %0d", spare, lane));
  endtask

  // a pending set of small random corrections, committed at once
  task automatic skew_load_set();
    for (int kind = 0; kind < 3; kind++)
      for (int slot = 0; slot < int'(LANES); slot++)
        skew_write(ost_skew_pkg::ADDR_PENDING + 12'(64 * kind + 4 * slot), 32'(chain_draw(6001
                   ) - 3000));
    skew_write(ost_skew_pkg::ADDR_CMD, 32'd1);
    skew_read(ost_skew_pkg::ADDR_STATUS);
    note("skew pending set loaded and committed");
  endtask

  // the statistics window as notes, low word then high word
  task automatic skew_show_stats();
    logic [31:0] low;
    logic [31:0] high;
    bit error;
    for (int offset = 0; offset < 12'h2d0; offset += 8) begin
      skew_transfer(1'b0, ost_skew_pkg::ADDR_STATS + 12'(offset), '0, low, error);
      skew_transfer(1'b0, ost_skew_pkg::ADDR_STATS + 12'(offset + 4), '0, high, error);
      note($sformatf("stats 0x%03h %0d", offset, $signed({high, low})));
    end
  endtask

  task automatic skew_read_set(input logic [11:0] window);
    for (int kind = 0; kind < 3; kind++)
      for (int slot = 0; slot < int'(LANES); slot++) skew_read(window + 12'(64 * kind + 4 * slot));
  endtask

  initial begin : sequence_body
    int blocks;
    int target_blocks;
    int results_seen;
    longint commits_before;
    bit show_stats;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", target_blocks)) target_blocks = 4;
    if (!$value$plusargs("perturb=%d", perturb_word)) perturb_word = -1;
    show_stats = $test$plusargs("show_stats");
    begin
      string path;
      if ($value$plusargs("capture=%s", path)) capture_file = $fopen(path, "w");
    end
    chain_open(seed, int'(LANES), int'(HALF_TAPS));
    watchdog = 200000;
    gap_permille = 30;
    boundary_permille = 4;
    gaps_in_updates_only = 1'b0;
    first_reset_cycle = 1'b1;
    inl_psel = 1'b0;
    inl_penable = 1'b0;
    inl_pwrite = 1'b0;
    inl_paddr = '0;
    inl_pwdata = '0;
    skew_psel = 1'b0;
    skew_penable = 1'b0;
    skew_pwrite = 1'b0;
    skew_paddr = '0;
    skew_pwdata = '0;
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    // both blocks set up side by side, gaps throughout
    fork
      begin
        while (chain_inl_init_cycle() < SWEEP_CYCLES + 8) @(negedge clk);
        inl_load_lane(3);
        inl_load_lane(12);
      end
      begin
        if (!$test$plusargs("no_overrange"))
          skew_write(ost_skew_pkg::ADDR_OVR_CTRL, 32'h0000_0100 | 32'(1 + ost_pkg::GEN_W));
        skew_write(ost_skew_pkg::ADDR_BLOCK_LOG2, 32'd12);
        skew_write(ost_skew_pkg::ADDR_IRQ_ENABLE, 32'hFF);
        skew_load_set();
      end
    join
    repeat (64) @(negedge clk);
    if (chain_inl_commits() != 2)
      fail($sformatf("INL commits %0d, expected 2", chain_inl_commits()));
    if (chain_skew_commits() != 1)
      fail($sformatf("skew commits %0d, expected 1", chain_skew_commits()));

    // adaptation over short blocks, gaps only while an update runs so that no block is cut
    gaps_in_updates_only = 1'b1;
    gap_permille = 50;
    commits_before = chain_skew_commits();
    skew_write(ost_skew_pkg::ADDR_CTRL, 32'h1);
    note("adaptation on, BLOCK_LOG2 12");
    blocks = 0;
    results_seen = 0;
    while (blocks < target_blocks && errors == 0) begin
      @(negedge clk);
      if (chain_skew_results() > results_seen) begin
        results_seen = chain_skew_results();
        blocks++;
        note($sformatf("block %0d: %s", blocks, code_name(chain_skew_result(results_seen - 1))));
        if (show_stats) skew_show_stats();
        if (!(chain_skew_result(results_seen - 1) inside {1, 2}))
          fail($sformatf("block %0d not used", blocks));
      end
    end
    while (chain_skew_armed() != 0) @(negedge clk);
    repeat (64) @(negedge clk);
    if (chain_skew_commits() - commits_before < longint'(target_blocks))
      fail($sformatf(
           "%0d skew commits from %0d blocks", chain_skew_commits() - commits_before, target_blocks
           ));
    skew_read(ost_skew_pkg::ADDR_GENERATION);
    skew_read(ost_skew_pkg::ADDR_UPDATE_COUNT);
    skew_read_set(ost_skew_pkg::ADDR_LIVE);
    skew_read_set(ost_skew_pkg::ADDR_PREVIOUS);

    // every commit seen on both outputs, and enough words checked to mean something
    if (inl_markers != 2) fail($sformatf("%0d INL markers, expected 2", inl_markers));
    if (skew_markers != chain_skew_commits())
      fail($sformatf("%0d skew markers, %0d commits", skew_markers, chain_skew_commits()));
    if (words_checked < longint'(target_blocks) * 4096)
      fail($sformatf("only %0d skew words checked", words_checked));
    finish_test();
  end

endmodule
