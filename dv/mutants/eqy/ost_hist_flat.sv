module ost_hist_flat #(
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned BIN_W  = ost_pkg::BIN_W
) (
    input logic clk,
    input logic rst_n,

    input logic tap_valid,
    input logic tap_in_record,
    input logic [CODE_W-1:0] tap_target_code,
    input logic tap_target_overrange,
    input logic [CODE_W-1:0] tap_reference_code,

    input logic ctrl_clear,
    input logic ctrl_record_open,
    input logic [ost_pkg::LOG2_W-1:0] ctrl_record_log2,
    input logic ctrl_gate,
    input logic ctrl_accumulating,
    input logic ctrl_solving,
    input logic ctrl_cal_reset,
    output logic ctrl_clear_busy,
    output logic ctrl_record_done,
    output logic ctrl_init_busy,
    output logic [ost_pkg::COUNT_W-1:0] ctrl_accepted,
    output logic [ost_pkg::COUNT_W-1:0] ctrl_eligible,
    output logic [ost_pkg::COUNT_W-1:0] ctrl_overrange,

    input logic read_target_valid,
    input logic [CODE_W-2:0] read_target_addr,
    input logic read_reference_valid,
    input logic [CODE_W-2:0] read_reference_addr,
    output logic read_target_ready,
    output logic read_target_data_valid,
    output logic [2*BIN_W-1:0] read_target_data,
    output logic read_reference_ready,
    output logic read_reference_data_valid,
    output logic [2*BIN_W-1:0] read_reference_data,

    input logic host_request,
    input logic host_select_reference,
    input logic [CODE_W-1:0] host_bin,
    output logic host_done,
    output logic [BIN_W-1:0] host_rdata
);

  ost_tap_if #(.CODE_W(CODE_W)) tap ();
  ost_hist_ctrl_if ctrl ();
  ost_hist_read_if #(
      .ADDR_W(CODE_W - 1),
      .BIN_W (BIN_W)
  ) read ();
  ost_hist_host_if #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) host ();

  assign tap.valid = tap_valid;
  assign tap.in_record = tap_in_record;
  assign tap.target_code = tap_target_code;
  assign tap.target_overrange = tap_target_overrange;
  assign tap.reference_code = tap_reference_code;

  assign ctrl.clear = ctrl_clear;
  assign ctrl.record_open = ctrl_record_open;
  assign ctrl.record_log2 = ctrl_record_log2;
  assign ctrl.gate = ctrl_gate;
  assign ctrl.accumulating = ctrl_accumulating;
  assign ctrl.solving = ctrl_solving;
  assign ctrl.cal_reset = ctrl_cal_reset;
  assign ctrl_clear_busy = ctrl.clear_busy;
  assign ctrl_record_done = ctrl.record_done;
  assign ctrl_init_busy = ctrl.init_busy;
  assign ctrl_accepted = ctrl.accepted;
  assign ctrl_eligible = ctrl.eligible;
  assign ctrl_overrange = ctrl.overrange;

  assign read.target_valid = read_target_valid;
  assign read.target_addr = read_target_addr;
  assign read.reference_valid = read_reference_valid;
  assign read.reference_addr = read_reference_addr;
  assign read_target_ready = read.target_ready;
  assign read_target_data_valid = read.target_data_valid;
  assign read_target_data = read.target_data;
  assign read_reference_ready = read.reference_ready;
  assign read_reference_data_valid = read.reference_data_valid;
  assign read_reference_data = read.reference_data;

  assign host.request = host_request;
  assign host.select_reference = host_select_reference;
  assign host.bin = host_bin;
  assign host_done = host.done;
  assign host_rdata = host.rdata;

  ost_hist #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) u_hist (
      .clk  (clk),
      .rst_n(rst_n),
      .tap  (tap),
      .ctrl (ctrl),
      .read (read),
      .host (host)
  );

endmodule
