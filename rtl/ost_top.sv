module ost_top #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W,
    parameter int unsigned BIN_W  = ost_pkg::BIN_W
) (
    input logic clk,
    input logic rst_n,

    // sub-ADC words
    input logic [LANES*CODE_W-1:0] adc_code,
    input logic [LANES-1:0] adc_overrange,
    input logic adc_valid,
    input logic acq_boundary,

    // corrected samples
    output logic [LANES*ost_pkg::ENTRY_W-1:0] m_axis_tdata,
    output logic [1+ost_pkg::GEN_W+LANES-1:0] m_axis_tuser,
    output logic m_axis_tvalid,

    // host
    input logic [ost_pkg::APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [ost_pkg::APB_DATA_W-1:0] pwdata,
    input logic [ost_pkg::APB_DATA_W/8-1:0] pstrb,
    input logic [2:0] pprot,
    output logic [ost_pkg::APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // front end
    output logic cal_req,
    input  logic cal_ack,

    output logic irq
);

  localparam int unsigned TABLES = LANES + 1;

  ost_pkg::cfg_t cfg;
  ost_pkg::command_t command;
  logic [LANES-1:0] lane_mask;
  logic [CODE_W:0] limit_min_span;
  logic [$clog2(LANES)-1:0] command_lane;
  logic command_lane_valid;
  ost_pkg::events_t seq_events;
  ost_pkg::seq_state_e seq_state;
  logic [$clog2(LANES)-1:0] seq_lane;
  ost_pkg::result_e seq_result;
  logic seq_busy;
  logic command_done;
  ost_pkg::command_status_e command_code;
  logic cal_ack_sync;

  logic [LANES-1:0][CODE_W-1:0] lane_code;
  logic [LANES-1:0][ost_pkg::ENTRY_W-1:0] out_sample;
  logic out_marker;
  logic [ost_pkg::GEN_W-1:0] out_generation;
  logic [LANES-1:0] out_overrange;

  ost_word_if #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) word ();
  ost_tap_if #(.CODE_W(CODE_W)) tap ();
  ost_map_if #(
      .LANES (LANES),
      .TABLES(TABLES)
  ) map ();
  ost_select_if commit_select ();
  ost_lane_read_if #(
      .TABLES(TABLES),
      .ADDR_W(CODE_W - 1)
  ) lane_read ();
  ost_table_host_if #(
      .TABLES(TABLES),
      .ADDR_W(CODE_W - 1)
  ) table_host ();
  ost_table_build_if #(
      .TABLES(TABLES),
      .ADDR_W(CODE_W - 1)
  ) table_build ();
  ost_table_ctrl_if #(.LANES(LANES)) table_ctrl ();
  ost_ingress_ctrl_if #(.LANES(LANES)) ingress_ctrl ();
  ost_hist_ctrl_if hist_ctrl ();
  ost_hist_read_if #(
      .ADDR_W(CODE_W - 1),
      .BIN_W (BIN_W)
  ) hist_read ();
  ost_hist_host_if #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) hist_host ();
  ost_solve_ctrl_if #(.CODE_W(CODE_W)) solve_ctrl ();
  ost_match_if #(.CODE_W(CODE_W)) match ();
  ost_build_ctrl_if #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) build_ctrl ();

  // flat ports
  assign lane_code = adc_code;
  assign m_axis_tdata = out_sample;
  assign m_axis_tuser = {out_overrange, out_generation, out_marker};

  ost_sync u_cal_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (cal_ack),
      .q    (cal_ack_sync)
  );

  ost_ingress #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_code      (lane_code),
      .adc_overrange (adc_overrange),
      .adc_valid     (adc_valid),
      .acq_boundary  (acq_boundary),
      .init_busy     (table_ctrl.init_busy),
      .overrange_mode(cfg.overrange_mode),
      .lfsr_seed     (cfg.lfsr_seed),
      .timeout       (cfg.boundary_timeout),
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
      .out_valid     (m_axis_tvalid),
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

  ost_hist #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) u_hist (
      .clk  (clk),
      .rst_n(rst_n),
      .tap  (tap),
      .ctrl (hist_ctrl),
      .read (hist_read),
      .host (hist_host)
  );

  ost_solve #(
      .CODE_W(CODE_W),
      .BIN_W (BIN_W)
  ) u_solve (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .limit_min_span(limit_min_span),
      .ctrl          (solve_ctrl),
      .read          (hist_read),
      .match         (match)
  );

  ost_build #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_build (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .ctrl(build_ctrl),
      .match(match),
      .table_port(table_build)
  );

  ost_seq #(
      .LANES(LANES)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .command           (command),
      .lane_mask         (lane_mask),
      .command_lane      (command_lane),
      .command_lane_valid(command_lane_valid),
      .cal_ack_sync      (cal_ack_sync),
      .cal_req           (cal_req),
      .map               (map),
      .table_ctrl        (table_ctrl),
      .hist_ctrl         (hist_ctrl),
      .solve_ctrl        (solve_ctrl),
      .build_ctrl        (build_ctrl),
      .ingress_ctrl      (ingress_ctrl),
      .state             (seq_state),
      .lane              (seq_lane),
      .result            (seq_result),
      .busy              (seq_busy),
      .events            (seq_events),
      .command_done      (command_done),
      .command_code      (command_code)
  );

  ost_regs #(
      .LANES (LANES),
      .CODE_W(CODE_W)
  ) u_regs (
      .clk               (clk),
      .rst_n             (rst_n),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .cfg               (cfg),
      .command           (command),
      .lane_mask         (lane_mask),
      .limit_min_span    (limit_min_span),
      .command_lane      (command_lane),
      .command_lane_valid(command_lane_valid),
      .ingress_ctrl      (ingress_ctrl),
      .table_host        (table_host),
      .hist_host         (hist_host),
      .table_status      (table_ctrl),
      .hist_status       (hist_ctrl),
      .map               (map),
      .seq_state         (seq_state),
      .seq_lane          (seq_lane),
      .seq_result        (seq_result),
      .seq_busy          (seq_busy),
      .curve_valid       (build_ctrl.curve_valid),
      .cal_req           (cal_req),
      .cal_ack_sync      (cal_ack_sync),
      .seq_events        (seq_events),
      .command_done      (command_done),
      .command_code      (command_code)
  );

endmodule
