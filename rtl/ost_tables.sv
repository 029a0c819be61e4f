module ost_tables #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,
    ost_map_if.source map,
    ost_select_if.tables select,
    ost_lane_read_if.tables lane_read,
    ost_table_host_if.tables host,
    ost_table_build_if.tables build,
    ost_table_ctrl_if.tables ctrl
);

  import ost_pkg::*;

  localparam int unsigned TABLES = LANES + 1;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned TABLE_W = $clog2(TABLES);
  localparam int unsigned ADDR_W = CODE_W - 1;
  localparam int unsigned WORDS = 2 ** ADDR_W;
  localparam int unsigned DATA_W = 2 * ENTRY_W;

  spare_state_e spare_state;
  spare_source_e spare_source;
  logic [LANE_W-1:0] spare_lane;
  logic fence;

  // init sweep
  logic sweep_q;
  logic [ADDR_W-1:0] sweep_addr_q;
  logic init_busy;
  logic [DATA_W-1:0] sweep_data;

  // host side
  logic host_pending_q;
  logic host_done_q;
  logic host_error_q;
  logic [DATA_W-1:0] host_rdata_q;
  logic host_read_s1_q;
  logic [TABLE_W-1:0] host_table_s1_q;
  logic host_write_request;
  logic host_read_request;
  logic host_write_decide;
  logic host_write_legal;
  logic host_write_go;
  logic host_write_error;
  logic host_read_go;
  logic host_write_pulse_q;

  // build side
  logic build_write_owner;
  logic build_write_go;
  logic build_read_go;
  logic build_read_s1_q;
  logic [TABLE_W-1:0] build_table_s1_q;
  logic build_data_valid_q;
  logic [DATA_W-1:0] build_data_q;

  // host copy arbitration
  logic write_go;
  logic write_last_q;
  logic spare_read_waiting;
  logic write_yield;
  logic host_read_spare;
  logic build_read_spare;
  logic read_collision;
  logic host_turn_q;
  logic [ADDR_W-1:0] write_addr;
  logic [DATA_W-1:0] write_data;

  logic [TABLES-1:0] bank_write;
  logic [TABLES-1:0] bank_host_read;
  logic [TABLES-1:0][ADDR_W-1:0] bank_host_addr;
  logic [TABLES-1:0][DATA_W-1:0] bank_host_data;

  // init sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_q <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_q) begin
      sweep_addr_q <= sweep_addr_q + ADDR_W'(1);
      if (sweep_addr_q == ADDR_W'(WORDS - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  // inside, the sweep flag alone gates the memories, to keep the reset out of the address paths
  assign init_busy = !rst_n || sweep_q;
  assign sweep_data = {
    ENTRY_W'({sweep_addr_q, 1'b1}) << ENTRY_FRAC_W, ENTRY_W'({sweep_addr_q, 1'b0}) << ENTRY_FRAC_W
  };

  // spare state, map and commit
  ost_tables_spare #(
      .LANES (LANES),
      .TABLES(TABLES)
  ) u_spare (
      .clk              (clk),
      .rst_n            (rst_n),
      .op               (ctrl.op),
      .op_lane          (ctrl.op_lane),
      .op_policy        (ctrl.op_policy),
      .cal_reset        (ctrl.cal_reset),
      .sweep            (sweep_q),
      .op_accept        (ctrl.op_accept),
      .op_refuse        (ctrl.op_refuse),
      .host_write_accept(host_write_go),
      .select           (select),
      .map              (map),
      .spare_state      (spare_state),
      .spare_source     (spare_source),
      .spare_lane       (spare_lane),
      .armed            (ctrl.armed),
      .fence            (fence),
      .commit_done      (ctrl.commit_done),
      .commit_lane      (ctrl.commit_lane),
      .commit_timeout   (ctrl.commit_timeout),
      .commit_index     (ctrl.commit_index)
  );

  // requests
  assign host_write_request = host.request && host.write && !host_pending_q && !sweep_q;
  assign host_read_request = host.request && !host.write && !host_pending_q && !sweep_q;
  assign host_read_spare = host_read_request && host.table_index == map.spare_table;
  assign build_read_spare = build.read_valid && !sweep_q && build.read_table == map.spare_table;

  // a host write waits for a cycle without an operation, so that it always meets a settled state
  assign host_write_decide = host_write_request && ctrl.op == TABLE_OP_NONE;
  assign host_write_legal = host.table_index == map.spare_table &&
      (spare_state == SPARE_FREE || spare_state == SPARE_PREVIOUS || spare_state == SPARE_HOST);
  assign host_write_error = host_write_decide && !host_write_legal;

  // writes go first, but never twice in a row while a read of the spare waits
  assign spare_read_waiting = host_read_spare || build_read_spare;
  assign write_yield = write_last_q && spare_read_waiting;

  assign host_write_go = host_write_decide && host_write_legal && !fence && !write_yield;
  assign build_write_owner = spare_state == SPARE_BUILD;
  assign build_write_go = build.write_valid && build_write_owner && !sweep_q && !fence &&
      !write_yield;
  assign write_go = host_write_go || build_write_go;

  // writes from outside the build state are taken and dropped, so a build cut off by a
  // calibration reset cannot stall
  assign build.write_ready = !sweep_q && (!build_write_owner || (!fence && !write_yield));

  // The owner alone picks the write word, as host and build writes never go in the same spare state.
  // This keeps the APB decode off the address and data of every macro.
  assign write_addr = build_write_owner ? build.write_addr : host.addr;
  assign write_data = build_write_owner ? build.write_data : host.wdata;

  // reads of one host copy from both sides take turns
  assign read_collision = host_read_request && build.read_valid &&
      host.table_index == build.read_table;

  assign host_read_go = host_read_request && !(write_go && host_read_spare) &&
      !(read_collision && !host_turn_q);
  assign build_read_go = build.read_valid && !sweep_q && !(write_go && build_read_spare) &&
      !(read_collision && host_turn_q);
  assign build.read_ready = build_read_go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_last_q <= 1'b0;
      host_turn_q  <= 1'b0;
    end else begin
      write_last_q <= write_go;
      if (read_collision && !(write_go && host_read_spare)) begin
        host_turn_q <= !host_turn_q;
      end
    end
  end

  // banks
  always_comb begin
    for (int unsigned index = 0; index < TABLES; index++) begin
      bank_write[index] = sweep_q || (write_go && map.spare_table == TABLE_W'(index));
      bank_host_read[index] = 1'b0;
      bank_host_addr[index] = build.read_addr;
      if (host_read_go && host.table_index == TABLE_W'(index)) begin
        bank_host_read[index] = 1'b1;
        bank_host_addr[index] = host.addr;
      end
      if (build_read_go && build.read_table == TABLE_W'(index)) begin
        bank_host_read[index] = 1'b1;
      end
    end
  end

  for (genvar index = 0; index < TABLES; index++) begin : g_bank
    ost_table_bank #(
        .ADDR_W(ADDR_W),
        .DATA_W(DATA_W)
    ) u_bank (
        .clk        (clk),
        .write      (bank_write[index]),
        .write_addr (sweep_q ? sweep_addr_q : write_addr),
        .write_data (sweep_q ? sweep_data : write_data),
        .lane_enable(lane_read.enable[index]),
        .lane_addr  (lane_read.addr[index]),
        .lane_data  (lane_read.data[index]),
        .host_enable(bank_host_read[index]),
        .host_addr  (bank_host_addr[index]),
        .host_data  (bank_host_data[index])
    );
  end

  // host-copy word of one table, 0 for an index past the last table
  function automatic logic [DATA_W-1:0] bank_word(input logic [TABLE_W-1:0] table_index);
    bank_word = '0;
    for (int unsigned index = 0; index < TABLES; index++) begin
      if (table_index == TABLE_W'(index)) begin
        bank_word = bank_host_data[index];
      end
    end
  endfunction

  // host completion
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_pending_q <= 1'b0;
      host_read_s1_q <= 1'b0;
      host_done_q <= 1'b0;
      host_error_q <= 1'b0;
      host_write_pulse_q <= 1'b0;
    end else begin
      host_pending_q <= (host_pending_q && !host_done_q) || host_read_go || host_write_go ||
          host_write_error;
      host_read_s1_q <= host_read_go;
      host_done_q <= host_read_s1_q || host_write_go || host_write_error;
      host_error_q <= host_write_error;
      host_write_pulse_q <= host_write_go;
    end
  end

  always_ff @(posedge clk) begin
    if (host_read_go) begin
      host_table_s1_q <= host.table_index;
    end
    if (host_read_s1_q) begin
      host_rdata_q <= bank_word(host_table_s1_q);
    end
  end

  assign host.done  = host_done_q;
  assign host.error = host_error_q;
  assign host.rdata = host_rdata_q;

  // build read data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_read_s1_q <= 1'b0;
      build_data_valid_q <= 1'b0;
    end else begin
      build_read_s1_q <= build_read_go;
      build_data_valid_q <= build_read_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (build_read_go) begin
      build_table_s1_q <= build.read_table;
    end
    if (build_read_s1_q) begin
      build_data_q <= bank_word(build_table_s1_q);
    end
  end

  assign build.read_data_valid = build_data_valid_q;
  assign build.read_data = build_data_q;

  // scheduler view
  assign ctrl.spare_state = spare_state;
  assign ctrl.spare_source = spare_source;
  assign ctrl.spare_lane = spare_lane;
  assign ctrl.init_busy = init_busy;
  assign ctrl.host_write = host_write_pulse_q;

endmodule
