ost_tap_if #(.CODE_W(CODE_W)) tap ();
ost_hist_ctrl_if hist_ctrl ();
ost_hist_read_if #(
    .ADDR_W(ADDR_W),
    .BIN_W (BIN_W)
) hist_read ();
ost_hist_host_if #(
    .CODE_W(CODE_W),
    .BIN_W (BIN_W)
) hist_host ();

assign tap.valid = tap_valid;
assign tap.in_record = tap_in_record;
assign tap.target_code = tap_target_code;
assign tap.target_overrange = tap_target_overrange;
assign tap.reference_code = tap_reference_code;

assign hist_ctrl.clear = clear;
assign hist_ctrl.record_open = record_open;
assign hist_ctrl.record_log2 = record_log2;
assign hist_ctrl.gate = gate;
assign hist_ctrl.accumulating = accumulating;
assign hist_ctrl.solving = solving;
assign hist_ctrl.cal_reset = cal_reset;

assign hist_read.target_valid = target_valid;
assign hist_read.target_addr = target_addr;
assign hist_read.reference_valid = reference_valid;
assign hist_read.reference_addr = reference_addr;

assign hist_host.request = host_request;
assign hist_host.select_reference = host_select_reference;
assign hist_host.bin = host_bin;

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

// environment
logic started = 1'b0;
logic past_rst_n = 1'b0;
logic host_held_q;
logic host_done_q;
logic [CODE_W:0] host_command_q;

always_ff @(posedge clk) begin
  started <= 1'b1;
  past_rst_n <= rst_n;
  host_held_q <= host_request && !hist_host.done;
  host_done_q <= hist_host.done;
  host_command_q <= {host_select_reference, host_bin};
end

// the register window holds a request and its bin until done and drops it for a cycle after
always_comb begin
  if (!started) begin
    assume (!rst_n);
  end
  if (started && past_rst_n && rst_n) begin
    if (host_held_q) begin
      assume (host_request && {host_select_reference, host_bin} == host_command_q);
    end
    if (host_done_q) begin
      assume (!host_request);
    end
  end
end
