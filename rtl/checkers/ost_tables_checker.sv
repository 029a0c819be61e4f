module ost_tables_checker #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,

    // map
    input logic [LANES-1:0][$clog2(LANES+1)-1:0] table_of_lane,
    input logic [LANES:0][$clog2(LANES)-1:0] lane_of_table,
    input logic [LANES:0] table_live,
    input logic [$clog2(LANES+1)-1:0] spare_table,
    input logic [ost_pkg::GEN_W-1:0] generation,

    // commit
    input ost_pkg::spare_state_e spare_state,
    input ost_pkg::spare_source_e spare_source,
    input logic armed,
    input logic arm_start,
    input logic select,
    input logic [ost_pkg::INDEX_W-1:0] select_index,
    input logic commit_done,
    input logic [ost_pkg::INDEX_W-1:0] commit_index,
    input logic fence,
    input logic cal_reset,
    input ost_pkg::table_op_e op,
    input logic op_accept,
    input logic op_refuse,

    // memories
    input logic init_busy,
    input logic [LANES:0] lane_enable,
    input logic [LANES:0][CODE_W-2:0] lane_addr,
    input logic [LANES:0][2*ost_pkg::ENTRY_W-1:0] lane_data,
    input logic [LANES:0] bank_write,
    input logic [CODE_W-2:0] bank_write_addr,
    input logic [2*ost_pkg::ENTRY_W-1:0] bank_write_data,
    input logic write_go,
    input logic host_write_go,
    input logic build_write_go,

    // host window
    input logic host_request,
    input logic host_write,
    input logic [$clog2(LANES+1)-1:0] host_table_index,
    input logic [CODE_W-2:0] host_addr,
    input logic [2*ost_pkg::ENTRY_W-1:0] host_wdata,
    input logic host_pending,
    input logic host_done,
    input logic host_read_go,
    input logic [2*ost_pkg::ENTRY_W-1:0] host_rdata,

    // build port
    input logic build_write_valid,
    input logic build_write_ready,
    input logic build_read_valid,
    input logic build_read_ready,
    input logic [$clog2(LANES+1)-1:0] build_read_table,
    input logic [CODE_W-2:0] build_read_addr,
    input logic build_read_data_valid,
    input logic [2*ost_pkg::ENTRY_W-1:0] build_read_data
);

  import ost_pkg::*;

  localparam int unsigned TABLES = LANES + 1;
  localparam int unsigned TABLE_W = $clog2(TABLES);
  localparam int unsigned WORDS = 2 ** (CODE_W - 1);
  localparam int unsigned DATA_W = 2 * ENTRY_W;
  // bounds proven by the formal harness
  localparam int unsigned HOST_READ_WAIT = 5;
  localparam int unsigned BUILD_READ_WAIT = 3;
  localparam int unsigned WRITE_WAIT = 5;

  logic map_ok;
  logic [LANES*TABLE_W+TABLE_W+GEN_W-1:0] map_view;
  logic [LANES*TABLE_W+TABLE_W+GEN_W-1:0] map_view_q;
  logic [GEN_W-1:0] generation_step_q;
  logic [TABLE_W+CODE_W-1+2*ENTRY_W:0] host_command;
  logic [TABLE_W+CODE_W-1+2*ENTRY_W:0] host_command_q;
  logic host_owner;
  logic build_owner;
  logic source_ok;
  logic selected;

  // every table as written, and the word each read must return
  logic [DATA_W-1:0] image[TABLES][WORDS];
  logic [TABLES-1:0][DATA_W-1:0] lane_expect;
  logic [TABLES-1:0][DATA_W-1:0] lane_expect_q;
  logic [TABLES-1:0] lane_read_q;
  logic [2:1] host_read_q;
  logic [2:1][DATA_W-1:0] host_expect_q;
  logic [2:1] build_read_q;
  logic [2:1][DATA_W-1:0] build_expect_q;

  function automatic logic [DATA_W-1:0] image_word(input logic [TABLE_W-1:0] table_index,
                                                   input logic [CODE_W-2:0] addr);
    image_word = '0;
    for (int index = 0; index < TABLES; index++) begin
      if (table_index == TABLE_W'(index)) begin
        image_word = image[index][addr];
      end
    end
  endfunction

  // every table is the spare or read by exactly one lane, and the inverse map agrees
  always_comb begin
    map_ok = spare_table < TABLE_W'(TABLES) && !table_live[spare_table];
    for (int unsigned index = 0; index < TABLES; index++) begin
      automatic int unsigned users = 0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (table_of_lane[lane] == TABLE_W'(index)) begin
          users++;
        end
      end
      if (spare_table == TABLE_W'(index)) begin
        map_ok &= users == 0;
      end else begin
        map_ok &= users == 1 && table_live[index] &&
            table_of_lane[lane_of_table[index]] == TABLE_W'(index);
      end
    end
  end

  assign map_view = {table_of_lane, spare_table, generation};
  assign host_command = {host_write, host_table_index, host_addr, host_wdata};

  // last cycle's values
  always_ff @(posedge clk) begin
    map_view_q <= map_view;
    generation_step_q <= generation + GEN_W'(1);
    host_command_q <= host_command;
  end

  assign host_owner = spare_state == SPARE_FREE || spare_state == SPARE_PREVIOUS ||
      spare_state == SPARE_HOST;
  assign build_owner = spare_state == SPARE_BUILD;

  always_comb begin
    case (spare_state)
      SPARE_FREE: source_ok = spare_source == SOURCE_NONE;
      SPARE_PREVIOUS: source_ok = spare_source == SOURCE_REVERT;
      SPARE_BUILD, SPARE_READY: source_ok = spare_source == SOURCE_BUILD;
      SPARE_HOST: source_ok = spare_source == SOURCE_HOST;
      SPARE_ARMED: source_ok = spare_source != SOURCE_NONE;
      default: source_ok = 1'b0;
    endcase
  end

  // set by a selection until the next arming
  always_ff @(posedge clk) begin
    if (!rst_n || arm_start) begin
      selected <= 1'b0;
    end else if (select) begin
      selected <= 1'b1;
    end
  end

  always_comb begin
    for (int index = 0; index < TABLES; index++) begin
      lane_expect[index] = image[index][lane_addr[index]];
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < TABLES; index++) begin
      if (bank_write[index]) begin
        image[index][bank_write_addr] <= bank_write_data;
      end
    end
    lane_expect_q <= lane_expect;
    host_expect_q <= {host_expect_q[1], image_word(host_table_index, host_addr)};
    build_expect_q <= {build_expect_q[1], image_word(build_read_table, build_read_addr)};
    if (!rst_n) begin
      lane_read_q <= '0;
      host_read_q <= '0;
      build_read_q <= '0;
    end else begin
      lane_read_q <= lane_enable & ~bank_write;
      host_read_q <= {host_read_q[1], host_read_go};
      build_read_q <= {build_read_q[1], build_read_ready && build_read_valid};
    end
  end

  // reads return the table as written: lane reads, host reads and build reads
  for (genvar index = 0; index < TABLES; index++) begin : g_lane_read
    a_lane_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_read_q[index] |-> lane_data[index] == lane_expect_q[index]);
  end
  a_host_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_done && host_read_q[2] |-> host_rdata == host_expect_q[2]);
  a_build_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_read_data_valid && build_read_q[2] |-> build_read_data == build_expect_q[2]);

  // map
  a_map_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) map_ok);
  // the sampled rst_n keeps the reset edge out, where the disable already sees rst_n high again
  a_map_changes_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !commit_done |=> map_view == map_view_q);
  a_generation_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && commit_done |=> generation == generation_step_q);

  // commit
  a_select_while_armed :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> armed);
  a_select_once :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> !selected);
  a_select_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      select |-> commit_done && !(op == TABLE_OP_CANCEL && op_accept));
  a_commit_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && commit_done |=> commit_index == $past(select_index) && !armed);
  a_armed_state :
  assert property (@(posedge clk) disable iff (!rst_n) armed == (spare_state == SPARE_ARMED));
  a_arm_start_once :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && arm_start |-> !armed ##1 armed);
  a_commit_to_previous :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && commit_done |=> spare_state == SPARE_PREVIOUS && fence);
  a_op_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op != TABLE_OP_NONE) == (op_accept || op_refuse) && !(op_accept && op_refuse));
  a_op_not_in_cal_reset :
  assert property (@(posedge clk) disable iff (!rst_n) cal_reset |-> !op_accept);
  a_op_not_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && init_busy |-> !op_accept);
  a_arm_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && op == TABLE_OP_ARM_BUILD && op_accept |->
      spare_source == SOURCE_BUILD && (spare_state == SPARE_BUILD || spare_state == SPARE_READY)
      ##1 spare_state == SPARE_ARMED);

  // spare content, and the calibration reset sorting by it
  a_source_of_state :
  assert property (@(posedge clk) disable iff (!rst_n) source_ok);
  a_cal_reset_build_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      cal_reset && !commit_done && spare_source == SOURCE_BUILD |=>
      spare_state == SPARE_FREE && !armed);
  a_cal_reset_revert :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cal_reset && !commit_done && spare_state == SPARE_ARMED &&
      spare_source == SOURCE_REVERT |=> spare_state == SPARE_PREVIOUS && !armed);
  a_cal_reset_host_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cal_reset && !commit_done && spare_source == SOURCE_HOST |=>
      spare_state == SPARE_HOST && !armed);

  // memories
  a_no_spare_lane_read :
  assert property (@(posedge clk) disable iff (!rst_n) lane_enable[spare_table] |-> fence);
  a_write_spare_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_busy |-> (bank_write & ~((TABLES)'(1) << spare_table)) == '0);
  a_write_unread_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_busy |-> (bank_write & (table_live | lane_enable)) == '0);
  a_write_after_fence :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && write_go |-> !fence && !init_busy);
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(host_write_go && build_write_go) && (!host_write_go || host_owner) &&
      (!build_write_go || build_owner));
  // in the reset cycle itself init_busy is already high while the last read is still enabled
  a_no_lane_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && init_busy |-> lane_enable == '0);

  // host window
  a_host_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && host_request && !host_done |=> host_request && host_command == host_command_q);
  a_host_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) host_done |=> !host_done);
  a_host_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) host_done |-> host_request && host_pending);
  a_host_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_request && !host_write && !host_pending && !init_busy |-> ##[1:HOST_READ_WAIT]
      host_done);
  // an operation holds a host write back for its cycle, so only quiet stretches are bounded
  a_host_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n || op != TABLE_OP_NONE)
      host_request && host_write && !host_pending && !init_busy |-> ##[1:WRITE_WAIT] host_done);

  // build port
  a_build_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && build_read_valid && !build_read_ready |=> build_read_valid);
  a_build_read_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_read_valid && !init_busy |-> ##[0:BUILD_READ_WAIT] build_read_ready);
  a_build_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && build_read_valid && build_read_ready |-> ##2 build_read_data_valid);
  a_build_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && build_write_valid && !build_write_ready |=> build_write_valid);
  a_build_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      build_write_valid && !init_busy |-> ##[0:WRITE_WAIT] build_write_ready);

endmodule

bind ost_tables ost_tables_checker #(
    .LANES (LANES),
    .CODE_W(CODE_W)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .table_of_lane        (map.table_of_lane),
    .lane_of_table        (map.lane_of_table),
    .table_live           (map.table_live),
    .spare_table          (map.spare_table),
    .generation           (map.generation),
    .spare_state          (spare_state),
    .spare_source         (spare_source),
    .armed                (select.armed),
    .arm_start            (select.arm_start),
    .select               (select.select),
    .select_index         (select.select_index),
    .commit_done          (ctrl.commit_done),
    .commit_index         (ctrl.commit_index),
    .fence                (fence),
    .cal_reset            (ctrl.cal_reset),
    .op                   (ctrl.op),
    .op_accept            (ctrl.op_accept),
    .op_refuse            (ctrl.op_refuse),
    .init_busy            (init_busy),
    .lane_enable          (lane_read.enable),
    .lane_addr            (lane_read.addr),
    .lane_data            (lane_read.data),
    .bank_write           (bank_write),
    .bank_write_addr      (sweep_q ? sweep_addr_q : write_addr),
    .bank_write_data      (sweep_q ? sweep_data : write_data),
    .write_go             (write_go),
    .host_write_go        (host_write_go),
    .build_write_go       (build_write_go),
    .host_request         (host.request),
    .host_write           (host.write),
    .host_table_index     (host.table_index),
    .host_addr            (host.addr),
    .host_wdata           (host.wdata),
    .host_pending         (host_pending_q),
    .host_done            (host.done),
    .host_read_go         (host_read_go),
    .host_rdata           (host.rdata),
    .build_write_valid    (build.write_valid),
    .build_write_ready    (build.write_ready),
    .build_read_valid     (build.read_valid),
    .build_read_ready     (build.read_ready),
    .build_read_table     (build.read_table),
    .build_read_addr      (build.read_addr),
    .build_read_data_valid(build.read_data_valid),
    .build_read_data      (build.read_data)
);
