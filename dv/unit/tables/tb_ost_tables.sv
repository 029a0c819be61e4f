module tb_ost_tables;

  import ost_pkg::*;

  parameter int unsigned LANES = 4;
  parameter int unsigned CODE_W = 4;
  parameter int unsigned RANDOM_CYCLES = 20000;

  localparam int unsigned TABLES = LANES + 1;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TABLE_W = $clog2(TABLES);
  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned WORDS = 2 ** ADDR_W;
  localparam int unsigned DATA_W = 2 * ENTRY_W;
  localparam int unsigned HOST_READ_LIMIT = 8;
  localparam int unsigned STATE_COUNT = 8;
  localparam int unsigned OP_COUNT = 12;
  localparam int unsigned WAIT_LIMIT = WORDS + 100;
  localparam int unsigned STALL_LIMIT = 32;
  localparam int unsigned ARM_KINDS = 5;

  typedef logic [DATA_W-1:0] word_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // interfaces and unit
  ost_map_if #(
      .LANES (LANES),
      .TABLES(TABLES)
  ) map ();
  ost_select_if select ();
  ost_lane_read_if #(
      .TABLES(TABLES),
      .ADDR_W(ADDR_W)
  ) lane_read ();
  ost_table_host_if #(
      .TABLES(TABLES),
      .ADDR_W(ADDR_W)
  ) host ();
  ost_table_build_if #(
      .TABLES(TABLES),
      .ADDR_W(ADDR_W)
  ) build ();
  ost_table_ctrl_if #(.LANES(LANES)) ctrl ();

  ost_tables #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .map      (map),
      .select   (select),
      .lane_read(lane_read),
      .host     (host),
      .build    (build),
      .ctrl     (ctrl)
  );

  // stimulus
  table_op_e op;
  logic [LANE_W-1:0] op_lane;
  commit_policy_e op_policy;
  logic cal_reset;
  logic select_now;
  logic [INDEX_W-1:0] select_index;
  logic select_timeout;

  logic host_request;
  logic host_write;
  logic [TABLE_W-1:0] host_table;
  logic [ADDR_W-1:0] host_addr;
  word_t host_wdata;

  logic build_write_valid;
  logic [ADDR_W-1:0] build_write_addr;
  word_t build_write_data;
  logic build_read_valid;
  logic [TABLE_W-1:0] build_read_table;
  logic [ADDR_W-1:0] build_read_addr;

  logic [TABLES-1:0] lane_enable;
  logic [TABLES-1:0][ADDR_W-1:0] lane_addr;

  assign ctrl.op = op;
  assign ctrl.op_lane = op_lane;
  assign ctrl.op_policy = op_policy;
  assign ctrl.cal_reset = cal_reset;
  assign select.select = select_now;
  assign select.select_index = select_index;
  assign select.select_timeout = select_timeout;
  assign host.request = host_request;
  assign host.write = host_write;
  assign host.table_index = host_table;
  assign host.addr = host_addr;
  assign host.wdata = host_wdata;
  assign build.write_valid = build_write_valid;
  assign build.write_addr = build_write_addr;
  assign build.write_data = build_write_data;
  assign build.read_valid = build_read_valid;
  assign build.read_table = build_read_table;
  assign build.read_addr = build_read_addr;
  assign lane_read.enable = lane_enable;
  assign lane_read.addr = lane_addr;

  // expectation model
  spare_state_e m_state;
  spare_source_e m_source;
  logic [LANE_W-1:0] m_lane;
  logic m_armed;
  commit_policy_e m_policy;
  int unsigned m_table_of_lane[LANES];
  int unsigned m_spare;
  logic [GEN_W-1:0] m_generation;
  logic [GEN_W-1:0] m_lane_generation[LANES];
  logic [INDEX_W-1:0] m_commit_index;
  int unsigned m_fence;
  int unsigned m_awake;
  int unsigned m_arm_kind;
  word_t m_mem[TABLES][WORDS];

  // agents
  int unsigned cycle;
  event cycle_end;
  int unsigned errors;
  bit host_pending;
  int unsigned host_start;
  int unsigned host_awake_start;
  bit host_write_legal;
  bit host_expect_error;
  bit host_expect_forced;
  int unsigned host_write_pulses;
  word_t host_candidates[$];
  int unsigned host_gap;
  bit host_auto;
  int unsigned host_write_percent;
  int unsigned host_spare_percent;
  int unsigned host_rate;
  bit host_queued;
  bit host_queue_write;
  int unsigned host_queue_table;
  int unsigned host_queue_addr;
  word_t host_queue_wdata;
  word_t host_last_rdata;
  bit host_last_error;
  int unsigned host_last_latency;
  int unsigned host_done_count;

  int unsigned build_write_rate;
  int unsigned build_read_rate;
  bit build_sequential;
  int unsigned build_next_addr;
  word_t build_expect[$];
  word_t build_expect_alt[$];
  int unsigned build_write_count;
  bit write_taken;
  bit read_taken;
  int unsigned build_write_wait;
  int unsigned build_read_wait;

  int unsigned lane_rate;
  bit lane_force;
  int unsigned lane_force_table;
  int unsigned lane_force_addr;
  logic [TABLES-1:0] lane_check;
  word_t lane_expect[TABLES];

  bit random_control;
  int unsigned op_rate;
  int unsigned cal_reset_rate;
  int unsigned select_rate;

  int unsigned covered[STATE_COUNT][OP_COUNT][2];
  int unsigned cancel_in_select;
  int unsigned cal_reset_in_select;
  int unsigned spare_reads_in_build;
  int unsigned fence_write_waits;
  int unsigned commits;
  int unsigned cal_reset_armed[ARM_KINDS];
  int unsigned cancel_armed[ARM_KINDS];
  int unsigned ops_in_sweep;
  int unsigned claims_in_cal_reset;

  function automatic word_t identity(int unsigned word);
    logic [ENTRY_W-1:0] low;
    logic [ENTRY_W-1:0] high;
    low  = ENTRY_W'(2 * word * 16);
    high = ENTRY_W'((2 * word + 1) * 16);
    return {high, low};
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int unsigned state_slot(spare_state_e state, spare_source_e source);
    case (state)
      SPARE_FREE: return 0;
      SPARE_PREVIOUS: return 1;
      SPARE_BUILD: return 2;
      SPARE_HOST: return 3;
      SPARE_READY: return 4;
      default: return source == SOURCE_BUILD ? 5 : (source == SOURCE_HOST ? 6 : 7);
    endcase
  endfunction

  // 0 build armed from BUILD, 1 build armed from READY, 2 host commit from READY,
  // 3 host commit from HOST, 4 revert
  function automatic int unsigned arm_kind();
    case (op)
      TABLE_OP_ARM_BUILD: return m_state == SPARE_BUILD ? 0 : 1;
      TABLE_OP_HOST_COMMIT: return m_state == SPARE_READY ? 2 : 3;
      default: return 4;
    endcase
  endfunction

  function automatic bit model_init_busy();
    return !rst_n || m_awake < WORDS;
  endfunction

  // operation rules
  function automatic bit model_op_allowed();
    if (cal_reset || model_init_busy()) return 0;
    case (op)
      TABLE_OP_BUILD_CLAIM: return m_state == SPARE_FREE || m_state == SPARE_PREVIOUS;
      TABLE_OP_BUILD_DONE, TABLE_OP_BUILD_FAIL: return m_state == SPARE_BUILD;
      TABLE_OP_ARM_BUILD:
      return (m_state == SPARE_BUILD || m_state == SPARE_READY) && m_source == SOURCE_BUILD;
      TABLE_OP_HOST_COMMIT:
      return m_state == SPARE_HOST || (m_state == SPARE_READY && m_lane == op_lane);
      TABLE_OP_REVERT: return m_state == SPARE_PREVIOUS;
      TABLE_OP_CANCEL: return m_state == SPARE_ARMED && !(select_now && m_armed);
      TABLE_OP_CLAIM:
      return m_state == SPARE_FREE || m_state == SPARE_PREVIOUS || m_state == SPARE_HOST;
      TABLE_OP_RELEASE: return m_state == SPARE_HOST;
      TABLE_OP_DISCARD: return m_state == SPARE_READY;
      default: return 0;
    endcase
  endfunction

  function automatic bit model_write_legal(int unsigned table_index);
    return table_index == m_spare &&
        (m_state == SPARE_FREE || m_state == SPARE_PREVIOUS || m_state == SPARE_HOST);
  endfunction

  task automatic model_reset();
    m_state  = SPARE_FREE;
    m_source = SOURCE_NONE;
    m_lane   = '0;
    m_armed  = 0;
    m_policy = POLICY_IMMEDIATE;
    for (int lane = 0; lane < LANES; lane++) begin
      m_table_of_lane[lane]   = lane;
      m_lane_generation[lane] = '0;
    end
    m_spare = LANES;
    m_generation = '0;
    m_commit_index = '0;
    m_fence = 0;
    m_awake = 0;
    m_arm_kind = 0;
    for (int index = 0; index < TABLES; index++) begin
      for (int word = 0; word < WORDS; word++) begin
        m_mem[index][word] = identity(word);
      end
    end
    host_pending = 0;
    host_queued = 0;
    host_gap = 0;
    build_expect.delete();
    build_expect_alt.delete();
    lane_check = '0;
  endtask

  // agents drive their inputs for the coming cycle
  task automatic drive_agents();
    bit control_busy;
    control_busy = op != TABLE_OP_NONE || cal_reset || select_now;

    // host window, in the manner of the register block
    if (!host_pending && host_gap == 0) begin
      if (!host_queued && host_auto && $urandom_range(99) < host_rate) begin
        host_queued = 1;
        host_queue_write = $urandom_range(99) < host_write_percent;
        host_queue_table = $urandom_range(99) < host_spare_percent ? m_spare :
            $urandom_range(TABLES - 1);
        host_queue_addr = $urandom_range(WORDS - 1);
        host_queue_wdata = $urandom;
      end
      // a write starts only in a quiet cycle so that its outcome is defined by one state
      if (host_queued && !(host_queue_write && control_busy && !host_expect_forced)) begin
        host_queued = 0;
        host_pending = 1;
        host_start = cycle;
        host_awake_start = cycle;
        host_write_pulses = 0;
        host_candidates.delete();
        host_write = host_queue_write;
        host_table = TABLE_W'(host_queue_table);
        host_addr = ADDR_W'(host_queue_addr);
        host_wdata = host_queue_wdata;
        host_write_legal = model_write_legal(host_queue_table);
      end
    end
    host_request = host_pending;

    // build
    if (!build_write_valid && $urandom_range(99) < build_write_rate) begin
      build_write_valid = 1;
      build_write_addr  = build_sequential ? ADDR_W'(build_next_addr) : ADDR_W'($urandom);
      build_next_addr   = (build_next_addr + 1) % WORDS;
      build_write_data  = $urandom;
    end
    if (!build_read_valid && $urandom_range(99) < build_read_rate) begin
      build_read_valid = 1;
      build_read_table = $urandom_range(1) != 0 ? TABLE_W'(m_spare) :
          TABLE_W'($urandom_range(TABLES - 1));
      build_read_addr = ADDR_W'($urandom);
    end

    // lane reads: live tables, and the retired table while words are still in flight
    lane_enable = '0;
    for (int index = 0; index < TABLES; index++) begin
      lane_addr[index] = ADDR_W'($urandom);
      if (!model_init_busy() && (index != m_spare || m_fence >= WRITE_FENCE - 1)) begin
        if (lane_force && index == lane_force_table) begin
          lane_enable[index] = 1'b1;
          lane_addr[index]   = ADDR_W'(lane_force_addr);
        end else if ($urandom_range(99) < lane_rate) begin
          lane_enable[index] = 1'b1;
        end
      end
    end
  endtask

  // compare the unit with the model, then advance the model by one cycle
  task automatic check_and_advance();
    bit accept;
    bit arms;
    bit selected;
    bit write_now;
    int unsigned write_table;
    int unsigned write_addr;
    word_t write_data;
    spare_state_e next_state;
    spare_source_e next_source;
    logic [LANE_W-1:0] next_lane;
    bit next_armed;
    commit_policy_e next_policy;
    bit busy;
    bit host_write_ok;

    busy = model_init_busy();
    host_write_ok = 0;
    write_taken = 0;
    read_taken = 0;
    if (!rst_n) begin
      lane_check = '0;
      @(posedge clk);
      cycle++;
      return;
    end
    selected = select_now && m_armed;
    accept = op != TABLE_OP_NONE && model_op_allowed();
    arms = accept && (op == TABLE_OP_ARM_BUILD || op == TABLE_OP_HOST_COMMIT ||
        op == TABLE_OP_REVERT);

    // operation answer and commit outputs
    if (ctrl.op_accept !== accept || ctrl.op_refuse !== (op != TABLE_OP_NONE && !accept)) begin
      fail($sformatf(
           "op %s in %s/%s: accept %b refuse %b, expected accept %b",
           op.name(),
           m_state.name(),
           m_source.name(),
           ctrl.op_accept,
           ctrl.op_refuse,
           accept
           ));
    end
    if (select.arm_start !== arms)
      fail($sformatf("arm_start %b, expected %b", select.arm_start, arms));
    if (select.armed !== m_armed || ctrl.armed !== m_armed) begin
      fail($sformatf("armed %b/%b, expected %b", select.armed, ctrl.armed, m_armed));
    end
    if (m_armed && select.policy !== m_policy) fail("policy");
    if (ctrl.commit_done !== selected) fail($sformatf("commit_done %b", ctrl.commit_done));
    if (selected && (ctrl.commit_lane !== m_lane || ctrl.commit_timeout !== select_timeout)) begin
      fail("commit lane or timeout");
    end
    if (ctrl.init_busy !== busy) fail($sformatf("init_busy %b", ctrl.init_busy));

    // map
    for (int lane = 0; lane < LANES; lane++) begin
      if (map.table_of_lane[lane] !== TABLE_W'(m_table_of_lane[lane])) begin
        fail($sformatf(
             "table_of_lane[%0d] %0d, expected %0d",
             lane,
             map.table_of_lane[lane],
             m_table_of_lane[lane]
             ));
      end
      if (map.lane_of_table[m_table_of_lane[lane]] !== LANE_W'(lane)) fail("lane_of_table");
      if (map.lane_generation[lane] !== m_lane_generation[lane]) fail("lane_generation");
    end
    for (int index = 0; index < TABLES; index++) begin
      if (map.table_live[index] !== (index != m_spare)) fail("table_live");
    end
    if (map.spare_table !== TABLE_W'(m_spare)) fail("spare_table");
    if (map.generation !== m_generation) fail("generation");
    if (ctrl.commit_index !== m_commit_index) fail("commit_index");

    // spare state, left open while a host write is between its request and its completion
    if (!(host_pending && host_write)) begin
      if (ctrl.spare_state !== m_state || ctrl.spare_source !== m_source) begin
        fail($sformatf(
             "spare %s/%s, expected %s/%s",
             ctrl.spare_state.name(),
             ctrl.spare_source.name(),
             m_state.name(),
             m_source.name()
             ));
      end
      if (m_state != SPARE_FREE && m_state != SPARE_HOST && ctrl.spare_lane !== m_lane) begin
        fail("spare_lane");
      end
    end

    // lane read data from the previous cycle
    for (int index = 0; index < TABLES; index++) begin
      if (lane_check[index] && lane_read.data[index] !== lane_expect[index]) begin
        fail($sformatf(
             "lane read of table %0d gave %h, expected %h",
             index,
             lane_read.data[index],
             lane_expect[index]
             ));
      end
    end
    lane_check = lane_enable;
    for (int index = 0; index < TABLES; index++) begin
      lane_expect[index] = m_mem[index][lane_addr[index]];
    end

    // build port
    write_now   = 0;
    write_taken = build_write_valid && build.write_ready === 1'b1;
    read_taken  = build_read_valid && build.read_ready === 1'b1;
    if (busy && (build.write_ready === 1'b1 && build_write_valid ||
                 build.read_ready === 1'b1 && build_read_valid)) begin
      fail("build served during the init sweep");
    end
    build_write_wait = build_write_valid && !write_taken && !busy ? build_write_wait + 1 : 0;
    build_read_wait  = build_read_valid && !read_taken && !busy ? build_read_wait + 1 : 0;
    if (build_write_wait > STALL_LIMIT || build_read_wait > STALL_LIMIT) fail("build port stalled");
    if (host_pending && !busy && cycle - host_awake_start > STALL_LIMIT) begin
      fail("host access stalled");
    end
    if (build_write_valid && build.write_ready) begin
      if (m_state == SPARE_BUILD) begin
        if (m_fence != 0) fail("build write inside the write fence");
        write_now   = 1;
        write_table = m_spare;
        write_addr  = int'(build_write_addr);
        write_data  = build_write_data;
        build_write_count++;
      end
    end else if (build_write_valid && m_state == SPARE_BUILD && m_fence != 0) begin
      fence_write_waits++;
    end
    if (build.read_data_valid) begin
      if (build_expect.size() == 0) begin
        fail("build read data without a request");
      end else begin
        word_t expected;
        word_t alternative;
        expected = build_expect.pop_front();
        alternative = build_expect_alt.pop_front();
        if (build.read_data !== expected && build.read_data !== alternative) begin
          fail($sformatf("build read gave %h, expected %h", build.read_data, expected));
        end
      end
    end
    if (build_read_valid && build.read_ready) begin
      word_t expected;
      expected = m_mem[build_read_table][build_read_addr];
      build_expect.push_back(expected);
      // a host write of the same word may land on either side of the read
      if (host_pending && host_write && host_write_legal && host_table == build_read_table &&
          host_addr == build_read_addr) begin
        build_expect_alt.push_back(host_wdata);
      end else begin
        build_expect_alt.push_back(expected);
      end
      if (m_state == SPARE_BUILD && build_read_table == TABLE_W'(m_spare)) begin
        spare_reads_in_build++;
      end
    end

    // host window
    if (host.done && !host_pending) fail("host done without a request");
    if (host_pending) begin
      host_candidates.push_back(m_mem[host_table][host_addr]);
      if (ctrl.host_write) host_write_pulses++;
      if (busy) host_awake_start = cycle + 1;
      if (host.done) begin
        if (busy) fail("window access completed during the init sweep");
        host_done_count++;
        host_last_latency = cycle - host_awake_start;
        host_last_rdata   = host.rdata;
        host_last_error   = host.error;
        if (host_write) begin
          bit expect_error;
          expect_error = host_expect_forced ? host_expect_error : !host_write_legal;
          if (host.error !== expect_error) begin
            fail($sformatf("host write error %b, expected %b", host.error, expect_error));
          end
          if (host_write_pulses != (expect_error ? 0 : 1)) fail("host_write pulse count");
          if (!expect_error) begin
            host_write_ok = 1;
            write_now = 1;
            write_table = int'(host_table);
            write_addr = int'(host_addr);
            write_data = host_wdata;
          end
        end else begin
          bit found;
          found = 0;
          foreach (host_candidates[index]) begin
            if (host_candidates[index] === host.rdata) found = 1;
          end
          if (!found || host.error !== 1'b0) begin
            fail($sformatf(
                 "host read of table %0d word %0d gave %h, expected %h",
                 host_table,
                 host_addr,
                 host.rdata,
                 m_mem[host_table][host_addr]
                 ));
          end
          // the bound counts from the request, or from the end of the sweep
          if (host_last_latency > HOST_READ_LIMIT) begin
            fail($sformatf("host read took %0d cycles", host_last_latency));
          end
        end
        host_pending = 0;
        host_expect_forced = 0;
        host_gap = 1;
      end
    end else begin
      if (ctrl.host_write) fail("host_write pulse outside a host write");
      if (host_gap != 0) host_gap--;
    end

    // coverage
    if (op != TABLE_OP_NONE) begin
      covered[state_slot(m_state, m_source)][int'(op)][accept]++;
    end
    if (selected && op == TABLE_OP_CANCEL) cancel_in_select++;
    if (selected && cal_reset) cal_reset_in_select++;
    if (!selected && cal_reset && m_armed) cal_reset_armed[m_arm_kind]++;
    if (accept && op == TABLE_OP_CANCEL) cancel_armed[m_arm_kind]++;
    if (busy && op != TABLE_OP_NONE) ops_in_sweep++;
    if (cal_reset && op == TABLE_OP_BUILD_CLAIM && m_state inside {SPARE_FREE, SPARE_PREVIOUS})
      claims_in_cal_reset++;

    // next state: selection, then calibration reset, then the operation, then a host write
    next_state  = m_state;
    next_source = m_source;
    next_lane   = m_lane;
    next_armed  = m_armed;
    next_policy = m_policy;
    if (selected) begin
      next_state  = SPARE_PREVIOUS;
      next_source = SOURCE_REVERT;
      next_armed  = 0;
    end else if (cal_reset && m_state inside {SPARE_BUILD, SPARE_READY, SPARE_ARMED}) begin
      // the content decides, whatever armed it
      next_armed = 0;
      if (m_source == SOURCE_REVERT) begin
        next_state = SPARE_PREVIOUS;
      end else if (m_source == SOURCE_HOST) begin
        next_state = SPARE_HOST;
      end else begin
        next_state  = SPARE_FREE;
        next_source = SOURCE_NONE;
      end
    end else if (accept) begin
      case (op)
        TABLE_OP_BUILD_CLAIM: begin
          next_state  = SPARE_BUILD;
          next_source = SOURCE_BUILD;
          next_lane   = op_lane;
        end
        TABLE_OP_BUILD_DONE: next_state = SPARE_READY;
        TABLE_OP_BUILD_FAIL, TABLE_OP_RELEASE, TABLE_OP_DISCARD: begin
          next_state  = SPARE_FREE;
          next_source = SOURCE_NONE;
        end
        TABLE_OP_ARM_BUILD, TABLE_OP_REVERT, TABLE_OP_HOST_COMMIT: begin
          next_state  = SPARE_ARMED;
          next_armed  = 1;
          next_policy = op_policy;
          m_arm_kind  = arm_kind();
          if (op == TABLE_OP_HOST_COMMIT && m_state == SPARE_HOST) next_lane = op_lane;
        end
        TABLE_OP_CANCEL: begin
          next_armed = 0;
          next_state = m_source == SOURCE_BUILD ? SPARE_READY :
              (m_source == SOURCE_REVERT ? SPARE_PREVIOUS : SPARE_HOST);
        end
        TABLE_OP_CLAIM: begin
          next_state  = SPARE_HOST;
          next_source = SOURCE_HOST;
        end
        default: ;
      endcase
    end else if (host_write_ok) begin
      next_state  = SPARE_HOST;
      next_source = SOURCE_HOST;
    end

    // clock edge
    @(posedge clk);
    cycle++;
    if (write_now) m_mem[write_table][write_addr] = write_data;
    if (selected) begin
      int unsigned retired;
      retired = m_table_of_lane[m_lane];
      m_table_of_lane[m_lane] = m_spare;
      m_spare = retired;
      m_generation = m_generation + 1'b1;
      m_lane_generation[m_lane] = m_generation;
      m_commit_index = select_index;
      m_fence = WRITE_FENCE;
      commits++;
    end else if (m_fence != 0) begin
      m_fence--;
    end
    m_state  = next_state;
    m_source = next_source;
    m_lane   = next_lane;
    m_armed  = next_armed;
    m_policy = next_policy;
    if (rst_n && m_awake < WORDS) m_awake++;
  endtask

  // one engine runs every cycle, so that the checks are elaborated once
  initial begin
    #1;
    forever begin
      #1;
      drive_agents();
      #1;
      check_and_advance();
      #1;
      if (write_taken) build_write_valid = 0;
      if (read_taken) build_read_valid = 0;
      write_taken = 0;
      read_taken = 0;
      op = TABLE_OP_NONE;
      cal_reset = 0;
      select_now = 0;
      ->cycle_end;
    end
  end

  // one cycle with the control inputs set by the caller
  task automatic tick();
    @(cycle_end);
  endtask

  task automatic random_control_inputs();
    if (host_pending && host_write) return;
    if ($urandom_range(99) < op_rate) begin
      op = table_op_e'($urandom_range(OP_COUNT - 1));
      op_lane = LANE_W'($urandom);
      op_policy = commit_policy_e'($urandom_range(1));
    end
    cal_reset = $urandom_range(999) < cal_reset_rate;
    if (m_armed && $urandom_range(99) < select_rate) begin
      select_now = 1;
      select_index = INDEX_W'({$urandom, $urandom});
      select_timeout = 1'($urandom_range(1));
    end
  endtask

  task automatic do_op(table_op_e operation, int unsigned lane = 0,
                       commit_policy_e policy = POLICY_IMMEDIATE);
    op = operation;
    op_lane = LANE_W'(lane);
    op_policy = policy;
    tick();
  endtask

  task automatic apply_reset(int unsigned length);
    rst_n = 0;
    model_reset();
    host_request = 0;
    build_write_valid = 0;
    build_read_valid = 0;
    repeat (length) tick();
    rst_n = 1;
  endtask

  task automatic wait_sweep();
    while (model_init_busy()) tick();
  endtask

  task automatic quiet(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic agents_off();
    host_auto = 0;
    build_write_rate = 0;
    build_read_rate = 0;
    for (
        int step = 0; host_pending || host_queued || build_write_valid || build_read_valid; step++
    ) begin
      if (step == WAIT_LIMIT) $fatal(1, "agents still busy after %0d cycles", step);
      tick();
    end
    quiet(3);
  endtask

  task automatic expect_state(spare_state_e state, spare_source_e source, string where);
    if (!(host_pending && host_write) &&
        (ctrl.spare_state !== state || ctrl.spare_source !== source)) begin
      fail($sformatf(
           "%s: unit in %s/%s, expected %s/%s",
           where,
           ctrl.spare_state.name(),
           ctrl.spare_source.name(),
           state.name(),
           source.name()
           ));
    end
    if (m_state != state || m_source != source) begin
      fail($sformatf(
           "%s: model in %s/%s, expected %s/%s",
           where,
           m_state.name(),
           m_source.name(),
           state.name(),
           source.name()
           ));
    end
  endtask

  task automatic commit_now();
    if (!m_armed) tick();
    select_now = 1;
    select_index = INDEX_W'({$urandom, $urandom});
    select_timeout = 0;
    tick();
    quiet(WRITE_FENCE + 1);
  endtask

  // drive the spare to FREE through legal operations
  task automatic to_free();
    for (int step = 0; step < 6 && m_state != SPARE_FREE; step++) begin
      case (m_state)
        SPARE_PREVIOUS: do_op(TABLE_OP_CLAIM);
        SPARE_BUILD: do_op(TABLE_OP_BUILD_FAIL);
        SPARE_HOST: do_op(TABLE_OP_RELEASE);
        SPARE_READY: do_op(TABLE_OP_DISCARD);
        default: do_op(TABLE_OP_CANCEL);
      endcase
    end
    expect_state(SPARE_FREE, SOURCE_NONE, "to_free");
  endtask

  // slot 0 FREE, 1 PREVIOUS, 2 BUILD, 3 HOST, 4 READY, 5 to 7 ARMED from build, host, revert;
  // a build result is armed from BUILD (route 0), from READY (1) or by a host commit (2)
  task automatic goto_slot(int unsigned slot, int unsigned lane, int unsigned route = 0);
    to_free();
    case (slot)
      1, 7: begin
        do_op(TABLE_OP_CLAIM);
        do_op(TABLE_OP_HOST_COMMIT, lane);
        commit_now();
        expect_state(SPARE_PREVIOUS, SOURCE_REVERT, "goto previous");
        if (slot == 7) do_op(TABLE_OP_REVERT);
      end
      2, 4: begin
        do_op(TABLE_OP_BUILD_CLAIM, lane);
        if (slot == 4) do_op(TABLE_OP_BUILD_DONE);
      end
      5: begin
        do_op(TABLE_OP_BUILD_CLAIM, lane);
        if (route != 0) do_op(TABLE_OP_BUILD_DONE);
        if (route == 2) do_op(TABLE_OP_HOST_COMMIT, lane);
        else do_op(TABLE_OP_ARM_BUILD);
      end
      3, 6: begin
        do_op(TABLE_OP_CLAIM);
        if (slot == 6) do_op(TABLE_OP_HOST_COMMIT, lane);
      end
      default: ;
    endcase
    if (state_slot(m_state, m_source) != slot) fail($sformatf("could not reach slot %0d", slot));
    if (slot >= 2 && slot != 3 && m_lane != LANE_W'(lane)) fail("spare lane lost on the way");
  endtask

  task automatic host_access(bit write, int unsigned table_index, int unsigned addr, word_t wdata);
    host_queued = 1;
    host_queue_write = write;
    host_queue_table = table_index;
    host_queue_addr = addr;
    host_queue_wdata = wdata;
  endtask

  task automatic host_wait();
    for (int step = 0; host_queued || host_pending; step++) begin
      if (step == WAIT_LIMIT) $fatal(1, "host access still open after %0d cycles", step);
      tick();
    end
  endtask

  // every operation in every spare state
  task automatic test_op_matrix();
    $display("op matrix");
    for (int slot = 0; slot < STATE_COUNT; slot++) begin
      for (int code = 0; code < OP_COUNT; code++) begin
        for (int match = 0; match < 2; match++) begin
          int unsigned lane;
          lane = $urandom_range(LANES - 1);
          goto_slot(slot, lane, $urandom_range(2));
          op = table_op_e'(code);
          op_lane = LANE_W'(match != 0 ? lane : lane + 1);
          op_policy = commit_policy_e'($urandom_range(1));
          tick();
          quiet(2);
          if (m_armed) commit_now();
        end
      end
    end
  endtask

  // cancel, calibration reset and selection meeting in one cycle
  task automatic test_meetings();
    spare_state_e disarmed[5];
    spare_source_e disarmed_source[5];
    spare_state_e cancelled[5];
    int unsigned slots[5];
    int unsigned routes[5];
    $display("cancel and calibration reset around the selection");
    slots = '{5, 5, 5, 6, 7};
    routes = '{0, 1, 2, 0, 0};
    disarmed = '{SPARE_FREE, SPARE_FREE, SPARE_FREE, SPARE_HOST, SPARE_PREVIOUS};
    disarmed_source = '{SOURCE_NONE, SOURCE_NONE, SOURCE_NONE, SOURCE_HOST, SOURCE_REVERT};
    cancelled = '{SPARE_READY, SPARE_READY, SPARE_READY, SPARE_HOST, SPARE_PREVIOUS};
    for (int kind = 0; kind < 5; kind++) begin
      int unsigned lane;
      lane = $urandom_range(LANES - 1);

      // cancel before the selection returns the content to its own state
      goto_slot(slots[kind], lane, routes[kind]);
      do_op(TABLE_OP_CANCEL);
      expect_state(cancelled[kind],
                   disarmed_source[kind] == SOURCE_NONE ? SOURCE_BUILD : disarmed_source[kind],
                   "cancel");
      if (m_state != SPARE_HOST && m_lane != LANE_W'(lane)) fail("lane lost by the cancel");
      if (cancelled[kind] == SPARE_READY) begin
        // a cancelled build result can still be committed by the host, then reset away
        do_op(TABLE_OP_HOST_COMMIT, lane);
        expect_state(SPARE_ARMED, SOURCE_BUILD, "host commit after cancel");
        cal_reset = 1;
        tick();
        expect_state(SPARE_FREE, SOURCE_NONE, "cal_reset of a host-committed build result");
      end

      // cancel in the selection cycle: the selection wins
      goto_slot(slots[kind], lane, routes[kind]);
      tick();
      op = TABLE_OP_CANCEL;
      select_now = 1;
      select_index = 48'h1234_5678_9ABC;
      #1;
      if (ctrl.op_refuse !== 1'b1 || ctrl.commit_done !== 1'b1) fail("cancel beat the selection");
      #1;
      tick();
      expect_state(SPARE_PREVIOUS, SOURCE_REVERT, "cancel in selection");
      if (ctrl.commit_index !== 48'h1234_5678_9ABC) fail("commit index after cancel");
      quiet(WRITE_FENCE);

      // calibration reset before the selection
      goto_slot(slots[kind], lane, routes[kind]);
      tick();
      cal_reset = 1;
      tick();
      expect_state(disarmed[kind], disarmed_source[kind], "cal_reset before selection");
      if (select.armed !== 1'b0) fail("armed after cal_reset");

      // calibration reset in the selection cycle: the commit completes
      goto_slot(slots[kind], lane, routes[kind]);
      tick();
      cal_reset = 1;
      select_now = 1;
      select_index = 48'hABCD;
      tick();
      expect_state(SPARE_PREVIOUS, SOURCE_REVERT, "cal_reset in selection");
      quiet(2);

      // calibration reset after the selection leaves PREVIOUS alone
      goto_slot(slots[kind], lane, routes[kind]);
      select_now = 1;
      tick();
      cal_reset = 1;
      tick();
      expect_state(SPARE_PREVIOUS, SOURCE_REVERT, "cal_reset after selection");
    end

    // calibration reset in the other states
    goto_slot(2, 1);
    cal_reset = 1;
    tick();
    expect_state(SPARE_FREE, SOURCE_NONE, "cal_reset in BUILD");
    goto_slot(4, 1);
    cal_reset = 1;
    tick();
    expect_state(SPARE_FREE, SOURCE_NONE, "cal_reset in READY");
    goto_slot(3, 1);
    cal_reset = 1;
    tick();
    expect_state(SPARE_HOST, SOURCE_HOST, "cal_reset in HOST");
    goto_slot(1, 1);
    cal_reset = 1;
    tick();
    expect_state(SPARE_PREVIOUS, SOURCE_REVERT, "cal_reset in PREVIOUS");

    // the calibration reset beats the build claim in its cycle
    to_free();
    op = TABLE_OP_BUILD_CLAIM;
    cal_reset = 1;
    tick();
    expect_state(SPARE_FREE, SOURCE_NONE, "claim in cal_reset from FREE");
    goto_slot(1, 2 % LANES);
    op = TABLE_OP_BUILD_CLAIM;
    op_lane = LANE_W'(3 % LANES);
    cal_reset = 1;
    tick();
    expect_state(SPARE_PREVIOUS, SOURCE_REVERT, "claim in cal_reset from PREVIOUS");
    if (ctrl.spare_lane !== LANE_W'(2 % LANES)) fail("claim in cal_reset moved the lane");
  endtask

  // no operation is taken while the sweep runs
  task automatic test_sweep_ops();
    int unsigned refused;
    $display("operations during the init sweep");
    apply_reset(2);
    refused = 0;
    for (int step = 0; model_init_busy(); step++) begin
      op = table_op_e'(1 + step % (OP_COUNT - 1));
      op_lane = LANE_W'(step);
      #1;
      if (ctrl.op_refuse === 1'b1 && ctrl.op_accept === 1'b0) refused++;
      tick();
    end
    if (refused != WORDS)
      fail($sformatf("%0d of %0d operations refused in the sweep", refused, WORDS));
    expect_state(SPARE_FREE, SOURCE_NONE, "after operations in the sweep");
    do_op(TABLE_OP_CLAIM);
    expect_state(SPARE_HOST, SOURCE_HOST, "claim after the sweep");
    to_free();
  endtask

  // revert twice restores the newer table
  task automatic test_revert();
    int unsigned lane;
    int unsigned old_table;
    int unsigned new_table;
    logic [GEN_W-1:0] generation;
    $display("revert");
    lane = LANES - 1;
    to_free();
    old_table  = m_table_of_lane[lane];
    new_table  = m_spare;
    generation = map.generation;
    do_op(TABLE_OP_CLAIM);
    do_op(TABLE_OP_HOST_COMMIT, lane);
    commit_now();
    do_op(TABLE_OP_REVERT);
    commit_now();
    if (map.table_of_lane[lane] !== TABLE_W'(old_table) || map.spare_table !== TABLE_W'(new_table))
    begin
      fail("first revert did not restore the old table");
    end
    do_op(TABLE_OP_REVERT);
    commit_now();
    if (map.table_of_lane[lane] !== TABLE_W'(new_table)) fail("second revert");
    if (map.generation !== generation + GEN_W'(3)) fail("generation after two reverts");
    if (map.lane_generation[lane] !== generation + GEN_W'(3)) fail("lane generation");
  endtask

  // host write against the build claim, and writes held by the fence
  task automatic test_host_writes();
    int unsigned retired;
    int unsigned addr;
    word_t old_word;
    $display("host writes");

    // write and claim in one cycle: the claim wins and the write is refused
    to_free();
    host_access(1, m_spare, 3 % WORDS, 32'hDEAD_BEEF);
    host_expect_forced = 1;
    host_expect_error = 1;
    op = TABLE_OP_BUILD_CLAIM;
    op_lane = '0;
    tick();
    host_wait();
    if (host_last_error !== 1'b1) fail("host write won over the build claim");
    expect_state(SPARE_BUILD, SOURCE_BUILD, "claim against host write");

    // writes to a live table and to the spare in BUILD are refused
    host_access(1, m_table_of_lane[0], 0, 32'h1);
    host_wait();
    if (host_last_error !== 1'b1) fail("write to a live table");
    host_access(1, m_spare, 0, 32'h2);
    host_wait();
    if (host_last_error !== 1'b1) fail("write to the spare in BUILD");

    // a write in FREE turns the spare to HOST and reads back
    to_free();
    addr = WORDS - 1;
    host_access(1, m_spare, addr, 32'h0BAD_F00D);
    host_wait();
    if (host_last_error !== 1'b0) fail("write in FREE refused");
    expect_state(SPARE_HOST, SOURCE_HOST, "write in FREE");
    host_access(0, m_spare, addr, 0);
    host_wait();
    if (host_last_rdata !== 32'h0BAD_F00D) fail("read back of the host write");

    // lane reads of the retired table see old data while a write waits on the fence
    do_op(TABLE_OP_HOST_COMMIT, 0);
    tick();
    retired = m_table_of_lane[0];
    old_word = m_mem[retired][addr];
    select_now = 1;
    select_index = 48'h77;
    tick();
    host_access(1, retired, addr, ~old_word);
    lane_force = 1;
    lane_force_table = retired;
    lane_force_addr = addr;
    quiet(2);
    lane_force = 0;
    host_wait();
    if (host_last_error !== 1'b0) fail("write to PREVIOUS refused");
    if (m_mem[retired][addr] !== ~old_word) fail("model missed the write");

    // build writes wait for the fence
    to_free();
    do_op(TABLE_OP_CLAIM);
    do_op(TABLE_OP_HOST_COMMIT, 1);
    tick();
    select_now = 1;
    tick();
    do_op(TABLE_OP_BUILD_CLAIM, 1);
    build_write_rate = 100;
    quiet(WRITE_FENCE + 4);
    agents_off();
    if (fence_write_waits == 0) fail("no build write met the fence");
  endtask

  // host reads of the spare while the build streams writes
  task automatic test_read_during_build();
    $display("host reads during build writes");
    to_free();
    do_op(TABLE_OP_BUILD_CLAIM, 2 % LANES);
    build_sequential = 1;
    build_write_rate = 100;
    build_read_rate  = 100;
    for (int count = 0; count < 40; count++) begin
      host_access(0, count % 3 == 0 ? $urandom_range(TABLES - 1) : m_spare,
                  (build_next_addr + count % 4) % WORDS, 0);
      host_wait();
      if (host_last_latency > HOST_READ_LIMIT) fail("slow host read");
    end
    agents_off();
    build_sequential = 0;
    do_op(TABLE_OP_ARM_BUILD);
    expect_state(SPARE_ARMED, SOURCE_BUILD, "arm from BUILD");
    commit_now();
  endtask

  // window and build access right after the reset and inside the sweep
  task automatic test_sweep_access();
    int unsigned start;
    $display("access during the init sweep");
    apply_reset(3);
    host_access(0, 0, 1 % WORDS, 0);
    start = cycle;
    host_wait();
    if (cycle - start < WORDS || host_last_rdata !== identity(1 % WORDS)) begin
      fail("first-cycle host read");
    end
    apply_reset(2);
    quiet(WORDS / 2);
    host_access(1, LANES, 2 % WORDS, 32'h5555_AAAA);
    build_read_rate = 100;
    host_wait();
    if (host_last_error !== 1'b0) fail("write pending at the end of the sweep");
    agents_off();
    host_access(0, LANES, 2 % WORDS, 0);
    host_wait();
    if (host_last_rdata !== 32'h5555_AAAA) fail("write during sweep not stored");
    if (m_state != SPARE_HOST) fail("write during sweep did not claim");
  endtask

  task automatic test_random(int unsigned cycles);
    $display("random, %0d cycles", cycles);
    random_control = 1;
    host_auto = 1;
    for (int step = 0; step < cycles; step++) begin
      if (step % 4000 == 0) begin
        op_rate = $urandom_range(5, 40);
        select_rate = $urandom_range(2, 50);
        cal_reset_rate = $urandom_range(0, 20);
        build_write_rate = $urandom_range(0, 100);
        build_read_rate = $urandom_range(0, 100);
        host_rate = $urandom_range(5, 60);
        host_write_percent = $urandom_range(10, 70);
        host_spare_percent = $urandom_range(30, 90);
        lane_rate = $urandom_range(20, 100);
      end
      if (step % 9973 == 9000) begin
        apply_reset($urandom_range(1, 4));
      end
      random_control_inputs();
      tick();
    end
    agents_off();
    random_control = 0;
  endtask

  initial begin
    int unsigned seed;
    int unsigned missing;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tables bench: LANES %0d CODE_W %0d", LANES, CODE_W);
    op = TABLE_OP_NONE;
    op_lane = '0;
    op_policy = POLICY_IMMEDIATE;
    cal_reset = 0;
    select_now = 0;
    select_index = '0;
    select_timeout = 0;
    host_request = 0;
    host_write = 0;
    host_table = '0;
    host_addr = '0;
    host_wdata = '0;
    build_write_valid = 0;
    build_write_addr = '0;
    build_write_data = '0;
    build_read_valid = 0;
    build_read_table = '0;
    build_read_addr = '0;
    lane_enable = '0;
    lane_addr = '0;
    cycle = 0;
    errors = 0;
    host_auto = 0;
    host_expect_forced = 0;
    host_rate = 0;
    host_write_percent = 0;
    host_spare_percent = 0;
    build_write_rate = 0;
    build_read_rate = 0;
    build_sequential = 0;
    build_next_addr = 0;
    lane_rate = 60;
    lane_force = 0;
    build_write_wait = 0;
    build_read_wait = 0;
    op_rate = 0;
    select_rate = 0;
    cal_reset_rate = 0;
    random_control = 0;
    #1;

    test_sweep_access();
    test_sweep_ops();
    test_op_matrix();
    test_meetings();
    test_revert();
    test_host_writes();
    test_read_during_build();
    test_random(RANDOM_CYCLES);

    // directed coverage
    missing = 0;
    for (int slot = 0; slot < STATE_COUNT; slot++) begin
      for (int code = 1; code < OP_COUNT; code++) begin
        if (covered[slot][code][0] + covered[slot][code][1] == 0) missing++;
      end
    end
    if (missing != 0) fail($sformatf("%0d state and operation pairs never tried", missing));
    if (cancel_in_select == 0 || cal_reset_in_select == 0) fail("meeting cases not hit");
    if (spare_reads_in_build == 0) fail("no build read of the spare in BUILD");
    for (int kind = 0; kind < ARM_KINDS; kind++) begin
      if (cal_reset_armed[kind] == 0 || cancel_armed[kind] == 0) begin
        fail($sformatf("arming kind %0d never met a calibration reset or a cancel", kind));
      end
    end
    if (ops_in_sweep == 0 || claims_in_cal_reset == 0) fail("sweep or claim meeting not hit");
    $display("commits %0d, host accesses %0d, build writes %0d, cancel in selection %0d", commits,
             host_done_count, build_write_count, cancel_in_select);
    if (errors != 0) $fatal(1, "FAILED with %0d errors", errors);
    $display("PASSED");
    $finish;
  end

endmodule
