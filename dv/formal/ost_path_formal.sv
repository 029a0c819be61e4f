// the spare properties are proven in their own task and assumed in the lookup task
`ifdef PROOF_SPARE
`define SPARE_CHECK assert
`elsif ASSUME_SPARE
`define SPARE_CHECK assume
`endif

module ost_path_formal #(
    parameter int unsigned LANES = 4,
    parameter int unsigned CODE_W = 6,
    // bounds in cycles from the first waiting cycle to the answer
    parameter int unsigned HOST_READ_BOUND = 5,
    parameter int unsigned HOST_WRITE_BOUND = 5,
    parameter int unsigned BUILD_READ_BOUND = 3
) (
    input logic clk,
    input logic rst_n,

    // ADC port
    input logic [LANES-1:0][CODE_W-1:0] adc_code,
    input logic [LANES-1:0] adc_overrange,
    input logic adc_valid,
    input logic acq_boundary,
    input logic overrange_mode,
    input logic [ost_pkg::LFSR_W-1:0] lfsr_seed,
    input logic [31:0] timeout,

    // scheduler and register side
    input logic [$clog2(LANES)-1:0] target_lane,
    input logic record_open,
    input logic [LANES-1:0][$clog2(LANES)-1:0] order_pending,
    input logic order_apply,
    input logic [3:0] op,
    input logic [$clog2(LANES)-1:0] op_lane,
    input logic op_policy,
    input logic cal_reset,

    // table window
    input logic host_request,
    input logic host_write,
    input logic [$clog2(LANES+1)-1:0] host_table_index,
    input logic [CODE_W-2:0] host_addr,
    input logic [2*ost_pkg::ENTRY_W-1:0] host_wdata,

    // build port
    input logic build_write_valid,
    input logic [CODE_W-2:0] build_write_addr,
    input logic [2*ost_pkg::ENTRY_W-1:0] build_write_data,
    input logic build_read_valid,
    input logic [$clog2(LANES+1)-1:0] build_read_table,
    input logic [CODE_W-2:0] build_read_addr
);

  import ost_pkg::*;

  localparam int unsigned TABLES = LANES + 1;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TABLE_W = $clog2(TABLES);
  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned DATA_W = 2 * ENTRY_W;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned WAIT_W = 5;

  logic [LANES-1:0][ENTRY_W-1:0] out_sample;
  logic out_valid;
  logic out_marker;
  logic [GEN_W-1:0] out_generation;
  logic [LANES-1:0] out_overrange;

  ost_word_if #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) word ();
  ost_tap_if #(.CODE_W(CODE_W)) tap ();
  ost_map_if #(.LANES(LANES)) map ();
  ost_select_if commit_select ();
  ost_lane_read_if #(
      .TABLES(TABLES),
      .ADDR_W(ADDR_W)
  ) lane_read ();
  ost_table_host_if #(
      .TABLES(TABLES),
      .ADDR_W(ADDR_W)
  ) table_host ();
  ost_table_build_if #(
      .TABLES(TABLES),
      .ADDR_W(ADDR_W)
  ) table_build ();
  ost_table_ctrl_if #(.LANES(LANES)) table_ctrl ();
  ost_ingress_ctrl_if #(.LANES(LANES)) ingress_ctrl ();

  assign ingress_ctrl.target_lane = target_lane;
  assign ingress_ctrl.record_open = record_open;
  assign ingress_ctrl.order_pending = order_pending;
  assign ingress_ctrl.order_apply = order_apply;

  assign table_ctrl.op = table_op_e'(op);
  assign table_ctrl.op_lane = op_lane;
  assign table_ctrl.op_policy = commit_policy_e'(op_policy);
  assign table_ctrl.cal_reset = cal_reset;

  assign table_host.request = host_request;
  assign table_host.write = host_write;
  assign table_host.table_index = host_table_index;
  assign table_host.addr = host_addr;
  assign table_host.wdata = host_wdata;

  assign table_build.write_valid = build_write_valid;
  assign table_build.write_addr = build_write_addr;
  assign table_build.write_data = build_write_data;
  assign table_build.read_valid = build_read_valid;
  assign table_build.read_table = build_read_table;
  assign table_build.read_addr = build_read_addr;

  ost_ingress #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_code      (adc_code),
      .adc_overrange (adc_overrange),
      .adc_valid     (adc_valid),
      .acq_boundary  (acq_boundary),
      .init_busy     (table_ctrl.init_busy),
      .overrange_mode(overrange_mode),
      .lfsr_seed     (lfsr_seed),
      .timeout       (timeout),
      .ctrl          (ingress_ctrl),
      .select        (commit_select),
      .word          (word),
      .tap           (tap)
  );

  ost_correct #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_correct (
      .clk           (clk),
      .rst_n         (rst_n),
      .word          (word),
      .map           (map),
      .lane_read     (lane_read),
      .out_valid     (out_valid),
      .out_sample    (out_sample),
      .out_marker    (out_marker),
      .out_generation(out_generation),
      .out_overrange (out_overrange)
  );

  ost_tables #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_tables (
      .clk      (clk),
      .rst_n    (rst_n),
      .map      (map),
      .select   (commit_select),
      .lane_read(lane_read),
      .host     (table_host),
      .build    (table_build),
      .ctrl     (table_ctrl)
  );

  // environment
  logic started = 1'b0;
  logic past_rst_n = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    past_rst_n <= rst_n;
  end

  function automatic logic is_permutation(input logic [LANES-1:0][LANE_W-1:0] order);
    logic [LANES-1:0] seen;
    seen = '0;
    for (int slot = 0; slot < LANES; slot++) begin
      seen[order[slot]] = 1'b1;
    end
    return &seen;
  endfunction

  logic host_request_q;
  logic host_done_q;
  logic [TABLE_W+ADDR_W+DATA_W:0] host_command;
  logic [TABLE_W+ADDR_W+DATA_W:0] host_command_q;
  logic build_read_waiting_q;
  logic [TABLE_W+ADDR_W-1:0] build_read_command;
  logic [TABLE_W+ADDR_W-1:0] build_read_command_q;
  logic build_write_waiting_q;

  assign host_command = {host_write, host_table_index, host_addr, host_wdata};
  assign build_read_command = {build_read_table, build_read_addr};

  always_ff @(posedge clk) begin
    host_request_q <= host_request && !table_host.done;
    host_done_q <= table_host.done;
    host_command_q <= host_command;
    build_read_waiting_q <= build_read_valid && !table_build.read_ready;
    build_read_command_q <= build_read_command;
    build_write_waiting_q <= build_write_valid && !table_build.write_ready;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (order_apply) begin
      assume (is_permutation(order_pending));
    end
    // the register window holds a request until it is done and drops it for a cycle after
    if (started && past_rst_n && rst_n) begin
      if (host_request_q) begin
        assume (host_request && host_command == host_command_q);
      end
      if (host_done_q) begin
        assume (!host_request);
      end
      if (build_read_waiting_q) begin
        assume (build_read_valid && build_read_command == build_read_command_q);
      end
      if (build_write_waiting_q) begin
        assume (build_write_valid);
      end
    end
  end

  // word of each table at the watched address, which keeps its free initial value
  logic [ADDR_W-1:0] watch_addr;
  logic [TABLES-1:0][DATA_W-1:0] lane_copy_word;
  logic [TABLES-1:0][DATA_W-1:0] host_copy_word;

  always_ff @(posedge clk) begin
    watch_addr <= watch_addr;
  end

  for (genvar index = 0; index < TABLES; index++) begin : g_watch
    always_comb begin
      assume (u_tables.g_bank[index].u_bank.u_lane_copy.watch_addr == watch_addr);
      assume (u_tables.g_bank[index].u_bank.u_host_copy.watch_addr == watch_addr);
    end
    assign lane_copy_word[index] = u_tables.g_bank[index].u_bank.u_lane_copy.watch_word;
    assign host_copy_word[index] = u_tables.g_bank[index].u_bank.u_host_copy.watch_word;
  end

  // expected output: the entry of table map(lane, t) for the code, at the word's time t
  logic [LANES-1:0] word_care;
  logic [LANES-1:0][ENTRY_W-1:0] word_expect;

  always_comb begin
    logic [CODE_W-1:0] code;
    logic [DATA_W-1:0] entry_word;
    for (int slot = 0; slot < LANES; slot++) begin
      code = '0;
      entry_word = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (word.slot_lane[slot] == LANE_W'(lane)) begin
          code = word.code[lane];
          for (int index = 0; index < TABLES; index++) begin
            if (map.table_of_lane[lane] == TABLE_W'(index)) begin
              entry_word = lane_copy_word[index];
            end
          end
        end
      end
      word_care[slot] = code[CODE_W-1:1] == watch_addr;
      word_expect[slot] = code[0] ? entry_word[DATA_W-1:ENTRY_W] : entry_word[ENTRY_W-1:0];
    end
  end

  logic [LATENCY:1] ref_valid;
  logic [LATENCY:1] ref_marker;
  logic [LATENCY:1][GEN_W-1:0] ref_generation;
  logic [LATENCY:1][LANES-1:0] ref_care;
  logic [LATENCY:1][LANES-1:0][ENTRY_W-1:0] ref_sample;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_valid <= '0;
    end else begin
      ref_valid <= {ref_valid[LATENCY-1:1], word.valid};
    end
    ref_marker <= {ref_marker[LATENCY-1:1], word.marker};
    ref_generation <= {ref_generation[LATENCY-1:1], map.generation};
    ref_care <= {ref_care[LATENCY-1:1], word_care};
    ref_sample <= {ref_sample[LATENCY-1:1], word_expect};
  end

  // host and build reads: the word of the table at the read's cycle, 0 past the last table
  function automatic logic [DATA_W-1:0] table_word(input logic [TABLE_W-1:0] table_index);
    table_word = '0;
    for (int index = 0; index < TABLES; index++) begin
      if (table_index == TABLE_W'(index)) begin
        table_word = host_copy_word[index];
      end
    end
  endfunction

  logic [2:1] host_read_care;
  logic [2:1][DATA_W-1:0] host_read_expect;
  logic [2:1] build_read_care;
  logic [2:1][DATA_W-1:0] build_read_expect;

  always_ff @(posedge clk) begin
    host_read_care <= {
      host_read_care[1], u_tables.host_read_go && host_addr == watch_addr
    };
    host_read_expect <= {host_read_expect[1], table_word(host_table_index)};
    build_read_care <= {
      build_read_care[1], u_tables.build_read_go && build_read_addr == watch_addr
    };
    build_read_expect <= {build_read_expect[1], table_word(build_read_table)};
  end

  // map of the last cycle
  logic [LANES*TABLE_W+TABLES*LANE_W+TABLES+TABLE_W+GEN_W+LANES*GEN_W-1:0] map_view;
  logic [LANES*TABLE_W+TABLES*LANE_W+TABLES+TABLE_W+GEN_W+LANES*GEN_W-1:0] map_view_q;
  logic [TABLE_W-1:0] spare_table_q;
  logic [GEN_W-1:0] generation_q;
  logic [INDEX_W-1:0] commit_index_q;
  logic select_q;
  logic selected_q;

  assign map_view = {
    map.table_of_lane,
    map.lane_of_table,
    map.table_live,
    map.spare_table,
    map.generation,
    map.lane_generation
  };

  always_ff @(posedge clk) begin
    map_view_q <= map_view;
    spare_table_q <= map.spare_table;
    generation_q <= map.generation;
    commit_index_q <= table_ctrl.commit_index;
    select_q <= commit_select.select;
    if (!rst_n || commit_select.arm_start) begin
      selected_q <= 1'b0;
    end else if (commit_select.select) begin
      selected_q <= 1'b1;
    end
  end

  // selection rule at the port: the candidate of cycle p is selected in p+1 when the policy is
  // immediate, when acq_boundary is high with it or was high without a word since the arming cycle
  // a, or when the timeout T is nonzero and p - a >= T
  localparam int unsigned AGE_W = 34;

  logic presented_q;
  logic boundary_q;
  logic pulse_since_arm;
  logic pulse_since_arm_q;
  logic [AGE_W-1:0] arm_age;
  logic [31:0] arm_timeout;
  logic by_pulse;
  logic by_timeout;
  logic expect_select;

  always_ff @(posedge clk) begin
    presented_q <= rst_n && adc_valid && !table_ctrl.init_busy;
    boundary_q <= acq_boundary;
    pulse_since_arm_q <= pulse_since_arm && !commit_select.arm_start;
    if (!rst_n) begin
      pulse_since_arm <= 1'b0;
    end else if (commit_select.arm_start) begin
      pulse_since_arm <= acq_boundary && !adc_valid;
    end else if (acq_boundary && !adc_valid) begin
      pulse_since_arm <= 1'b1;
    end
    if (commit_select.arm_start) begin
      arm_age <= AGE_W'(1);
      arm_timeout <= timeout;
    end else if (!(&arm_age)) begin
      arm_age <= arm_age + 1'b1;
    end
  end

  assign by_pulse = boundary_q || pulse_since_arm_q;
  assign by_timeout = arm_timeout != '0 && arm_age >= AGE_W'(arm_timeout) + AGE_W'(1);
  assign expect_select = presented_q && commit_select.armed &&
      (commit_select.policy == POLICY_IMMEDIATE || by_pulse || by_timeout);

  // map well formed
  logic map_ok;

  always_comb begin
    logic [TABLES-1:0] used;
    logic [TABLE_W-1:0] table_index;
    used   = '0;
    map_ok = 32'(map.spare_table) < TABLES;
    for (int lane = 0; lane < LANES; lane++) begin
      table_index = map.table_of_lane[lane];
      if (32'(table_index) >= TABLES || used[table_index] || table_index == map.spare_table ||
          32'(map.lane_of_table[table_index]) != lane) begin
        map_ok = 1'b0;
      end else begin
        used[table_index] = 1'b1;
      end
    end
    for (int index = 0; index < TABLES; index++) begin
      if (map.table_live[index] != (TABLE_W'(index) != map.spare_table) ||
          used[index] != map.table_live[index]) begin
        map_ok = 1'b0;
      end
    end
  end

  // waits
  logic [WAIT_W-1:0] host_read_wait;
  logic [WAIT_W-1:0] host_write_wait;
  logic [WAIT_W-1:0] build_read_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !host_request || host_write || table_host.done || table_ctrl.init_busy) begin
      host_read_wait <= '0;
    end else if (!(&host_read_wait)) begin
      host_read_wait <= host_read_wait + 1'b1;
    end
    if (!rst_n || !host_request || !host_write || table_host.done || table_ctrl.init_busy ||
        table_ctrl.op != TABLE_OP_NONE) begin
      host_write_wait <= '0;
    end else if (!(&host_write_wait)) begin
      host_write_wait <= host_write_wait + 1'b1;
    end
    if (!rst_n || !build_read_valid || table_build.read_ready || table_ctrl.init_busy) begin
      build_read_wait <= '0;
    end else if (!(&build_read_wait)) begin
      build_read_wait <= build_read_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started) begin
`ifdef PROOF_LOOKUP
      // every output sample equals map(lane, t)[code]
      if (rst_n) begin
        assert (out_valid == ref_valid[LATENCY]);
      end
      if (out_valid) begin
        assert (out_marker == ref_marker[LATENCY]);
        assert (out_generation == ref_generation[LATENCY]);
        for (int slot = 0; slot < LANES; slot++) begin
          if (ref_care[LATENCY][slot]) begin
            assert (out_sample[slot] == ref_sample[LATENCY][slot]);
          end
        end
      end
`endif
`ifdef PROOF_COMMIT
      // the map changes exactly where the marked word enters, whose index is recorded
      if (past_rst_n) begin
        if (map_view != map_view_q || table_ctrl.commit_index != commit_index_q) begin
          assert (word.valid && word.marker);
        end
        if (word.marker) begin
          assert (word.valid && map_view != map_view_q);
          assert (table_ctrl.commit_index == word.index);
          assert (map.generation == generation_q + GEN_W'(1));
        end
        if (select_q) begin
          assert (word.marker && !commit_select.armed);
          assert (table_ctrl.spare_state == SPARE_PREVIOUS);
        end
      end
      // a selection is taken once per arming and completes in its cycle
      if (rst_n && commit_select.select) begin
        assert (commit_select.armed && !selected_q);
        assert (table_ctrl.commit_done);
        assert (!(table_ctrl.op == TABLE_OP_CANCEL && table_ctrl.op_accept));
      end
      if (selected_q) begin
        assert (!commit_select.armed);
      end
      if (rst_n && commit_select.arm_start) begin
        assert (!commit_select.armed);
      end
`endif
`ifdef PROOF_SELECT
      // the commit word is the one that the selection rule names
      if (rst_n && past_rst_n) begin
        assert (commit_select.select == expect_select);
        assert (commit_select.select_timeout == (expect_select &&
            commit_select.policy == POLICY_BOUNDARY && !by_pulse));
      end
      // the timeout and boundary memory of ingress against the rule, for the induction
      if (rst_n && commit_select.armed) begin
        assert (!table_ctrl.init_busy && arm_age != '0);
        assert (u_ingress.timeout_enabled == (arm_timeout != '0));
        assert (u_ingress.boundary_held == pulse_since_arm_q);
        if (arm_timeout != '0) begin
          assert (AGE_W'(u_ingress.timeout_left) == (arm_age <= AGE_W'(arm_timeout) ?
              AGE_W'(arm_timeout) + AGE_W'(1) - arm_age : '0));
        end
      end
`endif
`ifdef SPARE_CHECK
      // one spare, never read by a lane, and no table write where a lane may read
      `SPARE_CHECK (map_ok);
      for (int index = 0; index < TABLES; index++) begin
        if (lane_read.enable[index]) begin
          `SPARE_CHECK (TABLE_W'(index) != spare_table_q);
        end
        if (u_tables.bank_write[index] && !u_tables.sweep_q) begin
          `SPARE_CHECK (TABLE_W'(index) == map.spare_table);
          `SPARE_CHECK (!map.table_live[index] && !lane_read.enable[index]);
        end
      end
`endif
`ifdef PROOF_READS
      // both copies of a table agree once the sweep has run, and reads return the word
      if (!u_tables.sweep_q || u_tables.sweep_addr_q > watch_addr) begin
        assert (lane_copy_word == host_copy_word);
      end
      if (rst_n && past_rst_n && table_host.done && host_read_care[2]) begin
        assert (table_host.rdata == host_read_expect[2]);
      end
      if (rst_n && past_rst_n && table_build.read_data_valid && build_read_care[2]) begin
        assert (table_build.read_data == build_read_expect[2]);
      end
`endif
`ifdef PROOF_COVER
      // the proofs are not vacuous: a marked word with a watched entry after a commit, a write
      // into the retired table once the fence ends, and waits at their bounds
      cover (out_valid && out_marker && ref_care[LATENCY] != '0 && out_generation == GEN_W'(1));
      cover (u_tables.write_go && map.generation == GEN_W'(1) && !u_tables.fence &&
          $past(u_tables.fence));
      cover (commit_select.select_timeout && arm_timeout > 32'd2);
      cover (commit_select.select && pulse_since_arm_q && !boundary_q);
      cover (host_read_wait == WAIT_W'(HOST_READ_BOUND));
      cover (build_read_wait == WAIT_W'(BUILD_READ_BOUND));
`endif
`ifdef PROOF_WAITS
      assert (host_read_wait <= WAIT_W'(HOST_READ_BOUND));
      assert (host_write_wait <= WAIT_W'(HOST_WRITE_BOUND));
      assert (build_read_wait <= WAIT_W'(BUILD_READ_BOUND));
`endif
    end
  end

endmodule
