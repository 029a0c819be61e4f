module ost_regs_checker (
    input logic clk,
    input logic rst_n,
    input logic [15:2] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [1:0] ctrl_write_bits,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic [5:0] irq_status,
    input logic [5:0] irq_enable,
    input logic start,
    input logic cal_reset,
    input logic [2:0] ctrl_commands,
    input logic [7:0] cmd_commands,
    input logic table_request,
    input logic table_write,
    input logic [7:0] table_index,
    input logic [15:0] table_addr,
    input logic [31:0] table_wdata,
    input logic table_done,
    input logic hist_request,
    input logic hist_select,
    input logic [15:0] hist_bin,
    input logic hist_done,
    input ost_pkg::cal_mode_e mode,
    input logic [31:0] ack_timeout,
    input logic cal_req,
    input logic cal_ack_sync,
    input logic command_bits_written,
    input logic status_update,
    input logic local_status,
    input logic command_done
);

  logic register_address;
  logic ctrl_address;
  logic cmd_address;
  logic ack_timeout_address;
  logic front_end_address;
  logic write_done;
  logic [1:0] front_end_q;

  assign register_address = paddr[15:14] == 2'b00;
  assign ctrl_address = {paddr, 2'b00} == 16'h008;
  assign cmd_address = {paddr, 2'b00} == 16'h060;
  assign ack_timeout_address = {paddr, 2'b00} == 16'h030;
  assign front_end_address = {paddr, 2'b00} == 16'h074;
  assign write_done = psel && penable && pwrite && pready && !pslverr;

  // FRONT_END as it stood in the setup phase
  always_ff @(posedge clk) begin
    if (psel && !penable) begin
      front_end_q <= {cal_ack_sync, cal_req};
    end
  end

  // APB
  ready_only_in_access :
  assert property (@(posedge clk) pready |-> psel && penable && rst_n);

  error_only_with_ready :
  assert property (@(posedge clk) pslverr |-> pready);

  // Master side. The rst_n term keeps out the last cycle of rst_n, which the disable misses because
  // it sees rst_n after the edge.
  enable_only_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && penable |-> psel);

  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && psel && !penable |=> psel && penable);

  access_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pstrb}
  ));

  // a setup phase in rst_n counts, so an access phase in init cycle 0 completes at once
  register_access_without_wait :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      psel && !penable
  ) && psel && penable && register_address |-> pready);

  // windows
  table_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && table_request && !table_done |=> table_request &&
      $stable(
      {table_write, table_index, table_addr, table_wdata}
  ));

  table_request_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_request |-> psel && penable && !pready);

  table_write_whole_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_request && table_write |-> pstrb == 4'b1111);

  hist_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && hist_request && !hist_done |=> hist_request && $stable(
      {hist_select, hist_bin}
  ));

  hist_request_read_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_request |-> psel && penable && !pwrite && !pready);

  window_ready_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && ((table_request && table_done) || (hist_request && hist_done)) |=> pready);

  // commands follow an accepted write by one cycle
  ctrl_command_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) |ctrl_commands |-> $past(
      write_done && ctrl_address
  ));

  cmd_command_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) |cmd_commands |-> $past(
      write_done && cmd_address
  ));

  one_host_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cmd_commands));

  // every CMD write with a command bit gets exactly one result, in its command cycle
  command_status_each :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && write_done && cmd_address && command_bits_written |=> status_update);

  command_status_only_for_command :
  assert property (@(posedge clk) disable iff (!rst_n) status_update |-> $past(
      write_done && cmd_address && command_bits_written
  ));

  command_status_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(local_status && command_done));

  never_start_with_reset :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && cal_reset));

  // calibration sine handshake settings
  mode_from_ctrl_write :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      mode
  ) |-> $past(
      !rst_n || (write_done && ctrl_address)
  ));

  ack_timeout_from_write :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      ack_timeout
  ) |-> $past(
      !rst_n || (write_done && ack_timeout_address)
  ));

  absolute_mode_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && psel && penable && pwrite && pready && ctrl_address && pstrb[0] && ctrl_write_bits[1] &&
      !ctrl_write_bits[0] |-> !pslverr ##1 mode == ost_pkg::MODE_ABSOLUTE);

  front_end_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pwrite && pready && front_end_address |->
      !pslverr && prdata == {30'b0, front_end_q});

  // interrupt
  irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ));

endmodule

bind ost_regs ost_regs_checker u_regs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr[15:2]),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .ctrl_write_bits({pwdata[4], pwdata[0]}),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .irq(irq),
    .irq_status(irq_status_q),
    .irq_enable(irq_enable_q),
    .start(command.start),
    .cal_reset(command.cal_reset),
    .ctrl_commands({command.start, command.stop, command.cal_reset}),
    .cmd_commands({
      command.order_apply,
      command.commit,
      command.revert,
      command.cancel,
      command.claim,
      command.release_spare,
      command.discard,
      command.curve_clear
    }),
    .table_request(table_host.request),
    .table_write(table_host.write),
    .table_index(8'(table_host.table_index)),
    .table_addr(16'(table_host.addr)),
    .table_wdata(32'(table_host.wdata)),
    .table_done(table_host.done),
    .hist_request(hist_host.request),
    .hist_select(hist_host.select_reference),
    .hist_bin(16'(hist_host.bin)),
    .hist_done(hist_host.done),
    .mode(cfg.mode),
    .ack_timeout(cfg.ack_timeout),
    .cal_req(cal_req),
    .cal_ack_sync(cal_ack_sync),
    .command_bits_written(pstrb[0] && |pwdata[7:0]),
    .status_update(status_update),
    .local_status(local_status_q),
    .command_done(command_done)
);
