// flat wrapper so that lint sees the interfaces driven
module ost_tables_lint #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,

    output logic [LANES-1:0][$clog2(LANES+1)-1:0] table_of_lane,
    output logic [LANES:0][$clog2(LANES)-1:0] lane_of_table,
    output logic [LANES:0] table_live,
    output logic [$clog2(LANES+1)-1:0] spare_table,
    output logic [ost_pkg::GEN_W-1:0] generation,
    output logic [LANES-1:0][ost_pkg::GEN_W-1:0] lane_generation,

    output logic armed,
    output ost_pkg::commit_policy_e policy,
    output logic arm_start,
    input logic select,
    input logic [ost_pkg::INDEX_W-1:0] select_index,
    input logic select_timeout,

    input logic [LANES:0] lane_enable,
    input logic [LANES:0][CODE_W-2:0] lane_addr,
    output logic [LANES:0][2*ost_pkg::ENTRY_W-1:0] lane_data,

    input logic host_request,
    input logic host_write,
    input logic [$clog2(LANES+1)-1:0] host_table_index,
    input logic [CODE_W-2:0] host_addr,
    input logic [2*ost_pkg::ENTRY_W-1:0] host_wdata,
    output logic host_done,
    output logic host_error,
    output logic [2*ost_pkg::ENTRY_W-1:0] host_rdata,

    input logic build_write_valid,
    output logic build_write_ready,
    input logic [CODE_W-2:0] build_write_addr,
    input logic [2*ost_pkg::ENTRY_W-1:0] build_write_data,
    input logic build_read_valid,
    output logic build_read_ready,
    input logic [$clog2(LANES+1)-1:0] build_read_table,
    input logic [CODE_W-2:0] build_read_addr,
    output logic build_read_data_valid,
    output logic [2*ost_pkg::ENTRY_W-1:0] build_read_data,

    input ost_pkg::table_op_e op,
    input logic [$clog2(LANES)-1:0] op_lane,
    input ost_pkg::commit_policy_e op_policy,
    output logic op_accept,
    output logic op_refuse,
    input logic cal_reset,
    output ost_pkg::spare_state_e spare_state,
    output ost_pkg::spare_source_e spare_source,
    output logic [$clog2(LANES)-1:0] spare_lane,
    output logic ctrl_armed,
    output logic init_busy,
    output logic commit_done,
    output logic [$clog2(LANES)-1:0] commit_lane,
    output logic commit_timeout,
    output logic host_write_pulse,
    output logic [ost_pkg::INDEX_W-1:0] commit_index
);

  localparam int unsigned TABLES = LANES + 1;

  ost_map_if #(
      .LANES (LANES),
      .TABLES(TABLES)
  ) map_bus ();
  ost_select_if select_bus ();
  ost_lane_read_if #(
      .TABLES(TABLES),
      .ADDR_W(CODE_W - 1)
  ) lane_bus ();
  ost_table_host_if #(
      .TABLES(TABLES),
      .ADDR_W(CODE_W - 1)
  ) host_bus ();
  ost_table_build_if #(
      .TABLES(TABLES),
      .ADDR_W(CODE_W - 1)
  ) build_bus ();
  ost_table_ctrl_if #(.LANES(LANES)) ctrl_bus ();

  assign table_of_lane = map_bus.table_of_lane;
  assign lane_of_table = map_bus.lane_of_table;
  assign table_live = map_bus.table_live;
  assign spare_table = map_bus.spare_table;
  assign generation = map_bus.generation;
  assign lane_generation = map_bus.lane_generation;

  assign armed = select_bus.armed;
  assign policy = select_bus.policy;
  assign arm_start = select_bus.arm_start;
  assign select_bus.select = select;
  assign select_bus.select_index = select_index;
  assign select_bus.select_timeout = select_timeout;

  assign lane_bus.enable = lane_enable;
  assign lane_bus.addr = lane_addr;
  assign lane_data = lane_bus.data;

  assign host_bus.request = host_request;
  assign host_bus.write = host_write;
  assign host_bus.table_index = host_table_index;
  assign host_bus.addr = host_addr;
  assign host_bus.wdata = host_wdata;
  assign host_done = host_bus.done;
  assign host_error = host_bus.error;
  assign host_rdata = host_bus.rdata;

  assign build_bus.write_valid = build_write_valid;
  assign build_write_ready = build_bus.write_ready;
  assign build_bus.write_addr = build_write_addr;
  assign build_bus.write_data = build_write_data;
  assign build_bus.read_valid = build_read_valid;
  assign build_read_ready = build_bus.read_ready;
  assign build_bus.read_table = build_read_table;
  assign build_bus.read_addr = build_read_addr;
  assign build_read_data_valid = build_bus.read_data_valid;
  assign build_read_data = build_bus.read_data;

  assign ctrl_bus.op = op;
  assign ctrl_bus.op_lane = op_lane;
  assign ctrl_bus.op_policy = op_policy;
  assign op_accept = ctrl_bus.op_accept;
  assign op_refuse = ctrl_bus.op_refuse;
  assign ctrl_bus.cal_reset = cal_reset;
  assign spare_state = ctrl_bus.spare_state;
  assign spare_source = ctrl_bus.spare_source;
  assign spare_lane = ctrl_bus.spare_lane;
  assign ctrl_armed = ctrl_bus.armed;
  assign init_busy = ctrl_bus.init_busy;
  assign commit_done = ctrl_bus.commit_done;
  assign commit_lane = ctrl_bus.commit_lane;
  assign commit_timeout = ctrl_bus.commit_timeout;
  assign host_write_pulse = ctrl_bus.host_write;
  assign commit_index = ctrl_bus.commit_index;

  ost_tables #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_tables (
      .clk      (clk),
      .rst_n    (rst_n),
      .map      (map_bus),
      .select   (select_bus),
      .lane_read(lane_bus),
      .host     (host_bus),
      .build    (build_bus),
      .ctrl     (ctrl_bus)
  );

endmodule
