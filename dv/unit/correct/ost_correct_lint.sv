// flat wrapper so that lint sees the interfaces driven
module ost_correct_lint #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0][CODE_W-1:0] adc_code,
    input logic [LANES-1:0] adc_overrange,
    input logic adc_valid,
    input logic acq_boundary,
    input logic init_busy,
    input logic overrange_mode,
    input logic [15:0] lfsr_seed,
    input logic [31:0] timeout,
    input logic [$clog2(LANES)-1:0] target_lane,
    input logic record_open,
    input logic [LANES-1:0][$clog2(LANES)-1:0] order_pending,
    input logic order_apply,
    input logic armed,
    input logic policy,
    input logic arm_start,
    input logic [LANES-1:0][$clog2(LANES+1)-1:0] table_of_lane,
    input logic [LANES:0][$clog2(LANES)-1:0] lane_of_table,
    input logic [LANES:0] table_live,
    input logic [$clog2(LANES+1)-1:0] spare_table,
    input logic [15:0] generation,
    input logic [LANES-1:0][15:0] lane_generation,
    input logic [LANES:0][31:0] lane_data,
    output logic [LANES-1:0][$clog2(LANES)-1:0] order_active,
    output logic [47:0] word_index,
    output logic [47:0] record_index,
    output logic record_started,
    output logic select,
    output logic [47:0] select_index,
    output logic select_timeout,
    output logic tap_valid,
    output logic tap_in_record,
    output logic [CODE_W-1:0] tap_target_code,
    output logic tap_target_overrange,
    output logic [CODE_W-1:0] tap_reference_code,
    output logic [LANES:0] lane_enable,
    output logic [LANES:0][CODE_W-2:0] lane_addr,
    output logic out_valid,
    output logic [LANES-1:0][15:0] out_sample,
    output logic out_marker,
    output logic [15:0] out_generation,
    output logic [LANES-1:0] out_overrange,
    output logic [47:0] word_out_index
);
  ost_word_if #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) word ();
  ost_tap_if #(.CODE_W(CODE_W)) tap ();
  ost_map_if #(
      .LANES (LANES),
      .TABLES(LANES + 1)
  ) map ();
  ost_select_if sel ();
  ost_lane_read_if #(
      .TABLES(LANES + 1),
      .ADDR_W(CODE_W - 1)
  ) lane_read ();
  ost_ingress_ctrl_if #(.LANES(LANES)) ctrl ();

  assign ctrl.target_lane = target_lane;
  assign ctrl.record_open = record_open;
  assign ctrl.order_pending = order_pending;
  assign ctrl.order_apply = order_apply;
  assign order_active = ctrl.order_active;
  assign word_index = ctrl.word_index;
  assign record_index = ctrl.record_index;
  assign record_started = ctrl.record_started;
  assign sel.armed = armed;
  assign sel.policy = ost_pkg::commit_policy_e'(policy);
  assign sel.arm_start = arm_start;
  assign select = sel.select;
  assign select_index = sel.select_index;
  assign select_timeout = sel.select_timeout;
  assign tap_valid = tap.valid;
  assign tap_in_record = tap.in_record;
  assign tap_target_code = tap.target_code;
  assign tap_target_overrange = tap.target_overrange;
  assign tap_reference_code = tap.reference_code;
  assign map.table_of_lane = table_of_lane;
  assign map.lane_of_table = lane_of_table;
  assign map.table_live = table_live;
  assign map.spare_table = spare_table;
  assign map.generation = generation;
  assign map.lane_generation = lane_generation;
  assign lane_read.data = lane_data;
  assign lane_enable = lane_read.enable;
  assign lane_addr = lane_read.addr;
  assign word_out_index = word.index;

  ost_ingress #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .adc_code(adc_code),
      .adc_overrange(adc_overrange),
      .adc_valid(adc_valid),
      .acq_boundary(acq_boundary),
      .init_busy(init_busy),
      .overrange_mode(overrange_mode),
      .lfsr_seed(lfsr_seed),
      .timeout(timeout),
      .ctrl(ctrl),
      .select(sel),
      .word(word),
      .tap(tap)
  );

  ost_correct #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_correct (
      .clk(clk),
      .rst_n(rst_n),
      .word(word),
      .map(map),
      .lane_read(lane_read),
      .out_valid(out_valid),
      .out_sample(out_sample),
      .out_marker(out_marker),
      .out_generation(out_generation),
      .out_overrange(out_overrange)
  );
endmodule
